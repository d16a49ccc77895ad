#!/usr/bin/env python3
"""Checks of the BvN decomposition, its generated tables and the selector model's sequences."""

import argparse
import os
import re
import shlex
import subprocess
import sys
import tempfile
from fractions import Fraction

import lbs_bvn

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
LAG_TARGET = 4


# Reading the generated files

def read_words(path):
    with open(path) as handle:
        first = handle.readline()
        text = handle.read()
    text = re.sub(r"//[^\n]*", " ", text)
    return first, [int(word, 16) for word in text.split()]


def command_of(first_line):
    words = shlex.split(first_line.lstrip("/ ").strip())
    return words[words.index("python3"):]


def option(command, name, default=None):
    return command[command.index(name) + 1] if name in command else default


def decode_table(path, nodes):
    first, words = read_words(path)
    if len(words) % nodes:
        raise ValueError(f"{path}: {len(words)} words for {nodes} nodes")
    count = len(words) // nodes
    return first, [words[n * count:(n + 1) * count] for n in range(nodes)]


# Independent checks of a table, a sequence and a schedule

def table_errors(nodes, frame, mask, rows, psi, limit):
    """rows holds each node's table words. Checks the hardware's acceptance rules, the
    permutations and exact Psi without the generator's code."""
    errors = []
    count = len(rows[0])
    excluded = [j for j in range(nodes) if mask >> j & 1]
    if not 1 <= count <= limit:
        errors.append(f"{count} entries, the limit is {limit}")
    weights = [(word & 0xFFFF) + 1 for word in rows[0]]
    ids = [word >> 22 for word in rows[0]]
    for node in range(nodes):
        if [(w & 0xFFFF) + 1 for w in rows[node]] != weights or [w >> 22 for w in rows[node]] != ids:
            errors.append(f"node {node} has other weights or IDs than node 0")
    if len(set(ids)) != len(ids):
        errors.append("two entries share an ID")
    total = sum(weights)
    if frame % nodes or frame > 65536 or len(excluded) == nodes or \
            total * nodes != frame * (nodes - len(excluded)):
        errors.append(f"W = {total} and T_b = {frame} do not fit N = {nodes}, d = {len(excluded)}")
    strata = [min(w.bit_length() - 1, 15) for w in weights]
    if any(b > a for a, b in zip(strata, strata[1:])):
        errors.append("entries not in non-increasing stratum order")
    served = [[0] * nodes for _ in range(nodes)]
    for h in range(count):
        outs = []
        for node in range(nodes):
            word = rows[node][h]
            if word >> 21 & 1:
                outs.append(word >> 16 & 0x1F)
                served[node][word >> 16 & 0x1F] += weights[h]
                if node in excluded:
                    errors.append(f"excluded node {node} has a valid entry {h}")
            elif word >> 16 & 0x1F:
                errors.append(f"node {node} entry {h} is none with an output")
        if len(set(outs)) != len(outs) or any(k >= nodes for k in outs):
            errors.append(f"entry {h} is not part of a permutation")
    if psi is not None:
        for i in range(nodes):
            for k in range(nodes):
                if served[i][k] != psi[i][k]:
                    errors.append(f"pair ({i},{k}) gets {served[i][k]}, Psi is {psi[i][k]}")
    return errors


CRC_TABLE = []
for _byte in range(256):
    _value = _byte << 24
    for _ in range(8):
        _value = ((_value << 1) ^ 0x04C11DB7) & 0xFFFFFFFF if _value & 0x80000000 else _value << 1
    CRC_TABLE.append(_value & 0xFFFFFFFF)


def signature_bytes(words):
    """{6'b0, ID, WCODE} of every entry, least significant byte first."""
    return b"".join(((word >> 22) << 16 | (word & 0xFFFF)).to_bytes(4, "little") for word in words)


def table_crc(data):
    state = 0xFFFFFFFF
    for byte in data:
        state = ((state << 8) & 0xFFFFFFFF) ^ CRC_TABLE[(state >> 24) ^ byte]
    return state ^ 0xFFFFFFFF


