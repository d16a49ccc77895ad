#!/usr/bin/env python3
"""CIOQ mode reference model: a fabric of N nodes, each with its own copy of the replicated
scheduler, and the unit test's vectors of lbs_cioq_sched for one of them."""

import argparse
import filecmp
import os
import random
import sys
import tempfile
from collections import deque

WINDOW_LEAD = 6
LAMBDA_MAX = 6
LIST_LAG = LAMBDA_MAX + 6
DECIDE_SLOTS = 8
SLICE = 8
MISS_NONE = 62
MISS_MANY = 63
COUNT_MAX = 255
DELAY_ALLOWANCE_SLOTS = 16  # the 32 cycles of the single-cell delay bound
LAUNCH_LEAD = 6  # L
CUT_THROUGH = 1  # M
ACCEPT_SLOTS = 2  # R, from arrival at the output to acceptance by reassembly
CELL_CNT_MAX = (1 << 17) - 1
SIG_POLY = 0x1021
SUPPORTED_NODES = (4, 8, 16, 32)

WAITING = 0
HOLDING = 1
VOTER = 2
STATE_NAMES = ("waiting", "holding", "voter")


class ModelError(Exception):
    pass


def ceil_div(a, b):
    return -(-a // b)


def apply_rounds(nodes):
    return 3 + ceil_div(WINDOW_LEAD + LIST_LAG + LAMBDA_MAX + DECIDE_SLOTS, nodes)


def slices(nodes):
    return ceil_div(nodes, SLICE)


def slice_rounds(nodes):
    return max(slices(nodes), apply_rounds(nodes))


def count_window(slot, nodes):
    """Round r of the count window C(r) that holds a transmit slot."""
    return (slot - WINDOW_LEAD) // nodes - 1


def list_window(slot, nodes):
    """Round r of the list window L(r) that holds a transmit slot."""
    return (slot - WINDOW_LEAD - LIST_LAG) // nodes - 2


def count_window_start(r, nodes):
    return (r + 1) * nodes + WINDOW_LEAD


def list_window_start(r, nodes):
    return (r + 2) * nodes + WINDOW_LEAD + LIST_LAG


# Signature

def _crc6_table():
    table = []
    for chunk in range(64):
        crc = chunk << 10
        for _ in range(6):
            crc = ((crc << 1) ^ SIG_POLY) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
        table.append(crc)
    return table


CRC6 = _crc6_table()


def crc16_bits(crc, value, width):
    for bit in range(width - 1, -1, -1):
        feedback = ((crc >> 15) ^ (value >> bit)) & 1
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= SIG_POLY
    return crc


def sig_update(crc, grants):
    """Six bits per input, g then the five bits of o, most significant first."""
    for out in grants:
        chunk = 0 if out is None else 0x20 | out
        crc = ((crc << 6) & 0xFFFF) ^ CRC6[((crc >> 10) ^ chunk) & 0x3F]
    return crc


# Matching

def wavefront(req_rows, t, nodes):
    """Wrapped wavefront with starting diagonal t mod N; returns the granted output per input."""
    diagonal = t % nodes
    grants = [None] * nodes
    out_taken = 0
    for step in range(nodes):
        for i in range(nodes):
            if grants[i] is not None:
                continue
            k = (i + diagonal + step) % nodes
            if (req_rows[i] >> k) & 1 and not (out_taken >> k) & 1:
                grants[i] = k
                out_taken |= 1 << k
    return grants


def matching_error(req_rows, grants, nodes):
    """None when the grants are a matching, all on requests, and maximal over the requests."""
    seen = set()
    for i, k in enumerate(grants):
        if k is None:
            continue
        if not (req_rows[i] >> k) & 1:
            return f"input {i} granted output {k} without a request"
        if k in seen:
            return f"output {k} granted twice"
        seen.add(k)
    for i in range(nodes):
        if grants[i] is not None:
            continue
        for k in range(nodes):
            if (req_rows[i] >> k) & 1 and k not in seen:
                return f"pair ({i}, {k}) requests with input and output free"
    return None


# Request blocks

class Block:
    __slots__ = ("counts", "sig", "missed", "voter")

    def __init__(self, counts, sig, missed, voter):
        self.counts = counts
        self.sig = sig
        self.missed = missed
        self.voter = voter

    def pack(self):
        """lbs_cioq_block_t: sig, present, voter, missed, count[7..0]."""
        word = self.sig << 72 | 1 << 71 | int(self.voter) << 70 | self.missed << 64
        for b, count in enumerate(self.counts):
            word |= count << (8 * b)
        return word


# Frames

class Frame:
    def __init__(self, start, length, active, excluded):
        self.start = start
        self.length = length
        self.active = active
        self.excluded = frozenset(excluded) if active else frozenset()

    @property
    def end(self):
        return self.start + self.length


class Frames:
    def __init__(self, frames):
        self.frames = frames

    def of(self, slot):
        for frame in self.frames:
            if frame.start <= slot < frame.end:
                return frame
        raise ModelError(f"slot {slot} lies in no frame")

    def is_start(self, slot):
        return any(frame.start == slot for frame in self.frames)

    def next_start(self, slot):
        """The first frame start at or after slot."""
        return min(frame.start for frame in self.frames if frame.start >= slot)


# One node's scheduler

class Node:
    def __init__(self, ident, fabric):
        self.id = ident
        self.fabric = fabric
        self.n = fabric.n
        self.A = fabric.A
        self.K = fabric.K
        self.in_service = False
        self.host_up = False
        self.queues = [deque() for _ in range(self.n)]
        self.reset()

    def reset(self):
        n = self.n
        self.state = WAITING
        self.held = 0
        self.round_state = {}
        self.pending = {}
        self.count = [[0] * n for _ in range(n)]
        self.since = [[0] * n for _ in range(n)]
        self.req_rows = [0] * n
        self.captures = {}
        self.sigs = {}
        self.sig_known = {}
        self.crc = 0xFFFF
        self.crc_round = None
        self.crc_complete = False
        self.rx_counts = {}
        self.rx_lists = {}
        self.missed_lists = {}
        self.applied = {}
        self.first_match = None

    def start(self, slot, kind="service"):
        """Enter service, or have the bit take effect again, at transmit slot slot: waiting,
        with steps from match slot slot + 3."""
        self.reset()
        self.in_service = True
        self.host_up = True
        self.first_match = slot + 3
        self.start_slot = slot
        self.entry = kind
        # the first cells sent in service, data or status, are those of slot + 3, and each
        # carries a block
        self.tx_from = slot + 3
        # after the bit comes back the counts are only known again from the next frame start
        self.compare_from = self.first_match
        if kind == "bit":
            self.compare_from = self.fabric.frames.next_start(self.first_match)

    def stop(self, host=False):
        """Leave service (host) or have the bit drop: waiting, no blocks, no counts."""
        self.in_service = False
        self.state = WAITING
        if host:
            self.host_up = False

    def voter_for(self, r):
        return self.round_state.get(r, WAITING) == VOTER

    # Counts and requests

    def set_count(self, i, k, value):
        self.count[i][k] = value
        if value > 0:
            self.req_rows[i] |= 1 << k
        else:
            self.req_rows[i] &= ~(1 << k)

    def clear_counts(self):
        n = self.n
        for i in range(n):
            for k in range(n):
                self.count[i][k] = 0
                self.since[i][k] = 0
            self.req_rows[i] = 0

    def slice_dsts(self, r):
        base = SLICE * (r % self.K)
        return [k for k in range(base, base + SLICE) if k < self.n]

    def match(self, t):
        """Match slot t: frame clear, apply, requests, the wavefront, grants and signature."""
        n = self.n
        frames = self.fabric.frames
        frame = frames.of(t)
        if t == frame.start:
            self.clear_counts()
        if t % n == 0:
            r_apply = t // n - self.A
            applied = self.applied.pop(r_apply, None)
            if applied is not None:
                for k in self.slice_dsts(r_apply):
                    for i in range(n):
                        self.set_count(i, k, max(0, applied[i][k] - self.since[i][k]))
            # the capture of the round just ended counts grants from here on
            for k in self.slice_dsts(t // n - 1):
                for i in range(n):
                    self.since[i][k] = 0
            self.apply_state(r_apply, t == frame.start)
            self.round_state[t // n] = self.state

        excluded = frame.excluded
        if self.fabric.empty_slot(t):
            req = [0] * n
        elif excluded:
            mask = 0
            for x in excluded:
                mask |= 1 << x
            req = [0 if i in excluded else row & ~mask for i, row in enumerate(self.req_rows)]
        else:
            req = list(self.req_rows)
        grants = self.fabric.matching(req, t)
        for i, k in enumerate(grants):
            if k is not None:
                self.set_count(i, k, self.count[i][k] - 1)
                self.since[i][k] += 1

        r = t // n
        if self.crc_round != r:
            self.crc_round = r
            self.crc = 0xFFFF
            self.crc_complete = t == r * n
        self.crc = sig_update(self.crc, grants)
        if t % n == n - 1:
            self.sigs[r] = self.crc
            self.sig_known[r] = self.crc_complete
        return req, grants

    # Input side

    def serve(self, t, grants):
        """Dequeue for match slot t when the grant is launched and not masked."""
        k = grants[self.id]
        if k is None:
            return None
        frame = self.fabric.frames.of(t)
        if not frame.active or not self.voter_for(t // self.n):
            return None
        if self.fabric.masked(self.id, k, t):
            return None
        queue = self.queues[k]
        if queue and queue[0] <= t - 2:
            self.fabric.served(self.id, k, queue.popleft(), t)
            return k
        self.fabric.empty_grants[self.id] += 1
        return None

    def capture(self, slot):
        """Q_i(r) of round r in the odd cycle of transmit slot (r + 1)N - 1."""
        n = self.n
        r = slot // n
        excluded = self.fabric.frames.of(r * n).excluded
        voter = self.voter_for(r)
        counts = [0] * SLICE
        for b, k in enumerate(range(SLICE * (r % self.K), SLICE * (r % self.K) + SLICE)):
            if k >= n or not voter or k in excluded or self.fabric.down(self.id, k, slot):
                continue
            counts[b] = min(COUNT_MAX, sum(1 for a in self.queues[k] if a <= slot - 1))
        self.captures[r] = counts

    # Blocks

    def block_for(self, slot):
        n = self.n
        r_count = count_window(slot, n)
        r_list = list_window(slot, n)
        counts = self.captures.get(r_count, [0] * SLICE)
        sig = self.sigs.get(r_count, 0xFFFF)
        early = self.start_slot > count_window_start(r_list, n)
        missed = self.missed_lists.get(r_list, MISS_MANY if early else MISS_NONE)
        return Block(list(counts), sig, missed, self.voter_for(r_list))

    def receive(self, slot, src, block):
        """Only a sender's first part of each window counts."""
        n = self.n
        self.rx_counts.setdefault(count_window(slot, n), {}).setdefault(
            src, (block.counts, block.sig))
        self.rx_lists.setdefault(list_window(slot, n), {}).setdefault(
            src, (block.missed, block.voter))

    def close_window(self, r):
        """End of C(r): the missed list and the missed counter."""
        if self.start_slot > count_window_start(r, self.n):
            self.missed_lists[r] = MISS_MANY
            return 0
        excluded = self.fabric.frames.of(r * self.n).excluded
        got = self.rx_counts.get(r, {})
        missing = [i for i in range(self.n)
                   if i != self.id and i not in excluded and i not in got]
        if not missing:
            self.missed_lists[r] = MISS_NONE
        elif len(missing) == 1:
            self.missed_lists[r] = missing[0]
        else:
            self.missed_lists[r] = MISS_MANY
        return len(missing)

    def decide(self, r):
        """Decision point D(r): the agreement on the captures of round r, and what its apply
        point will act on."""
        n = self.n
        excluded = self.fabric.frames.of(r * n).excluded
        got_counts = dict(self.rx_counts.get(r, {}))
        got_counts[self.id] = (self.captures.get(r, [0] * SLICE), self.sigs.get(r, 0xFFFF))
        got_lists = dict(self.rx_lists.get(r, {}))
        got_lists[self.id] = (self.missed_lists.get(r, MISS_NONE), self.voter_for(r))
        lists = [got_lists[i] for i in sorted(got_lists) if i not in excluded]
        voting = [entry for entry in lists if entry[1]]
        if not voting:
            voting = lists
        vetoed = set()
        for missed, _ in voting:
            if missed == MISS_MANY:
                vetoed = set(range(n))
                break
            if missed < n:
                vetoed.add(missed)

        applied = [[0] * n for _ in range(n)]
        dsts = self.slice_dsts(r)
        for i, (counts, _) in got_counts.items():
            if i in excluded or i in vetoed:
                continue
            for b, k in enumerate(range(SLICE * (r % self.K), SLICE * (r % self.K) + SLICE)):
                if k in dsts:
                    applied[i][k] = counts[b]
        self.applied[r] = applied
        vetoed_rows = sum(1 for i in got_counts if i not in excluded and i in vetoed)

        own_sig = self.sigs.get(r, 0xFFFF)
        h = m = 0
        for i, (_, sig) in got_counts.items():
            if i == self.id or i in excluded:
                continue
            if i in got_lists and got_lists[i][1]:
                h += 1
                if sig != own_sig:
                    m += 1

        held = all(i == self.id or i in excluded or i in vetoed or i in got_counts
                   for i in range(n))
        self.pending[r] = (held, h, m)
        sig_events = m if self.state == VOTER else 0
        return {"vetoed": vetoed_rows, "sig": sig_events, "h": h, "m": m, "held": held,
                "vetoed_set": vetoed}

    def apply_state(self, r, frame_start):
        """Apply point of round r: act on what D(r) found. A round without a decision (the
        node was not in service at D(r)) was not held."""
        held, h, m = self.pending.pop(r, (False, 0, 0))
        before = state = self.state
        out_of_step = 0
        if state == VOTER:
            if 2 * m > h:
                state = WAITING
                out_of_step = 1
        else:
            if state == WAITING and frame_start:
                state = HOLDING
            if state == HOLDING:
                if frame_start:
                    self.held = 0
                if not held:
                    state = WAITING
                else:
                    self.held += 1
                    if self.held >= self.K + self.A and 2 * m <= h:
                        state = VOTER
        self.state = state
        if out_of_step:
            self.fabric.out_of_step(self, r)
        if self.id == self.fabric.sc.dut:
            self.fabric.trace.apply(r, before, state, out_of_step, frame_start)

    def prune(self, slot):
        r_old = slot // self.n - 3 * self.A - 8
        for store in (self.rx_counts, self.rx_lists, self.missed_lists, self.captures,
                      self.sigs, self.sig_known):
            for r in [r for r in store if r < r_old]:
                del store[r]


# The fabric

class Scenario:
    """A run of the fabric and its faults; slots count from the run's first frame start."""

    def __init__(self, name, nodes, dut=0, lam=1, seed=1, load=0.9, pattern="uniform",
                 rounds=40, frame_rounds=64, frames=None, note=""):
        self.name = name
        self.n = nodes
        self.dut = dut
        self.lam = lam
        self.seed = seed
        self.load = load
        self.pattern = pattern
        self.rounds = rounds
        self.frame_rounds = frame_rounds
        self.frames = frames  # list of (rounds, active, excluded) from the run's first frame
        self.note = note
        self.lost = set()  # (sender, receiver, slot)
        self.loss_rate = 0.0
        self.loss_receivers = None
        self.loss_from = 0
        self.deaths = {}
        self.resets = {}
        self.corrupt = []
        self.backlog = []
        self.traffic = True
        self.expect_split = set()
        self.lose_count_parts = []  # (sender, receiver, round)
        self.lose_list_parts = []  # (sender, receiver, round)
        self.veto_split = []  # (node, round): a double fault against that node in that round
        self.expect_every_slot = None  # (i, k): granted in every slot once applied
        self.bit_off = {}  # node -> (round the bit drops, round it takes effect again)
        self.light = []  # (i, k, slot): single cells, each delivered within the delay bound
        self.expect_out_of_step_at_start = False  # the unit leaves the voters at a frame start
        self.expect_holding_crossing = False  # the unit holds over a frame start
        self.repeats = None  # (first, last round): a second block to the unit in its own slots


class Fabric:
    def __init__(self, scenario):
        sc = scenario
        self.sc = sc
        self.n = n = sc.n
        self.A = apply_rounds(n)
        self.K = slice_rounds(n)
        # the nodes enter service in time to hold the round applied at the first frame start
        self.pre_rounds = self.A - 1
        self.rng = random.Random(sc.seed)
        self.frame_len = sc.frame_rounds * n
        # the run's first frame starts at slot 2^32, and A - 1 rounds of the frame before it come
        # first
        self.first_frame = 1 << 32
        frames = [Frame(self.first_frame - self.frame_len, self.frame_len, True, ())]
        start = self.first_frame
        for rounds, active, excluded in (sc.frames or [(sc.frame_rounds, True, ())]):
            frames.append(Frame(start, rounds * n, active, excluded))
            start += rounds * n
        while start < self.first_frame + (sc.rounds + 4 * self.A) * n:
            last = frames[-1]
            frames.append(Frame(start, last.length, last.active, last.excluded))
            start += last.length
        self.frames = Frames(frames)
        self.start_slot = self.first_frame - self.pre_rounds * n
        self.end_slot = self.first_frame + sc.rounds * n
        self.nodes = [Node(i, self) for i in range(n)]
        self.cache = {}
        self.empty_grants = [0] * n
        self.down_spans = {}  # (holder, peer) -> list of (from, to)
        self.dead = {}
        for p, slot in sc.deaths.items():
            self.dead[p] = (slot, None)
        for p, (stop, back) in sc.resets.items():
            self.dead[p] = (stop, back)
        timeout = 2 * n + 2
        for p, (stop, back) in self.dead.items():
            for holder in range(n):
                if holder != p:
                    until = None if back is None else back + n
                    self.down_spans.setdefault((holder, p), []).append((stop + timeout, until))
        self.rates = self.rate_matrix()
        self.trace = DutTrace(self)
        self.split_seen = {}
        self.out_of_step_nodes = {}
        self.grant_runs = 0
        self.checks = {"matchings": 0, "maximal": 0, "agree": 0, "light": 0}
        self.bit_spans = {p: (self.round_slot(off), self.round_slot(on))
                          for p, (off, on) in sc.bit_off.items()}
        self.light_cells = []  # (i, k, append slot, match slot served)
        self.worst_light = 0
        # scenario rounds count from the run's first frame start
        self.lost = set(sc.lost)
        base_round = self.first_frame // n
        for sender, receiver, r in sc.lose_count_parts:
            first = count_window_start(base_round + r, n)
            self.lost.add((sender, receiver, self.window_slot(sender, receiver, first)))
        for sender, receiver, r in sc.lose_list_parts:
            first = list_window_start(base_round + r, n)
            self.lost.add((sender, receiver, self.window_slot(sender, receiver, first)))
        self.repeat_rng = random.Random(sc.seed + 1000)
        self.changed_parts = {}  # (sender, slot) -> the parts of the cell to the unit to change

    def out_of_step(self, node, r):
        self.out_of_step_nodes.setdefault(node.id, []).append(r)

    def delivery_offset(self, k):
        """D(k) of frame mode at the scenario's fabric latency."""
        n = self.n
        smallest = LAUNCH_LEAD + n - 1 + self.sc.lam + CUT_THROUGH
        return smallest + (k - smallest) % n

    def window_slot(self, sender, receiver, first):
        for s in range(first, first + self.n):
            if (sender + s) % self.n == receiver:
                return s
        raise ModelError("no slot")

    def round_slot(self, r):
        return self.first_frame + r * self.n

    def rate_matrix(self):
        n = self.n
        rate = self.sc.load / 2
        if self.sc.pattern == "uniform":
            return [[rate / n] * n for _ in range(n)]
        if self.sc.pattern == "diagonal":
            rows = []
            for i in range(n):
                row = [0.0] * n
                row[i] = 3 * rate / 4
                row[(i + 1) % n] = rate / 4
                rows.append(row)
            return rows
        raise ModelError(f"unknown pattern {self.sc.pattern}")

    def down(self, holder, peer, slot):
        for start, until in self.down_spans.get((holder, peer), ()):
            if slot >= start and (until is None or slot < until):
                return True
        return False

    def empty_slot(self, t):
        """No requests in the first slot of a frame nor where the intermediate is excluded."""
        frame = self.frames.of(t)
        return t == frame.start or (-t) % self.n in frame.excluded

    def masked(self, i, k, t):
        return self.down(i, k, t) or self.down(i, (-t) % self.n, t)

    def matching(self, req, t):
        key = (tuple(req), t % self.n)
        grants = self.cache.get(key)
        if grants is None:
            grants = wavefront(req, t, self.n)
            error = matching_error(req, grants, self.n)
            if error:
                raise ModelError(f"match slot {t}: {error}")
            self.checks["maximal"] += 1
            if len(self.cache) > 20000:
                self.cache.clear()
            self.cache[key] = grants
        self.checks["matchings"] += 1
        return grants

    def lose(self, sender, receiver, slot, block):
        if (sender, receiver, slot) in self.lost:
            return True
        sc = self.sc
        if sc.loss_rate and slot >= sc.loss_from and sender != receiver:
            if sc.loss_receivers is not None and receiver not in sc.loss_receivers:
                return False
            # only cells whose list part vetoes nothing, so that every loss is a single fault
            if block.missed == MISS_NONE and self.rng.random() < sc.loss_rate:
                return True
        return False

    def changed(self, block, parts):
        """A block whose count part, list part or both differ from the sender's."""
        rng = self.repeat_rng
        counts, sig, missed, voter = list(block.counts), block.sig, block.missed, block.voter
        if "count" in parts:
            counts = [(c + 1 + rng.randrange(COUNT_MAX)) % (COUNT_MAX + 1) for c in counts]
            sig ^= 1 + rng.randrange(0xFFFF)
        if "list" in parts:
            codes = [x for x in list(range(self.n)) + [MISS_NONE, MISS_MANY] if x != missed]
            missed = rng.choice(codes)
            voter = voter != (rng.randrange(4) == 0)
        return Block(counts, sig, missed, voter)

    def repeat(self, slot):
        """A second block to the unit in the slot in which it sends to itself, from a sender
        whose own cell to it lies in the same count window and the same list window. Of the two
        parts of each window the first carries the sender's block and the later one other values,
        so that a unit that keeps a later part gets other requests or vetoes than its peers."""
        n = self.n
        sc = self.sc
        dut = sc.dut
        r = slot // n - self.first_frame // n
        if sc.repeats is None or not sc.repeats[0] <= r <= sc.repeats[1]:
            return
        excluded = self.frames.of(slot).excluded
        senders = [p for p in range(n) if p != dut and p not in excluded
                   and self.nodes[p].in_service and slot >= self.nodes[p].tx_from
                   and not self.down(p, dut, slot)]
        if not senders or not self.nodes[dut].host_up:
            return
        p = self.repeat_rng.choice(senders)
        block = self.nodes[p].block_for(slot)
        count_slot = self.window_slot(p, dut, count_window_start(count_window(slot, n), n))
        list_slot = self.window_slot(p, dut, list_window_start(list_window(slot, n), n))
        late = set()
        for part, other in (("count", count_slot), ("list", list_slot)):
            if other < slot:
                late.add(part)
            else:
                self.changed_parts.setdefault((p, other), set()).add(part)
        block = self.changed(block, late)
        if self.nodes[dut].in_service:
            self.nodes[dut].receive(slot, p, block)
        self.trace.rx(slot, p, block)

    def run(self):
        n = self.n
        sc = self.sc
        for node in self.nodes:
            node.start(self.start_slot)
        for (i, k, cells, _) in sc.backlog:
            for _ in range(cells):
                self.add_cell(i, k, self.start_slot - 4)
        for slot in range(self.start_slot, self.end_slot + 4 * n):
            self.step(slot)
        self.finish()

    def step(self, slot):
        n = self.n
        sc = self.sc
        nodes = self.nodes

        # deaths and resets, and the bit dropping and taking effect again
        for p, (stop, back) in self.dead.items():
            if slot == stop:
                nodes[p].stop(host=True)
                if p == sc.dut:
                    self.trace.reset(stop, back)
            if back is not None and slot == back:
                nodes[p].start(slot)
        for p, (off, on) in self.bit_spans.items():
            if slot == off:
                nodes[p].stop()
                if p == sc.dut:
                    self.trace.bit(off, on)
            if slot == on:
                nodes[p].start(slot, "bit")
        # a flipped count at one node, on a pair that requests nowhere, so that it shows
        for (p, at, i, k, value) in sc.corrupt:
            if slot == at and nodes[p].in_service:
                pairs = [((i + a) % n, (k + b) % n) for a in range(n) for b in range(n)]
                i, k = next(pair for pair in pairs if nodes[p].count[pair[0]][pair[1]] == 0)
                nodes[p].set_count(i, k, value)

        # decisions D(r) at the latest point, transmit slot (r + A)N - 3
        if (slot + 3) % n == 0:
            r = (slot + 3) // n - self.A
            for node in nodes:
                if node.in_service:
                    result = node.decide(r)
                    if node.id == sc.dut:
                        self.trace.decision(r, result)

        # matchings of match slot slot; while the bit is off the unit still gets its steps
        results = {}
        for node in nodes:
            if node.in_service and slot >= node.first_match:
                results[node.id] = node.match(slot)
        self.check_agreement(slot, results)
        dut = nodes[sc.dut]
        if sc.dut in results:
            self.trace.match(slot, *results[sc.dut], dut.voter_for(slot // n),
                             slot >= dut.compare_from)
        elif dut.host_up and (not dut.in_service or dut.entry == "bit"):
            self.trace.matches[slot] = None

        # dequeues, then the capture, then this slot's appends
        for node in nodes:
            if node.id in results:
                served = node.serve(slot, results[node.id][1])
                if served is not None and node.id == sc.dut:
                    self.trace.cells(2 * slot + 1, served, -1)
        if slot % n == n - 1:
            for node in nodes:
                if node.in_service:
                    node.capture(slot)
        self.arrivals(slot)

        # this node's block three slots ahead, as the unit makes it in the even cycle
        self.trace.service[slot] = dut.in_service
        self.trace.host[slot] = dut.host_up
        if dut.in_service and slot >= dut.start_slot:
            self.trace.tx(slot + 3, dut.block_for(slot + 3))

        # first-stage cells of transmit slot slot; a node whose bit is off sends no block and
        # uses none, though the unit is still given the blocks it receives
        for node in nodes:
            if not node.in_service or slot < node.tx_from:
                continue
            block = node.block_for(slot)
            if node.id == sc.dut and slot in self.trace.tx_words:
                if self.trace.tx_words[slot][0] != block.pack():
                    raise ModelError(f"{sc.name}: block of slot {slot} changed after it was "
                                     "presented")
            q = (node.id + slot) % n
            if self.down(node.id, q, slot) or not nodes[q].host_up:
                continue
            if self.lose(node.id, q, slot, block):
                continue
            parts = self.changed_parts.pop((node.id, slot), None)
            if parts and q == sc.dut:
                block = self.changed(block, parts)
            if q != node.id and nodes[q].in_service:
                nodes[q].receive(slot, node.id, block)
            if q == sc.dut:
                self.trace.rx(slot, node.id, block)

        if slot % n == 0:
            self.repeat(slot)

        # end of a count window
        if (slot + 1 - WINDOW_LEAD) % n == 0:
            r = (slot + 1 - WINDOW_LEAD) // n - 2
            for node in nodes:
                if node.in_service:
                    missed = node.close_window(r)
                    if node.id == sc.dut:
                        exact = node.entry == "service" or \
                            node.start_slot <= count_window_start(r, n)
                        self.trace.window(r, missed, exact)
        if slot % n == 0:
            for node in nodes:
                node.prune(slot)
        self.trace.down(slot)

    def arrivals(self, slot):
        sc = self.sc
        for (i, k, at) in sc.light:
            if self.round_slot(0) + at == slot:
                self.add_cell(i, k, slot)
        for (i, k, _, every) in sc.backlog:
            if every and (slot - self.start_slot) % every == 0:
                self.add_cell(i, k, slot)
        if not sc.traffic:
            return
        for i in range(self.n):
            if not self.nodes[i].host_up:
                continue
            u = self.rng.random()
            for k, rate in enumerate(self.rates[i]):
                if u < rate:
                    self.add_cell(i, k, slot)
                    break
                u -= rate

    def add_cell(self, i, k, slot):
        self.nodes[i].queues[k].append(slot)
        if i == self.sc.dut:
            self.trace.cells(2 * slot + 2, k, +1)

    def served(self, i, k, append, t):
        if any((i, k) == (a, b) for a, b, _ in self.sc.light):
            self.light_cells.append((i, k, append, t))

    def check_agreement(self, slot, results):
        """Every voter of the round computes the same matching, apart from an expected split.
        An excluded node has no row and its lists are ignored, so it may differ unseen."""
        r = slot // self.n
        excluded = self.frames.of(slot).excluded
        voters = [i for i in results if self.nodes[i].voter_for(r) and i not in excluded]
        if len(voters) < 2:
            return
        votes = {}
        for i in voters:
            votes.setdefault(tuple(results[i][1]), []).append(i)
        if len(votes) == 1:
            self.checks["agree"] += 1
            return
        majority = max(votes.values(), key=len)
        for group in votes.values():
            if group is majority:
                continue
            for i in group:
                if i not in self.sc.expect_split:
                    raise ModelError(f"{self.sc.name}: match slot {slot}: voter {i} differs "
                                     f"from voters {majority}")
                self.split_seen.setdefault(i, slot)

    def finish(self):
        sc = self.sc
        for i in sc.expect_split:
            if i not in self.split_seen:
                raise ModelError(f"{sc.name}: node {i} was expected to split and did not")
            if i not in self.out_of_step_nodes:
                raise ModelError(f"{sc.name}: node {i} split at slot {self.split_seen[i]} "
                                 "and never went out of step")
        if sc.expect_every_slot is not None:
            # from its first grant in each frame to the frame's end, and in later frames from
            # at most K + A rounds after the clear
            i, k = sc.expect_every_slot
            n = self.n
            self.grant_runs = 0
            for frame in self.frames.frames:
                first_slot = max(frame.start, self.first_frame)
                stop = min(frame.end, self.end_slot)
                if first_slot >= stop:
                    continue
                granted = [t for t in range(first_slot, stop) if self.trace.pair_grants.get(t) == k]
                if not granted:
                    if frame.start > self.first_frame and stop > frame.start + (self.K + self.A) * n:
                        raise ModelError(f"{sc.name}: pair ({i}, {k}) never granted in the frame "
                                         f"from slot {frame.start - self.first_frame}")
                    continue
                first = granted[0]
                if frame.start > self.first_frame and first > frame.start + (self.K + self.A) * n:
                    raise ModelError(f"{sc.name}: pair ({i}, {k}) first granted "
                                     f"{first - frame.start} slots into its frame")
                for t in range(first, stop):
                    if self.trace.pair_grants.get(t) != k:
                        raise ModelError(f"{sc.name}: pair ({i}, {k}) not granted in match slot "
                                         f"{t - self.first_frame} of the run")
                self.grant_runs += stop - first
        self.check_light()
        self.check_states()

    def delay_bound(self):
        """(K + A)N + 2N - 1 slots plus 32 cycles."""
        n = self.n
        return (self.K + self.A) * n + 2 * n - 1 + DELAY_ALLOWANCE_SLOTS

    def check_light(self):
        """Each single cell reaches its output within the delay bound of its append."""
        sc = self.sc
        bound = self.delay_bound()
        for i, k, at in sc.light:
            append = self.round_slot(0) + at
            served = [t for a, b, slot, t in self.light_cells if (a, b, slot) == (i, k, append)]
            if not served:
                raise ModelError(f"{sc.name}: cell ({i}, {k}) of slot {at} never served")
            delay = served[0] + self.delivery_offset(k) + ACCEPT_SLOTS - append
            if delay > bound:
                raise ModelError(f"{sc.name}: cell ({i}, {k}) of slot {at} delivered {delay} "
                                 f"slots after its append, over {bound}")
            self.worst_light = max(self.worst_light, delay)
            self.checks["light"] += 1

    def check_states(self):
        """The unit's state at frame starts, where a scenario is made to show it."""
        sc = self.sc
        applies = self.trace.applies
        if sc.expect_out_of_step_at_start:
            starts = [r for r, (before, after, out, start) in applies.items() if out and start]
            if not starts:
                raise ModelError(f"{sc.name}: the unit never left the voters at a frame start")
            r = starts[0]
            later = sorted(x for x in applies if x > r)
            for x in later:
                before, after, _, start = applies[x]
                if start:
                    if after != HOLDING:
                        raise ModelError(f"{sc.name}: not holding from the next frame start")
                    break
                if after != WAITING:
                    raise ModelError(f"{sc.name}: the unit left waiting at the apply point of "
                                     f"round {x} before the next frame")
            else:
                raise ModelError(f"{sc.name}: the run ends before the next frame start")
        if sc.expect_holding_crossing:
            if not any(start and before == HOLDING and after == HOLDING
                       for before, after, _, start in applies.values()):
                raise ModelError(f"{sc.name}: the unit never held over a frame start")


# What the unit under test sees and must produce

class DutTrace:
    def __init__(self, fabric):
        self.fabric = fabric
        self.rx_words = {}
        self.tx_words = {}
        self.matches = {}
        self.cell_deltas = []
        self.down_events = []
        self.last_down = 0
        self.windows = {}
        self.decisions = {}
        self.applies = {}
        self.pair_grants = {}
        self.service = {}
        self.host = {}
        self.resets = []
        self.bits = []

    def reset(self, stop, back):
        """A datapath reset of the unit: its queues are gone as well."""
        node = self.fabric.nodes[self.fabric.sc.dut]
        for k, queue in enumerate(node.queues):
            for _ in range(len(queue)):
                self.cells(2 * stop, k, -1)
            queue.clear()
        self.resets.append((stop, back))

    def bit(self, off, on):
        self.bits.append((off, on))

    def rx(self, slot, src, block):
        self.rx_words[slot] = (src, block.pack())

    def tx(self, slot, block):
        node = self.fabric.nodes[self.fabric.sc.dut]
        n = self.fabric.n
        r_count = count_window(slot, n)
        r_list = list_window(slot, n)
        # a node that is not a voter during a round, as before its entry, captures zeros; the
        # signature needs the whole round's matchings, and the list of a window begun before
        # the bit took effect again is not specified
        sig_known = node.sig_known.get(r_count, False) and r_count * n >= node.compare_from
        list_known = node.entry == "service" or count_window_start(r_list, n) >= node.start_slot
        self.tx_words[slot] = (block.pack(), True, sig_known, list_known)

    def match(self, t, req, grants, voter, compare):
        dut = self.fabric.sc.dut
        pick = grants[dut] if voter else None
        self.matches[t] = (list(req), list(grants), pick) if compare else None
        expect = self.fabric.sc.expect_every_slot
        if expect is not None and grants[expect[0]] is not None:
            self.pair_grants[t] = grants[expect[0]]

    def cells(self, cycle, k, delta):
        self.cell_deltas.append((cycle, k, delta))

    def down(self, slot):
        fabric = self.fabric
        dut = fabric.sc.dut
        vector = 0
        for q in range(fabric.n):
            if fabric.down(dut, q, slot):
                vector |= 1 << q
        if vector != self.last_down:
            self.down_events.append((2 * slot, vector))
            self.last_down = vector

    def window(self, r, missed, exact):
        self.windows[r] = (missed, exact)

    def decision(self, r, result):
        self.decisions[r] = result

    def apply(self, r, before, after, out_of_step, frame_start):
        self.applies[r] = (before, after, out_of_step, frame_start)


# Files of the unit test

REC_FRAME = 1
REC_DOWN = 2
REC_RESET = 3
REC_BIT = 4
REC_END = 15
EV_MISSED = 1
EV_VETOED = 2
EV_OUT_OF_STEP = 3
EV_SIG = 4
EV_STATE = 5


def field(value, width):
    if not 0 <= value < (1 << width):
        raise ModelError(f"{value} does not fit a field of {width} bits")
    return value


class Vectors:
    def __init__(self, fabric):
        self.f = fabric
        self.n = fabric.n
        # cycle 0 is the even cycle of the base slot; two slots of reset and two syncing come
        # before the first slot in service
        self.base = fabric.start_slot - 4
        self.reset_cycles = 4

    def seen(self, r):
        """The unit was in service over the whole count window C(r)."""
        first = count_window_start(r, self.n)
        service = self.f.trace.service
        return all(service.get(slot, False) for slot in range(first, first + self.n))

    def cycle(self, slot, odd=0):
        return 2 * (slot - self.base) + odd

    def write(self, folder, command):
        f = self.f
        sc = f.sc
        n = self.n
        lam = sc.lam
        node = f.nodes[sc.dut]
        trace = f.trace
        stem = os.path.join(folder, f"cioq_{sc.name}")
        header = f"// {command}\n"
        first_match = f.start_slot + 3
        start = f.start_slot
        last_match = f.end_slot - 1
        last_slot = f.end_slot + 2

        # header and control records: frames, the held-down peers
        ctl = []
        for frame in f.frames.frames:
            if frame.end <= self.base or frame.start > last_slot + n:
                continue
            excluded = 0
            for x in frame.excluded:
                excluded |= 1 << x
            ctl.append((REC_FRAME, 0, frame.start, frame.length, int(frame.active), excluded))
        for cycle, vector in trace.down_events:
            ctl.append((REC_DOWN, max(0, cycle - 2 * self.base), 0, 0, 0, vector))
        for stop, back in trace.resets:
            ctl.append((REC_RESET, self.cycle(stop), back, self.reset_cycles, 0, 0))
        for off, on in trace.bits:
            ctl.append((REC_BIT, self.cycle(off), 0, 0, 0, 0))
            ctl.append((REC_BIT, self.cycle(on), 0, 0, 1, 0))
        ctl.sort(key=lambda rec: (rec[1], rec[0]))
        with open(stem + "_ctl.hex", "w") as out:
            out.write(header)
            out.write("// nodes, node, lambda, base slot (high, low), reset cycles, first and last "
                      "match slot, last slot, frame length, first slot in service, first frame "
                      "start of the run\n")
            words = [n, sc.dut, lam, self.base >> 24, self.base & 0xFFFFFF, self.reset_cycles,
                     first_match - self.base, last_match - self.base, last_slot - self.base,
                     f.frame_len, start - self.base, f.first_frame - self.base]
            out.write(" ".join(f"{w:032x}" for w in words) + "\n")
            out.write("// records: kind [127:124], cycle [123:100], frame start or service slot "
                      "[99:52], frame length or reset cycles [51:33], active or the bit [32], "
                      "excluded or held-down vector [31:0]\n")
            for kind, cycle, slot, length, active, vector in ctl:
                word = (kind << 124 | field(cycle, 24) << 100 | field(slot, 48) << 52
                        | field(length, 19) << 33 | active << 32 | vector)
                out.write(f"{word:032x}\n")
            out.write(f"{REC_END << 124:032x}\n")

        # dst_cells changes, {cycle, destination, value}
        totals = [0] * n
        with open(stem + "_cells.hex", "w") as out:
            out.write(header)
            out.write("// dst_cells changes: cycle [45:22], destination [21:17], value [16:0]\n")
            deltas = sorted(trace.cell_deltas, key=lambda d: (d[0], d[1]))
            pending = {}
            for cycle, k, delta in deltas:
                totals[k] += delta
                if totals[k] < 0:
                    raise ModelError(f"{sc.name}: queue {k} below zero at cycle {cycle}")
                pending[(cycle, k)] = totals[k]
            for (cycle, k), value in sorted(pending.items()):
                c = max(0, cycle - 2 * self.base)
                out.write(f"{field(c, 24) << 22 | k << 17 | min(value, CELL_CNT_MAX):012x}\n")
            out.write(f"{(1 << 48) - 1:012x}\n")

        # blocks by receive slot, from the run's start
        with open(stem + "_rx.hex", "w") as out:
            out.write(header)
            out.write(f"// one word per receive slot from slot {start - self.base} of the run: "
                      "valid [95], src [92:88], block [87:0]\n")
            for slot in range(start, last_slot - lam):
                if slot in trace.rx_words:
                    src, word = trace.rx_words[slot]
                    out.write(f"{1 << 95 | src << 88 | word:024x}\n")
                else:
                    out.write(f"{0:024x}\n")

        # own blocks by the slot in whose even cycle they are made
        with open(stem + "_tx.hex", "w") as out:
            out.write(header)
            out.write(f"// one word per slot from slot {start - self.base}, for the block of the slot "
                      "three later: valid [95], check count [94], check sig [93], check list [92], "
                      "compare [91], block [87:0]\n")
            in_reset = set()
            for stop, _ in trace.resets:
                in_reset |= {stop, stop + 1, stop + 2}
            # the block made in the slot in which the bit drops is not compared
            for off, _ in trace.bits:
                in_reset.add(off)
            # after its own reset the unit syncs with the bit in effect, and its blocks, which are
            # never sent, are those of a node that was in service for none of their rounds
            syncing = Block([0] * SLICE, 0xFFFF, MISS_MANY, False).pack()
            for slot in range(start, last_slot):
                if slot + 3 in trace.tx_words:
                    word, count_known, sig_known, list_known = trace.tx_words[slot + 3]
                    flags = 1 << 95 | count_known << 94 | sig_known << 93 | list_known << 92
                    out.write(f"{flags | 1 << 91 | word:024x}\n")
                elif slot in in_reset:
                    out.write(f"{0:024x}\n")
                elif not trace.host[slot]:
                    out.write(f"{1 << 95 | 1 << 94 | 1 << 92 | 1 << 91 | syncing:024x}\n")
                elif not trace.service[slot]:
                    out.write(f"{1 << 91:024x}\n")
                else:
                    out.write(f"{0:024x}\n")

        # matchings: pick and grants per match slot, then the request changes, which leave out
        # the empty matrices of frames' first slots and of slots whose intermediate is excluded
        digits = (9 + 6 * n + 3) // 4
        loose = 1 << (8 + 6 * n)
        with open(stem + "_match.hex", "w") as out:
            out.write(header)
            out.write(f"// one word per match slot from slot {first_match - self.base}: pick valid "
                      "[7], no requests (first slot of a frame or intermediate excluded) [6], step due [5], pick out [4:0], "
                      "grant of input i {valid, out} at [8 + 6i +: 6], matching not known (only "
                      f"no launch checked) [{8 + 6 * n}]\n")
            for t in range(first_match, last_match + 1):
                if t not in trace.matches:
                    out.write(f"{0:0{digits}x}\n")
                    continue
                if trace.matches[t] is None:
                    out.write(f"{loose | 1 << 5:0{digits}x}\n")
                    continue
                req, grants, pick = trace.matches[t]
                word = 1 << 5
                if pick is not None:
                    word |= 1 << 7 | pick
                if f.empty_slot(t):
                    word |= 1 << 6
                for i, k in enumerate(grants):
                    if k is not None:
                        word |= (0x20 | k) << (8 + 6 * i)
                out.write(f"{word:0{digits}x}\n")
        flips = 0
        with open(stem + "_req.hex", "w") as out:
            out.write(header)
            out.write("// request changes from the matrix of the last match slot with requests: "
                      "match slot [33:10], input [9:5], output [4:0]\n")
            previous = [0] * n
            for t in range(first_match, last_match + 1):
                if f.empty_slot(t) or trace.matches.get(t) is None:
                    continue
                req = trace.matches[t][0]
                for i in range(n):
                    diff = req[i] ^ previous[i]
                    while diff:
                        k = (diff & -diff).bit_length() - 1
                        diff &= diff - 1
                        out.write(f"{field(t - self.base, 24) << 10 | i << 5 | k:09x}\n")
                        flips += 1
                previous = req
            out.write(f"{(1 << 36) - 1:09x}\n")

        # events: missed at a window end, vetoed and sig at a decision, out of step and the
        # state at an apply point
        events = []
        for r, (missed, exact) in sorted(trace.windows.items()):
            end_rx = count_window_start(r, n) + n - 1
            earliest = self.cycle(end_rx + lam + 1)
            latest = self.cycle(list_window_start(r, n) - 4, 1)
            events.append((EV_MISSED, missed if exact else 0, missed if exact else n,
                           earliest, latest))
        opened = {}
        for r, result in sorted(trace.decisions.items()):
            last_list = list_window_start(r, n) + n - 1
            earliest = max(0, self.cycle(last_list + lam + 1))
            latest = self.cycle((r + f.A) * n - 2, 1)
            opened[r] = earliest
            known = self.seen(r)
            vetoed = result["vetoed"]
            events.append((EV_VETOED, vetoed if known else 0, vetoed if known else n,
                           earliest, latest))
            events.append((EV_SIG, result["sig"], result["sig"], earliest, latest))
        # the pick of the apply point's match slot (r + A)N, in the odd cycle of transmit slot
        # (r + A)N - 2, is the first output made with the new state, so voter and holding show
        # it from that cycle
        for r, (_, after, out_of_step, _) in sorted(trace.applies.items()):
            shown = self.cycle((r + f.A) * n - 2, 1)
            earliest = opened.get(r, self.cycle((r + f.A) * n - 3))
            events.append((EV_OUT_OF_STEP, out_of_step, out_of_step, earliest, shown))
            events.append((EV_STATE, after, after, shown, shown))
        # a reset or the bit dropping leaves the unit waiting, and may drop events it had
        # still to count; the state may still show in the cycle in which the bit drops
        stops = [(self.cycle(stop), self.reset_cycles, 0) for stop, _ in trace.resets]
        stops += [(self.cycle(off), 1, 1) for off, _ in trace.bits]
        for cycle, length, lag in stops:
            for index, (kind, least, most, earliest, latest) in enumerate(events):
                if kind != EV_STATE and latest >= cycle and earliest <= cycle + length:
                    events[index] = (kind, 0, most, earliest, latest)
            events.append((EV_STATE, WAITING, WAITING, cycle, cycle + lag))
        events.sort(key=lambda e: (e[0], e[3], e[4]))
        with open(stem + "_ev.hex", "w") as out:
            out.write(header)
            out.write("// kind [71:68], least [67:60], most [59:52], earliest cycle [47:24], "
                      "latest cycle [23:0]; kind 5 is the state (0 waiting, 1 holding, 2 voter), "
                      "allowed from the earliest and shown from the latest cycle\n")
            for kind, least, most, earliest, latest in events:
                word = (kind << 68 | field(least, 8) << 60 | field(most, 8) << 52
                        | field(earliest, 24) << 24 | field(latest, 24))
                out.write(f"{word:018x}\n")
            out.write(f"{REC_END << 68:018x}\n")
        return flips


# Scenarios of the unit test

def scenarios():
    cases = []

    def add(sc):
        cases.append(sc)
        return sc

    n = 32
    add(Scenario("n32_random", n, dut=5, lam=1, seed=11, rounds=40))
    add(Scenario("n32_diagonal", n, dut=20, lam=4, seed=12, rounds=36, pattern="diagonal"))

    sc = add(Scenario("n32_lost", n, dut=9, lam=2, seed=13, rounds=40))
    sc.loss_rate = 0.01
    sc.loss_from = 0

    # Two lost count parts to one receiver in one window give a list of 63
    sc = add(Scenario("n32_list63", n, dut=3, lam=3, seed=14, rounds=36))
    for r in (14, 15):
        sc.lose_count_parts += [(10, 3, r), (20, 3, r)]
    sc.lose_count_parts += [(7, 12, 18), (8, 12, 18), (9, 12, 18)]
    sc.lose_count_parts += [(1, 3, 22)]

    sc = add(Scenario("n32_dying", n, dut=0, lam=1, seed=15, rounds=40))
    sc.deaths[17] = None

    sc = add(Scenario("n32_peer_reset", n, dut=30, lam=2, seed=16, rounds=44))
    sc.resets[6] = None

    # A voter misses one count part and loses its list to the unit alone
    sc = add(Scenario("n32_out_of_step", n, dut=11, lam=6, seed=17, rounds=80, load=0.5))
    sc.veto_split.append((11, 16))
    sc.expect_split.add(11)

    sc = add(Scenario("n32_corrupt_peer", n, dut=2, lam=1, seed=18, rounds=36))
    sc.corrupt_spec = (25, 18)
    sc.expect_split.add(25)

    sc = add(Scenario("n32_excluded", n, dut=8, lam=1, seed=19, rounds=36,
                      frames=[(64, True, (5, 17))]))
    sc.deaths[17] = None

    # A datapath reset of the unit itself in mid-traffic: waiting for the rest of the frame
    sc = add(Scenario("n32_dut_reset", n, dut=13, lam=2, seed=20, rounds=36))
    sc.resets[13] = 22

    # Entries to service at the run start and after a reset of the unit, which its unit test
    # also runs with the time jumping at each entry
    sc = add(Scenario("n32_entry", n, dut=26, lam=5, seed=25, rounds=40))
    sc.resets[26] = 18

    n = 8
    sc = add(Scenario("n8_dut_reset", n, dut=4, lam=3, seed=24, rounds=90))
    sc.resets[4] = 8

    sc = add(Scenario("n8_backlog_lambda6", n, dut=3, lam=6, seed=21, rounds=90))
    sc.traffic = False
    sc.backlog.append((3, 6, 300, 1))
    sc.expect_every_slot = (3, 6)

    sc = add(Scenario("n8_frames", n, dut=6, lam=2, seed=22, rounds=260,
                      frames=[(64, True, ()), (64, True, (2,)), (64, True, ()),
                              (64, True, (1, 4))]))
    sc.resets[5] = None
    sc.loss_rate = 0.005

    sc = add(Scenario("n8_out_of_step", n, dut=1, lam=5, seed=23, rounds=140))
    sc.veto_split.append((1, 20))
    sc.expect_split.add(1)

    # Single cells around a frame start with captures in flight, the worst one appended just
    # after the capture before the one in flight
    sc = add(Scenario("n8_frame_light", n, dut=0, lam=1, seed=40, rounds=100))
    sc.traffic = False
    start = 64 * n
    base = (1 << 32) // n
    flight = next(r for r in range(64 - 1, 64 - apply_rounds(n), -1)
                  if (base + r) % slice_rounds(n) < slices(n))
    worst = (flight - slice_rounds(n) + 1) * n - 1
    for i, at in enumerate((worst, worst + 1, flight * n + n - 2, start - 2, start - 1,
                            start + 1)):
        sc.light.append((i, (i + 1) % n, at))

    # Frames of another table, short ones among them, which the unit crosses holding after a
    # datapath reset
    sc = add(Scenario("n8_inactive", n, dut=2, lam=2, seed=41, rounds=110,
                      frames=[(64, True, ()), (4, False, ()), (4, False, ()), (64, True, (5,))]))
    sc.resets[2] = 40
    sc.expect_holding_crossing = True

    # This node out of step at the apply point that is the frame start, waiting for a frame
    sc = add(Scenario("n8_out_of_step_start", n, dut=1, lam=2, seed=41, rounds=160,
                      frames=[(66, True, ())]))
    sc.veto_split.append((1, 52))
    sc.expect_split.add(1)
    sc.expect_out_of_step_at_start = True

    # A second block from one sender in each of this node's own slots, with other values in the
    # later part of each window
    sc = add(Scenario("n8_repeat", n, dut=6, lam=2, seed=43, rounds=80))
    sc.repeats = (0, 75)

    # The bit drops and takes effect again at this node, then at a peer
    sc = add(Scenario("n8_bit_off", n, dut=5, lam=3, seed=42, rounds=120))
    sc.bit_off[5] = (20, 30)
    sc.bit_off[1] = (90, 93)

    # The bit drops and comes back at this node while its counts are live. Its unit test plays
    # the span as a slip with the bit kept in effect, the time jumping by a slot in an odd cycle.
    sc = add(Scenario("n8_slip", n, dut=3, lam=2, seed=44, rounds=120))
    sc.bit_off[3] = (52, 58)

    n = 4
    sc = add(Scenario("n4_frames", n, dut=2, lam=1, seed=31, rounds=300))
    sc.loss_rate = 0.01
    sc.deaths[0] = None

    sc = add(Scenario("n4_out_of_step", n, dut=0, lam=3, seed=32, rounds=150))
    sc.veto_split.append((0, 24))
    sc.expect_split.add(0)
    return cases


def prepare(sc):
    """Turn a scenario's named faults into slots of its fabric."""
    n = sc.n
    first = 1 << 32
    if sc.deaths:
        for p in list(sc.deaths):
            if sc.deaths[p] is None:
                sc.deaths[p] = first + 15 * n + 3
    if sc.resets:
        for p in list(sc.resets):
            if sc.resets[p] is None or isinstance(sc.resets[p], int):
                stop = first + (sc.resets[p] or 14) * n + 5
                sc.resets[p] = (stop, stop + 3 * n + sc.lam + 4 + 2 * n)
    if getattr(sc, "corrupt_spec", None):
        p, r = sc.corrupt_spec
        sc.corrupt.append((p, first + r * n + 2, (p + 1) % n, (p + 3) % n, 200))


def split_faults(sc):
    """A double fault against one node: a voter misses a count part whose sender's row it then
    vetoes, and that voter's list is lost to the node alone, in a round where the row matters."""
    n = sc.n
    for victim, r in sc.veto_split:
        r = populated_round(n, r)
        a = (victim + 1) % n
        b = (victim + 2) % n
        sc.lose_count_parts.append((b, a, r))
        sc.lose_list_parts.append((a, victim, r))


def populated_round(n, r):
    """The first round from r on, counted from the run's first frame, whose slice holds
    destinations."""
    base = (1 << 32) // n
    while (base + r) % slice_rounds(n) >= slices(n):
        r += 1
    return r


def light_worst(n, lam):
    """Single cells at the worst point of the delay, for every output: each appended in the last
    slot of a round its slice's capture has just closed, in mid-frame, and for the slice applied
    at the second frame start also so that its apply point is that frame start."""
    base = (1 << 32) // n
    a, k_rounds = apply_rounds(n), slice_rounds(n)
    frame = 64
    while (base + frame - a) % k_rounds >= slices(n):
        frame += 1
    at_start = (base + frame - a) % k_rounds
    sc = Scenario(f"light_n{n}_lambda{lam}", n, lam=lam, seed=43, rounds=frame + 2,
                  frames=[(frame, True, ())])
    sc.traffic = False
    for k in range(n):
        r = k_rounds + a
        while (base + r) % k_rounds != k // SLICE:
            r += 1
        sc.light.append(((k + 1) % n, k, (r + 1) * n - 1))
        if k // SLICE == at_start:
            sc.light.append(((k + 2) % n, k, (frame - a - k_rounds + 1) * n - 1))
    return sc


def build(sc):
    prepare(sc)
    split_faults(sc)
    fabric = Fabric(sc)
    fabric.run()
    return fabric


def self_test():
    """Checks of the model against the specification's figures and examples."""
    bounds = {32: (4, 4, 224), 16: (5, 5, 144), 8: (7, 7, 104), 4: (11, 11, 84)}
    for n in SUPPORTED_NODES:
        a, k = apply_rounds(n), slice_rounds(n)
        cap = (a - 1 + k) * n
        if (a, k, cap) != bounds[n]:
            raise ModelError(f"N = {n}: A = {a}, K = {k}, (A - 1 + K)N = {cap}")
        if cap > COUNT_MAX:
            raise ModelError(f"N = {n}: (A - 1 + K)N = {cap} exceeds {COUNT_MAX}")
        if k < a:
            raise ModelError(f"N = {n}: K < A")
        # decision budget at the largest fabric latency
        budget = (a * n - 3) - (3 * n + WINDOW_LEAD + LIST_LAG - 1 + LAMBDA_MAX + 1)
        if budget < 5:
            raise ModelError(f"N = {n}: decision budget {budget} slots")
        print(f"N = {n}: A = {a}, K = {k}, (A - 1 + K)N = {cap} <= {COUNT_MAX}, "
              f"decision budget {budget} slots")

    # single-cell delay at its worst points, for every output and fabric latency
    for n in SUPPORTED_NODES:
        for lam in (range(1, LAMBDA_MAX + 1) if n <= 8 else (LAMBDA_MAX,)):
            fabric = build(light_worst(n, lam))
            if fabric.checks["light"] != len(fabric.sc.light):
                raise ModelError(f"N = {n}, lambda = {lam}: not every single cell checked")
            print(f"N = {n}, lambda = {lam}: {fabric.checks['light']} single cells delivered "
                  f"within {fabric.delay_bound()} slots (at most {fabric.worst_light})")

    # wavefront example of the specification, N = 4, t = 9
    req = [0] * 4
    for i, k in ((0, 1), (0, 2), (1, 2), (2, 2), (3, 0), (3, 1)):
        req[i] |= 1 << k
    grants = wavefront(req, 9, 4)
    if grants != [1, 2, None, 0]:
        raise ModelError(f"wavefront example gives {grants}")
    if matching_error(req, grants, 4):
        raise ModelError("wavefront example is not maximal")
    # the matching check finds a non-maximal matching
    if matching_error(req, [1, None, None, 0], 4) is None:
        raise ModelError("matching check missed a free pair")

    # CRC-16 with polynomial 0x1021 and initial value 0xFFFF over "123456789" is 0x29B1
    crc = 0xFFFF
    for byte in b"123456789":
        crc = crc16_bits(crc, byte, 8)
    if crc != 0x29B1:
        raise ModelError(f"CRC-16 check value {crc:04x}")
    grants = [3, None, 0, 17, 31, 5]
    crc_bits = 0xFFFF
    for out in grants:
        crc_bits = crc16_bits(crc_bits, 0 if out is None else 0x20 | out, 6)
    if sig_update(0xFFFF, grants) != crc_bits:
        raise ModelError("table signature differs from the bitwise one")

    # the agreement example at N = 4: node 2's cell to node 1 in C(7) lost
    r = populated_round(4, 40)
    sc = Scenario("example", 4, dut=3, lam=1, seed=5, rounds=100)
    sc.lose_count_parts.append((2, 1, r))
    fabric = build(sc)
    result = fabric.trace.decisions[fabric.first_frame // 4 + r]
    if result["vetoed_set"] != {2}:
        raise ModelError(f"example: vetoed rows {result['vetoed_set']} at D({r})")
    print("agreement example: node 2's row vetoed at every node, no split")

    # and with node 1's list to node 3 lost as well, node 3 leaves the voters
    sc = Scenario("example_split", 4, dut=3, lam=1, seed=5, rounds=100)
    sc.lose_count_parts.append((2, 1, r))
    sc.lose_list_parts.append((1, 3, r))
    sc.expect_split.add(3)
    fabric = build(sc)
    if fabric.trace.decisions[fabric.first_frame // 4 + r]["vetoed_set"]:
        raise ModelError("example: node 3 saw a veto")
    print("split example: node 3 out of step at "
          f"D({fabric.out_of_step_nodes[3][0] - fabric.first_frame // 4})")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", help="folder for the unit test's files")
    parser.add_argument("--case", action="append", help="only these scenarios")
    parser.add_argument("--check", action="store_true",
                        help="run the self-test and the scenarios, and compare the files in --out "
                             "with freshly written ones")
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()

    cases = scenarios()
    if args.list:
        for sc in cases:
            print(sc.name)
        return 0
    if args.case:
        cases = [sc for sc in cases if sc.name in args.case]
    try:
        self_test()
        if args.check:
            return check(cases, args.out)
        for sc in cases:
            report(sc, args.out)
    except ModelError as exc:
        print(f"error: {exc}", file=sys.stderr)
        return 1
    return 0


def report(sc, folder):
    fabric = build(sc)
    command = "generated by python3 dv/sched/lbs_cioq.py --out dv/tests/cases --case " + sc.name
    flips = Vectors(fabric).write(folder, command) if folder else 0
    trace = fabric.trace
    voters = sum(1 for a in trace.applies.values() if a[1] == VOTER)
    splits = ", ".join(f"{i} at D({rounds[0] - fabric.first_frame // fabric.n})"
                       for i, rounds in sorted(fabric.out_of_step_nodes.items()))
    print(f"{sc.name}: N = {fabric.n}, A = {fabric.A}, K = {fabric.K}, lambda = {sc.lam}, "
          f"{fabric.checks['matchings']} matchings ({fabric.checks['maximal']} distinct, each "
          f"checked maximal), {fabric.checks['agree']} slots with every voter agreeing, "
          f"node {sc.dut} a voter after {voters} of {len(trace.applies)} apply points, "
          f"{sum(m for m, _ in trace.windows.values())} blocks missed, {flips} request changes"
          + (f", out of step: {splits}" if splits else "")
          + (f", pair granted in {fabric.grant_runs} slots in a row" if fabric.grant_runs else "")
          + (f", {fabric.checks['light']} single cells delivered within "
             f"{fabric.delay_bound()} slots (at most "
             f"{fabric.worst_light})" if fabric.checks["light"] else ""))
    return fabric


def check(cases, folder):
    with tempfile.TemporaryDirectory() as tmp:
        for sc in cases:
            report(sc, tmp)
        if folder:
            bad = []
            for name in sorted(os.listdir(tmp)):
                mine = os.path.join(folder, name)
                if not os.path.exists(mine) or not filecmp.cmp(mine, os.path.join(tmp, name),
                                                               shallow=False):
                    bad.append(name)
            if bad:
                print("files differ from the model: " + " ".join(bad), file=sys.stderr)
                return 1
            print(f"{len(os.listdir(tmp))} files agree with the model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
