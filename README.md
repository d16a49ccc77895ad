# Cuttyhunk-LBS

Cuttyhunk-LBS is the 400 Gb/s endpoint of a load-balanced cell fabric of up to 32 nodes joined by a
passive cyclic-permutation core. Every node carries one endpoint, which acts as input (virtual
output queues), intermediate (one held cell per output and frame position) and output
(reassembly and egress). Matchings from a frame schedule are interleaved across the intermediate
nodes, so the fabric emulates an input-queued crossbar with a fixed delay and delivers every flow
in order with no resequencing. The design follows "The Interleaved Matching Switch Architecture"
(Lin and Keslassy), with its two meshes combined into one link at twice the line rate. Besides
frame schedules it runs Birkhoff–von Neumann schedules, picked online by a rate-proportional round
robin, as in Section IV of that paper. A third table mode, the speedup-two CIOQ mode of Section
III-B, computes a maximal matching for every slot at every node from agreed request counts. It is
built and tested at the unit level, in the four-node fabric and with the full-size node among 31
behavioral peers, and it is not yet closed as a release (`doc/known_issues.rst` lists what is
missing).

This is version 1.1. The targets it misses and its known weaknesses are listed in
`doc/known_issues.rst`.

```
            host ingress (AXI4-Stream, 1,024 b)                host egress (AXI4-Stream)
                     |                                                   ^
                 lbs_pack ---> lbs_voq (16,384 cells)          lbs_egress (6,144 chunks)
                                 |    ^                                  ^
   lbs_sched_tbl -> lbs_slot_sel-+    | cell reads                   lbs_reasm
         ^                       v    |                                  ^
   lbs_cioq_sched            lbs_fab_tx <--- lbs_mid <--- first stage ---+--- lbs_fab_rx
                                 |       (2N cells)                  second stage    ^
                                 v                                                   |
                fabric transmit (2,048 b per cycle)         fabric receive (2,048 b per cycle)

   lbs_slot_timer: slot, round and frame counters locked to the receive marker
   lbs_cioq_sched: CIOQ matchings from the request blocks that lbs_fab_tx sends and lbs_fab_rx takes
   lbs_csr: APB4 registers, schedule tables, counters, interrupt
```

## Features

- One clock near 425 MHz; a slot is two cycles, first-stage cells on even cycles and second-stage
  cells on odd ones. Two reset domains (datapath and registers), each of which can be reset alone.
- 256 virtual output queues (32 destinations by 8 classes) in a two-bank shared cell buffer with
  linked lists, free rings, thresholds, a global reserve and per-destination flush.
- Byte-granular packing of packets into 240-byte cell payloads with a flush timeout.
- Double-buffered frame schedules of up to 1,024 slots, each table tagged with its epoch, switched
  at a programmed frame number.
- Birkhoff–von Neumann schedule mode per table bank: up to 1,024 weighted permutations with 16-bit
  weights and BvN frames of up to 65,536 slots, so rates are set in steps of 1/65,536 of the link.
  A stratified round robin (lbs_bvn_sel) picks one entry per slot with a fixed number of table
  reads, uses every entry exactly w_h times per frame and restarts at every frame start. Tables are
  checked when marked ready (count, length, order, SECDED) and refused with a named cause, carry a
  mask of excluded intermediates for degraded schedules, and a CRC signature of the weights in
  status cells stops a node whose table differs from most of its peers. Switches between any two
  modes at a frame boundary.
- A joining peer that falls silent again after its first good cell is down within 2N + 2 slots, in
  both modes, and a node that relearns its timing rejoins at the next frame boundary that every
  peer can hear of in time, also in 65,536-slot frames.
- Class selection by strict priority over deficit round robin.
- Intermediate store of 2N cells with conflict detection and cut-through.
- CRC-32 on every cell, SECDED on every buffer and pointer RAM with a defined outcome for a double
  error in each, slot-stamp and epoch checks, sequence-gap detection with purge, dead-peer fencing
  (a peer is alive only on fully checked cells) with fence reports, loss-of-lock and own-slip relock
  and rejoin at a frame boundary, egress overflow with whole-packet drops. Every error has a
  counter, and several errors in one cycle are all counted.
