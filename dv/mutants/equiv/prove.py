#!/usr/bin/env python3
"""Prove a mutant of the table equivalent to the unmutated RTL.

Usage: prove.py ID. The row's file is copied to gold/ and, with the fault
applied, to gate/ under the build folder, and mutantID.eqy runs there.
"""
import glob
import os
import shutil
import subprocess
import sys

TABLE = "dv/mutants/table.tsv"
BUILD = os.path.abspath(os.environ.get("BUILD", "build"))
HERE = os.path.dirname(os.path.abspath(__file__))


def row(ident):
    for line in open(TABLE):
        fields = line.rstrip("\n").split("\t")
        if fields[0] == ident:
            return dict(zip(["id", "unit", "file", "line", "kind", "test", "old", "new"], fields))
    sys.exit(f"no row {ident}")


def main():
    ident = sys.argv[1]
    entry = row(ident)
    config = os.path.join(HERE, f"mutant{ident}.eqy")
    work = os.path.join(BUILD, "equiv", ident)
    shutil.rmtree(work, ignore_errors=True)
    for side in ["gold", "gate"]:
        os.makedirs(os.path.join(work, side))
    name = os.path.basename(entry["file"])
    lines = open(entry["file"]).read().split("\n")
    index = int(entry["line"]) - 1
    if lines[index].strip() != entry["old"]:
        sys.exit(f"line {entry['line']} of {entry['file']} no longer holds the row's text")
    shutil.copy(entry["file"], os.path.join(work, "gold", name))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + entry["new"]
    open(os.path.join(work, "gate", name), "w").write("\n".join(lines))
    for header in glob.glob("rtl/**/*.vh", recursive=True):
        shutil.copy(header, work)
    return subprocess.call(["eqy", "-f", "-d", "run", config], cwd=work)


if __name__ == "__main__":
    sys.exit(main())
