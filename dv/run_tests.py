#!/usr/bin/env python3
"""Run the unit and top-level tests in parallel and print one summary line."""
import concurrent.futures
import glob
import os
import re
import subprocess
import sys
import time

BUILD = os.environ.get("BUILD", "build")


def unit_tests():
    names = sorted(os.path.basename(os.path.dirname(p)) for p in glob.glob("dv/unit/*/tb.f"))
    return [("unit", name, "1", False) for name in names]


def suite_tests():
    tests = []
    for path in sorted(glob.glob("dv/*/tests.txt")):
        suite = os.path.basename(os.path.dirname(path))
        for line in open(path):
            words = line.split("#")[0].split()
            if not words:
                continue
            known = len(words) > 2 and words[2] == "known"
            tests.append((suite, words[0], words[1], known))
    return tests


def run(test):
    kind, name, seed, known = test
    log_dir = os.path.join(BUILD, "logs")
    os.makedirs(log_dir, exist_ok=True)
    log = os.path.join(log_dir, f"{kind}_{name}_{seed}.log")
    target = "sim-unit" if kind == "unit" else "sim-suite"
    start = time.time()
    with open(log, "w") as out:
        rc = subprocess.call(["make", "-s", target, f"SUITE={kind}", f"NAME={name}", f"SEED={seed}"],
                             stdout=out, stderr=subprocess.STDOUT)
    text = open(log).read()
    counted = re.search(r"^([1-9][0-9]*) passed, 0 failed$", text, re.M)
    passed = rc == 0 and (f"TEST PASSED {name}" in text or counted is not None)
    figures = [l for l in text.splitlines() if l.startswith("FIGURE ")]
    return test, passed, time.time() - start, log, figures


def main():
    only = sys.argv[1:]
    tests = unit_tests() + suite_tests()
    if only:
        tests = [t for t in tests if t[1] in only or t[0] in only]
    if not tests:
        print("no tests found")
        return 1
    jobs = max(1, min(len(tests), os.cpu_count() or 1))
    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        for test, ok, seconds, log, figures in pool.map(run, tests):
            kind, name, seed, known = test
            if ok:
                passed += 1
                state = "PASS"
            elif known:
                known_failed += 1
                state = "FAIL (known issue)"
            else:
                failed += 1
                state = "FAIL"
            print(f"{state:18} {kind:5} {name} seed {seed} ({seconds:.0f} s) {log}")
            for figure in figures:
                print(f"    {figure}")
    print(f"known issues: {known_failed} failed")
    print(f"test: {passed} passed, {failed + known_failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
