#!/usr/bin/env python3
"""Layout, timing and equivalence figures of each unit, and the gate-level runs."""

import argparse
import json
import os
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


def read_corners(path):
    values = {}
    for line in read_text(path).splitlines():
        words = line.split()
        try:
            if len(words) == 3 and (words[0], words[1]) in CHECKS:
                values[(words[0], words[1])] = float(words[2])
            elif len(words) == 2 and words[0] in ("nets", "routed"):
                values[words[0]] = int(words[1])
        except ValueError as error:
            raise Missing(f"{path}: cannot parse '{line}'") from error
    missing = [f"{check} {corner}" for check, corner in CHECKS if (check, corner) not in values]
    missing += [name for name in ("nets", "routed") if name not in values]
    if missing:
        raise Missing(f"{path}: no {', '.join(missing)}")
    return values


def unit_figures(build, unit):
    base = os.path.join(build, unit, "flow")
    logs = os.path.join(base, "logs", "asap7", unit, "base")
    reports = os.path.join(base, "reports", "asap7", unit, "base")
    finish = os.path.join(logs, "6_report.json")
    figures = {
        "cells": read_metric(finish, "finish__design__instance__count__stdcell")
        + read_metric(finish, "finish__design__instance__count__macros"),
        "macros": read_metric(finish, "finish__design__instance__count__macros"),
        "area": read_metric(finish, "finish__design__instance__area"),
        "drc": read_metric(os.path.join(logs, "5_2_route.json"), "detailedroute__route__drc_errors"),
        "equivalence": read_status(os.path.join(build, unit, "eq", "status")),
        "seconds": read_status(os.path.join(build, unit, "seconds")),
    }
    figures.update(read_corners(os.path.join(reports, "6_corners.rpt")))
    return figures


def unit_passes(figures):
    return (figures["routed"] == figures["nets"] and figures["drc"] == 0
            and all(figures[check] >= 0 for check in CHECKS) and figures["equivalence"] == 0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="folder with one subfolder a unit")
    parser.add_argument("--block", help="top module of the gate-level runs, if they ran")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    failed = []
    print(f"{'unit':<8} {'cells':>7} {'macros':>6} {'area um2':>9} {'nets':>7} {'routed':>7} "
          f"{'drc':>4} {'setup':>7} {'hold':>7} {'setup':>7} {'hold':>7} {'equiv':>6} "
          f"{'min':>5}  result")
    print(f"{'':<57} {'WC ps':>7} {'WC ps':>7} {'BC ps':>7} {'BC ps':>7}")
    for unit in args.units:
        try:
            figures = unit_figures(args.build, unit)
        except Missing as error:
            print(f"{unit:<8} missing: {error}")
            failed.append(unit)
            continue
        passed = unit_passes(figures)
        if not passed:
            failed.append(unit)
        slacks = " ".join(f"{figures[check]:7.1f}" for check in CHECKS)
        equivalence = "pass" if figures["equivalence"] == 0 else f"exit {figures['equivalence']}"
        print(f"{unit:<8} {figures['cells']:7d} {figures['macros']:6d} {figures['area']:9.1f} "
              f"{figures['nets']:7d} {figures['routed']:7d} {figures['drc']:4d} {slacks} "
              f"{equivalence:>6} {figures['seconds'] / 60:5.1f}  {'pass' if passed else 'FAIL'}")

    # gate-level runs of the whole block
    print()
    gate_runs = (("smoke", "gate-level smoke_s2_walk"), ("xstart", "reset from unknown state"))
    for name, label in gate_runs if args.block else ():
        try:
            status = read_status(os.path.join(args.build, args.block, f"{name}.status"))
        except Missing as error:
            print(f"{label:<26} missing: {error}")
            failed.append(name)
            continue
        print(f"{label:<26} {'pass' if status == 0 else f'FAIL (exit {status})'}")
        if status != 0:
            failed.append(name)

    print()
    print(f"pnr: {'pass' if not failed else 'FAIL: ' + ', '.join(failed)}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
