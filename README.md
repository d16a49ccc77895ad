# Cuttyhunk-LBS

Cuttyhunk-LBS is the 400 Gb/s endpoint of a load-balanced cell fabric of up to 32 nodes joined by a
passive cyclic-permutation core. Every node carries one endpoint, which acts as input (virtual
output queues), intermediate (one held cell per output and frame position) and output
(reassembly and egress). Matchings from a frame schedule are interleaved across the intermediate
nodes, so the fabric emulates an input-queued crossbar with a fixed delay and delivers every flow
in order with no resequencing. The design follows "The Interleaved Matching Switch Architecture"
(Lin and Keslassy), with its two meshes combined into one link at twice the line rate.

```
            host ingress (AXI4-Stream, 1,024 b)                host egress (AXI4-Stream)
                     |                                                   ^
                 lbs_pack ---> lbs_voq (16,384 cells)          lbs_egress (6,144 chunks)
                                 |    ^                                  ^
   lbs_sched_tbl -> lbs_slot_sel-+    | cell reads                   lbs_reasm
                                 v    |                                  ^
                             lbs_fab_tx <--- lbs_mid <--- first stage ---+--- lbs_fab_rx
                                 |       (2N cells)                  second stage    ^
                                 v                                                   |
                fabric transmit (2,048 b per cycle)         fabric receive (2,048 b per cycle)

   lbs_slot_timer: slot, round and frame counters locked to the receive marker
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
- Class selection by strict priority over deficit round robin.
- Intermediate store of 2N cells with conflict detection and cut-through.
- CRC-32 on every cell, SECDED on every buffer and pointer RAM, slot-stamp and epoch checks,
  sequence-gap detection with purge, dead-peer fencing with fence reports, loss-of-lock relock and
  rejoin at a frame boundary, egress overflow with whole-packet drops. Every error has a counter.
- Build options in one configuration struct: SECDED, cell packing and classes beyond one can be
  left out (`LBS_CFG_MIN`).

## Documents

- `doc/interface.rst`: ports, cell format, timing, rules and registers (the specification).
- `doc/architecture.rst`: the design as a new colleague should learn it.
- `doc/design_review.rst`: the faults found in the plan and what covers each.
- `doc/known_issues.rst`: failing tests, missed targets, features not yet built and weaknesses.
- `syn/README.rst`: synthesis constraints and the timing results of `make synth`.
- `sw/lbs_regs.h`: the register header for software.
- `tools/README.rst`: the simulator, synthesis, layout and equivalence tools and which step uses
  which.

## Measured results

Figures from `make test` (simulation, four reduced nodes at N = 4 joined by a behavioral cyclic
fabric, fabric latency of one slot). Delay counts from a cell's append to its VOQ to its
acceptance at the output; the target is T + 2N − 1 slots plus 32 cycles.

| Test | Traffic | Worst delay | Target |
|---|---|---|---|
| `top_n4_uniform_t8` | uniform, T = 8, load 0.9 | 53 cycles | 62 cycles |
| `top_n4_uniform_t16` | uniform, T = 16, load 0.9 | 66 cycles | 78 cycles |
| `top_n4_diagonal_t8` | diagonal, T = 8, load 0.9 | 52 cycles | 62 cycles |
| `top_n4_diagonal_t16` | diagonal, T = 16, load 0.9 | 66 cycles | 78 cycles |
| `top_n4_min` | uniform, T = 16, minimal build | 67 cycles | 78 cycles |

The full-size node (`LBS_CFG_DEFAULT`, N = 32) runs against 31 behavioral peers written from the
specification's timing rules. Figures are for the cells that pass through the full-size node as
input, intermediate or output.

| Test | Traffic | Worst delay | Target |
|---|---|---|---|
| `top_delay_uniform_t64` | uniform, T = 64, load 0.9 | 275 cycles | 286 cycles |
| `top_delay_uniform_t320` | uniform, T = 320, load 0.9 | 767 cycles | 798 cycles |
| `top_delay_diag_t64` | diagonal, T = 64, load 0.9 | 242 cycles | 286 cycles |
| `top_delay_diag_t320` | diagonal, T = 320, load 0.9 | 634 cycles | 798 cycles |

In every one of these tests each second-stage cell arrived at exactly its shadow crossbar's
departure slot plus the output's fixed offset, within 2N slots of its launch, every packet was
delivered byte-exact and in order, and the conservation account closed. `top_n4_backlog` checks
that a continuously backlogged pair is served exactly ψ_ik cells in every frame after the first.

| Figure | Measured | Target | Make target |
|---|---|---|---|
| Payload bytes carrying packet data, 64 to 1,518-byte packets | 99.88% | at least 95% | `make test T=pack_efficiency` |
| Egress stall of 4,096 cycles at full load, full-size egress buffer | no packet lost | no loss | `make test T=top_egress_stall` |
| Dead peer declared after its last good cell | 2N + 1 slots | within 2N + 2 | `make test T=fabric_dead` |

Not yet met or measured: timing closure at full size (`make synth` reports the paths that miss)
and layout. See `doc/known_issues.rst`.

## Build and test

The tools are those listed in `tools/README.rst`, on PATH. The test command, which CI runs, is:

```
make lint mutants-ci test elab
```

`make test T=<pattern>` runs the matching tests, `make sim T=<name>` runs one with its log.
`make model` runs the protocol models, `make schedules` regenerates the frame schedules,
`make regs` regenerates the register package, header and table, and `make mutants` runs the
deliberate test bugs of `dv/mutants/mutants.tsv` against their tests (`mutants-ci` runs the share
of the units listed in the Makefile, whose every mutant is caught).
