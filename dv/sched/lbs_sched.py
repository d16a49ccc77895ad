#!/usr/bin/env python3
"""Frame schedules from the edge-colouring decomposition of Psi = Lambda * T."""

import argparse
import os
import random
import sys
from collections import deque
from fractions import Fraction


# Rate matrices

def ring_of(nodes, exclude):
    return [n for n in range(nodes) if n != exclude]


def rate_matrix(pattern, members, load):
    """Lambda over the member nodes, indexed by position in the member list."""
    count = len(members)
    rate = [[Fraction(0)] * count for _ in range(count)]
    for i in range(count):
        if pattern == "uniform":
            for k in range(count):
                rate[i][k] = load / count
        elif pattern == "diagonal":
            rate[i][i] = load * 3 / 4
            rate[i][(i + 1) % count] += load / 4
        else:
            raise ValueError(f"unknown pattern {pattern}")
    return rate


def max_flow_rounding(floor_psi, frac, row_need, col_need):
    """0/1 matrix on entries with a fractional part, with the given row and column sums."""
    count = len(frac)
    source = 2 * count
    sink = source + 1
    capacity = {}
    adjacency = [[] for _ in range(2 * count + 2)]

    def add_edge(u, v, cap):
        if (u, v) not in capacity:
            adjacency[u].append(v)
            adjacency[v].append(u)
            capacity[(v, u)] = capacity.get((v, u), 0)
        capacity[(u, v)] = capacity.get((u, v), 0) + cap

    for i in range(count):
        add_edge(source, i, row_need[i])
        add_edge(count + i, sink, col_need[i])
    # Larger remainders first, so they win when there is a choice
    candidates = [(frac[i][k], i, k) for i in range(count) for k in range(count) if frac[i][k] > 0]
    candidates.sort(key=lambda c: (-c[0], c[1], c[2]))
    for _, i, k in candidates:
        add_edge(i, count + k, 1)

    flow = 0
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
        v = sink
        while parent[v] is not None:
            u = parent[v]
            capacity[(u, v)] -= 1
            capacity[(v, u)] += 1
            v = u
        flow += 1

    if flow != sum(row_need):
        raise RuntimeError("no rounding keeps every row and column at its floor sum")
    extra = [[0] * count for _ in range(count)]
    for _, i, k in candidates:
        if capacity[(count + k, i)] > 0:
            extra[i][k] = 1
    return [[floor_psi[i][k] + extra[i][k] for k in range(count)] for i in range(count)]


def controlled_rounding(scaled):
    """Round every entry down or up so that every row and column sum is the floor of its own
    exact sum. The floors never exceed the frame, so the result stays admissible."""
    count = len(scaled)
    floor_psi = [[int(x) for x in row] for row in scaled]
    frac = [[scaled[i][k] - floor_psi[i][k] for k in range(count)] for i in range(count)]
    row_need = [int(sum(scaled[i])) - sum(floor_psi[i]) for i in range(count)]
    col_need = [
        int(sum(scaled[i][k] for i in range(count))) - sum(floor_psi[i][k] for i in range(count))
        for k in range(count)
    ]
    while sum(row_need) > sum(col_need):
        row_need[row_need.index(max(row_need))] -= 1
    while sum(col_need) > sum(row_need):
        col_need[col_need.index(max(col_need))] -= 1
    return max_flow_rounding(floor_psi, frac, row_need, col_need)


# Edge colouring of a regular bipartite multigraph

def pad_to_regular(psi, degree):
    """Dummy edges that bring every row and column sum up to the degree (north-west corner)."""
    count = len(psi)
    row_left = [degree - sum(psi[i]) for i in range(count)]
    col_left = [degree - sum(psi[i][k] for i in range(count)) for k in range(count)]
    if min(row_left + col_left) < 0:
        raise RuntimeError("a row or column of Psi exceeds the frame")
    pad = [[0] * count for _ in range(count)]
    for i in range(count):
        for k in range(count):
            add = min(row_left[i], col_left[k])
            pad[i][k] = add
            row_left[i] -= add
            col_left[k] -= add
    assert not any(row_left) and not any(col_left)
    return pad


def perfect_matching(support):
    """Hopcroft-Karp on a bipartite graph given as a boolean matrix; returns col per row."""
    count = len(support)
    infinity = count + 1
    match_row = [-1] * count
    match_col = [-1] * count
    neighbours = [[k for k in range(count) if support[i][k]] for i in range(count)]

    def bfs():
        dist = [infinity] * count
        queue = deque()
        for i in range(count):
            if match_row[i] < 0:
                dist[i] = 0
                queue.append(i)
        found = False
        while queue:
            i = queue.popleft()
            for k in neighbours[i]:
                j = match_col[k]
                if j < 0:
                    found = True
                elif dist[j] == infinity:
                    dist[j] = dist[i] + 1
                    queue.append(j)
        return found, dist

    def dfs(i, dist):
        for k in neighbours[i]:
            j = match_col[k]
            if j < 0 or (dist[j] == dist[i] + 1 and dfs(j, dist)):
                match_row[i] = k
                match_col[k] = i
                return True
        dist[i] = infinity
        return False

    while True:
        found, dist = bfs()
        if not found:
            break
        for i in range(count):
            if match_row[i] < 0:
                dfs(i, dist)
    if min(match_row) < 0:
        raise RuntimeError("regular bipartite multigraph without a perfect matching")
    return match_row


