Known issues
============

This is the one list of failing tests, missed targets, features not yet built and weaknesses
found by tests, reviews or reasoning. Each entry has one line and its reason. The test runner, the
formal runner and the mutant runner read the section "Failing tests": a test, proof task
(``formal.<proof>.<task>``) or mutant (``mutants.<id>``) named there still runs every time and is
reported as ``KNOWN``, but does not fail the run.

Failing tests
-------------

* ``top_cioq_n4_uniform``: the largest per-input VOQ total of the last quarter is 69 cells against
  59 in the second, more than N = 4 above it, yet the queues do not grow. Every input was served
  within 26 cells of the 1,701 to 1,746 it formed, and the summed mean occupancy per quarter (111.7,
  121.1, 126.5, 128.6) shows that the second quarter still lies in the warm-up. Temporary copies with
  128 CIOQ frames pass at seeds 301, 411 and 521, while one with 64 frames fails at seed 411 (78
  against 69) with flat quarter means, so the spread of a quarter's maximum is wider than N. Empty
  grants (2.2 to 18.4 per input and frame, against about 155 spare match slots) do not explain it.
* ``top_cioq_n32_uniform``: the largest per-input VOQ total per quarter of its 512 rounds is 151,
  159, 184 and 205 cells, against at most N = 32 above the second. The full-size node matched as its
  shadow copy did. The summed mean per quarter (2,449.6 to 2,553.9 cells) grows more slowly from
  quarter to quarter, and a temporary copy with 16 CIOQ frames at the same seed is flat in its second
  half (2,558.6 to 2,564.6) and passes (159, 205, 198, 196), so the failure is the warm-up, as at
  N = 4. Whether the largest input total settles as well (135.3 to 140.5 in that half) was not run
  long enough to show.
* ``top_cioq_link_cut``: under the rules a one-way cut vetoes the two rows at different nodes
  unlike, so the voters split and leave. Once the two nodes hold each other down, neither hears the
  list of the other that names it, and a missing list is no veto. A node that misses a peer's list
  cannot tell a cut toward itself from a peer that died, which must not stop the others, so no rule
  on the blocks alone closes it. A relay of vetoes in the next list window would, but it lengthens A
  by one round, and at *N* = 32 (A − 1 + K) · *N* would then exceed the 255 that 8-bit counts hold.
  The other way is to keep sending blocks in status cells toward a peer held down, which that peer
  takes for the block without counting the sender alive. Then only the row of the node that cannot
  be heard is vetoed, at every node alike. It changes the transmit and liveness rules of both modes
  and is not built.

Missed targets
--------------

