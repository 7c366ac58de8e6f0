#!/usr/bin/env python3
"""Run the unit and top-level tests in parallel and print one summary line.

Usage: run_tests.py [--block=BLOCK ...] [NAME or KIND ...]. Without --block
every block runs. The kinds of the remapper and the translation cache carry
the prefixes irm- and atc- (irm-unit, atc-top).
"""
import argparse
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time

BUILD = os.environ.get("BUILD", "build")

# benches of a block are DV/unit/NAME/tb.f and DV/SUITE/tb.f with DV/SUITE/tests.txt
BLOCKS = {
    "iommu": {"dv": "dv", "prefix": "", "rtl": "rtl/sk_iommu.f"},
    "irm": {"dv": "dv/irm", "prefix": "irm", "rtl": "rtl/irm/sk_irm.f"},
    "atc": {"dv": "dv/atc", "prefix": "atc", "rtl": "rtl/atc/sk_atc.f"},
}


def has_rtl(block):
    """False while the file list names nothing but include folders"""
    path = BLOCKS[block]["rtl"]
    if not os.path.exists(path):
        return True
    return any(not word.startswith("+incdir+") for word in open(path).read().split())


def kind_of(block, bench):
    prefix = BLOCKS[block]["prefix"]
    return f"{prefix}-{bench}" if prefix else bench


def benches(block):
    """(kind, bench, file list, top module, [(test, seed, known)]) of each bench"""
    dv, prefix = BLOCKS[block]["dv"], BLOCKS[block]["prefix"]
    top = "tb_" + (prefix + "_" if prefix else "")
    found = []
    for path in sorted(glob.glob(f"{dv}/unit/*/tb.f")):
        name = os.path.basename(os.path.dirname(path))
        found.append((kind_of(block, "unit"), name, path, top + name, [(name, "1", False)]))
    for path in sorted(glob.glob(f"{dv}/*/tests.txt")):
        suite = os.path.basename(os.path.dirname(path))
        tests = []
        for line in open(path):
            words = line.split("#")[0].split()
            if words:
                tests.append((words[0], words[1], len(words) > 2 and words[2] == "known"))
        found.append((kind_of(block, suite), suite, f"{dv}/{suite}/tb.f", top + suite, tests))
    return found


def make_command(kind, name, seed):
    prefix, _, bench = kind.rpartition("-")
    block = {v["prefix"]: b for b, v in BLOCKS.items()}[prefix]
    target = "sim-unit" if bench == "unit" else "sim-suite"
    return ["make", "-s", target, f"BLOCK={block}", f"SUITE={bench}", f"NAME={name}", f"SEED={seed}"]


def passed(rc, text, name):
    counted = re.search(r"^([1-9][0-9]*) passed, 0 failed$", text, re.M)
    return rc == 0 and (f"TEST PASSED {name}" in text or counted is not None)


def block_tests(block):
    tests = []
    for kind, _, _, _, runs in benches(block):
        tests += [(kind, name, seed, known) for name, seed, known in runs]
    return tests


def run(test):
    kind, name, seed, known = test
    log_dir = os.path.join(BUILD, "logs")
    os.makedirs(log_dir, exist_ok=True)
    log = os.path.join(log_dir, f"{kind}_{name}_{seed}.log")
    start = time.time()
    with open(log, "w") as out:
        rc = subprocess.call(make_command(kind, name, seed), stdout=out, stderr=subprocess.STDOUT)
    text = open(log).read()
    figures = [l for l in text.splitlines() if l.startswith("FIGURE ")]
    return test, passed(rc, text, name), time.time() - start, log, figures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", action="append", choices=sorted(BLOCKS))
    parser.add_argument("only", nargs="*")
    args = parser.parse_args()

    # a selected block without its file list or its tests fails, and one
    # without RTL yet is listed and runs nothing
    failed = 0
    tests = []
    unbuilt = []
    for block in args.block or BLOCKS:
        if not has_rtl(block):
            unbuilt.append(block)
            continue
        found = block_tests(block)
        if args.only:
            found = [t for t in found if t[1] in args.only or t[0] in args.only]
            if not found:
                continue
        if not os.path.exists(BLOCKS[block]["rtl"]):
            print(f"FAIL               {block}: {BLOCKS[block]['rtl']} is missing")
            failed += 1
        elif not found:
            print(f"FAIL               {block}: no tests found")
            failed += 1
        tests += found
    for block in unbuilt:
        print(f"{block}: no RTL yet, no tests to run")
    if not tests and not failed:
        if unbuilt:
            print("test: 0 passed, 0 failed")
            return 0
        print("no tests found")
        return 1

    jobs = max(1, min(len(tests), os.cpu_count() or 1))
    passed_count = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        for test, ok, seconds, log, figures in pool.map(run, tests):
            kind, name, seed, known = test
            if ok:
                passed_count += 1
                state = "PASS"
            elif known:
                known_failed += 1
                state = "FAIL (known issue)"
            else:
                failed += 1
                state = "FAIL"
            print(f"{state:18} {kind:8} {name} seed {seed} ({seconds:.0f} s) {log}")
            for figure in figures:
                print(f"    {figure}")
    print(f"known issues: {known_failed} failed")
    print(f"test: {passed_count} passed, {failed + known_failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
