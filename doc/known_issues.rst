Known issues
============

This is the one list of failing tests, missed targets, features not yet built and weaknesses
found by tests, reviews or reasoning. Each entry has one line and its reason. The test runner
reads the section "Failing tests": a test named there still runs in every ``make test`` and is
reported as ``KNOWN``, but does not fail the run.

Failing tests
-------------

* ``top_lock_loss_short``: after a loss of lock the node still sends the cell of the next slot, and
  a status cell built before the loss that still says in service, because the transmit side acts on
  the registered node state.
* ``top_lock_loss_long``: the same fault as ``top_lock_loss_short``, with a longer loss.
* ``top_rejoin_frame``: the same fault as ``top_lock_loss_short``, at N = 8; the rejoin-frame
  checks themselves pass.
* ``top_slot_slip``: a node whose slot count slips finds its own misalignment and sends its first
  syncing status cell later than N slots after the slip (N/2 + 3 slots at N = 4 plus the relock).

Missed targets
--------------

* Clock at full size (``make synth``, slow corner, 2,350 ps, before placement): lbs_top misses by
  275 ps in the timing report and by 115 ps in the layout estimate. The failing paths are listed in
  ``syn/README.rst``; the worst are the receive marker port into the slot counters (-275 ps with
  40% of the cycle as input delay), the packer's queue-state repair (-196 ps), its partial-cell
  write word (-116 ps) and flush request (-111 ps), and the egress context table (-107 ps).
* Clock at full size, ``lbs_voq`` on its own: synthesis of ``lbs_voq`` at the default configuration (no placement) misses
  2,350 ps by 30 to 380 ps on the path from the dequeue request through the 256-way head select to
  the read address of the 16,384-entry link RAM and the RAM wrapper's write-bypass compare.
  Candidate fixes are a per-queue head cache in flops or a cheaper bypass; neither is done.

Features not yet built
----------------------

* ``make pnr`` (layout of the N = 8 build), equivalence of the routed netlist and the gate-level
  test from unknown state are not built. A trial layout stopped at hold repair: the port delays of
  the constraints are on the real clock with a 20 ps minimum, so input registers see the whole
  clock-tree latency as hold violations; the port delays must count from the clock at the
  registers before a layout can close.
* Line and branch coverage (``make coverage``) and the formal proofs (``make formal``) are not yet
  built.
* Mutants (``make mutants``): in the first run 14 of the 30 were caught and 16 survived their
  named test (m02, m03, m09, m13, m14, m15, m17, m18, m19, m20, m22, m25, m26, m27, m29, m30). Each
  survivor still needs a stronger test or a proof of equivalence; m02 (``classes > 2`` for
  ``classes > 1``) is equivalent for every build, whose classes are 1 or 8. Only the shares of
  ``lbs_reasm`` and ``lbs_csr``, all caught, run in CI.

Weaknesses
----------

* ``lbs_csr`` has functions that read the configuration, the time base and the switch registers
  without taking them as arguments (synthesis warns about it). Synthesis follows them at once and
  simulation may not, so the netlist and the RTL can disagree there.
* ``lbs_ram_1p`` can index its row read data past the end of a one-row macro tiling (synthesis
  warning); no test builds such a tiling.
* ``lbs_fab_tx`` drives ``cbuf_req`` straight from its launch-table lookup instead of a register,
  which leaves little of the cycle to the cell buffer's bank choice.
* A node that slips its slot count detects the slip within N/2 + 3 slots. At N = 4 that is more
  than the N slots the second review asked for, although the node keeps transmitting and no peer
  fences it.
* A peer whose stamps are always wrong (for example with a wrong ``LAMBDA``) is never fenced. Its
  cells are dropped and counted as stamp errors.
* The majority rule cannot detect this node's own slip when more than half of its peers are silent.
* ``lbs_voq`` holds one pending flush destination and one truncated queue at a time toward
  ``lbs_fab_tx``; an assertion guards the case of a second one.
* ``lbs_egress`` counts at most one corrected and one uncorrectable error per cycle across its
  RAMs. A double error in a free-list or completion-queue entry loses those chunks and is not
  tested.
* A second purge of one source that arrives before the first purge's discards are queued in
  ``lbs_egress`` would lose a chain. It is asserted, not handled.
* ``lbs_mid`` tags an entry with 12 bits of its match slot, so a time jump of an exact multiple of
  4,096 slots is not caught by the tag. Cells held when the node leaves service are always dropped,
  which covers this in practice.
* The open cell of the queue that took the latest ingress beat is served from a register in
  ``lbs_pack``, so an error in its RAM copy is not seen until the queue's next packet.