- Flush commands queued per destination, so back-to-back flushes and a flush meeting a fence all
  take effect, with a valid and ready handshake for the flow skips toward the transmitter. Every
  lost packet is counted exactly once, by where its end went.
- Egress chunks taken from any bank with room, with no overflow drop while more than half the
  buffer is free.
- CIOQ mode per table bank (``TABLEn_CFG.MODE`` = 2): every node runs lbs_cioq_sched, an identical
  copy of a wrapped-wavefront maximal-matching scheduler over the whole N × N request matrix, and
  acts on its own row. Request counts travel in an 11-byte block at the end of every first-stage
  cell (data cells close at 229 payload bytes while ``CIOQ_CTRL.EN`` is set), rows count only by an
  agreement on missed blocks, counts are cleared at every frame start, and a node whose matching
  signature differs from most voters leaves and rejoins at a frame start. The shadow crossbar's
  slot is two match slots, so the mode carries at most half of the frame mode's host rate. The
  fabric latency must be at most 6 slots in this mode.
- Build options in one configuration struct: SECDED, cell packing and classes beyond one can be
  left out (`LBS_CFG_MIN`).

## Documents

- `doc/interface.rst`: ports, cell format, timing, rules and registers (the specification).
- `doc/architecture.rst`: the design as a new colleague should learn it.
- `doc/design_review.rst`: the faults found in the plan and what covers each.
- `doc/formal.rst`: the formal proofs of `make formal`, their depths and planted faults.
- `doc/coverage.rst`: line, branch and cover-point coverage of `make coverage`.
- `dv/mutants/README.rst`: the table of deliberate test bugs and how each is caught.
- `doc/known_issues.rst`: failing tests, missed targets, features not yet built and weaknesses.
- `syn/README.rst`: constraints, the timing results of `make synth` and the layout results of
  `make pnr`.
- `sw/lbs_regs.h`: the register header for software.
- `tools/README.rst`: the simulator, synthesis, layout and equivalence tools and which step uses
  which.

## Measured results

The simulation figures below are from `make test` in the CI run of commit f810e6e, and the
coverage rows name their own run. The four-node tests join four reduced nodes at N = 4 through a
behavioral cyclic fabric with a fabric latency of one slot. Delay counts from a cell's
append to its VOQ to its acceptance at the output, and the target is T + 2N − 1
slots plus 32 cycles.

| Test | Traffic | Worst delay | Target |
|---|---|---|---|
| `top_n4_uniform_t8` | uniform, T = 8, load 0.9 | 53 cycles | 62 cycles |
| `top_n4_uniform_t16` | uniform, T = 16, load 0.9 | 66 cycles | 78 cycles |
| `top_n4_diagonal_t8` | diagonal, T = 8, load 0.9 | 52 cycles | 62 cycles |
| `top_n4_diagonal_t16` | diagonal, T = 16, load 0.9 | 66 cycles | 78 cycles |
| `top_n4_min` | uniform, T = 16, minimal build | 66 cycles | 78 cycles |

The full-size node (`LBS_CFG_DEFAULT`, N = 32) runs against 31 behavioral peers written from the
specification's timing rules. Delay figures are for every cell of the run, the behavioral peers'
own cells included.

| Test | Traffic | Worst delay | Target |
|---|---|---|---|
| `top_delay_uniform_t64` | uniform, T = 64, load 0.9 | 277 cycles | 286 cycles |
| `top_delay_diag_t64` | diagonal, T = 64, load 0.9 | 252 cycles | 286 cycles |
| `top_delay_uniform_t320` | uniform, T = 320, load 0.9 | 773 cycles | 798 cycles |
| `top_delay_diag_t320` | diagonal, T = 320, load 0.9 | 643 cycles | 798 cycles |

In every delay test each second-stage cell arrived at
exactly its shadow crossbar's departure slot plus the output's fixed offset, within 2N slots of
its launch, every packet was delivered byte-exact and in order, and the conservation account
closed.

