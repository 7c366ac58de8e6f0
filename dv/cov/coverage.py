#!/usr/bin/env python3
"""Line, branch and cover-point coverage of the RTL over every unit test and suite test."""
import argparse
import collections
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time

LIMIT = 90.0
SECTIONS = ["Tests", "Line and branch coverage", "Cover points", "Exclusions"]
COVER_FILE = "dv/cov/sk_cover.sv"
EXCLUSIONS = "dv/cov/exclusions.txt"
KNOWN_MISSES = "dv/cov/known_misses.txt"
TEST_PLAN = "doc/test_plan.rst"

VERILATOR = [
    "verilator", "--binary", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--timescale", "1ns/1ps", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    # every variable starts from a random value drawn from the run's seed
    "--x-initial", "unique", "--x-assign", "unique",
    # the suites' test dispatchers become one very large function, which builds
    # in minutes at -O0 and in far longer with optimization
    "--output-split", "20000", "--output-split-cfuncs", "2000",
    "-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
]


def benches():
    found = []
    for path in sorted(glob.glob("dv/unit/*/tb.f")):
        name = os.path.basename(os.path.dirname(path))
        found.append(("unit", name, path, f"tb_{name}", [(name, "1", False)]))
    for path in sorted(glob.glob("dv/*/tests.txt")):
        suite = os.path.basename(os.path.dirname(path))
        tests = []
        for line in open(path):
            words = line.split("#")[0].split()
            if words:
                tests.append((words[0], words[1], len(words) > 2 and words[2] == "known"))
        found.append((suite, suite, f"dv/{suite}/tb.f", f"tb_{suite}", tests))
    return found


def build(bench, root, make_jobs):
    kind, name, filelist, top, _ = bench
    folder = os.path.join(root, f"{kind}_{name}" if kind == "unit" else name)
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "build.log")
    command = VERILATOR + ["-j", str(make_jobs), "--top-module", top, "-f", filelist, COVER_FILE,
                           "--Mdir", os.path.join(folder, "obj"), "-o", "sim"]
    start = time.time()
    with open(log, "w") as out:
        try:
            rc = subprocess.call(command, stdout=out, stderr=subprocess.STDOUT, timeout=3600)
        except subprocess.TimeoutExpired:
            rc = -1
    binary = os.path.join(folder, "obj", "sim")
    return bench, rc == 0 and os.path.exists(binary), time.time() - start, log, binary


def run(bench, test, binary, root):
    kind, suite = bench[0], bench[1]
    name, seed, known = test
    label = f"{kind}_{name}_{seed}" if kind == "unit" else f"{suite}_{name}_{seed}"
    data = os.path.join(root, "data", label + ".dat")
    log = os.path.join(root, "logs", label + ".log")
    command = [binary, "+verilator+rand+reset+2", f"+verilator+seed+{seed}", f"+seed={seed}",
               f"+test={name}", f"+verilator+coverage+file+{data}"]
    start = time.time()
    with open(log, "w") as out:
        try:
            rc = subprocess.call(command, stdout=out, stderr=subprocess.STDOUT, timeout=1800)
        except subprocess.TimeoutExpired:
            rc = -1
    text = open(log, errors="replace").read()
    counted = re.search(r"^([1-9][0-9]*) passed, 0 failed$", text, re.M)
    passed = rc == 0 and (f"TEST PASSED {name}" in text or counted is not None)
    return (suite, name, seed, known), passed, time.time() - start, log, data


def read_points(path):
    points = []
    for line in open(path, errors="replace"):
        if not line.startswith("C '"):
            continue
        body, count = line[3:].rsplit("' ", 1)
        fields = {}
        for item in body.split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        points.append((fields, int(count)))
    return points


def point_lines(fields):
    lines = set()
    for part in fields.get("S", "").split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    if not lines:
        lines.add(int(fields.get("l", "0")))
    return lines


