#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

Usage: run.py [UNIT ...] [ID ...] [block=BLOCK ...] [test=KIND:NAME]. Without
units, ids or blocks every row runs, and a row belongs to the block its unit
names (irm_ or atc_, else the IOMMU); test= runs the selected rows against
another test instead. These are deliberate test bugs: each is applied to a
copy in the build folder, never to rtl/.
A build error or a wall-clock time-out is recorded as such and is no kill. A
survivor with an equivalence proof in equiv/ counts only if the proof passes.
A row listed in waived.tsv may survive or fail to build, and at most two rows
of a block may be listed there; the run fails otherwise.
"""
import concurrent.futures
import os
import shutil
import subprocess
import sys

# bench lists of dv/run_tests.py, with no bytecode left in the tree
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from run_tests import BLOCKS, has_rtl, make_command, passed  # noqa: E402

TABLE = "dv/mutants/table.tsv"
BUILD = os.path.abspath(os.environ.get("BUILD", "build"))
WAIVED = "dv/mutants/waived.tsv"
EQUIV = "dv/mutants/equiv"
TIMEOUT = 600
PROOF_TIMEOUT = 1200
MAX_WAIVED = 2
# a fault that makes elaboration run away must not starve the rows beside it
MEMORY = 6 << 30


def block_of(row):
    for block in ("irm", "atc"):
        if row["unit"].startswith(f"{block}_"):
            return block
    return "iommu"


def has_proof(ident):
    return any(os.path.exists(os.path.join(EQUIV, f"mutant{ident}.{kind}")) for kind in ["eqy", "sby"])


def rows(units):
    for line in open(TABLE):
        if line.startswith("id\t") or not line.strip():
            continue
        fields = line.rstrip("\n").split("\t")
        row = dict(zip(["id", "unit", "file", "line", "kind", "test", "old", "new"], fields))
        if not units or row["unit"] in units:
            yield row


def run(row):
    work = os.path.join(BUILD, "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ["Makefile", "rtl", "dv", "tools", "syn"]:
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(work, item))
        else:
            shutil.copy(item, work)
    path = os.path.join(work, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "line moved"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    kind, name = row["test"].split(":")
    seed = "1"
    if "@" in name:
        name, seed = name.split("@")
    log = os.path.join(work, "test.log")
    try:
        with open(log, "w") as out:
            command = ["prlimit", f"--as={MEMORY}", "--"] + make_command(kind, name, seed)
            rc = subprocess.call(command + [f"BUILD={work}/build"], cwd=work,
                                 stdout=out, stderr=subprocess.STDOUT, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return row, "time-out"
    text = open(log).read()
    if passed(rc, text, name):
        if has_proof(row["id"]):
            try:
                with open(os.path.join(work, "proof.log"), "w") as out:
                    rc = subprocess.call([sys.executable, os.path.join(EQUIV, "prove.py"), row["id"]],
                                         stdout=out, stderr=subprocess.STDOUT, timeout=PROOF_TIMEOUT)
            except subprocess.TimeoutExpired:
                return row, "survived, proof time-out"
            return row, "proved equivalent" if rc == 0 else "survived, proof failed"
        return row, "survived"
    if any(mark in text for mark in ["TEST FAILED", "ERROR:", "FATAL:", "watchdog", "Assertion", "assertion"]):
        return row, "killed"
    return row, "build error"


def main():
    args = sys.argv[1:]
    only = [a for a in args if a.isdigit()]
    override = [a.split("=", 1)[1] for a in args if a.startswith("test=")]
    blocks = [a.split("=", 1)[1] for a in args if a.startswith("block=")] or list(BLOCKS)
    units = [a for a in args if not a.isdigit() and "=" not in a]
    for block in [b for b in blocks if not has_rtl(b)]:
        print(f"{block}: no RTL yet, no mutants to run")
        blocks.remove(block)
    if not blocks:
        return 0
    waived = set()
    if os.path.exists(WAIVED):
        waived = {l.split("\t")[0] for l in open(WAIVED) if l.strip() and not l.startswith("id\t")}
    selected = [r for r in rows(units) if (not only or r["id"] in only)
                and block_of(r) in blocks]
    for row in selected:
        if override:
            row["test"] = override[0]
    if not selected:
        print("no mutants selected")
        return 1

    # a block without rows has not been drawn yet, which fails the run
    bad = 0
    every = list(rows([]))
    for block in blocks:
        if not units and not only and not any(block_of(r) == block for r in selected):
            print(f"mutants: no rows of {block} in {TABLE}")
            bad += 1
        listed = sorted((r["id"] for r in every if block_of(r) == block and r["id"] in waived), key=int)
        if len(listed) > MAX_WAIVED:
            print(f"mutants: {block} has {len(listed)} waived rows ({', '.join(listed)}), "
                  f"more than {MAX_WAIVED}")
            bad += 1
    counts = {block: {} for block in blocks}
    with concurrent.futures.ThreadPoolExecutor(os.cpu_count() or 2) as pool:
        for row, result in pool.map(run, selected):
            note = ""
            if result in ["survived", "build error"] and row["id"] in waived:
                note = " (waived)"
            elif result not in ["killed", "proved equivalent"]:
                bad += 1
            tally = counts[block_of(row)]
            tally[result + note] = tally.get(result + note, 0) + 1
            print(f"mutant {row['id']:>3} {row['unit']:4} {row['file']}:{row['line']} {result}{note}")
    for block in blocks:
        tally = counts[block]
        total = sum(tally.values())
        if not total and (units or only):
            continue
        print(f"mutants {block}: {total} rows: " + ", ".join(f"{n} {k}" for k, n in sorted(tally.items())))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
