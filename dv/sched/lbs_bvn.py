#!/usr/bin/env python3
"""BvN schedule tables from the Birkhoff decomposition of Psi, and the selector's reference model."""

import argparse
import os
import random
import sys
from collections import deque
from fractions import Fraction

from lbs_sched import controlled_rounding, perfect_matching, rate_matrix

MAX_FRAME = 65536
MAX_WEIGHT = 65536
STRATA = 16
PRIME = 4
DEFAULT_ENTRIES = 1024
EXCLUDED_WORD = 0x400

# Entry limit of the smallest build at each N
BUILD_ENTRIES = {4: 64, 8: 128}


class BvnError(Exception):
    pass


# Table

class Table:
    """An ordered BvN table: weights and IDs shared by every node, and each node's (valid, out)."""

    def __init__(self, nodes, frame, excluded, weights, ids, rows):
        self.nodes = nodes
        self.frame = frame
        self.excluded = frozenset(excluded)
        self.weights = list(weights)
        self.ids = list(ids)
        self.rows = rows

    @property
    def entries(self):
        return len(self.weights)

    @property
    def uses(self):
        return sum(self.weights)

    def served(self):
        psi = [[0] * self.nodes for _ in range(self.nodes)]
        for node in range(self.nodes):
            for weight, (valid, out) in zip(self.weights, self.rows[node]):
                if valid:
                    psi[node][out] += weight
        return psi

    def words(self, node):
        return [
            (ident << 22) | (int(valid) << 21) | (out << 16) | (weight - 1)
            for weight, ident, (valid, out) in zip(self.weights, self.ids, self.rows[node])
        ]

    def mask(self):
        return sum(1 << j for j in self.excluded)


def frame_uses(nodes, frame, excluded):
    """W for a BvN frame of T_b slots: T_b (N - d) / N."""
    active = nodes - len(excluded)
    if frame <= 0 or frame > MAX_FRAME or frame % nodes or active <= 0:
        raise BvnError(f"T_b = {frame} is not a multiple of N = {nodes} in 1..{MAX_FRAME} "
                       f"with at least one intermediate left")
    return frame // nodes * active


def stratum(weight):
    return min(weight.bit_length() - 1, STRATA - 1)


# Decomposition

def pad_matrix(psi, uses):
    """Padding that brings every row and column of Psi to the W uses, on pairs with no traffic
    as far as they reach, then on pairs with traffic."""
    count = len(psi)
    row_left = [uses - sum(psi[i]) for i in range(count)]
    col_left = [uses - sum(psi[i][k] for i in range(count)) for k in range(count)]
    if min(row_left + col_left) < 0:
        raise BvnError("a row or column of Psi exceeds the W uses of the frame")

    # Max flow from row deficits to column deficits over the empty pairs
    source, sink = 2 * count, 2 * count + 1
    capacity = {}
    adjacency = [[] for _ in range(2 * count + 2)]

    def add_edge(u, v, cap):
        if (u, v) not in capacity:
            adjacency[u].append(v)
            adjacency[v].append(u)
            capacity.setdefault((v, u), 0)
            capacity[(u, v)] = 0
        capacity[(u, v)] += cap

    for i in range(count):
        add_edge(source, i, row_left[i])
        add_edge(count + i, sink, col_left[i])
    for i in range(count):
        for k in range(count):
            if psi[i][k] == 0:
                add_edge(i, count + k, uses)
    while True:
        parent = {source: None}
        queue = deque([source])
        while queue and sink not in parent:
            u = queue.popleft()
            for v in adjacency[u]:
                if v not in parent and capacity[(u, v)] > 0:
                    parent[v] = u
                    queue.append(v)
        if sink not in parent:
            break
        path = []
        v = sink
        while parent[v] is not None:
            path.append((parent[v], v))
            v = parent[v]
        push = min(capacity[edge] for edge in path)
        for u, v in path:
            capacity[(u, v)] -= push
            capacity[(v, u)] += push

    pad = [[0] * count for _ in range(count)]
    for i in range(count):
        for k in range(count):
            if psi[i][k] == 0:
                pad[i][k] = capacity[(count + k, i)]
        row_left[i] -= sum(pad[i])
    for k in range(count):
        col_left[k] -= sum(pad[i][k] for i in range(count))

    # The rest goes on pairs with traffic, north-west corner first
    for i in range(count):
        for k in range(count):
            add = min(row_left[i], col_left[k])
            pad[i][k] += add
            row_left[i] -= add
            col_left[k] -= add
    assert not any(row_left) and not any(col_left)
    return pad