### BvN mode

The selector's unit test runs lbs_bvn_sel with its table check against the selector model of the
schedule tool (`dv/sched/lbs_bvn.py`) for several whole frames of 65,536 slots at N = 32, and every
pick equals the model's. The lag of a use is its distance from its ideal slot j·T_b/w_h in the
entry's own periods T_b/w_h. Every entry was used exactly w_h times in every frame.

| Table (N = 32) | Entries | Worst lag | Target | Make target |
|---|---|---|---|---|
| uniform, load 0.9, T_b = 65,536 | 728 | 1.979 periods | 4 periods | `make test T=bvn_sel_uniform` |
| diagonal, load 0.9, T_b = 65,536 | 3 | 0.687 periods | 4 periods | `make test T=bvn_sel_diagonal` |
| skewed, one entry of 32,768 and 1,000 light ones | 1,001 | 2.287 periods | 4 periods | `make test T=bvn_sel_skewed` |
| one entry of full weight 65,536 | 1 | 0 periods | 4 periods | `make test T=bvn_sel_full` |
| 1,024 entries | 1,024 | 2.253 periods | 4 periods | `make test T=bvn_sel_h1024` |
| random tables, three seeds | 276, 116, 488 | 2.235, 2.224, 2.202 periods | 4 periods | `make test T=bvn_sel_random_s` |
| random rate matrix, load 0.9, T_b = 65,536 | 690 | 1.985 periods | 4 periods | `make test T=bvn_sel_random_psi` |
| uniform without node 5, T_b = 4,096 | 556 | 1.897 periods | 4 periods | `make test T=bvn_sel_excluded_x5` |
| the same, from a random initial state | 556 | 1.897 periods | 4 periods | `make test T=bvn_sel_random_init` |

In the fabric tests lbs_top nodes switch from a frame table to BvN tables of the schedule tool, and
the shadow crossbar is fed the model's selector sequence. Every cell reached its output at exactly
its shadow departure slot plus D(k). Arrivals are shaped to each pair's rate with a burst of one
cell, and the delay of such a cell is held to the pair's service-lag bound of the specification
plus 2N − 1 slots plus 32 cycles. A backlogged pair was served exactly ψ_ik cells in every BvN
frame after the first.

| Test | Nodes, T_b | Worst delay of a shaped cell | Least slack to its pair's bound | Backlogged pair | Make target |
|---|---|---|---|---|---|
| uniform, load 0.9 | N = 4, 256 | 59 cycles | 77 cycles | exact in 14 frames | `make test T=top_bvn_n4_uniform` |
| diagonal, load 0.9 | N = 4, 256 | 57 cycles | 37 cycles | exact in 14 frames | `make test T=top_bvn_n4_diagonal` |
| uniform, load 0.9 | N = 8, 512 | 99 cycles | 143 cycles | exact in 10 frames | `make test T=top_bvn_n8_uniform` |
| diagonal, load 0.9 | N = 8, 512 | 67 cycles | 45 cycles | exact in 10 frames | `make test T=top_bvn_n8_diagonal` |
| uniform, load 0.9, full-size node and 31 behavioral peers | N = 32, 2,048 | 1,841 cycles | 545 cycles | | `make test T=top_bvn_uniform_t2048` |
| diagonal, load 0.9, full-size node and 31 behavioral peers | N = 32, 2,048 | 161 cycles | 33 cycles | | `make test T=top_bvn_diag_t2048` |

The full-size tests use T_b = 2,048, which sets rates in steps of 1/2,048 of the link, finer than
any frame table, and keeps each run under a minute for CI. The tests of mode changes, refused
tables, table errors, signatures, degraded tables, relock, reset and joining peers are listed with
the design review rows B1 to B5 in `doc/design_review.rst`.

### CIOQ mode