def sequence_errors(nodes, frame, mask, rows, words):
    """The unit test's expectation file: its summary, the uses and lags of its sequence."""
    errors = []
    count = len(rows[0])
    weights = [(word & 0xFFFF) + 1 for word in rows[0]]
    summary, sequence = words[:7], words[7 + 16 * 9:]
    stream = signature_bytes(rows[0])
    stream += (mask & ((1 << nodes) - 1)).to_bytes(4, "little") + frame.to_bytes(4, "little")
    want = [count, frame, sum(weights), mask, table_crc(stream)]
    if summary[:5] != want:
        errors.append(f"summary {summary[:5]} differs from the table's {want}")
    if len(sequence) != frame:
        return errors + [f"{len(sequence)} positions, T_b is {frame}"]
    used = [0] * count
    worst = Fraction(0)
    for position, code in enumerate(sequence):
        if ((-position) % nodes in [j for j in range(nodes) if mask >> j & 1]) != \
                (code == lbs_bvn.EXCLUDED_WORD):
            errors.append(f"position {position}: excluded marking is wrong")
            continue
        if code == lbs_bvn.EXCLUDED_WORD:
            continue
        if code >= count:
            errors.append(f"position {position}: entry {code} beyond H")
            continue
        worst = max(worst, abs(Fraction(position * weights[code], frame) - used[code]))
        used[code] += 1
    for h in range(count):
        if used[h] != weights[h]:
            errors.append(f"entry {h} used {used[h]} times, weight {weights[h]}")
    if worst > LAG_TARGET:
        errors.append(f"worst lag {float(worst):.3f} periods is above {LAG_TARGET}")
    if summary[6] != int(worst * 1000 + Fraction(999, 1000)):
        errors.append("worst lag of the summary differs from the sequence's")
    return errors


def schedule_errors(nodes, frame, mask, rows, sequence, sched, psi):
    """The expanded schedule of the top-level tests against the table and the sequence."""
    errors = []
    if len(sched) != nodes * frame:
        return [f"{len(sched)} schedule words, expected {nodes * frame}"]
    served = [[0] * nodes for _ in range(nodes)]
    for position in range(frame):
        code = sequence[position]
        column = [sched[node * frame + position] for node in range(nodes)]
        for node, word in enumerate(column):
            entry = None if code == lbs_bvn.EXCLUDED_WORD else rows[node][code]
            want = 0 if entry is None or not entry >> 21 & 1 else 0x20 | (entry >> 16 & 0x1F)
            if word != want:
                errors.append(f"node {node} position {position}: {word:02x}, the table gives "
                              f"{want:02x}")
            if word & 0x20:
                served[node][word & 0x1F] += 1
        outs = [word & 0x1F for word in column if word & 0x20]
        if len(set(outs)) != len(outs):
            errors.append(f"position {position}: an output is taken twice")
        if (-position) % nodes < 32 and mask >> ((-position) % nodes) & 1 and outs:
            errors.append(f"position {position} goes through an excluded intermediate")
    for i in range(nodes):
        for k in range(nodes):
            if served[i][k] != psi[i][k]:
                errors.append(f"pair ({i},{k}) served {served[i][k]} times, Psi is {psi[i][k]}")
    return errors[:20]


def body(path):
    """A generated file without its first line, which names the output folder."""
    with open(path) as handle:
        return handle.read().split("\n", 1)[1]