def birkhoff(psi, pad):
    """Weighted permutations covering Psi + padding. Each is (weight, match, valid), valid per
    row saying whether the row's pair carries traffic in that entry. A permutation whose pair
    holds both traffic and padding is split where the traffic runs out, traffic first."""
    count = len(psi)
    real = [row[:] for row in psi]
    pad = [row[:] for row in pad]
    entries = []
    splits = 0
    while any(real[i][k] or pad[i][k] for i in range(count) for k in range(count)):
        support = [[real[i][k] + pad[i][k] > 0 for k in range(count)] for i in range(count)]
        match = perfect_matching(support)
        weight = min(real[i][match[i]] + pad[i][match[i]] for i in range(count))
        traffic = [min(real[i][match[i]], weight) for i in range(count)]
        cuts = sorted({0, weight} | {t for t in traffic if 0 < t < weight})
        for low, high in zip(cuts, cuts[1:]):
            entries.append((high - low, match, [traffic[i] >= high for i in range(count)]))
        splits += len(cuts) - 2
        for i in range(count):
            real[i][match[i]] -= traffic[i]
            pad[i][match[i]] -= weight - traffic[i]
    return entries, splits


def build_table(nodes, frame, excluded, psi, limit=DEFAULT_ENTRIES):
    """Decompose the N x N Psi (zero rows and columns at excluded nodes) into an ordered table."""
    members = [n for n in range(nodes) if n not in excluded]
    uses = frame_uses(nodes, frame, excluded)
    for j in excluded:
        if any(psi[j]) or any(psi[i][j] for i in range(nodes)):
            raise BvnError(f"excluded node {j} has traffic in Psi")
    local = [[psi[i][k] for k in members] for i in members]
    pad = pad_matrix(local, uses)
    raw, splits = birkhoff(local, pad)

    # Entries that are the same at every node become one
    merged = {}
    order = []
    for weight, match, valid in raw:
        key = tuple(members[match[a]] if valid[a] else None for a in range(len(members)))
        if key not in merged:
            merged[key] = 0
            order.append(key)
        merged[key] += weight

    # IDs in decomposition order, table heaviest first with ties by ID
    ranked = sorted(range(len(order)), key=lambda ident: (-merged[order[ident]], ident))
    rows = [[] for _ in range(nodes)]
    weights, ids = [], []
    for ident in ranked:
        key = order[ident]
        weights.append(merged[key])
        ids.append(ident)
        outs = {members[a]: key[a] for a in range(len(members))}
        for node in range(nodes):
            out = outs.get(node)
            rows[node].append((False, 0) if out is None else (True, out))
    table = Table(nodes, frame, excluded, weights, ids, rows)
    table.splits = splits
    errors = check_table(table, psi, limit)
    if errors:
        raise BvnError("decomposition failed its check: " + "; ".join(errors[:8]))
    return table