The scheduler's unit test runs lbs_cioq_sched at N = 32, 8 and 4 against the fabric model of the
schedule tool (`dv/sched/lbs_cioq.py`), whose N copies of the scheduler exchange request blocks with
lost cells, dying and resetting peers, excluded nodes and a corrupted peer. One test also gives the
unit a second block from one sender in a window, whose later parts it must ignore. Every pick,
request matrix, matching, request block, event count and voter state of the unit equals the model's
in each of its 29 tests (`make test T=cioq_sched`). In the fabric tests four or eight lbs_top nodes
switch from a frame table to a CIOQ bank, and a shadow CIOQ crossbar of the testbench runs the
specified arbiter and agreement from its own queue account. Every matching of every node equals the
shadow's and is maximal over its requests, and every cell reaches its output at its shadow match
slot plus D(k). Traffic is offered at 0.9 of half the fabric's cell rate, because the mode carries
at most half of the frame mode's host rate.

| Test | Measured | Target | Make target |
|---|---|---|---|
| Random admissible rates, N = 4, 1,056 rounds | no cell lost, largest VOQ occupancy per quarter 50, 57, 57, 59 | last quarter at most N above the second | `make test T=top_cioq_n4_random` |
| Diagonal, N = 4, 1,056 rounds | no cell lost, 53, 58, 56, 60 | the same | `make test T=top_cioq_n4_diagonal` |
| Uniform, N = 4, 1,056 rounds | no cell lost, 48, 59, 61, 69 (missed, listed) | the same | `make test T=top_cioq_n4_uniform` |
| Single cells on an idle fabric, N = 4 | worst 200 cycles from append to acceptance | 95 slots plus 32 cycles (222 cycles) | `make test T=top_cioq_n4_latency` |
| The same, N = 8 | worst 258 cycles | 127 slots plus 32 cycles (286 cycles) | `make test T=top_cioq_n8_latency` |
| Payload bytes carrying packet data with `CIOQ_CTRL.EN` in effect, backlogged 64 to 1,518-byte packets | 95.42% in frame mode, 95.42% in CIOQ mode | at least 95% | `make test T=top_cioq_efficiency` |
| `CIOQ_CTRL.EN` set with 240-byte cells queued and 235-byte cells open | `ACTIVE` only after the drain, every packet byte-exact | no block over packet bytes | `make test T=top_cioq_enable` |
| A node reset, a node killed, a lost block, a short lock loss, N = 4 | every other node stays in step, no conflict counted | the same | `make test T='top_cioq_(reset_alone\|peer_dies\|lost_block\|lock_short)'` |

At N = 32 the full-size node (`LBS_CFG_DEFAULT`) runs the mode among 31 behavioral peers
(`dv/top/lbs_top_mixed_cioq.tests`). The peers close their cells at 229 bytes, send request blocks
in the count and list windows, tell the shadow which blocks they received and launch their own
row's grants, all from the shadow's copy of the scheduler for each of them. The full-size node's
requests, matchings and blocks are compared with its own copy, the copies of all voters with each
other, and every cell with its shadow match slot plus D(k). No conflict was counted in any run.
A CIOQ frame is 2,048 slots there, the shortest of at least 64 rounds, and each exact run covers 8
CIOQ frames from the second one on. In the CI run of commit f810e6e, on eight cores shared with
the other CI jobs, the uniform run took 254 s and the diagonal and random runs 139 s and 155 s, so
much longer runs would not fit the CI budget. The figures below are from that run.

| Test, N = 32 | Measured | Target | Make target |
|---|---|---|---|
| Uniform, 512 rounds | no cell lost, largest VOQ occupancy per quarter 151, 159, 184, 205 (missed, listed) | last quarter at most N above the second | `make test T=top_cioq_n32_uniform` |
| Diagonal, 512 rounds | no cell lost, 137, 142, 138, 144 | the same | `make test T=top_cioq_n32_diagonal` |
| Random admissible rates, 512 rounds | no cell lost, 126, 132, 134, 146 | the same | `make test T=top_cioq_n32_random` |
| Single cells on an idle fabric, 64 cells | worst 579 cycles from append to acceptance | 319 slots plus 32 cycles (670 cycles) | `make test T=top_cioq_n32_latency` |
| Every capture of a copy of the shadow one cell high, planted | caught by the node's block count and request checks | must be caught | `make test T=top_cioq_n32_planted_count` |