def check_set(table_path, limit_override=None):
    """Every check of one generated set, and that its generator still writes the same files."""
    first, _ = read_words(table_path)
    command = command_of(first)
    nodes = int(option(command, "--nodes"))
    frame = int(option(command, "--frame"))
    limit = limit_override or int(option(command, "--entries",
                                         lbs_bvn.BUILD_ENTRIES.get(nodes, lbs_bvn.DEFAULT_ENTRIES)))
    mask = sum(1 << int(j) for j in option(command, "--exclude", "").split(",") if j)
    _, rows = decode_table(table_path, nodes)
    folder = os.path.dirname(table_path)
    name = os.path.basename(table_path)[len("tbl_"):]
    seq_path = os.path.join(folder, "seq_" + name)
    sched_path = os.path.join(folder, "sched_" + name)
    psi_path = os.path.join(folder, "psi_" + name)

    psi = None
    if os.path.exists(psi_path):
        _, words = read_words(psi_path)
        psi = [words[i * nodes:(i + 1) * nodes] for i in range(nodes)]
    errors = table_errors(nodes, frame, mask, rows, psi, limit)
    _, expect = read_words(seq_path)
    errors += sequence_errors(nodes, frame, mask, rows, expect)
    if "--schedule" in command:
        _, sched = read_words(sched_path)
        errors += schedule_errors(nodes, frame, mask, rows, expect[7 + 16 * 9:], sched, psi)

    # Regenerate into a scratch folder and compare
    with tempfile.TemporaryDirectory() as scratch:
        rerun = [sys.executable, os.path.join(HERE, "lbs_bvn.py")] + \
            [w for w in command[2:]]
        rerun[rerun.index("--out") + 1] = scratch
        result = subprocess.run(rerun, cwd=ROOT, capture_output=True, text=True)
        if result.returncode:
            errors.append(f"generator failed: {result.stderr.strip()}")
        else:
            for path in (table_path, seq_path) + ((sched_path, psi_path) if psi else ()):
                fresh = os.path.join(scratch, os.path.basename(path))
                if body(path) != body(fresh):
                    errors.append(f"{os.path.basename(path)} differs from what its generator "
                                  f"writes now; run make bvn-tables")
    return errors


# Cases of the tool itself

def case_review_b5():
    """N = 2, W = 100, Psi = [[40, 50], [10, 40]]: every completion pads pairs with traffic."""
    psi = [[40, 50], [10, 40]]
    table = lbs_bvn.build_table(2, 100, frozenset(), psi)
    rows = [table.words(n) for n in range(2)]
    errors = table_errors(2, 100, 0, rows, psi, lbs_bvn.DEFAULT_ENTRIES)
    with_traffic = sum(1 for h in range(table.entries) if any(table.rows[n][h][0] for n in range(2)))
    if table.splits == 0 or with_traffic <= 2 * 2 - 2 * 2 + 2:
        errors.append(f"{with_traffic} entries with traffic and {table.splits} splits; the case "
                      f"needs more than N^2 - 2N + 2 = 2 and a split")
    lbs_bvn.select(table)
    return errors, f"H = {table.entries} ({with_traffic} with traffic, {table.splits} split)"


def case_random(seed, dense):
    """A random N = 32 Psi at T_b = 65,536, with about a third of the pairs empty or none."""
    if dense:
        psi = dense_psi(seed)
    else:
        psi = lbs_bvn.quantized_psi(32, 65536, "random", Fraction(9, 10), frozenset(), seed)
    table = lbs_bvn.build_table(32, 65536, frozenset(), psi)
    rows = [table.words(n) for n in range(32)]
    errors = table_errors(32, 65536, 0, rows, psi, lbs_bvn.DEFAULT_ENTRIES)
    return errors, f"H = {table.entries}, {table.splits} split"


def dense_psi(seed):
    import random
    rng = random.Random(seed)
    weights = [[rng.randint(1, 1000) for _ in range(32)] for _ in range(32)]
    heaviest = max(max(sum(row) for row in weights),
                   max(sum(weights[i][k] for i in range(32)) for k in range(32)))
    return lbs_bvn.controlled_rounding(
        [[Fraction(w * 65536, heaviest) * Fraction(9, 10) for w in row] for row in weights])


