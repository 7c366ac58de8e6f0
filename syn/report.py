#!/usr/bin/env python3
"""Slack by unit, failing paths, cells and macros of a synthesis run."""

import argparse
import re
import sys
from collections import defaultdict

SUMMARY_KEYS = {
    "cells": "cells",
    "registers": "registers",
    "worst slack": "worst_slack",
    "total negative slack": "total_negative_slack",
}

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)$")
ENDPOINT_LINE = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
STARTPOINT = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
HEADER = re.compile(r"^\s*delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$")
NUMBER = r"-?[\d.]+"
CELL_STEP = re.compile(
    rf"^\s*{NUMBER}\s+{NUMBER}\s+[v^]\s+\d+\s+{NUMBER}\s+{NUMBER}\s+"
    r"(\S+) -> (\S+) \((\S+)\) (\S+)$"
)
PORT_STEP = re.compile(rf"^\s*{NUMBER}\s+{NUMBER}\s+[v^]\s+\d+\s+{NUMBER}\s+{NUMBER}\s+(\S+) \(port\) (\S+)$")
LATENCY = re.compile(rf"^\s*{NUMBER}\s+{NUMBER}\s+input delay and latency$")
ARRIVAL = re.compile(rf"^\s*{NUMBER}\s+arrival at (\S+) \((\S+)\)$")
REQUIRED = re.compile(rf"^\s*{NUMBER}\s+required$")
SLACK = re.compile(r"^\s*(-?[\d.]+)\s+slack \((violated|met)\)$")
NO_PATH = "no path is found"


class ReportError(Exception):
    pass


def read_lines(path):
    try:
        with open(path, encoding="utf-8") as handle:
            lines = [line.rstrip("\n") for line in handle]
    except OSError as error:
        raise ReportError(f"{path}: {error.strerror}") from error
    lines = [line for line in lines if line.strip() and not line.startswith("#")]
    if not lines:
        raise ReportError(f"{path}: empty report")
    return lines


def parse_summary(path):
    values = {}
    for line in read_lines(path):
        for key, name in SUMMARY_KEYS.items():
            if line.startswith(key + " "):
                text = line[len(key) + 1 :].strip()
                try:
                    values[name] = int(text) if name in ("cells", "registers") else float(text)
                except ValueError as error:
                    raise ReportError(f"{path}: cannot parse '{line}'") from error
    missing = [key for key, name in SUMMARY_KEYS.items() if name not in values]
    if missing:
        raise ReportError(f"{path}: missing {', '.join(missing)}")
    return values


def parse_endpoints(path):
    endpoints = []
    for line in read_lines(path):
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        endpoints.append((match.group(1), float(match.group(2)), match.group(3)))
    return endpoints


def parse_paths(path):
    lines = read_lines(path)
    if lines == [NO_PATH]:
        return []
    paths = []
    current = None
    for number, line in enumerate(lines, 1):
        where = f"{path}:{number}"
        match = ENDPOINT.match(line)
        if match:
            if current is not None:
                raise ReportError(f"{where}: path to {current['end']} has no slack line")
            current = {"end": match.group(1), "slack": float(match.group(2)), "start": None, "depth": 0}
            continue
        if current is None:
            raise ReportError(f"{where}: cannot parse '{line}'")
        match = STARTPOINT.match(line)
        if match:
            current["start"] = match.group(1)
            continue
        if current["start"] is None:
            raise ReportError(f"{where}: path to {current['end']} has no start point")
        match = CELL_STEP.match(line)
        if match:
            # the launching register is the start point, not a logic level
            if match.group(1) != current["start"]:
                current["depth"] += 1
            continue
        if HEADER.match(line) or PORT_STEP.match(line) or LATENCY.match(line):
            continue
        if ARRIVAL.match(line) or REQUIRED.match(line):
            continue
        match = SLACK.match(line)
        if match:
            if abs(float(match.group(1)) - current["slack"]) > 0.01:
                raise ReportError(f"{where}: slack differs from its endpoint line")
            paths.append(current)
            current = None
            continue
        raise ReportError(f"{where}: cannot parse '{line}'")
    if current is not None:
        raise ReportError(f"{path}: last path has no slack line")
    return paths


