#!/usr/bin/env python3
"""Layout, timing and equivalence figures of each unit, whole-block timing and gate-level runs."""

import argparse
import json
import os
import re
import sys

CHECKS = [("setup", "WC"), ("hold", "WC"), ("setup", "BC"), ("hold", "BC")]


class Missing(Exception):
    pass


def read_text(path):
    try:
        with open(path, encoding="utf-8") as handle:
            return handle.read()
    except OSError as error:
        raise Missing(f"{path}: {error.strerror}") from error


def read_metric(path, key):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise Missing(f"{path}: {error}") from error
    if key not in metrics:
        raise Missing(f"{path}: no {key}")
    return metrics[key]


def read_status(path):
    text = read_text(path).strip()
    if not text.isdigit():
        raise Missing(f"{path}: cannot parse '{text}'")
    return int(text)


def read_corners(path, counts=("nets", "routed")):
    values = {}
    for line in read_text(path).splitlines():
        words = line.split()
        try:
            if len(words) == 3 and (words[0], words[1]) in CHECKS:
                values[(words[0], words[1])] = float(words[2])
            elif len(words) == 2 and words[0] in counts:
                values[words[0]] = int(words[1])
        except ValueError as error:
            raise Missing(f"{path}: cannot parse '{line}'") from error
    missing = [f"{check} {corner}" for check, corner in CHECKS if (check, corner) not in values]
    missing += [name for name in counts if name not in values]
    if missing:
        raise Missing(f"{path}: no {', '.join(missing)}")
    return values


def read_synth_cells(path):
    for line in read_text(path).splitlines():
        words = line.split()
        if len(words) == 2 and words[0] == "cells" and words[1].isdigit():
            return int(words[1])
    raise Missing(f"{path}: no cells")