def case_reduced_limit():
    """The uniform N = 32 table does not fit the entries of the N = 4 build, and says so."""
    psi = lbs_bvn.quantized_psi(32, 65536, "uniform", Fraction(9, 10), frozenset())
    try:
        lbs_bvn.build_table(32, 65536, frozenset(), psi, limit=64)
    except lbs_bvn.BvnError as exc:
        if "limit is 64" in str(exc):
            return [], "refused: " + str(exc)[:70]
        return [f"refused without naming the limit: {exc}"], ""
    return ["a table of more than 64 entries was accepted at a limit of 64"], ""


def case_planted():
    """One fault at a time in a good table, its sequence and its schedule; each must be caught."""
    nodes, frame = 8, 512
    psi = lbs_bvn.quantized_psi(nodes, frame, "random", Fraction(9, 10), frozenset(), 1)
    table = lbs_bvn.build_table(nodes, frame, frozenset(), psi)
    rows = [table.words(n) for n in range(nodes)]
    selection = lbs_bvn.select(table)
    codes = list(selection.sequence)
    sched = [0 if k is None else 0x20 | k for row in lbs_bvn.expand(table, codes) for k in row]
    stream = signature_bytes(rows[0])
    summary = [table.entries, frame, table.uses, 0, table_crc(stream + bytes(4) +
               frame.to_bytes(4, "little")), 0, int(selection.worst_lag * 1000 + Fraction(999, 1000))]
    expect = summary + [0] * (16 * 9) + codes

    errors = []
    base = (table_errors(nodes, frame, 0, rows, psi, 1024) +
            sequence_errors(nodes, frame, 0, rows, expect) +
            schedule_errors(nodes, frame, 0, rows, codes, sched, psi))
    if base:
        return [f"good table not accepted: {base[0]}"], ""

    def mutated_rows(node, h, change):
        copy = [r[:] for r in rows]
        copy[node][h] = change(copy[node][h])
        return copy

    strata = [lbs_bvn.stratum(w) for w in table.weights]
    light = strata.index(min(strata))
    swap_rows = [r[:] for r in rows]
    for r in swap_rows:
        r[0], r[light] = r[light], r[0]
    shared = next(h for h in range(table.entries)
                  if sum(rows[n][h] >> 21 & 1 for n in range(nodes)) >= 2)
    first, second = [n for n in range(nodes) if rows[n][shared] >> 21 & 1][:2]
    taken = rows[first][shared] >> 16 & 0x1F
    degraded_psi = lbs_bvn.quantized_psi(nodes, frame, "uniform", Fraction(9, 10), {5})
    degraded = lbs_bvn.build_table(nodes, frame, frozenset({5}), degraded_psi)
    degraded_rows = [degraded.words(n) for n in range(nodes)]
    if table_errors(nodes, frame, 1 << 5, degraded_rows, degraded_psi, 1024):
        return ["good degraded table not accepted"], ""
    degraded_rows[5][0] |= 1 << 21
    degraded_psi[5][degraded_rows[5][0] >> 16 & 0x1F] += degraded.weights[0]
    moved = list(codes)
    moved[1], moved[2] = (moved[2], moved[1]) if moved[1] != moved[2] else (moved[1], moved[3])
    faults = [
        ("weight one higher at one node",
         table_errors(nodes, frame, 0, mutated_rows(3, 0, lambda w: w + 1), psi, 1024)),
        ("weight one higher at every node",
         table_errors(nodes, frame, 0, [[w + (h == 0) for h, w in enumerate(r)] for r in rows],
                      psi, 1024)),
        ("entries out of stratum order", table_errors(nodes, frame, 0, swap_rows, psi, 1024)),
        ("output taken twice in one entry",
         table_errors(nodes, frame, 0, mutated_rows(second, shared, lambda w: (w & ~(0x1F << 16)) |
                                                      (taken << 16)), psi, 1024)),
        ("Psi raised", table_errors(nodes, frame, 0, rows,
                                    [[x + (i == 2 and k == 5) for k, x in enumerate(r)]
                                     for i, r in enumerate(psi)], 1024)),
        ("limit below H", table_errors(nodes, frame, 0, rows, psi, table.entries - 1)),
        ("valid entry at an excluded node",
         table_errors(nodes, frame, 1 << 5, degraded_rows, degraded_psi, 1024)),
        ("sequence with one use moved to another entry",
         sequence_errors(nodes, frame, 0, rows, expect[:7 + 16 * 9] + moved[:1] +
                         [(moved[1] + 1) % table.entries] + moved[2:])),
        ("sequence marking a used position excluded",
         sequence_errors(nodes, frame, 0, rows, expect[:-1] + [lbs_bvn.EXCLUDED_WORD])),
        ("signature of another table",
         sequence_errors(nodes, frame, 0, rows, [summary[0], summary[1], summary[2], 0,
                                                 summary[4] ^ 1] + expect[5:])),
        ("schedule word changed",
         schedule_errors(nodes, frame, 0, rows, codes, sched[:5] + [sched[5] ^ 0x20] + sched[6:],
                         psi)),
    ]

    # A decomposition that gives the straddling pair its padding as traffic
    real_birkhoff = lbs_bvn.birkhoff

    def no_split(psi_local, pad):
        entries, splits = real_birkhoff(psi_local, pad)
        merged = {}
        for weight, match, valid in entries:
            key = tuple(match)
            old = merged.get(key, (0, valid))
            merged[key] = (old[0] + weight, [a or b for a, b in zip(old[1], valid)])
        return [(w, list(k), v) for k, (w, v) in merged.items()], 0

    lbs_bvn.birkhoff = no_split
    try:
        lbs_bvn.build_table(2, 100, frozenset(), [[40, 50], [10, 40]])
        faults.append(("decomposition without splits", []))
    except lbs_bvn.BvnError as exc:
        faults.append(("decomposition without splits", [str(exc)]))
    finally:
        lbs_bvn.birkhoff = real_birkhoff

    for name, found in faults:
        if not found:
            errors.append(f"planted fault not caught: {name}")
    return errors, f"{len(faults)} planted faults caught" if not errors else ""


