#!/usr/bin/env python3
"""Prove a mutant of the table equivalent to the unmutated RTL.

Usage: prove.py ID. With mutantID.eqy, the row's file is copied to gold/ and,
with the fault applied, to gate/ under the build folder, and the equivalence
checker runs there. With mutantID.sby, the prover runs a miter instead: rtl/
and dv/ are copied whole and stay unmutated, and every file that the .sby
names under gate/ is a copy of the RTL file of that name, the row's file with
its fault, in which each module declared in those copies takes the suffix
_gate, so that the miter can hold both designs.
"""
import glob
import os
import re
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


def mutated(entry):
    lines = open(entry["file"]).read().split("\n")
    index = int(entry["line"]) - 1
    if index >= len(lines) or lines[index].strip() != entry["old"]:
        sys.exit(f"line {entry['line']} of {entry['file']} no longer holds the row's text")
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + entry["new"]
    return "\n".join(lines)


def prove_eqy(entry, config, work):
    for side in ["gold", "gate"]:
        os.makedirs(os.path.join(work, side))
    name = os.path.basename(entry["file"])
    shutil.copy(entry["file"], os.path.join(work, "gold", name))
    open(os.path.join(work, "gate", name), "w").write(mutated(entry))
    for header in glob.glob("rtl/**/*.vh", recursive=True):
        shutil.copy(header, work)
    return subprocess.call(["eqy", "-f", "-d", "run", config], cwd=work)


def prove_sby(entry, config, work):
    os.makedirs(work)
    for item in ["rtl", "dv"]:
        shutil.copytree(item, os.path.join(work, item))
    names = sorted(set(re.findall(r"(?<![\w/.])gate/([\w.]+\.s?v)\b", open(config).read())))
    if os.path.basename(entry["file"]) not in names:
        sys.exit(f"{os.path.basename(config)} names no gate/ copy of {entry['file']}")
    texts = {}
    for name in names:
        found = glob.glob(f"rtl/**/{name}", recursive=True)
        if len(found) != 1:
            sys.exit(f"gate/{name}: {len(found)} RTL files of that name")
        texts[name] = mutated(entry) if found[0] == entry["file"] else open(found[0]).read()
    modules = set()
    for text in texts.values():
        modules |= set(re.findall(r"^\s*module\s+(\w+)", text, re.M))
    os.makedirs(os.path.join(work, "gate"))
    for name, text in texts.items():
        for module in modules:
            text = re.sub(rf"\b{module}\b", module + "_gate", text)
        open(os.path.join(work, "gate", name), "w").write(text)
    shutil.copy(config, work)
    return subprocess.call(["sby", "-f", os.path.basename(config)], cwd=work)


def main():
    ident = sys.argv[1]
    entry = row(ident)
    work = os.path.join(BUILD, "equiv", ident)
    shutil.rmtree(work, ignore_errors=True)
    for kind, prove in [("eqy", prove_eqy), ("sby", prove_sby)]:
        config = os.path.join(HERE, f"mutant{ident}.{kind}")
        if os.path.exists(config):
            return prove(entry, config, work)
    sys.exit(f"no proof of row {ident} in {HERE}")


if __name__ == "__main__":
    sys.exit(main())
