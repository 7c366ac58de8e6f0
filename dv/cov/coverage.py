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

# bench lists of dv/run_tests.py, with no bytecode left in the tree
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from run_tests import BLOCKS, benches, has_rtl, passed  # noqa: E402

LIMIT = 90.0
SECTIONS = ["Tests", "Line and branch coverage", "Cover points", "Exclusions"]
EXCLUSIONS = "dv/cov/exclusions.txt"

# covergroups bound into each block's benches, the plan that lists them and
# the misses that are known issues
PLANS = {
    "iommu": ("dv/cov/sk_cover.sv", "doc/test_plan.rst", "dv/cov/known_misses.txt"),
    "irm": ("dv/cov/sk_irm_cover.sv", "doc/irm/test_plan.rst", "dv/cov/irm_known_misses.txt"),
    "atc": ("dv/cov/sk_atc_cover.sv", "doc/atc/test_plan.rst", "dv/cov/atc_known_misses.txt"),
}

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


def build(block, bench, root, make_jobs):
    kind, name, filelist, top, _ = bench
    folder = os.path.join(root, f"{kind}_{name}" if kind.endswith("unit") else kind)
    os.makedirs(folder, exist_ok=True)
    log = os.path.join(folder, "build.log")
    command = VERILATOR + ["-j", str(make_jobs), "--top-module", top, "-f", filelist,
                           PLANS[block][0], "--Mdir", os.path.join(folder, "obj"), "-o", "sim"]
    start = time.time()
    with open(log, "w") as out:
        try:
            rc = subprocess.call(command, stdout=out, stderr=subprocess.STDOUT, timeout=3600)
        except subprocess.TimeoutExpired:
            rc = -1
    binary = os.path.join(folder, "obj", "sim")
    return block, bench, rc == 0 and os.path.exists(binary), time.time() - start, log, binary


def run(block, bench, test, binary, root):
    kind = bench[0]
    name, seed, known = test
    label = f"{kind}_{name}_{seed}"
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
    return block, (kind, name, seed, known), passed(rc, text, name), time.time() - start, log, data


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
    if parts[1] in ("irm", "atc"):
        # sk_BLOCK_UNIT.v and sk_BLOCK_UNIT_PART.v
        words = os.path.splitext(parts[-1])[0].split("_")
        return words[2] if len(words) > 2 else "top"
    return parts[1] if len(parts) > 2 else "top"


def rule_blocks(path):
    if path.startswith("rtl/lib/"):
        return set(BLOCKS)
    for block in ("irm", "atc"):
        if path.startswith(f"rtl/{block}/"):
            return {block}
    return {"iommu"}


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


def planned_cover_points(plan):
    heading = "Cover points\n------------"
    text = open(plan).read() if os.path.exists(plan) else ""
    if heading not in text:
        return []
    section = text.split(heading, 1)[-1]
    return re.findall(r"^   \* - ``(cp_\w+)``", section, re.M)