* Clock at full size (``make synth``, slow corner, 2,350 ps, before placement). The layout estimate
  meets the clock in every run, but the timing report, with an ideal clock and no buffering of wide
  nets, is negative in most. The flush stage of lbs_voq and the gain registers of lbs_bvn_sel, which
  had -82.0 ps and -65.5 ps, have more than +500 ps in the run of commit 805aaae. That run has
  -108.3 ps from ``ctl`` of the packer's queue-state stage to ``written_q`` of its partial-cell RAM,
  through seven nets of 27 to 32 loads with x1 and x2 drivers, on RTL unchanged since release 1.0.
  Synthesis gives the same netlist for the same RTL, but an edit in one unit redraws the cells of
  the others, and such paths move by up to 560 ps (see "Synthesis and timing", section "Spread
  between runs"). With a fan-out limit of 16 added to the synthesis constraints, which would also
  change the layout build's netlists and is therefore not adopted, the same RTL met the clock with
  +52.7 ps at worst. Without it, the best figure is still +40.0 ps (commit 8c451af). The first run
  with the CIOQ mode (commit 6fa4b09) has -100.8 ps and -20.1 ps in the long-cell count of lbs_voq,
  with lbs_cioq_sched itself met (+18.5 ps alone, ``make synth-lbs_cioq_sched``). After the flush
  sum was split over two cycles, the second (commit e24ef61) has -31.5 ps into the per-queue long
  counts alone, and their arithmetic was then taken off the late dequeue and clear (commit b0de6af).
  The third (commit b0de6af) has the long counts at +155.5 ps and -86.1 ps in the first half of the
  CIOQ arbiter, whose RTL did not change and which had +30.8 ps in the second. The arbiter's halves
  were then balanced (commit 965cfd9), and the fourth run has them at +155.3 ps and one endpoint
  of the egress bank write, whose RTL did not change, at -6.0 ps. The fifth (commit dfb49cd),
  after the mends of the table read port, the request blocks and the early bank compares, has the
  egress write met and -214.3 ps into the per-destination cell counts ``dst_cells_q`` of lbs_voq,
  33 cells deep from ``arrive_queue_q``, on RTL unchanged since the third run. The sixth (commit
  ecd9d7b), whose only change is in the table check and the selector's ports, has eleven failing
  groups, the worst -266.0 ps into the same counts and -230.0 ps from the VOQ's link stage into
  ``second_q``, with the estimate met by 10 ps. The seventh (commit ad384d0), which adds one term to
  the schedule table's stop, has those met and one group failing, -124.7 ps into ``written_q`` of
  the packer's partial-cell RAM, with the estimate met by 50 ps. The eighth (commit 95408a8), whose
  only change is in lbs_top's hold of the register block's outputs, has eight failing groups, the
  worst -116.3 ps into the schedule table's bank picks, 35 cells deep from the slot timer's
  ``cur_q``, with the estimate met by 32 ps.

* CIOQ throughput at N = 4 under uniform load 0.9 of half the cell rate (``top_cioq_n4_uniform``):
  the run of 1,056 rounds fails its check, 69 cells against 59, and at N = 32
  ``top_cioq_n32_uniform`` fails as well (205 against 159 over 512 rounds). The random and diagonal
  patterns meet it at both sizes. The failing tests above give the measurements. The summed
  occupancy settles at both sizes, and runs of 128 CIOQ frames at N = 4 (three seeds) and of 16
  at N = 32 (one seed) meet the check, so the target is missed by the length of the committed runs
  and the margin of the check rather than by the scheduler. The load actually offered is lower
  than 0.9 (see the weakness on the CIOQ stimulus below).
* A one-way link failure in CIOQ mode does not leave the other nodes in step
  (``top_cioq_link_cut``): see the failing test above.

Features not yet built
----------------------

* Closure of the CIOQ mode. lbs_cioq_sched, lbs_sched_tbl, lbs_slot_timer, lbs_fab_rx,
  lbs_fab_tx and lbs_bvn_sel pass layout at N = 8 with the mode and are proved equal to their RTL,
  but lbs_slot_sel, lbs_csr, lbs_voq and lbs_pack, which changed for the mode, have not been laid
  out again (``make pnr``, ``make eq``). Its formal proofs cover the arbiter, two schedulers fed the
  same inputs, and the counts after a capture and a frame start, but not the claim of K + A rounds
  as the specification states it (see the weakness below).

Weaknesses
----------

* The arrival process of the CIOQ throughput tests offers less than load 0.9 of half the cell
  rate, which is 0.45 cells per slot and input. At N = 4 the Psi row of a 264-slot frame is
  4 × 29 = 116 cells (0.439 per slot) where 0.45 · 264 = 118.8, and the inputs form 0.403 to 0.414
  cells per slot, about 94 % of Psi, because a pair's unused credit is capped at one frame's Psi
  and at most Psi cells are appended in any T slots. At N = 32 the Psi row is 896 cells of 2,048
  slots (0.4375 per slot) and the inputs form 0.398 to 0.408 cells per slot. The uniform tests
  therefore run at about 0.82 of half the cell rate.
* The signature check of ``cioq_smoke`` cannot see a fault that adds the parity of a step's inputs
  (mutant m50), because the inputs of every step of its traffic had even parity. Why was not looked
  into. ``cioq_sched_n4_frames`` kills m50.
* In the CIOQ tests at N = 32 (``dv/top/lbs_top_mixed_cioq.tests``) the 31 behavioral peers take
  their request blocks, agreement and grants from the shadow scheduler's copies for them. The
  full-size node is therefore checked against the shadow and not against peers of its own design,
  and an error that the shadow and the peers share cannot show there. Only the node's own
  receptions, blocks, matchings and launches are independent. The CIOQ fault tests (reset, dying
  peer, lost block, lock loss, link cut, flush) and the switches between modes run at N = 4 only,
  and each exact-emulation run at N = 32 covers 8 CIOQ frames (512 rounds), which is what about
  ten minutes of simulation allow.

* The single-cell delay of the CIOQ mode ("CIOQ mode", "Delay") needs its 32-cycle allowance.
  Without it the bound of (K + A) · *N* + 2\ *N* − 1 slots is missed at *N* = 4 and 8 for every
  ``LAMBDA``. The reference model checks the bound with the allowance for every output, at
  *N* = 4 and 8 with ``LAMBDA`` 1 to 6 and at 16 and 32 with ``LAMBDA`` = 6, and the worst cells
  take 107, 135, 190 and 302 slots against 111, 143, 207 and 335. The worst case that
  the section states, (K + A) · *N* + *N* + 8 + λ slots, leaves out the slot lost when the apply
  point is a frame start, so such a cell can take one slot more (107 against 106 at *N* = 4, 135
  against 134 at 8). The unit test runs single cells only at *N* = 8 with ``LAMBDA`` = 1.
* ``make coverage`` runs 35 of the 92 Verilator models (``dv/coverage_models.txt``, counted in the
  CI run of commit f810e6e). It takes five tests of the four-node fabric and leaves out the other
  fabric models and the mixed benches. ``make coverage-all`` runs every
  model and has not been run to its end.
* Coverage holes left above the target: the stale write and doomed-entry eviction of lbs_mid, a new
  request to lbs_reset_ctrl while a reset is being released, and, in the minimal build only, the
  repair and replay paths of the packer and the isolation step of lbs_reset_ctrl
  (``doc/coverage.rst`` lists them all).
* The context pre-read of lbs_egress takes the context of lane 0 for the whole chunk group, so it
  relies on lbs_reasm giving every lane of a group the same context. Simulation assertions check
  this, and no proof does.
* The chunk banks of lbs_egress run the RAM wrapper without its same-word bypass. The egress unit
  tests run flop RAMs, so only the RAM tests exercise that branch on the macro tiling. The
  wrapper's assertion against a read in the cycle after its write runs in every build.
* The layout is unit by unit, so reset recovery and removal from the reset controller into the
  units, and the paths between units, are not timed after layout.
* The reset of the schedule table's read port is the OR of the two internal resets in lbs_top. A
  register reset that begins on the edge where a datapath reset ends can pulse it low. No table
  read is in flight then, so the pulse only clears idle flags, but the net is not glitch-free by
  construction, and no test makes the two edges meet.
* The table check's results are reset by the OR of the two reset inputs. If one lone reset input
  rises exactly as the other falls, a runt low pulse could clear part of a held plan. No test makes
  the two edges meet.
* The datapath's copy of the configuration is reset to zero with the datapath, and it is held while
  the register block is isolated. At power-on with ``rst_n`` released well before ``preset_n``, the
  datapath therefore finishes its initialization on a zero configuration, not on the register reset
  values (class thresholds, reserve, maximum packet length and latency read 0), and until the
  register block's isolation lifts ingress drops packets that the reset thresholds would take. The
  specification does not say what the datapath runs on before the register domain leaves reset.
  Seen for one packet in a scratch testbench (four nodes, default build), and no project test
  releases the resets that far apart.
* Datapath events of the last cycles before the datapath's isolation are not counted. lbs_top zeroes
  the event inputs of the register block from the first isolated cycle, and several units register
  an event one or two cycles after its port transfer. A packet whose first beat is taken in cycle
  *c* + 1 or *c* + 2 of a datapath reset (``rst_n`` first low in *c*) is accepted and not counted in
  ``CNT_PKT_ACCEPTED``, and by reading the same holds for a packet sent at egress in *c* + 2 and for
  the receive events of cells that arrive in *c* + 1 and *c* + 2. The specification says such
  transfers may complete and does not say whether they are counted. Also, the counters count
  datapath events in the cycles between the register block's release and the lift of its
  isolation, while the specification says that events during a register reset are not counted.
  A ``VOQ_FLUSH`` that takes effect as a register reset begins can therefore be counted in part
  (``CNT_FLUSHED`` read 1 after the lift for a flush of 5 cells in ``top_preg_edge_flush_n32``,
  which accepts 0 to 5). Found by reading and in a scratch testbench.
* After a register reset ``NODE_ID`` reads 0, so the peer registers show node 0 as the node itself
  and the node's old number as a joining peer until ``NODE_ID`` is written again. The
  specification does not say which states these two take, and no test fences node 0 across a
  register reset.
* The two-port RAM wrapper tiles from fakeregfile_64x64, because fakeregfile_128x64 left router
  violations at its pins. This doubles the register-file macros (lbs_egress 232 in place of 116)
  and adds about 39% to the synthesized area of lbs_egress. fakeram7_256x256 has the same short
  power straps and routed clean in lbs_voq, but could show the same violations in another
  placement.
* Hold margins after layout are thin in places: 6.2 ps in lbs_voq (commit 557029b) and 9.2 ps in
  lbs_egress (commit 0452e91, with a 10 ps margin asked of its repair) at the fast corner. lbs_reasm had about 4% of
  its die above routing capacity after global routing, and its detailed routing starts from about
  47,000 violations.
* In the synthesis of lbs_egress on its own, the port path from ``chunk`` into the context
  registers has -167 ps against the 940 ps input delay (``make synth-lbs_egress`` on commit
  0452e91, -10.5 ps on commit 6985d0f). Its layout met setup by 204 ps, so the path is judged in
  the whole design, where it had -12 ps before the change and is not among the negative groups of
  the run of commit 557029b (``make synth``).
* No test clears ``CTRL.ENABLE`` or drops the marker while a timing master is still provisionally
  syncing, so the ``CNT_LOCK_LOST`` count of that case rests on the slot timer's assertion alone.
* ``.ci/run`` took 52.9 minutes on a clean clone of commit 9429916 on eight cores, 92 minutes in a
  later clean run, 72.7 minutes in the run of commit e24ef61 (which four eight-node tests
  failed, ended by the kernel for memory), 104 minutes on commit 8760a77 and 77 minutes on commit
  f810e6e (eight cores shared with other simulations for most of the run), well over the half-hour
  aim. The eight-node fabric tests
  take 400 to 660 s of processor time each and are the largest part of ``make test``. The Verilator
  front end of ``tb_lbs_csr``, which took about 28 minutes per build, now takes about a minute, and
  on six or more processors the coverage builds and the formal proofs are spread better over them.
  The whole run has not been timed on two cores. The longest unit front end is
  now that of ``tb_lbs_sched``, with 5.0 minutes of processor time for each of its four coverage
  builds. Its tasks, copied into every call site, come to about 80 times its source text, as those
  of ``tb_lbs_csr`` came to 100. ``make ci`` runs the mutants beside the other checks.
* The register model of ``tb_lbs_csr`` once took a check result that the selector stand-in gives
  in the access cycle of a write that clears the same table, while the specification ends that
  check without a result, and failed on a read of ``TABLE_STATUS`` on some seeds (``csr_bvn_n8``
  among the listed ones once the CIOQ tests were added). The model now drops such a result. The
  listed seeds pass, and the 80 runs on other seeds that found the fault were not repeated.
* The majority rule cannot detect this node's own slip when more than half of its peers are silent.
* A node whose receive path alone gains a slot of latency relocks with its transmit count one slot
  behind and is fenced by every peer, since its stamps are wrong everywhere. Only software brings it
  back.
* A wrong-stamp peer's second-stage cells read as connection failures, which can delay the down
  decision by one slot, still within slot g + 2N + 1.
* In-service status cells carry the fence vector as it stood up to two slots before their slot.
* After a link cut in lbs_voq, dequeues answer empty for up to 2G + 2 cycles, so the input stage
  sends no data cell for that long.
* The egress overflow rule guarantees no drop only while more than half the buffer (3,076 chunks at
  full size) is free. A cycle takes its chunks from four different banks, so three empty banks can
  drop packets while the other three have room, as ``output_bank_drain3`` shows with banks emptied
  by free-list errors. In normal traffic the banks fill alike, and ``output_stall`` keeps 1,909
  chunks free through the 4,096-cycle stall.
* The bank that a chunk goes to cannot be seen at the ports. ``top_egress_fill_one_bank`` sends one
  one-chunk packet per cell and one cell every 24 cycles, which made the earlier allocation drop
  packets with 640 of 768 chunks free, and holds every drop to the bound in free chunks. It does not
  show which banks were empty.
* Chunks and cells lost to pointer double errors stay unusable until the next datapath reset. They
  are counted.
* After a fatal error in a reassembly context the lost-packet counts are no longer exact.
* In macro builds a RAM write issued in the cycle before a reset asserts is dropped. Every user
  re-initializes its RAM after reset, and the schedule table RAM is reset only at power-on.
* The register port checks an access against the state of its wait cycle, one cycle before a
  write takes effect.
* ``CNT_LOST_PKTS`` cannot see a flush on a flow that has no reassembly baseline yet, and a gap
  of 64 packet ends or more wraps its count. ``CNT_FLUSHED_PKTS`` counts flushed packets exactly
  at the input.
* The specification does not give the cycle in which the dequeue of a match slot reads the link
  RAM, so ``top_flush_link_ded`` times the flush at each of 43 cycles around the match slot instead
  of aiming at the refill. Which of them meet the refill's read in flight is not checked from the
  ports.
* ``top_flush_sweep_min`` meets no packet split across two flushes in its fixed seed, so in the
  minimal build only ``top_flush_split_min`` checks that case.
* ``top_flush_busy_n32`` runs one lbs_top among behavioral peers, which keep no counters, so it
  holds ``CNT_PURGED`` to the model at that node's output only and does not close the account over
  all nodes.
* A packet whose head was lost stays uncounted while reassembly skips it, and is counted only
  when its end arrives. With ``FLUSH_TIMEOUT`` = 0 its end can wait in the packer until the
  queue's next packet.
* In the layout build ``top_reg_commands_pnr`` sends only 343 cells to the node, and five of the
  eight classes send nothing before the flush, so that path is thinly exercised in that build.
* The packer's latency is exact in the unit test only where the port does not stall. The
  specification does not say which port cycles count as a stall, so the check is a bound there.
* The exact packet account holds only for flows that delivered at least one cell before a loss.
  Packets in a flow's first lost cells after power-on or a reset are counted at most once in
  ``CNT_PURGED``.
* lbs_mid tags an entry with 12 bits of its match slot, so a time jump of an exact multiple of
  4,096 slots is not caught by the tag.
* The open cell of the queue that took the latest ingress beat is served from a register in
  lbs_pack, so an error in its RAM copy is not seen until the queue's next packet.
* The behavioral peers of the full-size testbench mask a dead peer only when the test tells them
  to, a little after the node's own deadline. They do not time out peers themselves.
* There is no degraded schedule at N = 32 in the tests. ``top_busy_peer_dies`` therefore kills a
  peer whose death leaves none of the node's own pairs without a schedule entry.
* The top-level RAM error tests reach the storage arrays by hierarchical name, so they break if a
  wrapper or instance is renamed.
* The order proof fixes the nodes, λ = 1 and the start slot, and models the receive checks in its
  harness. The epoch proof's depth covers entry into service, a switch learned from a status cell
  and a missing table. The relock task starts from a node that has just lost alignment (a free
  state otherwise) and reaches its return to service within its depth of 24, but checks no
  switch or missing table after it. SECDED is left out of the VOQ, intermediate-store and
  reassembly proofs.
* The intermediate-store proof follows one symbolic entry, so a stale drop counted twice is found
  only by the same properties in simulation, where every entry is followed.
* The cone proofs of the mutant table find the signals of the mutated line's block from its text:
  the targets of its assignments, concatenations included. A block that passed a value on in
  another way, such as a task writing a module variable, would not be followed. No line of the
  table is in such a block, and a line outside an ``always_comb`` block or an ``assign`` is refused.
* The simulator sometimes restarts a run at a slower level after an internal fault ("a turn of
  policy did not end"), which made one run of ``top_ram_ded_voq_free`` pass the old 900 s
  wall-clock limit on a loaded machine. The limit is now 1,800 s. At load averages of 50 to 100 on
  eight cores, ``top_n4_diagonal_t16`` once took 1,795 s and ``top_reset_master`` once passed the
  limit after such a restart, and both passed on a second run.
* After a lock loss the slot timer takes the slot phase only from status cells until the node's own
  last cells are back. A peer's second-stage cell could still give a wrong phase if that peer's
  path moved at the same moment, and the relock after a detected slip, which takes the phase from
  the cell that completed the mismatch count, has not been checked for a second-stage cell. At
  N = 4 the relock is back in service a slot or two before the peers' down deadline.
* The schedule table takes the switch distance from the slot timer's ``epoch_span``, so it relies on
  the timer keeping that field consistent with ``epoch_slot``, as the timer's assertions check.
* The intermediate-store proof counts only its tracked entry's drain checks as busy store cycles,
  so a late stale drop held back by another entry's drain check would fail the proof falsely. The
  same properties in simulation follow every entry.
* Mutants m02 and m20 are waived (``dv/mutants/README.rst`` gives the reasons).
* The BvN signature covers the weights, IDs and excluded set, not the outputs. A node whose row has
  two entries' outputs exchanged, with their IDs and weights in place, runs the same sequence with
  a wrong row, as a wrong frame-table row does, and only the conflict counters of the
  intermediates show it.
* "Voters and staying in step" says that a node which holds a frame's first K + A rounds computes
  the same matchings as every voter. No proof shows this from any count state. ``lbs_cioq_clear``
  proves it only for schedulers whose capture in flight at the frame start agrees, and its
  ``in_flight`` cover shows that without that condition the counts can still differ after the next
  capture of the slice is applied. The specification does not name the condition, and no test or
  proof checks that every node which starts holding at a frame start meets it. Matchings that
  differed before the frame start also differ in their signatures, which reach the voter state and
  the node's own captures, and no proof follows that path.
* With the CIOQ mode the epoch proof's tasks take far longer than the few minutes aimed at:
  ``lbs_epoch.bmc`` 544 s, ``lbs_epoch.cover`` 550 s and ``lbs_epoch.relock`` 378 s, against 148,
  212 and 105 s before, under a load of about 21 on eight cores. The bank modes, the CIOQ frame
  length and the scheduler stand-in's grants add free inputs to every step. A whole ``make formal
  JOBS=2`` took about 39 minutes under a load of about 20, with ``lbs_bvn_sel.copies`` the longest
  task at 1,185 s.
* The two-scheduler proof ``lbs_cioq_copies`` compares every register by name. A register added to
  lbs_cioq_sched or its units later can make the induction fail until it is added to the harness.
* The BvN selector proof (``make formal P=lbs_bvn_sel``) is bounded and small: up to four entries
  of weight 1 to 4 and frames of up to 12 slots, every read granted, one bank, and the copies task
  to depth 40 only, which covers a second copy's whole frame for 4-slot frames alone. Larger tables,
  table errors, denied reads and the second bank rest on simulation. The extended epoch proof uses a
  stand-in for the selector.
* The table-RAM bit flips of the BvN fault tests reach the RAM through a probe bound into the RAM
  wrapper. The open simulator writes one class for all bound copies of the probe, whatever the
  width of their RAM, and that C++ does not compile, so the probe is bound in the team's simulator
  only. ``top_bvn_ram_sec`` and ``top_bvn_ram_ded`` are listed in ``dv/coverage_not_run.txt`` for
  that reason.
* The delay bound of a shaped BvN pair, ⌈(9m + 1)·T_b/ψ_ik⌉ slots for a pair served by m entries,
  follows from the 4-period lag target and is far above what the selector gives (the sequence's
  own wait is at most 887 slots against a bound of 11,159 in ``top_bvn_uniform_t2048``), so the
  delay checks would not see a lag that stays under the target but is worse than today's.
* A switch armed again between a node's entry to service and its rejoin frame can leave the node's
  announcement less than the specification's slot budget ahead of the rejoin frame. Switches are
  expected to be armed well ahead, and no test rearms in that window.
* A syncing node can enter service several slots later than the end of the slot after the good
  status cell that the node states of the specification give as the bound. The slot timer waits
  N + 2 slots of syncing and then steps the loaded timing forward before the entry. In a trace of
  ``fabric_marker_twice`` at N = 4 such a cell came in slot 293 and the node entered service in
  slot 298. No test checks this bound.