def parse_macros(path):
    lines = read_lines(path)
    match = re.match(r"^macros (\d+)$", lines[0])
    if not match:
        raise ReportError(f"{path}: cannot parse '{lines[0]}'")
    cells = defaultdict(int)
    for line in lines[1:]:
        words = line.split()
        if len(words) != 2:
            raise ReportError(f"{path}: cannot parse '{line}'")
        cells[words[1]] += 1
    if sum(cells.values()) != int(match.group(1)):
        raise ReportError(f"{path}: count differs from the lines listed")
    return cells


def short_name(name):
    # mapped register names carry a cell tag and a pin, such as q_reg[3]$_SDFF_PP0_/D
    if "$" in name:
        return name.split("$", 1)[0]
    return name


def unit_of(end, start):
    # a path at a port belongs to the unit at its other end
    for name in (end, start):
        if "." in name:
            return name.split(".", 1)[0]
        if "/" in name:
            return "top"
    return "ports"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--summary", required=True, help="cell count and slack summary")
    parser.add_argument("--endpoints", required=True, help="slack of every endpoint, one a line")
    parser.add_argument("--paths", required=True, help="full failing paths")
    parser.add_argument("--macros", required=True, help="macro instances")
    parser.add_argument("--show", type=int, default=5, help="paths listed per unit")
    parser.add_argument("--floor", type=float, required=True,
                        help="worst slack in ps below which the run fails")
    args = parser.parse_args()

    try:
        summary = parse_summary(args.summary)
        endpoints = parse_endpoints(args.endpoints)
        paths = parse_paths(args.paths)
        macros = parse_macros(args.macros)
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 1

    failing = [entry for entry in endpoints if entry[1] < 0]
    if summary["worst_slack"] < 0 and not paths:
        print(f"report: {args.paths}: no failing path listed for a worst slack of "
              f"{summary['worst_slack']:.1f} ps", file=sys.stderr)
        return 1

    # totals
    print(f"worst negative slack  {min(summary['worst_slack'], 0.0):10.1f} ps")
    print(f"total negative slack  {summary['total_negative_slack']:10.1f} ps")
    print(f"failing endpoints     {len(failing):10d}")
    print(f"cells                 {summary['cells']:10d}   registers {summary['registers']}")
    macro_list = ", ".join(f"{cell} x{count}" for cell, count in sorted(macros.items()))
    print(f"macros                {sum(macros.values()):10d}   {macro_list}")

    # slack by unit
    units = defaultdict(lambda: {"endpoints": 0, "failing": 0, "worst": None, "total": 0.0})
    for end, slack, start in endpoints:
        unit = units[unit_of(end, start)]
        unit["endpoints"] += 1
        if unit["worst"] is None or slack < unit["worst"]:
            unit["worst"] = slack
        if slack < 0:
            unit["failing"] += 1
            unit["total"] += slack
    print()
    print(f"{'unit':<8} {'endpoints':>9} {'failing':>8} {'worst ps':>9} {'total ps':>10}")
    for name in sorted(units, key=lambda key: units[key]["worst"]):
        unit = units[name]
        print(f"{name:<8} {unit['endpoints']:9d} {unit['failing']:8d} "
              f"{unit['worst']:9.1f} {unit['total']:10.1f}")

    # failing paths by unit
    by_unit = defaultdict(list)
    for path in paths:
        by_unit[unit_of(path["end"], path["start"])].append(path)
    for name in sorted(by_unit, key=lambda key: by_unit[key][0]["slack"]):
        listed = by_unit[name]
        print()
        print(f"{name}, failing paths: {len(listed)}")
        print(f"  {'slack ps':>9} {'depth':>5}  start -> end")
        for path in listed[: args.show]:
            print(f"  {path['slack']:9.1f} {path['depth']:5d}  "
                  f"{short_name(path['start'])} -> {short_name(path['end'])}")

    # verdict
    if summary["worst_slack"] < args.floor:
        print(f"\nfailed: worst slack {summary['worst_slack']:.1f} ps is below the floor of "
              f"{args.floor:.1f} ps")
        return 1
    print(f"\npassed: worst slack is not below the floor of {args.floor:.1f} ps")
    return 0


if __name__ == "__main__":
    sys.exit(main())