def check_table(table, psi, limit):
    """Everything a table must meet: exact Psi, the entry limit, weights, order and permutations."""
    errors = []
    nodes = table.nodes
    if table.entries == 0 or table.entries > limit:
        errors.append(f"{table.entries} entries, the limit is {limit}")
    if max(table.ids, default=0) >= 1 << 10 or len(set(table.ids)) != len(table.ids):
        errors.append("entry IDs are not distinct 10-bit numbers")
    try:
        uses = frame_uses(nodes, table.frame, table.excluded)
    except BvnError as exc:
        errors.append(str(exc))
        uses = None
    if uses is not None and table.uses != uses:
        errors.append(f"weights sum to {table.uses}, W is {uses}")
    if any(w < 1 or w > MAX_WEIGHT for w in table.weights):
        errors.append("a weight outside 1..65,536")
    strata = [stratum(w) for w in table.weights]
    for h in range(table.entries - 1):
        if strata[h + 1] > strata[h]:
            errors.append(f"entry {h + 1} is of a heavier stratum than entry {h}")
            break
    for h in range(table.entries):
        outs = [table.rows[n][h][1] for n in range(nodes) if table.rows[n][h][0]]
        if len(set(outs)) != len(outs) or any(o >= nodes for o in outs):
            errors.append(f"entry {h} is not part of a permutation")
    for j in table.excluded:
        if any(valid for valid, _ in table.rows[j]):
            errors.append(f"excluded node {j} has valid entries")
    served = table.served()
    for i in range(nodes):
        for k in range(nodes):
            if served[i][k] != psi[i][k]:
                errors.append(f"pair ({i},{k}) gets {served[i][k]}, Psi is {psi[i][k]}")
    return errors


def quantized_psi(nodes, frame, pattern, load, excluded, seed=None):
    members = [n for n in range(nodes) if n not in excluded]
    uses = frame_uses(nodes, frame, excluded)
    if pattern == "random":
        rate = random_rates(len(members), load, random.Random(seed))
    else:
        rate = rate_matrix(pattern, members, load)
    local = controlled_rounding([[x * uses for x in row] for row in rate])
    psi = [[0] * nodes for _ in range(nodes)]
    for a, i in enumerate(members):
        for b, k in enumerate(members):
            psi[i][k] = local[a][b]
    return psi


def random_rates(count, load, rng):
    """A random admissible rate matrix with about a third of the pairs empty, scaled so that its
    heaviest row or column carries the load."""
    weights = [[rng.randint(1, 1000) if rng.random() < 0.67 else 0 for _ in range(count)]
               for _ in range(count)]
    for i in range(count):
        if not any(weights[i]):
            weights[i][rng.randrange(count)] = 1
    heaviest = max(max(sum(row) for row in weights),
                   max(sum(weights[i][k] for i in range(count)) for k in range(count)))
    return [[Fraction(w, heaviest) * load for w in row] for row in weights]


# Synthetic tables for the selector alone

