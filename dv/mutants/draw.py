#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and append them to the mutant table.

Usage: draw.py COUNT SEED [BLOCK [KIND]]. Lines are drawn once across the
units of the block (iommu unless irm or atc is given), half of them in control logic,
or all of one kind (control or data) when KIND is given; rows already in the
table are kept, lines that they hold are not drawn again, and new draws only
add rows.
"""
import glob
import os
import re
import subprocess
import sys

# bench lists of dv/run_tests.py, with no bytecode left in the tree
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from run_tests import benches  # noqa: E402

TABLE = "dv/mutants/table.tsv"

# the files of each unit
UNITS = {
    "iommu": {unit: f"rtl/{unit}/*.v" for unit in ["req", "ctx", "tlb", "ptw", "cmd", "evt", "csr"]},
    "irm": {f"irm_{unit}": f"rtl/irm/sk_irm_{unit}*.v"
            for unit in ["msi", "cache", "post", "cmd", "log", "csr"]},
    "atc": {f"atc_{unit}": f"rtl/atc/sk_atc_{unit}*.v"
            for unit in ["req", "cache", "trq", "prq", "inv", "csr"]},
}
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " >= "),
    (" > ", " <= "),
    (" >= ", " < "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]
CONTROL = re.compile(r"\b(if|case)\b|state|valid|ready|grant|busy|full|empty|stale|done|hit")
SKIP = re.compile(r"^\s*(//|input|output|wire|reg|localparam|parameter|module|`|\.|\)|\()")


def candidates(block):
    rows = []
    for unit, pattern in UNITS[block].items():
        for path in sorted(glob.glob(pattern)):
            for number, text in enumerate(open(path), 1):
                if SKIP.match(text) or "<=" not in text and "=" not in text:
                    continue
                body = text.split("//")[0]
                if any(old in body and not (old == "!" and "!=" in body) for old, _ in OPERATORS):
                    kind = "control" if CONTROL.search(body) else "data"
                    rows.append((unit, path, number, kind))
    return rows


def shuf(items, seed):
    # a keyed stream cipher over zeros gives shuf a fixed, well-mixed byte source
    source = f"/tmp/mutant_seed_{seed}"
    with open(source, "wb") as out:
        out.write(subprocess.run(["openssl", "enc", "-aes-256-ctr", "-nosalt", "-pbkdf2",
                                  "-pass", f"pass:{seed}"], input=bytes(1 << 20),
                                 capture_output=True, check=True).stdout)
    text = "\n".join(items) + "\n"
    result = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                            capture_output=True, text=True, check=True)
    return result.stdout.split("\n")[:-1]


def mutate(text, pick):
    body = text.rstrip("\n")
    choices = [(old, new) for old, new in OPERATORS
               if old in body and not (old == "!" and "!=" in body)]
    old, new = choices[pick % len(choices)]
    return body.strip(), body.replace(old, new, 1).strip()


def test_of(block, unit):
    # a companion block's unit without a bench of its own gets the first test
    # of the block's top-level suite, and its rows can name a better one by hand
    if block == "iommu":
        return f"unit:{unit}"
    found = {bench[:2]: bench for bench in benches(block)}
    name = unit.split("_", 1)[1]
    if (f"{block}-unit", name) in found:
        return f"{block}-unit:{name}"
    test, seed, _ = found[(f"{block}-top", "top")][4][0]
    return f"{block}-top:{test}@{seed}"


def main():
    count, seed = int(sys.argv[1]), sys.argv[2]
    block = sys.argv[3] if len(sys.argv) > 3 else "iommu"
    existing = []
    if os.path.exists(TABLE):
        existing = [l.rstrip("\n").split("\t") for l in open(TABLE) if not l.startswith("id\t")]
    kind = sys.argv[4] if len(sys.argv) > 4 else None
    taken = {(row[2], row[3]) for row in existing}
    # a row's line may have moved since its draw, so its text is taken too
    taken_text = {(row[2], row[6]) for row in existing}
    pool = [c for c in candidates(block) if (c[1], str(c[2])) not in taken
            and (c[1], open(c[1]).read().split("\n")[c[2] - 1].strip()) not in taken_text]
    if not pool:
        sys.exit(f"no lines to draw in the units of {block}")
    keys = [f"{u}:{p}:{n}:{k}" for u, p, n, k in pool]
    drawn = shuf(keys, seed)
    control_count = {None: count - count // 2, "control": count, "data": 0}[kind]
    control = [d for d in drawn if d.endswith(":control")][:control_count]
    data = [d for d in drawn if d.endswith(":data")][: count - control_count]
    next_id = max((int(row[0]) for row in existing), default=0) + 1
    with open(TABLE, "a") as out:
        if not existing:
            out.write("id\tunit\tfile\tline\tkind\ttest\told\tnew\n")
        for pick, key in enumerate(control + data):
            unit, path, number, kind = key.split(":")
            text = open(path).read().split("\n")[int(number) - 1]
            old, new = mutate(text, int(number) + pick)
            fields = [next_id, unit, path, number, kind, test_of(block, unit), old, new]
            out.write("\t".join(str(field) for field in fields) + "\n")
            next_id += 1


if __name__ == "__main__":
    main()