The eight-node exact-emulation runs `top_cioq_n8_uniform` and `top_cioq_n8_random` and the N = 4
throughput runs over 48 CIOQ frames `top_cioq_n4_uniform_long` and `top_cioq_n4_diagonal_long` are
in `dv/top/lbs_top_cioq.nightly` for their run time, and the full-size scheduler unit test with a
lost block, `cioq_lost_block_n32`, is in `dv/unit/lbs_cioq.nightly`. These five passed in the
simulator on commit f810e6e, run by the test runner with the nightly lists and a filter naming them,
as `make test NIGHTLY=1` with `T` does. A one-way link cut still splits the nodes
(`top_cioq_link_cut`, listed in `doc/known_issues.rst`).

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Fabric payload bytes carrying packet data at the full-size node's transmit port, backlogged 64 to 1,518-byte packets | 100.00% (1,043 cells) | at least 95% | `make test T=top_efficiency_t64` |
| The same without packing, to show the check can fail | 87.83% | must miss | `make test T=top_efficiency_nopack` |
| Backlogged pair served exactly ψ_ik cells in every frame after it filled, N = 32, T = 64 | exact in 21 and 19 frames (ψ = 43, 14) | exact | `make test T=top_backlog_settled_t64` |
| The same at T = 320 | exact in 17 frames each (ψ = 216, 72) | exact | `make test T=top_backlog_settled_t320` |
| Backlogged pair served exactly ψ_ik cells in every frame after the first, queue kept backlogged from its first frame, N = 32, T = 64 | exact in 22 frames (ψ = 14) | exact | `make test T=top_backlog_t64` |
| The same at T = 320 | exact in 17 frames (ψ = 72) | exact | `make test T=top_backlog_t320` |
| Payload efficiency with the flush timeout at its reset value (256 cycles) | 97.87% (1,492 cells) | at least 95% | `make test T=top_efficiency_flush_t64` |
| Silent peer declared down, N = 32 | g + 65 slots, no word sent toward it after | within 2N + 2 = 66 slots | `make test T=top_silent_peer` |
| Peer dying under full load, N = 32 | g + 64 slots, no word sent toward it after | within 2N + 2 = 66 slots | `make test T=top_busy_peer_dies` |
| Egress stall of 4,096 cycles at full load, full-size egress buffer | no packet lost | no loss | `make test T=top_egress_stall` |
| Egress buffer filled with the port stalled, one one-chunk packet per cell, N = 4 | no drop while more than 3B + 4 chunks were free, every drop counted | the specification's bound | `make test T=top_egress_fill_one_bank` |
| Packets lost to 40 flushes under traffic, each counted once | 159 lost: 126 in `CNT_FLUSHED_PKTS`, 33 in `CNT_PURGED`, account exact | exact | `make test T=top_flush_sweep` |
| Line and branch coverage of the RTL, default build (345 passing tests of 35 models in both builds, CI run of commit f810e6e) | 98.9% lines, 98.2% branches | at least 90% each | `make coverage` |
| The same, minimal build | 97.1% lines, 95.0% branches | at least 90% each | `make coverage` |
| Cover points of the test plan | all 117 that `make coverage` counts hit in the CI run of commit f810e6e, 20 of them in CIOQ mode | every one | `make coverage` |

