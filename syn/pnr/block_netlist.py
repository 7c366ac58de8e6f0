#!/usr/bin/env python3
"""Structural top of a block laid out unit by unit, for timing the assembled block."""

import argparse
import re
import sys

GATE = "AND2x2_ASAP7_75t_R"


class Unparsed(Exception):
    pass


def evaluate_ranges(text):
    def replace(match):
        bounds = []
        for expression in match.group(1).split(":"):
            if not re.fullmatch(r"[\d\s+\-*/()]+", expression):
                raise Unparsed(f"range [{match.group(1)}]")
            bounds.append(str(int(eval(expression))))
        return "[" + ":".join(bounds) + "]"

    return re.sub(r"\[([^\[\]]+)\]", replace, text)


def and_gate(name, output, inputs):
    if len(inputs) != 2:
        raise Unparsed(f"{output}: AND of {len(inputs)} inputs")
    return f"  {GATE} g_{name} (.A({inputs[0]}), .B({inputs[1]}), .Y({output}));"


def convert(text):
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    text = evaluate_ranges(text)
    header = re.search(r"module\s+\w+\s*\((.*?)\);", text, re.S)
    if not header:
        raise Unparsed("no module header")
    body = text[header.end():text.rindex("endmodule")]

    lines = [text[:header.end()]]
    statements = [statement.strip() for statement in body.split(";") if statement.strip()]
    for statement in statements:
        flat = " ".join(statement.split())
        expression = r"([\w]+)\s*=\s*([\w\s&]+)"
        if match := re.fullmatch(r"assign " + expression, flat):
            output, inputs = match.group(1), [word.strip() for word in match.group(2).split("&")]
            lines.append(and_gate(output, output, inputs))
        elif match := re.fullmatch(r"wire (\[\d+:\d+\] )?" + expression, flat):
            output, inputs = match.group(2), [word.strip() for word in match.group(3).split("&")]
            if len(inputs) == 1:
                if re.search(rf"\b{output}\b", body.replace(statement, "")):
                    raise Unparsed(f"{output}: alias that is read")
                continue
            lines.append(f"  wire {output};")
            lines.append(and_gate(output, output, inputs))
        elif re.fullmatch(r"wire (\[\d+:\d+\] )?\w+", flat):
            lines.append(f"  {flat};")
        elif re.fullmatch(r"\w+ \w+ \((\s*\.\w+\s*\(\s*\w*\s*\)\s*,?)*\s*\)", flat):
            lines.append(f"  {flat};")
        else:
            raise Unparsed(flat[:120])
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("source", help="preprocessed top module")
    parser.add_argument("output")
    args = parser.parse_args()
    with open(args.source, encoding="utf-8") as handle:
        text = handle.read()
    try:
        netlist = convert(text)
    except Unparsed as error:
        print(f"{args.source}: cannot convert: {error}", file=sys.stderr)
        return 1
    with open(args.output, "w", encoding="utf-8") as handle:
        handle.write(netlist)
    return 0


if __name__ == "__main__":
    sys.exit(main())