def read_known_misses(path):
    # cover points that no test reaches yet, each listed in the known issues
    misses = {}
    if os.path.exists(path):
        for line in open(path):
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
    parser.add_argument("--block", action="append", choices=sorted(BLOCKS))
    args = parser.parse_args()
    blocks = args.block or list(BLOCKS)
    for block in [b for b in blocks if not has_rtl(b)]:
        print(f"{block}: no RTL yet, no coverage to measure")
        blocks.remove(block)
    if not blocks:
        print("coverage: nothing measured")
        return 0

    root = args.build
    for folder in ("data", "logs"):
        os.makedirs(os.path.join(root, folder), exist_ok=True)
        for old in glob.glob(os.path.join(root, folder, "*")):
            os.remove(old)

    failures = []
    report = []
    started = time.time()

    # build every bench of both blocks and run its tests as soon as it is built
    found = []
    for block in blocks:
        block_benches = benches(block)
        if not block_benches:
            failures.append(f"{block} has no benches")
        found += [(block, bench) for bench in block_benches]
    make_jobs = max(1, (os.cpu_count() or 2) // 2)
    results = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        pending = {pool.submit(build, block, bench, root, make_jobs): "build" for block, bench in found}
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                step = pending.pop(future)
                if step == "build":
                    block, bench, ok, seconds, log, binary = future.result()
                    kind, name = bench[0], bench[1]
                    print(f"built {kind:8} {name:8} {'ok' if ok else 'FAILED'} ({seconds:.0f} s)",
                          flush=True)
                    if not ok:
                        failures.append(f"{kind} {name} does not build, see {log}")
                        for test, seed, known in bench[4]:
                            results.append((block, (kind, test, seed, known), False, 0.0, log, None))
                        continue
                    for test in bench[4]:
                        pending[pool.submit(run, block, bench, test, binary, root)] = "run"
                else:
                    value = future.result()
                    results.append(value)
                    _, (kind, name, seed, known), ok, seconds, log, _ = value
                    state = "pass" if ok else ("FAIL (known issue)" if known else "FAIL")
                    print(f"{state:18} {kind:8} {name} seed {seed} ({seconds:.0f} s)", flush=True)

    report.append("Tests")
    report.append("=====")
    passed_count = failed_count = known_count = 0
    for _, (kind, name, seed, known), ok, seconds, log, _ in sorted(results, key=lambda r: r[1]):
        if ok:
            passed_count += 1
            state = "pass"
        elif known:
            known_count += 1
            state = "fail, known issue"
        else:
            failed_count += 1
            state = "FAIL"
            failures.append(f"{kind} {name} seed {seed} fails under Verilator, see {log}")
        report.append(f"{kind:8} {name:32} seed {seed:>3}  {state:18} {seconds:6.0f} s")
    report.append(f"{passed_count} passed, {failed_count} failed, {known_count} known issues")
    report.append("Data of known-issue tests is merged, because the failure is in a checked field "
                  "and the stimulus ran to the end.")
    report.append("")

    # each block's data is merged and measured on its own
    rules, rule_errors = read_exclusions()
    failures.extend(rule_errors)
    code_report = ["Line and branch coverage", "========================"]
    cover_report = ["Cover points", "============"]
    missed = []
    for block in blocks:
        data_files = [r[5] for r in results if r[0] == block and r[5] and os.path.exists(r[5])]
        merged = os.path.join(root, f"merged_{block}.dat")
        if os.path.exists(merged):
            os.remove(merged)
        if data_files:
            subprocess.call(["verilator_coverage", "--write", merged] + data_files)
            subprocess.call(["verilator_coverage", "--write-info",
                             os.path.join(root, f"merged_{block}.info"), merged])
        points = read_points(merged) if os.path.exists(merged) else []
        if not points:
            failures.append(f"no coverage data of {block}")

        table, missed_lines, missed_branches = code_coverage(points, rules)
        missed += [f"line   {path}:{line}" for path, line in missed_lines]
        missed += [f"branch {path}:{line}:{column} {comment}"
                   for path, line, column, comment in missed_branches]
        code_report.append(block)
        code_report.append(f"{'unit':8} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}")
        totals = [0, 0, 0, 0]
        for unit in sorted(table):
            row = table[unit]
            totals = [a + b for a, b in zip(totals, row)]
            code_report.append(f"{unit:8} {row[0]:>7}/{row[1]:<7} {percent(row[0], row[1]):7.1f} "
                               f"{row[2]:>7}/{row[3]:<7} {percent(row[2], row[3]):8.1f}")
        line_total = percent(totals[0], totals[1])
        branch_total = percent(totals[2], totals[3])
        code_report.append(f"{'total':8} {totals[0]:>7}/{totals[1]:<7} {line_total:7.1f} "
                           f"{totals[2]:>7}/{totals[3]:<7} {branch_total:8.1f}")
        code_report.append("")
        if line_total < LIMIT:
            failures.append(f"{block} line coverage {line_total:.1f}% is under {LIMIT:.0f}%")
        if branch_total < LIMIT:
            failures.append(f"{block} branch coverage {branch_total:.1f}% is under {LIMIT:.0f}%")

        _, plan, known_file = PLANS[block]
        bins = cover_points(points)
        planned = planned_cover_points(plan)
        known_misses = read_known_misses(known_file)
        if not planned:
            failures.append(f"no cover points found in {plan}")
        cover_report.append(block)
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
                failures.append(f"{block} cover point {name} missed")
            hits = sum(1 for count in found_bins.values() if count)
            cover_report.append(f"{name:26} {hits:>2}/{len(found_bins):<2} bins  {state}")
        cover_report.append("")

    with open(os.path.join(root, "missed.txt"), "w") as out:
        out.write("".join(line + "\n" for line in missed))
    code_report.append(f"Lines and branches never reached are listed in {root}/missed.txt.")
    report += code_report + [""] + cover_report

    report.append("Exclusions")
    report.append("==========")
    if not rules:
        report.append("none")
    for path, first, last, reason, used in rules:
        span = f"{first}" if first == last else f"{first}-{last}"
        report.append(f"{path}:{span}  {reason}")
        if not used and rule_blocks(path) & set(blocks):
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
