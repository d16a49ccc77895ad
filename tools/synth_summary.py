#!/usr/bin/env python3
"""Summary of a gatesyn run made by tools/synth.tcl: figures, worst paths and their depth."""

import argparse
import hashlib
import re
import sys
from pathlib import Path

SECTIONS = ["results", "estimate", "memories", "cells", "groups", "paths", "end"]
MACRO_PREFIX = ("fakeram", "fakeregfile")


def split_sections(text):
    sections = {}
    name = None
    for line in text.splitlines():
        match = re.match(r"^== (\w+)$", line)
        if match:
            name = match.group(1)
            sections[name] = []
        elif name is not None:
            sections[name].append(line)
    return sections


def parse_results(lines):
    figures = {}
    for line in lines:
        match = re.match(r"^(cells|registers|area|worst slack|total negative slack)\s+(-?[\d.]+)$", line)
        if match:
            figures[match.group(1)] = float(match.group(2))
    return figures


def parse_macros(lines):
    macros = {}
    for line in lines:
        fields = line.split()
        if len(fields) == 3 and fields[2].startswith(MACRO_PREFIX):
            macros[fields[2]] = int(fields[0])
    return macros


def parse_paths(lines):
    paths = []
    current = None
    for line in lines:
        match = re.match(r"^Endpoint (\S+), slack (-?[\d.]+)", line)
        if match:
            current = {"end": match.group(1), "slack": float(match.group(2)), "depth": 0,
                       "start": "?"}
            paths.append(current)
            continue
        match = re.match(r"^Startpoint ([^,\s]+)", line)
        if match and current is not None:
            current["start"] = match.group(1)
        elif current is not None and " -> " in line:
            current["depth"] += 1
    return paths


def parse_groups(lines):
    groups = []
    for line in lines:
        match = re.match(r"^\s*(-?[\d.]+)\s+(\d+)\s+(\S.*)$", line)
        if match:
            groups.append((float(match.group(1)), int(match.group(2)), match.group(3)))
    return groups


def parse_period(log):
    match = re.search(r"the clock of (\d+) ps", log)
    return match.group(1) if match else "?"


def parse_estimate(log):
    match = re.search(r"\[FLOW-040\][^;]*; (.*?), by an estimate", log)
    return match.group(1) if match else "no estimate"


def register_name(pin):
    """Register or port behind a pin, without the cell tag that synthesis adds"""
    name = re.sub(r"/\w+$", "", pin)
    return re.sub(r"\$_\w+_$", "", name)


def summarize(module, folder):
    status_file = folder / "status"
    report_file = folder / "report.txt"
    log_file = folder / "synth.log"
    problems = []
    status = status_file.read_text().strip() if status_file.exists() else "missing"
    if status != "0":
        problems.append(f"synthesis exited with {status} (see {log_file})")
    text = report_file.read_text() if report_file.exists() else ""
    sections = split_sections(text)
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        problems.append("report sections missing: " + ", ".join(missing))
    figures = parse_results(sections.get("results", []))
    for key in ("cells", "area", "worst slack"):
        if key not in figures:
            problems.append(f"no '{key}' figure in the report")
    netlist = folder / f"{module}.v"
    if not netlist.exists():
        problems.append("no netlist written")
    log = log_file.read_text() if log_file.exists() else ""
    return {
        "module": module,
        "problems": problems,
        "figures": figures,
        "macros": parse_macros(sections.get("cells", [])),
        "groups": parse_groups(sections.get("groups", [])),
        "paths": parse_paths(sections.get("paths", [])),
        "estimate": parse_estimate(log),
        "period": parse_period(log),
        # Two runs built the same netlist exactly when these sums agree
        "netlist_sum": hashlib.sha256(netlist.read_bytes()).hexdigest() if netlist.exists() else "",
    }


def path_line(path):
    return (f"{path['slack']:9.1f} ps  depth {path['depth']:3d}  "
            f"{register_name(path['start'])} -> {register_name(path['end'])}")


def write_summary(summary, folder):
    figures = summary["figures"]
    lines = [f"Module        {summary['module']}",
             f"Cells         {figures.get('cells', 0):.0f} ({figures.get('registers', 0):.0f} registers)",
             f"Area          {figures.get('area', 0):.1f} um2",
             "Macros        " + (", ".join(f"{count} x {name}" for name, count
                                           in sorted(summary["macros"].items())) or "none"),
             f"Worst slack   {figures.get('worst slack', 0):.1f} ps, total negative "
             f"{figures.get('total negative slack', 0):.1f} ps (ideal clock, unbuffered nets)",
             f"Estimate      {summary['estimate']} (layout estimate)",
             f"Netlist       SHA-256 {summary['netlist_sum']}",
             "",
             "Worst path of each endpoint group (slack, cells on the path, start -> end):"]
    lines += ["  " + path_line(path) for path in summary["paths"]]
    failing = [group for group in summary["groups"] if group[0] < 0]
    lines += ["", f"Endpoint groups with negative slack: {len(failing)}"]
    lines += [f"  {slack:9.1f} ps  {count:6d} endpoints  {name}" for slack, count, name in failing]
    (folder / "summary.txt").write_text("\n".join(lines) + "\n")


def table_row(summary):
    figures = summary["figures"]
    macros = sum(summary["macros"].values())
    worst = summary["paths"][0] if summary["paths"] else None
    path = (f"{register_name(worst['start'])} -> {register_name(worst['end'])} "
            f"({worst['depth']} cells)") if worst else "none"
    return (f"{summary['module']:<16} {figures.get('cells', 0):>9.0f} {figures.get('area', 0):>12.1f} "
            f"{macros:>6d} {figures.get('worst slack', 0):>9.1f}  {path}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--module")
    parser.add_argument("--dir")
    parser.add_argument("--table", nargs="*", help="folders of several runs")
    args = parser.parse_args()

    if args.table:
        print(f"{'module':<16} {'cells':>9} {'area um2':>12} {'macros':>6} {'slack ps':>9}  worst path")
        failed = False
        for folder in args.table:
            folder = Path(folder)
            # Layout runs keep their synthesis in <module>/synth
            module = folder.parent.name if folder.name == "synth" else folder.name
            summary = summarize(module, folder)
            failed |= bool(summary["problems"])
            print(table_row(summary) + ("  RUN FAILED" if summary["problems"] else ""))
        return 1 if failed else 0

    folder = Path(args.dir)
    summary = summarize(args.module, folder)
    if summary["problems"]:
        for problem in summary["problems"]:
            print(f"FAIL  synth {args.module}: {problem}")
        return 1
    write_summary(summary, folder)
    slack = summary["figures"]["worst slack"]
    verdict = "NEGATIVE SLACK" if slack < 0 else "met"
    print(f"synth {args.module}: {summary['figures']['cells']:.0f} cells, "
          f"area {summary['figures']['area']:.1f} um2, {sum(summary['macros'].values())} macros, "
          f"worst slack {slack:.1f} ps at {summary['period']} ps ({verdict}); layout estimate: {summary['estimate']}")
    if slack < 0:
        failing = [group for group in summary["groups"] if group[0] < 0]
        print(f"  {len(failing)} endpoint groups fail; worst paths:")
        for path in summary["paths"][:5]:
            print("  " + path_line(path))
    print(f"  netlist SHA-256 {summary['netlist_sum']}")
    print(f"  report {folder}/report.txt, summary {folder}/summary.txt")
    return 0


if __name__ == "__main__":
    sys.exit(main())