Synthesis of the full-size design with the BvN mode (`make synth`) had no negative setup slack at
2,350 ps on commit 8c451af, with 40.0 ps to spare in its timing report (ideal clock, unbuffered wide
nets) and 53 ps in the layout estimate. Two later runs had -65.5 ps into the selector's gain
registers and -82.0 ps in the flush stage of lbs_voq. Both paths now have more than 500 ps to spare
(commit 805aaae), but that run has -108.3 ps into the packer's partial-cell RAM, whose RTL did not
change, with the estimate met by 92 ps. Synthesis gives the same netlist for the same RTL, but an
edit in one unit redraws the cells of the others, and paths through wide nets move by up to 560 ps
in the report. This is listed as a missed target. With the CIOQ mode, the run of commit e24ef61 has
one failing group, -31.5 ps into the long-cell counts of lbs_voq, and the run of commit b0de6af,
which takes those counts apart, has -86.1 ps in the first half of the CIOQ arbiter instead. With
the arbiter's halves balanced (commit 965cfd9) the only miss is -6.0 ps at one endpoint of the
egress bank write, whose RTL did not change, and the estimate is met by 7 ps. The run of commit dfb49cd, with the
mends of the table read port and the request blocks, has one failing group instead, -214.3 ps into
the per-destination cell counts of lbs_voq, whose RTL did not change, with the estimate met by
37 ps. The run of commit ecd9d7b, whose table check keeps its results through a register reset,
has eleven failing groups, the worst -266.0 ps into the same counts, in units other than the
selector whose RTL did not change, with the estimate met by 10 ps. The run of commit ad384d0, in
which a pick error stops the input stage only while the node is in service, has one, -124.7 ps
into the packer's partial-cell RAM, with the estimate met by 50 ps. The run of commit 95408a8, in
which lbs_top takes the register block's last write before its isolation, has eight, the worst
-116.3 ps into the schedule table's bank picks from the slot timer, in units whose RTL did not
change, with the estimate met by 32 ps. The N = 8 layout build is laid out unit by
unit, because as a whole it synthesizes to 719,009 cells (`make pnr-synth-lbs_top`, commit
95408a8). Every unit passes layout at both corners at 2,350 ps with every net routed and no router
violation, and every routed unit is proved equal to its RTL (`make eq`). Slacks are in ps, and each row is one run of `make pnr-layout-<unit>` on the
RTL of the commit given, read by `make pnr-check-<unit>` and proved by `make eq-<unit>`:

| Unit | Cells | Slow corner setup / hold | Fast corner setup / hold | Router violations | Equivalence | RTL |
|---|---|---|---|---|---|---|
| lbs_slot_sel | 1,912 | 165.8 / 28.2 | 791.5 / 16.8 | 0 | proved | 3dffecc |
| lbs_slot_timer | 6,107 | 44.8 / 12.3 | 238.2 / 13.4 | 0 | proved | a1b4d3f |
| lbs_sched_tbl | 10,027 | 76.1 / 21.4 | 248.5 / 14.9 | 0 | proved | ad384d0 |
| lbs_csr | 16,843 | 102.8 / 12.8 | 362.2 / 12.7 | 0 | proved | 799112b |
| lbs_cioq_sched | 20,733 | 341.7 / 17.6 | 866.4 / 15.4 | 0 | proved | dfb49cd |
| lbs_bvn_sel | 41,009 | 634.0 / 16.3 | 1,012.9 / 13.9 | 0 | proved | ecd9d7b |
| lbs_mid | 46,771 | 58.7 / 25.4 | 248.2 / 16.5 | 0 | proved | 6faf271 |
| lbs_fab_rx | 52,547 | 135.1 / 18.0 | 315.4 / 14.9 | 0 | proved | a1b4d3f |
| lbs_fab_tx | 57,311 | 105.5 / 15.6 | 280.1 / 12.9 | 0 | proved | a2fd16d |
| lbs_voq | 106,793 | 305.7 / 25.2 | 360.8 / 6.2 | 0 | proved | 557029b |
| lbs_pack | 122,901 | 198.4 / 37.0 | 345.2 / 11.0 | 0 | proved | c7aef9c |
| lbs_reasm | 209,526 | 803.1 / 16.4 | 1,115.3 / 10.8 | 0 | proved | 8863a05 |
| lbs_egress | 216,903 | 203.8 / 23.4 | 782.3 / 9.2 | 0 | proved | 0452e91 |