def case_crc():
    value = lbs_bvn.crc32(b"123456789")
    other = table_crc(b"123456789")
    if value != 0xFC891918 or other != value:
        return [f"CRC-32/BZIP2 check value {value:08x} / {other:08x}, expected fc891918"], ""
    return [], "check value fc891918"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("tables", nargs="*", help="tbl_*.hex files; seq_, sched_ and psi_ beside")
    parser.add_argument("--self-test", action="store_true",
                        help="run the tool's own cases: review case B5, random N = 32, faults")
    args = parser.parse_args()
    failed = passed = 0

    def report(name, errors, note=""):
        nonlocal failed, passed
        print(f"{'PASS' if not errors else 'FAIL':5} {name}{'  ' + note if note and not errors else ''}")
        for message in errors[:20]:
            print(f"      {message}")
        failed += bool(errors)
        passed += not errors

    if args.self_test:
        cases = [("bvn.crc", case_crc), ("bvn.review_b5", case_review_b5),
                 ("bvn.reduced_limit", case_reduced_limit), ("bvn.planted", case_planted)]
        cases += [(f"bvn.random_n32_s{seed}", lambda s=seed: case_random(s, False))
                  for seed in range(1, 5)]
        cases += [(f"bvn.dense_n32_s{seed}", lambda s=seed: case_random(s, True))
                  for seed in range(1, 3)]
        for name, case in cases:
            try:
                errors, note = case()
            except (AssertionError, lbs_bvn.BvnError) as exc:
                errors, note = [f"{type(exc).__name__}: {exc}"], ""
            report(name, errors, note)
    for path in args.tables:
        try:
            errors = check_set(path)
        except (OSError, ValueError, IndexError) as exc:
            errors = [f"cannot check: {exc}"]
        report(os.path.relpath(path, ROOT), errors)
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not passed else 0


if __name__ == "__main__":
    sys.exit(main())