def netlist_ports(path, top):
    """Bits of every port of the routed netlist's top module."""
    text = read_text(path)
    match = re.search(rf"^module\s+{re.escape(top)}\b.*?^endmodule", text, re.S | re.M)
    if not match:
        raise Missing(f"{path}: no module {top}")
    ports = {}
    for direction, msb, lsb, names in re.findall(
            r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?([^;]+);", match.group(0), re.M):
        for name in names.replace(",", " ").split():
            if msb:
                low, high = sorted((int(msb), int(lsb)))
                bits = [f"{name}[{bit}]" for bit in range(low, high + 1)]
            else:
                bits = [name]
            for bit in bits:
                ports[bit] = direction
    if not ports:
        raise Missing(f"{path}: no ports in {top}")
    return ports


def unbounded_ports(sdc_path, netlist_path, top):
    """Ports but the clocks' without both a minimum and a maximum delay in the final constraints."""
    ports = netlist_ports(netlist_path, top)
    clocks = set()
    bounds = {}
    for line in read_text(sdc_path).splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "create_clock":
            clocks.update(re.findall(r"get_ports\s+\{?([^}\]]+)", line))
        elif words[0] in ("set_input_delay", "set_output_delay"):
            direction = "input" if words[0] == "set_input_delay" else "output"
            kinds = {kind for kind in ("min", "max") if f"-{kind}" in words} or {"min", "max"}
            for group in re.findall(r"get_ports\s+\{([^}]+)\}", line):
                for port in group.split():
                    bounds.setdefault((port, direction), set()).update(kinds)
    clocks = {name.strip() for name in clocks}
    missing = [port for port, direction in ports.items()
               if port not in clocks and bounds.get((port, direction)) != {"min", "max"}]
    return missing


def unit_figures(build, unit):
    base = os.path.join(build, unit, "flow")
    logs = os.path.join(base, "logs", "asap7", unit, "base")
    reports = os.path.join(base, "reports", "asap7", unit, "base")
    results = os.path.join(base, "results", "asap7", unit, "base")
    finish = os.path.join(logs, "6_report.json")
    figures = {
        "synth cells": read_synth_cells(os.path.join(build, unit, "synth", "summary.rpt")),
        "cells": read_metric(finish, "finish__design__instance__count__stdcell")
        + read_metric(finish, "finish__design__instance__count__macros"),
        "macros": read_metric(finish, "finish__design__instance__count__macros"),
        "area": read_metric(finish, "finish__design__instance__area"),
        "drc": read_metric(os.path.join(logs, "5_2_route.json"), "detailedroute__route__drc_errors"),
        "equivalence": read_status(os.path.join(build, unit, "eq", "status")),
        "seconds": read_status(os.path.join(build, unit, "seconds")),
    }
    figures.update(read_corners(os.path.join(reports, "6_corners.rpt")))
    figures["unbounded"] = unbounded_ports(os.path.join(results, "6_final.sdc"),
                                           os.path.join(results, "6_final.v"), unit)
    return figures


def unit_passes(figures):
    return (figures["routed"] == figures["nets"] and figures["drc"] == 0
            and not figures["unbounded"]
            and all(figures[check] >= 0 for check in CHECKS) and figures["equivalence"] == 0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="folder with one subfolder a unit")
    parser.add_argument("--gate", nargs=2, action="append", default=[], metavar=("TOP", "TEST"),
                        help="top module and top-level test of a block's gate-level runs")
    parser.add_argument("--whole", action="append", default=[], metavar="TOP",
                        help="block timed whole from its units' layouts")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    failed = []
    width = max(len("unit"), *(len(unit) for unit in args.units))
    print(f"{'unit':<{width}} {'synth':>7} {'cells':>7} {'macros':>6} {'area um2':>9} {'nets':>7} "
          f"{'routed':>7} {'drc':>4} {'setup':>7} {'hold':>7} {'setup':>7} {'hold':>7} "
          f"{'ports':>5} {'equiv':>6} {'min':>5}  result")
    print(f"{'':<{width + 54}} {'WC ps':>7} {'WC ps':>7} {'BC ps':>7} {'BC ps':>7}")
    for unit in args.units:
        try:
            figures = unit_figures(args.build, unit)
        except Missing as error:
            print(f"{unit:<{width}} missing: {error}")
            failed.append(unit)
            continue
        passed = unit_passes(figures)
        if not passed:
            failed.append(unit)
        slacks = " ".join(f"{figures[check]:7.1f}" for check in CHECKS)
        equivalence = "pass" if figures["equivalence"] == 0 else f"exit {figures['equivalence']}"
        ports = "ok" if not figures["unbounded"] else str(len(figures["unbounded"]))
        print(f"{unit:<{width}} {figures['synth cells']:7d} {figures['cells']:7d} "
              f"{figures['macros']:6d} {figures['area']:9.1f} {figures['nets']:7d} "
              f"{figures['routed']:7d} {figures['drc']:4d} {slacks} {ports:>5} {equivalence:>6} "
              f"{figures['seconds'] / 60:5.1f}  {'pass' if passed else 'FAIL'}")
        for port in figures["unbounded"][:10]:
            print(f"  {port}: no minimum or no maximum delay")

    # blocks timed whole, with no wires between their units
    print()
    for top in args.whole:
        label = f"{top} whole, WC/BC setup and hold ps"
        path = os.path.join(args.build, top, "flow", "reports", "asap7", top, "base",
                            "block_corners.rpt")
        try:
            slacks = read_corners(path, counts=())
        except Missing as error:
            print(f"{label:<40} missing: {error}")
            failed.append(f"{top} whole")
            continue
        passed = all(slacks[check] >= 0 for check in CHECKS)
        figures = " ".join(f"{slacks[check]:7.1f}" for check in CHECKS)
        print(f"{label:<40} {figures}  {'pass' if passed else 'FAIL'}")
        if not passed:
            failed.append(f"{top} whole")

    # gate-level runs of each block
    for top, test in args.gate:
        runs = (("test", f"{top} gate-level {test}"), ("xstart", f"{top} reset from unknown state"))
        for name, label in runs:
            try:
                status = read_status(os.path.join(args.build, top, f"{name}.status"))
            except Missing as error:
                print(f"{label:<40} missing: {error}")
                failed.append(f"{top} {name}")
                continue
            print(f"{label:<40} {'pass' if status == 0 else f'FAIL (exit {status})'}")
            if status != 0:
                failed.append(f"{top} {name}")

    print()
    print(f"pnr: {'pass' if not failed else 'FAIL: ' + ', '.join(failed)}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
