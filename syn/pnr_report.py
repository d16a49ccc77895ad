#!/usr/bin/env python3
"""Pass or fail of laid-out units, read from the layout flow's reports."""

import argparse
import re
import sys
from pathlib import Path

SIGNOFF_KEYS = {
    "cells": int,
    "macros": int,
    "area_um2": float,
    "utilization_pct": float,
    "nets_routed": int,
    "nets_unrouted": int,
    "setup_ws_WC": float,
    "hold_ws_WC": float,
    "clock_latency_WC": float,
    "setup_ws_BC": float,
    "hold_ws_BC": float,
    "clock_latency_BC": float,
    "setup_violations": int,
    "hold_violations": int,
}

DRC_LINES = (
    re.compile(r"^violation type: (?P<type>.+)$"),
    re.compile(r"^\s+srcs:.*$"),
    re.compile(r"^\s+congestion information:.*$"),
    re.compile(r"^\s+bbox = \(.*\) - \(.*\) on Layer \S+$"),
)
ROUTE_VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.exists():
        raise ReportError(f"missing {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 2 or fields[0] not in SIGNOFF_KEYS:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        try:
            figures[fields[0]] = SIGNOFF_KEYS[fields[0]](fields[1])
        except ValueError:
            raise ReportError(f"{path}:{number}: bad value '{line}'") from None
    missing = [key for key in SIGNOFF_KEYS if key not in figures]
    if missing:
        raise ReportError(f"{path}: missing " + ", ".join(missing))
    return figures


def read_drc(path):
    if not path.exists():
        raise ReportError(f"missing {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = next((pattern.match(line) for pattern in DRC_LINES if pattern.match(line)), None)
        if match is None:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        if "type" in match.groupdict():
            count += 1
    return count


def read_route_log(path):
    if not path.exists():
        raise ReportError(f"missing {path}")
    counts = ROUTE_VIOLATIONS.findall(path.read_text())
    if not counts:
        raise ReportError(f"{path}: no violation count from the router")
    return int(counts[-1])


def read_number(path):
    if not path.exists():
        raise ReportError(f"missing {path}")
    text = path.read_text().strip()
    if not re.fullmatch(r"-?\d+", text):
        raise ReportError(f"{path}: unparsed '{text}'")
    return int(text)


def check_unit(unit, folder):
    """Figures of one unit and the list of criteria it misses"""
    status = read_number(folder / "status")
    base = f"asap7/{unit}/base"
    if status != 0:
        route_log = folder / "logs" / base / "5_2_route.log"
        routed = f", {read_route_log(route_log)} router DRC violations" if route_log.exists() else ""
        raise ReportError(f"the flow exited with {status}{routed} ({folder / 'flow.log'})")
    figures = read_signoff(folder / "reports" / base / "signoff.txt")
    figures["drc"] = read_drc(folder / "reports" / base / "5_route_drc.rpt")
    router_count = read_route_log(folder / "logs" / base / "5_2_route.log")
    if router_count != figures["drc"]:
        raise ReportError(f"the router counts {router_count} violations, its report {figures['drc']}")
    figures["minutes"] = (read_number(folder / "end") - read_number(folder / "start")) / 60
    commit = folder / "synth" / "rtl_commit"
    figures["rtl"] = commit.read_text().split()[0] if commit.exists() else "?"

    misses = []
    if figures["nets_unrouted"]:
        misses.append(f"{figures['nets_unrouted']} nets unrouted")
    if figures["drc"]:
        misses.append(f"{figures['drc']} router DRC violations")
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            slack = figures[f"{check}_ws_{corner}"]
            if slack < 0:
                misses.append(f"{check} slack {slack:.1f} ps at {corner}")
    return figures, misses


def row(unit, figures, verdict):
    return (f"{unit:<16} {figures['cells']:>8} {figures['area_um2']:>10.1f} {figures['utilization_pct']:>5.1f} "
            f"{figures['setup_ws_WC']:>8.1f} {figures['hold_ws_WC']:>7.1f} {figures['setup_ws_BC']:>8.1f} "
            f"{figures['hold_ws_BC']:>7.1f} {figures['drc']:>5} {figures['nets_unrouted']:>8} "
            f"{figures['minutes']:>6.1f}  {figures['rtl']:<9} {verdict}")


HEADER = (f"{'unit':<16} {'cells':>8} {'area um2':>10} {'util':>5} {'WC setup':>8} {'WC hold':>7} "
          f"{'BC setup':>8} {'BC hold':>7} {'DRC':>5} {'unrouted':>8} {'min':>6}  {'rtl':<9} verdict")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit")
    parser.add_argument("--dir")
    parser.add_argument("--table", nargs="*", help="folders of several units")
    args = parser.parse_args()

    folders = [Path(folder) for folder in args.table] if args.table else [Path(args.dir)]
    units = [folder.name for folder in folders] if args.table else [args.unit]
    print(HEADER)
    failed = False
    for unit, folder in zip(units, folders):
        try:
            figures, misses = check_unit(unit, folder)
        except ReportError as error:
            failed = True
            print(f"{unit:<16} FAIL: {error}")
            continue
        failed |= bool(misses)
        print(row(unit, figures, "pass" if not misses else "FAIL: " + ", ".join(misses)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