def read_exclusions():
    rules, errors = [], []
    if not os.path.exists(EXCLUSIONS):
        return rules, errors
    for number, line in enumerate(open(EXCLUSIONS), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", text)
        if not match:
            errors.append(f"{EXCLUSIONS}:{number}: needs FILE:LINE[-LINE] and a reason")
            continue
        path, first, last, reason = match.groups()
        if not os.path.exists(path):
            errors.append(f"{EXCLUSIONS}:{number}: {path} does not exist")
            continue
        rules.append([path, int(first), int(last or first), reason, 0])
    return rules, errors


def excluded(rules, path, line):
    for rule in rules:
        if rule[0] == path and rule[1] <= line <= rule[2]:
            rule[4] += 1
            return True
    return False


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def code_coverage(points, rules):
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    for fields, count in points:
        path = fields.get("f", "")
        if not path.startswith("rtl/"):
            continue
        page = fields.get("page", "")
        if page.startswith("v_line/"):
            for line in point_lines(fields):
                if not excluded(rules, path, line):
                    lines[(path, line)] = max(lines[(path, line)], count)
        elif page.startswith("v_branch/"):
            line = int(fields.get("l", "0"))
            if not excluded(rules, path, line):
                key = (path, line, fields.get("n", ""), fields.get("o", ""))
                branches[key] += count
    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        row = table[unit_of(path)]
        row[0] += count > 0
        row[1] += 1
    for (path, *_), count in branches.items():
        row = table[unit_of(path)]
        row[2] += count > 0
        row[3] += 1
    missed = sorted(key for key, count in lines.items() if count == 0)
    return table, missed, sorted(k for k, c in branches.items() if c == 0)


def planned_cover_points():
    text = open(TEST_PLAN).read()
    section = text.split("Cover points\n------------", 1)[-1]
    return re.findall(r"^   \* - ``(cp_\w+)``", section, re.M)


def read_known_misses():
    # cover points that no test reaches yet, each listed in the known issues
    misses = {}
    if os.path.exists(KNOWN_MISSES):
        for line in open(KNOWN_MISSES):
            words = line.split("#")[0].split(None, 1)
            if len(words) == 2:
                misses[words[0]] = words[1].strip()
    return misses


def cover_points(points):
    bins = collections.defaultdict(lambda: collections.defaultdict(int))
    for fields, count in points:
        if fields.get("page", "").startswith("v_covergroup/"):
            parts = fields.get("h", "").split(".")
            if len(parts) >= 3:
                bins[parts[1]][parts[2]] += count
    return bins


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(os.environ.get("BUILD", "build"), "cov"))
    parser.add_argument("--jobs", type=int, default=6)
    args = parser.parse_args()

    root = args.build
    for folder in ("data", "logs"):
        os.makedirs(os.path.join(root, folder), exist_ok=True)
        for old in glob.glob(os.path.join(root, folder, "*")):
            os.remove(old)

    failures = []
    report = []
    started = time.time()

    # build every bench and run its tests as soon as it is built
    found = benches()
    make_jobs = max(1, (os.cpu_count() or 2) // 2)
    results = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        pending = {pool.submit(build, bench, root, make_jobs): "build" for bench in found}
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                kind = pending.pop(future)
                if kind == "build":
                    bench, ok, seconds, log, binary = future.result()
                    print(f"built {bench[1]:8} {'ok' if ok else 'FAILED'} ({seconds:.0f} s)", flush=True)
                    if not ok:
                        failures.append(f"{bench[1]} does not build, see {log}")
                        for name, seed, known in bench[4]:
                            results.append(((bench[1], name, seed, known), False, 0.0, log, None))
                        continue
                    for test in bench[4]:
                        pending[pool.submit(run, bench, test, binary, root)] = "run"
                else:
                    value = future.result()
                    results.append(value)
                    (suite, name, seed, known), passed, seconds, log, _ = value
                    state = "pass" if passed else ("FAIL (known issue)" if known else "FAIL")
                    print(f"{state:18} {suite:5} {name} seed {seed} ({seconds:.0f} s)", flush=True)

    report.append("Tests")
    report.append("=====")
    data_files = []
    passed_count = failed_count = known_count = 0
    for (suite, name, seed, known), passed, seconds, log, data in sorted(results, key=lambda r: r[0]):
        if passed:
            passed_count += 1
            state = "pass"
        elif known:
            known_count += 1
            state = "fail, known issue"
        else:
            failed_count += 1
            state = "FAIL"
            failures.append(f"{suite} {name} seed {seed} fails under Verilator, see {log}")
        if data and os.path.exists(data):
            data_files.append(data)
        report.append(f"{suite:6} {name:32} seed {seed:>3}  {state:18} {seconds:6.0f} s")
    report.append(f"{passed_count} passed, {failed_count} failed, {known_count} known issues")
    report.append("Data of known-issue tests is merged, because the failure is in a checked field "
                  "and the stimulus ran to the end.")
    report.append("")

    merged = os.path.join(root, "merged.dat")
    if data_files:
        subprocess.call(["verilator_coverage", "--write", merged] + data_files)
        subprocess.call(["verilator_coverage", "--write-info", os.path.join(root, "merged.info"),
                         merged])
    points = read_points(merged) if os.path.exists(merged) else []
    if not points:
        failures.append("no coverage data")

    rules, rule_errors = read_exclusions()
    failures.extend(rule_errors)
    table, missed_lines, missed_branches = code_coverage(points, rules)

    report.append("Line and branch coverage")
    report.append("========================")
    report.append(f"{'unit':8} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}")
    totals = [0, 0, 0, 0]
    for unit in sorted(table):
        row = table[unit]
        totals = [a + b for a, b in zip(totals, row)]
        report.append(f"{unit:8} {row[0]:>7}/{row[1]:<7} {percent(row[0], row[1]):7.1f} "
                      f"{row[2]:>7}/{row[3]:<7} {percent(row[2], row[3]):8.1f}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    report.append(f"{'total':8} {totals[0]:>7}/{totals[1]:<7} {line_total:7.1f} "
                  f"{totals[2]:>7}/{totals[3]:<7} {branch_total:8.1f}")
    if line_total < LIMIT:
        failures.append(f"line coverage {line_total:.1f}% is under {LIMIT:.0f}%")
    if branch_total < LIMIT:
        failures.append(f"branch coverage {branch_total:.1f}% is under {LIMIT:.0f}%")
    with open(os.path.join(root, "missed.txt"), "w") as out:
        for path, line in missed_lines:
            out.write(f"line   {path}:{line}\n")
        for path, line, column, comment in missed_branches:
            out.write(f"branch {path}:{line}:{column} {comment}\n")
    report.append(f"Lines and branches never reached are listed in {root}/missed.txt.")
    report.append("")

    report.append("Cover points")
    report.append("============")
    bins = cover_points(points)
    planned = planned_cover_points()
    known_misses = read_known_misses()
    if not planned:
        failures.append(f"no cover points found in {TEST_PLAN}")
    for name in planned:
        found_bins = bins.get(name, {})
        missing = sorted(b for b, count in found_bins.items() if count == 0)
        if not found_bins:
            state = "MISSED (not measured)"
        elif missing:
            state = "MISSED " + ", ".join(missing)
        else:
            state = "hit"
        if state != "hit" and name in known_misses:
            state += " (known issue: " + known_misses[name] + ")"
        elif state != "hit":
            failures.append(f"cover point {name} missed")
        hits = sum(1 for count in found_bins.values() if count)
        report.append(f"{name:26} {hits:>2}/{len(found_bins):<2} bins  {state}")
    report.append("")

    report.append("Exclusions")
    report.append("==========")
    if not rules:
        report.append("none")
    for path, first, last, reason, used in rules:
        span = f"{first}" if first == last else f"{first}-{last}"
        report.append(f"{path}:{span}  {reason}")
        if not used:
            failures.append(f"exclusion {path}:{span} matches no coverage point")
    report.append("")

    text = "\n".join(report)
    for section in SECTIONS:
        if f"\n{section}\n" not in "\n" + text:
            failures.append(f"report section {section} is missing")

    summary = os.path.join(root, "summary.txt")
    with open(summary, "w") as out:
        out.write(text + "\n")
    print()
    print(text)
    print(f"coverage run took {time.time() - started:.0f} s, summary in {summary}")
    for failure in failures:
        print(f"coverage: {failure}")
    print(f"coverage: {'FAILED' if failures else 'passed'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
