#!/usr/bin/env python3
"""Checks generated frame schedules against their Psi matrices."""

import argparse
import re
import shlex
import sys
from fractions import Fraction

import numpy as np


def read_hex(path):
    with open(path) as handle:
        first = handle.readline()
        text = handle.read()
    text = re.sub(r"//[^\n]*", " ", text)
    return first, [int(word, 16) for word in text.split()]


def generator_options(first_line):
    words = shlex.split(first_line.lstrip("/ ").strip())
    options = {"load": "0.9", "exclude": None}
    for index, word in enumerate(words):
        if word.startswith("--"):
            options[word[2:]] = words[index + 1]
    return options


def expected_rates(pattern, nodes, load, exclude):
    members = [n for n in range(nodes) if n != exclude]
    rates = np.zeros((nodes, nodes), dtype=object)
    rates[:, :] = Fraction(0)
    for index, i in enumerate(members):
        if pattern == "uniform":
            for k in members:
                rates[i, k] = load / len(members)
        else:
            rates[i, i] += load * 3 / 4
            rates[i, members[(index + 1) % len(members)]] += load / 4
    return rates


def check(sched_path, psi_path):
    first, entries = read_hex(sched_path)
    psi_first, psi_words = read_hex(psi_path)
    if first != psi_first:
        return ["schedule and Psi come from different commands"]
    return check_words(generator_options(first), entries, psi_words)


def check_words(options, entries, psi_words):
    errors = []
    nodes = int(options["nodes"])
    frame = int(options["frame"])
    exclude = None if options["exclude"] is None else int(options["exclude"])
    load = Fraction(options["load"])

    if len(entries) != nodes * frame:
        return [f"{len(entries)} entries, expected {nodes * frame}"]
    if len(psi_words) != nodes * nodes:
        return [f"{len(psi_words)} Psi entries, expected {nodes * nodes}"]
    table = np.array(entries, dtype=np.int64).reshape(nodes, frame)
    psi = np.array(psi_words, dtype=np.int64).reshape(nodes, nodes)

    if np.any(table & ~0x3F):
        errors.append("entry with bits above the valid bit")
    valid = (table >> 5) & 1
    outputs = table & 0x1F
    if np.any(outputs[valid == 1] >= nodes):
        errors.append("output beyond N")
    if np.any(outputs[valid == 0] != 0):
        errors.append("invalid entry with a nonzero output")

    # Every frame position a matching
    for position in range(frame):
        taken = outputs[valid[:, position] == 1, position]
        if len(set(taken.tolist())) != len(taken):
            errors.append(f"position {position}: an output is taken twice")

    # Coverage of Psi
    counts = np.zeros((nodes, nodes), dtype=np.int64)
    for node in range(nodes):
        for position in range(frame):
            if valid[node, position]:
                counts[node, outputs[node, position]] += 1
    for i, k in zip(*np.nonzero(counts != psi)):
        errors.append(f"({i},{k}) served {counts[i, k]} times, Psi is {psi[i, k]}")

    # Admissibility and rounding
    usable = frame if exclude is None else frame - frame // nodes
    if np.any(psi.sum(axis=0) > usable) or np.any(psi.sum(axis=1) > usable):
        errors.append("a row or column of Psi exceeds the usable positions")
    # A schedule expanded from a synthetic BvN table has no rate pattern: its Psi is the table's
    # served counts, which check_bvn.py compares with the table itself.
    if "pattern" in options:
        rates = expected_rates(options["pattern"], nodes, load, exclude)
        for i in range(nodes):
            for k in range(nodes):
                exact = rates[i, k] * usable
                if abs(psi[i, k] - exact) >= 1:
                    errors.append(f"Psi({i},{k}) = {psi[i, k]} is not a rounding of {float(exact)}")
    elif "table" not in options:
        errors.append("the generator command names neither a rate pattern nor a table")

    # Degraded schedules leave the node out in all three roles
    if exclude is not None:
        if np.any(valid[exclude]):
            errors.append(f"node {exclude} has entries as an input")
        if np.any((valid == 1) & (outputs == exclude)):
            errors.append(f"node {exclude} is an output")
        for position in range(frame):
            if (-position) % nodes == exclude and np.any(valid[:, position]):
                errors.append(f"position {position} goes through intermediate {exclude}")
    return errors


def planted_faults(options, entries, psi_words):
    """Copies of a good schedule with one fault each, every one of which must be caught."""
    nodes = int(options["nodes"])
    frame = int(options["frame"])
    exclude = None if options["exclude"] is None else int(options["exclude"])
    faults = []
    used = [n * frame + p for n in range(nodes) for p in range(frame) if entries[n * frame + p]]
    empty = [n * frame + p for n in range(nodes) for p in range(frame)
             if not entries[n * frame + p] and n != exclude]
    dropped = list(entries)
    dropped[used[len(used) // 2]] = 0
    faults.append(("entry dropped", dropped, psi_words))
    if empty:
        added = list(entries)
        index = empty[0]
        others = {entries[n * frame + index % frame] & 0x1F for n in range(nodes)
                  if entries[n * frame + index % frame]}
        free = [k for k in range(nodes) if k not in others and k != exclude]
        if free:
            added[index] = 0x20 | free[0]
            faults.append(("entry added", added, psi_words))
    position = used[0] % frame
    column = [entries[n * frame + position] for n in range(nodes)]
    holders = [n for n in range(nodes) if column[n]]
    if len(holders) > 1:
        clash = list(entries)
        clash[holders[1] * frame + position] = column[holders[0]]
        faults.append(("output taken twice", clash, psi_words))
    raised = list(psi_words)
    raised[0] += 1
    faults.append(("Psi raised", entries, raised))
    if exclude is not None:
        through = list(entries)
        for index in range(nodes * frame):
            position = index % frame
            if (-position) % nodes == exclude and index // frame != exclude:
                through[index] = 0x20 | ((index // frame + 1) % nodes)
                break
        faults.append(("position through the excluded node", through, psi_words))
    return faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("schedules", nargs="+", help="sched_*.hex files; psi_*.hex sit beside them")
    parser.add_argument("--planted", action="store_true",
                        help="also check that planted faults in each schedule are caught")
    args = parser.parse_args()
    failed = 0
    for sched_path in args.schedules:
        psi_path = re.sub(r"sched_([^/]*)$", r"psi_\1", sched_path)
        errors = check(sched_path, psi_path)
        if args.planted and not errors:
            first, entries = read_hex(sched_path)
            _, psi_words = read_hex(psi_path)
            options = generator_options(first)
            for name, bad_entries, bad_psi in planted_faults(options, entries, psi_words):
                if not check_words(options, bad_entries, bad_psi):
                    errors.append(f"planted fault not caught: {name}")
        status = "ok" if not errors else "FAILED"
        print(f"{status:6} {sched_path}")
        for message in errors[:20]:
            print(f"       {message}")
        failed += bool(errors)
    print(f"{len(args.schedules) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