def synthetic_table(nodes, frame, excluded, shape, seed, limit=DEFAULT_ENTRIES):
    """Weights of a chosen shape with random permutations behind them (valid bits random)."""
    rng = random.Random(seed)
    uses = frame_uses(nodes, frame, excluded)
    if shape == "full":
        weights = [uses]
    elif shape == "skewed":
        weights = [uses // 2] + split_weight(uses - uses // 2, 1000, rng)
    elif shape == "h1024":
        weights = split_weight(uses, limit, rng)
    elif shape == "random":
        # Log-uniform sizes over twelve octaves, scaled to W
        count = rng.randint(1, min(limit, uses))
        sizes = [2 ** rng.uniform(0, 12) for _ in range(count)]
        scale = (uses - count) / sum(sizes)
        weights = [1 + int(size * scale) for size in sizes]
        for _ in range(uses - sum(weights)):
            weights[rng.randrange(count)] += 1
    else:
        raise BvnError(f"unknown table shape {shape}")
    weights.sort(key=lambda w: -stratum(w))
    if shape == "random":
        # Random order inside each stratum, the same at every node
        groups = {}
        for w in weights:
            groups.setdefault(stratum(w), []).append(w)
        weights = []
        for s in sorted(groups, reverse=True):
            rng.shuffle(groups[s])
            weights += groups[s]
    ids = rng.sample(range(1 << 10), len(weights))
    members = [n for n in range(nodes) if n not in excluded]
    rows = [[] for _ in range(nodes)]
    for _ in weights:
        outs = members[:]
        rng.shuffle(outs)
        for node in range(nodes):
            if node in excluded or rng.random() < 0.1:
                rows[node].append((False, 0))
            else:
                rows[node].append((True, outs[members.index(node)]))
    table = Table(nodes, frame, excluded, weights, ids, rows)
    errors = check_table(table, table.served(), limit)
    if errors:
        raise BvnError("synthetic table failed its check: " + "; ".join(errors[:8]))
    return table


def split_weight(total, count, rng):
    """count weights of at least 1 summing to total, of mixed size."""
    cuts = sorted(rng.sample(range(1, total), count - 1))
    return [b - a for a, b in zip([0] + cuts, cuts + [total])]


# Plan and signature

def plan_of(table):
    weights = table.weights
    strata = []
    for s in range(STRATA):
        members = [h for h, w in enumerate(weights) if stratum(w) == s]
        start = members[0] if members else 0
        assert members == list(range(start, start + len(members)))
        entry = {"start": start, "count": len(members),
                 "uses": sum(weights[h] for h in members), "prime": []}
        if members:
            for k in range(PRIME):
                entry["prime"].append((start + k % len(members), k // len(members)))
            entry["fetch_ptr"] = PRIME % len(members)
            entry["fetch_round"] = PRIME // len(members) % (1 << s)
        strata.append(entry)
    return strata


def extra_use(weight, s, round_number):
    e = weight - (1 << s)
    return (round_number * e) % (1 << s) + e >= (1 << s)


def crc32(data):
    """CRC-32/BZIP2: polynomial 0x04C11DB7 not reflected, initial value and final XOR all ones."""
    state = 0xFFFFFFFF
    for byte in data:
        state ^= byte << 24
        for _ in range(8):
            state = ((state << 1) ^ 0x04C11DB7) if state & 0x80000000 else (state << 1)
            state &= 0xFFFFFFFF
    return state ^ 0xFFFFFFFF


def signature(table):
    stream = bytearray()
    for weight, ident in zip(table.weights, table.ids):
        stream += (((ident << 16) | (weight - 1)) & 0x03FFFFFF).to_bytes(4, "little")
    stream += (table.mask() & ((1 << table.nodes) - 1)).to_bytes(4, "little")
    stream += table.frame.to_bytes(4, "little")
    return crc32(bytes(stream))


# Selector model

class Selection:
    def __init__(self, sequence, worst_lag, worst_at, uses):
        self.sequence = sequence
        self.worst_lag = worst_lag
        self.worst_at = worst_at
        self.uses = uses


def select(table):
    """The entry of every frame position (None where the intermediate is excluded), the worst
    lag in periods, and where it falls. Asserts the selector's facts on the way."""
    nodes, frame, weights = table.nodes, table.frame, table.weights
    total = table.uses
    plan = plan_of(table)
    uses = [plan[s]["uses"] for s in range(STRATA)]
    credit = [0] * STRATA
    pointer = [0] * STRATA
    rounds = [0] * STRATA
    second = [False] * STRATA
    picks = [0] * STRATA
    used = [0] * table.entries
    extra_rounds = [[] for _ in range(table.entries)]
    sequence = []
    worst_lag, worst_at = Fraction(0), None

    for position in range(frame):
        if (-position) % nodes in table.excluded:
            sequence.append(None)
            continue
        for s in range(STRATA):
            credit[s] += uses[s]
        best = max(range(STRATA), key=lambda s: (credit[s], s))
        credit[best] -= total
        assert plan[best]["count"], f"empty stratum {best} picked at position {position}"
        assert all(-2 * total < credit[s] < 2 * total and -2 * total < credit[s] + uses[s]
                   < 2 * total for s in range(STRATA)), f"credit out of bounds at {position}"
        picks[best] += 1
        h = plan[best]["start"] + pointer[best]
        sequence.append(h)

        # Lag of this use against its ideal slot j T_b / w_h
        lag = abs(Fraction(position * weights[h], frame) - used[h])
        if lag > worst_lag:
            worst_lag, worst_at = lag, (h, used[h], position)
        used[h] += 1

        # Second use or advance
        e = weights[h] - (1 << best)
        assert 0 <= e <= 1 << best
        if second[best]:
            second[best] = False
            advance = True
        elif extra_use(weights[h], best, rounds[best]):
            second[best] = True
            extra_rounds[h].append(rounds[best])
            advance = False
        else:
            advance = True
        if advance:
            pointer[best] += 1
            if pointer[best] == plan[best]["count"]:
                pointer[best] = 0
                rounds[best] = (rounds[best] + 1) % (1 << best)

    # Facts of the specification
    for h, weight in enumerate(weights):
        assert used[h] == weight, f"entry {h} used {used[h]} times, weight {weight}"
        s = stratum(weight)
        e = weight - (1 << s)
        want = [r for r in range(1 << s) if ((r + 1) * e) >> s > (r * e) >> s]
        assert extra_rounds[h] == want, f"entry {h} has its second uses in other rounds"
    for s in range(STRATA):
        assert picks[s] == uses[s], f"stratum {s} picked {picks[s]} times, U_s = {uses[s]}"
        assert credit[s] == 0, f"stratum {s} ends the frame with credit {credit[s]}"
        assert pointer[s] == 0 and rounds[s] == 0 and not second[s], \
            f"stratum {s} ends the frame mid-round"
    return Selection(sequence, worst_lag, worst_at, used)


def expand(table, sequence):
    """Each node's output per frame position, as the frame schedules list them (None = no match)."""
    return [[None if h is None or not table.rows[node][h][0] else table.rows[node][h][1]
             for h in sequence] for node in range(table.nodes)]


# Files

def base_name(nodes, frame, kind, excluded, seed=None):
    name = f"n{nodes}_t{frame}_bvn_{kind}"
    if seed is not None:
        name += f"_s{seed}"
    if excluded:
        name += "_x" + "_".join(str(j) for j in sorted(excluded))
    return name


def write_table(path, header, table):
    with open(path, "w") as out:
        out.write(f"// {header}\n")
        out.write(f"// H = {table.entries}, T_b = {table.frame}, W = {table.uses}, "
                  f"X = {table.mask():08x}, signature {signature(table):08x}\n")
        for node in range(table.nodes):
            out.write(f"// node {node}\n")
            words = [f"{w:08x}" for w in table.words(node)]
            for start in range(0, len(words), 8):
                out.write(" ".join(words[start:start + 8]) + "\n")


def write_expect(path, header, table, selection, node):
    """Words for the selector's unit test: summary, plan per stratum, then the entry per position
    (0x400 where the intermediate is excluded)."""
    plan = plan_of(table)
    lag_milli = int(selection.worst_lag * 1000 + Fraction(999, 1000))
    with open(path, "w") as out:
        out.write(f"// {header}\n")
        out.write("// H, T_b, W, X, signature, node, worst lag in 1/1000 periods (rounded up)\n")
        out.write(f"{table.entries:08x} {table.frame:08x} {table.uses:08x} {table.mask():08x} "
                  f"{signature(table):08x} {node:08x} {lag_milli:08x}\n")
        out.write("// per stratum: start, count, uses, fetch pointer, fetch round, "
                  "visits 0 to 3 as {valid, out, extra}\n")
        for s in range(STRATA):
            entry = plan[s]
            words = [entry["start"], entry["count"], entry["uses"]]
            if entry["count"]:
                words += [entry["fetch_ptr"], entry["fetch_round"]]
                for h, round_number in entry["prime"]:
                    valid, output = table.rows[node][h]
                    extra = extra_use(table.weights[h], s, round_number)
                    words.append((int(valid) << 6) | (output << 1) | int(extra))
            else:
                words += [0] * (2 + PRIME)
            out.write(" ".join(f"{w:08x}" for w in words) + "\n")
        out.write("// entry per frame position\n")
        codes = [EXCLUDED_WORD if h is None else h for h in selection.sequence]
        for start in range(0, len(codes), 16):
            out.write(" ".join(f"{c:03x}" for c in codes[start:start + 16]) + "\n")


def write_schedule(sched_path, psi_path, header, table, psi, outputs):
    width = max(3, len(f"{max(max(row) for row in psi):x}"))
    with open(sched_path, "w") as out:
        out.write(f"// {header}\n")
        for node in range(table.nodes):
            out.write(f"// node {node}\n")
            words = ["00" if k is None else f"{0x20 | k:02x}" for k in outputs[node]]
            for start in range(0, len(words), 16):
                out.write(" ".join(words[start:start + 16]) + "\n")
    with open(psi_path, "w") as out:
        out.write(f"// {header}\n")
        for row in psi:
            out.write(" ".join(f"{x:0{width}x}" for x in row) + "\n")


def parse_psi(text, nodes):
    rows = [[int(x) for x in row.split(",")] for row in text.split(";")]
    if len(rows) != nodes or any(len(row) != nodes for row in rows):
        raise BvnError(f"--psi must be {nodes} rows of {nodes} numbers")
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--nodes", type=int, required=True)
    parser.add_argument("--frame", type=int, required=True, help="BvN frame T_b in slots")
    parser.add_argument("--pattern", choices=("uniform", "diagonal", "random"),
                        help="decompose this rate pattern")
    parser.add_argument("--psi", help="decompose this Psi, rows split by ';', e.g. '40,50;10,40'")
    parser.add_argument("--table", choices=("skewed", "full", "h1024", "random"),
                        help="a table of this shape, made without a decomposition")
    parser.add_argument("--load", default="0.9", help="load as a decimal or a fraction")
    parser.add_argument("--exclude", default="",
                        help="nodes left out as input, output and intermediate, e.g. 5 or 3,17")
    parser.add_argument("--seed", type=int, default=None)
    parser.add_argument("--entries", type=int, default=None,
                        help="entry limit of the build; 64 at N = 4, 128 at N = 8, else 1,024")
    parser.add_argument("--node", type=int, default=0, help="node of the unit test's table")
    parser.add_argument("--schedule", action="store_true",
                        help="also write the expanded schedule and Psi of the top-level tests")
    parser.add_argument("--out", help="folder for the files; without it only the report")
    args = parser.parse_args()

    nodes, frame = args.nodes, args.frame
    limit = args.entries or BUILD_ENTRIES.get(nodes, DEFAULT_ENTRIES)
    excluded = frozenset(int(j) for j in args.exclude.split(",") if j)
    command = "generated by python3 dv/sched/lbs_bvn.py " + " ".join(sys.argv[1:])
    try:
        if sum(x is not None for x in (args.pattern, args.psi, args.table)) != 1:
            raise BvnError("give one of --pattern, --psi and --table")
        if any(j < 0 or j >= nodes for j in excluded):
            raise BvnError("an excluded node is not below N")
        if args.table:
            if args.seed is None:
                raise BvnError("a --table shape needs a --seed")
            table = synthetic_table(nodes, frame, excluded, args.table, args.seed, limit)
            # The rates it serves stand for Psi in the expanded schedule
            psi = table.served()
            kind, seed = "table_" + args.table, args.seed
        else:
            if args.psi:
                psi = parse_psi(args.psi, nodes)
                kind, seed = "psi", None
            else:
                psi = quantized_psi(nodes, frame, args.pattern, Fraction(args.load), excluded,
                                    args.seed)
                kind = args.pattern
                seed = args.seed if args.pattern == "random" else None
            table = build_table(nodes, frame, excluded, psi, limit)
        selection = select(table)
    except BvnError as exc:
        print(f"lbs_bvn: {exc}", file=sys.stderr)
        return 1

    h, use, position = selection.worst_at or (0, 0, 0)
    print(f"{base_name(nodes, frame, kind, excluded, seed)}: H = {table.entries}, "
          f"W = {table.uses}, signature {signature(table):08x}, worst lag "
          f"{float(selection.worst_lag):.3f} periods (entry {h}, weight {table.weights[h]}, "
          f"use {use} at position {position})")
    if args.out:
        os.makedirs(args.out, exist_ok=True)
        name = base_name(nodes, frame, kind, excluded, seed)
        write_table(os.path.join(args.out, f"tbl_{name}.hex"), command, table)
        write_expect(os.path.join(args.out, f"seq_{name}.hex"), command, table, selection,
                     args.node)
        if args.schedule:
            write_schedule(os.path.join(args.out, f"sched_{name}.hex"),
                           os.path.join(args.out, f"psi_{name}.hex"), command, table, psi,
                           expand(table, selection.sequence))
    return 0


if __name__ == "__main__":
    sys.exit(main())