def euler_split(real, pad):
    """Split an even-degree regular multigraph into two halves of equal degree."""
    count = len(real)
    halves = []
    for _ in range(2):
        halves.append(([[r // 2 for r in row] for row in real], [[p // 2 for p in row] for row in pad]))

    # The odd leftovers form a graph of even degrees: alternate along its Euler circuits
    edges = []
    adjacency = [[] for _ in range(2 * count)]
    for i in range(count):
        for k in range(count):
            for kind, matrix in ((0, real), (1, pad)):
                if matrix[i][k] % 2:
                    index = len(edges)
                    edges.append((i, k, kind))
                    adjacency[i].append(index)
                    adjacency[count + k].append(index)
    used = [False] * len(edges)
    cursor = [0] * (2 * count)
    for start in range(2 * count):
        stack = [(start, -1)]
        circuit = []
        while stack:
            vertex, via = stack[-1]
            while cursor[vertex] < len(adjacency[vertex]) and used[adjacency[vertex][cursor[vertex]]]:
                cursor[vertex] += 1
            if cursor[vertex] < len(adjacency[vertex]):
                index = adjacency[vertex][cursor[vertex]]
                used[index] = True
                i, k, _ = edges[index]
                other = count + k if vertex == i else i
                stack.append((other, index))
            else:
                stack.pop()
                if via >= 0:
                    circuit.append(via)
        assert len(circuit) % 2 == 0
        for position, index in enumerate(circuit):
            i, k, kind = edges[index]
            halves[position % 2][kind][i][k] += 1
    return halves


def edge_colour(real, pad, degree):
    """T matchings of a T-regular multigraph; each lists per row (col, is_real)."""
    if degree == 0:
        return []
    count = len(real)
    if degree % 2:
        support = [[real[i][k] + pad[i][k] > 0 for k in range(count)] for i in range(count)]
        match = perfect_matching(support)
        real = [row[:] for row in real]
        pad = [row[:] for row in pad]
        colour = []
        for i, k in enumerate(match):
            if real[i][k]:
                real[i][k] -= 1
                colour.append((k, True))
            else:
                pad[i][k] -= 1
                colour.append((k, False))
        return [colour] + edge_colour(real, pad, degree - 1)
    (real_a, pad_a), (real_b, pad_b) = euler_split(real, pad)
    return edge_colour(real_a, pad_a, degree // 2) + edge_colour(real_b, pad_b, degree // 2)


# Frame schedule

def build_schedule(nodes, frame, pattern, load, exclude, seed):
    if frame % nodes:
        raise ValueError("the frame must be a multiple of N")
    members = ring_of(nodes, exclude)
    if exclude is None:
        positions = list(range(frame))
    else:
        positions = [p for p in range(frame) if (-p) % nodes != exclude]
    usable = len(positions)

    rate = rate_matrix(pattern, members, load)
    psi_local = controlled_rounding([[x * usable for x in row] for row in rate])
    pad = pad_to_regular(psi_local, usable)
    colours = edge_colour(psi_local, pad, usable)
    assert len(colours) == usable

    # Any order of the matchings covers Psi. A seeded shuffle mixes the parities of the frame
    # positions, which the colouring tends to group, so that every (input, output, slot parity)
    # combination turns up, the cut-through case among them.
    if seed is not None:
        random.Random(seed).shuffle(colours)

    table = [[None] * frame for _ in range(nodes)]
    for position, colour in zip(positions, colours):
        for row, (col, is_real) in enumerate(colour):
            if is_real:
                table[members[row]][position] = members[col]
    psi = [[0] * nodes for _ in range(nodes)]
    for a, i in enumerate(members):
        for b, k in enumerate(members):
            psi[i][k] = psi_local[a][b]
    return psi, table


def base_name(nodes, frame, pattern, exclude):
    name = f"n{nodes}_t{frame}_{pattern}"
    if exclude is not None:
        name += f"_x{exclude}"
    return name


def write_files(out_dir, command, nodes, frame, pattern, exclude, psi, table):
    name = base_name(nodes, frame, pattern, exclude)
    sched_path = os.path.join(out_dir, f"sched_{name}.hex")
    with open(sched_path, "w") as out:
        out.write(f"// {command}\n")
        for node in range(nodes):
            out.write(f"// node {node}\n")
            words = ["00" if k is None else f"{0x20 | k:02x}" for k in table[node]]
            for start in range(0, frame, 16):
                out.write(" ".join(words[start:start + 16]) + "\n")
    psi_path = os.path.join(out_dir, f"psi_{name}.hex")
    with open(psi_path, "w") as out:
        out.write(f"// {command}\n")
        for row in psi:
            out.write(" ".join(f"{x:03x}" for x in row) + "\n")
    return sched_path, psi_path


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--nodes", type=int, required=True)
    parser.add_argument("--frame", type=int, required=True)
    parser.add_argument("--pattern", choices=("uniform", "diagonal"), required=True)
    parser.add_argument("--load", default="0.9", help="load as a decimal or a fraction")
    parser.add_argument("--exclude", type=int, default=None,
                        help="node left out as input, output and intermediate")
    parser.add_argument("--seed", type=int, default=None,
                        help="shuffle the order of the matchings with this seed")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    load = Fraction(args.load)
    command = "python3 dv/sched/lbs_sched.py " + " ".join(sys.argv[1:])
    psi, table = build_schedule(args.nodes, args.frame, args.pattern, load, args.exclude, args.seed)
    os.makedirs(args.out, exist_ok=True)
    for path in write_files(args.out, command, args.nodes, args.frame, args.pattern, args.exclude,
                            psi, table):
        print(path)


if __name__ == "__main__":
    main()