lbs_slot_sel, lbs_csr, lbs_voq and lbs_pack changed for the CIOQ mode after the runs in their rows
and have not been laid out again. The other units' RTL is that of their rows, apart from
assertions, which synthesis does not read. The logic of lbs_top itself, which commit 95408a8
changes, is in no unit layout.


The synthesized layout build of commit 95408a8 (719,009 cells) passes the power-on test and the
gate-level register test from unknown values with every control output known (`make gate`). The tables,
with the commit each unit was laid out from, are in `syn/README.rst`, and the misses in
`doc/known_issues.rst`.

## Build and test

The tools are those listed in `tools/README.rst`, on PATH. The test command, which CI runs, is:

```
make ci
```

It runs `make lint schedules-check test elab coverage` and, beside them, `make mutants-ci` and
`make formal` on two more jobs each, because the mutants' equivalence proofs and the longest proof
tasks take one processor each for several minutes. With fewer than six processors `make formal`
runs in the sequence instead, after `elab`.

`.ci/run` installs what is missing and runs it. It passed on commit 8760a77 in 104 minutes,
with the formal proofs and every mutant row. The whole run has not been timed on two cores.

`make test T=<pattern>` runs the matching tests, `make sim T=<name>` runs one with its log.
`make test` builds each testbench model (top, file list and defines) once in the simulator and
runs all of its tests on that build. A test that starts from a random state builds its own model,
because the simulator keeps no build for that mode. Every job runs the simulator on one thread,
or on a quarter of the cores for the full-size node and for a build, and the runner holds one of
`JOBS` tokens per thread, so the jobs together never use more threads than `nproc` reports
(`tools/README.rst` has the details). The mutant runs build each mutant once and run its test on
that build, and the coverage builds and tests share one pool of `JOBS` jobs.

CI leaves out the tests below, because another test in CI runs the same scenario with the same
checks (with another seed, and with the service counts added). They stand in
`dv/top/lbs_top.nightly`, and `make test NIGHTLY=1` runs them with the rest.

| Test left out of CI | Test in CI that checks the same case |
|---|---|
| `top_reset_dp_alone` | `top_reset_dp_alone_counts` |
| `top_lock_loss_short` | `top_lock_loss_short_counts` (and `top_lock_loss_short_sos`) |
| `top_lock_loss_long` | `top_lock_loss_long_counts` |
| `top_slot_slip` | `top_slot_slip_counts` |
| `top_switch_during_relock` | `top_switch_relock_counts` |
| `top_rejoin_frame` | `top_rejoin_frame_counts` |
| `top_reset_twice` | `top_reset_twice_counts` |

`dv/unit/lbs_fabric.nightly` holds one more of these, `fabric_long_rejoin_n8`, the rejoin in a
65,536-slot frame at N = 8, whose N = 4 case `fabric_long_rejoin` runs in CI. The eight nightly
tests were run as a set on the RTL of release 1.1 (commit eb25184), with `make test NIGHTLY=1` and
`T` naming the eight, and all eight passed. The longest were `top_rejoin_frame` (133 s) and
`fabric_long_rejoin_n8` (89 s). The tests of the CI lists were not run again in that call.

`make formal` runs the proofs, `make mutants-ci` runs every row of the deliberate test bugs of
`dv/mutants/mutants.tsv` against its test. `make coverage` measures line and branch coverage and the
cover points in the open simulator over the models listed in `dv/coverage_models.txt`, and
`make coverage-all` over every testbench model. `make synth` synthesizes the full-size design, `make pnr` lays out the layout build unit by
unit, `make eq` checks each routed unit against its RTL and `make gate` runs the power-on and register
tests on the synthesized layout build. `make model` runs the protocol models, `make schedules` regenerates
the frame schedules and `make regs` regenerates the register package, header and table.
`make bvn-tables` regenerates the BvN tables from their decomposition, with the selector model's
entry sequences and the expanded schedules of the top-level tests, and `make bvn-check` checks the
committed ones against their generator, exact ψ, the entry limit and the lag target, together with
the decomposition's own cases (the design review's B5, random matrices at N = 32 and planted
faults).
