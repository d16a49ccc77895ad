Design review
=============

The architecture was reviewed before design work began. Reviewers who had no part in the plan worked
concrete cases through it and recomputed its budgets, and every fault they could show is listed
below with its fix. Rows R1 to R12 come from the first review and rows C1 to C6 from a second one. Rows B1 to B5 come
from the review of the Birkhoff–von Neumann schedule mode, which was added after release 1.0 and
reviewed the same way before its design. Rows S1 to S6 come from the review of the speedup-two CIOQ
mode, S6 being a fault found while its specification was written. Tests named here are in the test lists under ``dv/``; a test marked "planned" does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A cell bank chosen by the parity of the write cycle leaves one bank idle. Back-to-back 240-byte
       packets complete every cell in the same cycle parity, so one bank fills while the other stays
       empty and an admitted packet finds no room.
     - high
     - A cell is written to a bank that is not being read in that cycle and has room (the emptier one
       when both qualify), through a two-entry write buffer. Ingress is held while the buffer is full.
     - voq_bank_fill
   * - R2
     - With a cap per aligned frame the delay target fails. At T = 64 with ψ = 2 at positions 10 and
       40, two cells arriving late in one frame take both positions of the next, and a cell arriving
       early in that frame waits 102 slots.
     - high
     - Arrivals keep to ψ_ik in every window of T slots, which is the paper's assumption. The aligned
       process is still run and its worst delay reported, but it is not held to the target.
     - top_n4_uniform_t8, top_n4_uniform_t16, top_n4_diagonal_t8, top_n4_diagonal_t16 (held to the
       target), top_n4_aligned (reported only); top_delay_uniform_t64, top_delay_uniform_t320,
       top_delay_diag_t64, top_delay_diag_t320 at N = 32
   * - R3
     - The pipeline budget counted the fabric latency once, although slot numbering hides it on both
       hops, and left out the eligibility wait and the output checks.
     - high
     - The allowance is E + L + 2λ + M + R − 1 slots in absolute time, each term a fixed number in
       the specification, with the input stage on the transmit slot count.
     - the delay tests above, which check every cell at exactly t + D(k)
   * - R4
     - With L = 8, λ = 1 and M = 2, input 24 launches its cell of match slot 0 in slot 8 and output 9
       receives it in slot 73, which is 65 slots and more than 2N.
     - medium
     - M = 1. A cell whose drain slot is the first one it can make is cut through in three cycles
       instead of being stored.
     - transit check on every delivered cell in the top testbench; mid_timing (every drain distance,
       cut-through included); top_n4_uniform_t16 requires a cut-through
   * - R5
     - A packet starts on a queue just as its open cell times out. The scanner flushes the bytes from
       the RAM while the same bytes sit in the working register, so they are sent twice. Separately,
       a run of one-beat packets keeps both RAM ports busy and a stale cell elsewhere is never
       flushed.
     - high
     - Valid, fill and age of each queue are kept in flops. The scanner skips the queue in the working
       register and the one being read, and a flush takes a reserved cycle with ingress ready low.
     - pack_flush_race, pack_flush_starve
   * - R6
     - A node that loses lock stops transmitting, so every peer fences it within 2N + 2 slots. It then
       hears nothing and can never relearn the slot number without software.
     - high
     - Node states unlocked, syncing and in service. A syncing node sends flagged status cells at
       once and peers hold it as joining, which is never fenced before its first good cell. Relock
       has a bound well inside 2N slots.
     - fabric_marker, top_lock_loss_short, top_lock_loss_long
   * - R7
     - After a datapath reset a node cannot recover the frame phase from a 16-bit stamp. At slot
       70,000 with T = 320 the stamp points to frame position 304 instead of 240.
     - high
     - Status cells carry the full slot and frame numbers, the frame position and length, the epoch
       and the pending switch, and one good status cell sets the whole timing.
     - fabric_learn_t320, top_reset_rejoin_wrap
   * - R8
     - The timing master comes out of reset, hears no peer because all have fenced it, starts again
       at slot 0 and knocks every other node out of alignment.
     - high
     - The master bit acts only at a cold start commanded by software and clears when the node first
       enters service. A node declares its own loss only when most peers disagree with it.
     - fabric_reset_master, top_reset_master
   * - R9
     - The link from node 3 to node 1 fails in one direction. Nodes 1 and 3 fence each other, but
       nodes 0 and 2 keep sending cells for node 3 through intermediate 1, which drops all of them.
     - medium
     - Every header carries one rotating entry of the sender's fence vector. An input masks schedule
       entry (t, k) while intermediate j(t) reports k as fenced, and drops before that are counted.
     - fabric_fence, fabric_oneway, top_link_cut_oneway
   * - R10
     - A cell holding the end of packet A and all of packets B, C and D fails its CRC. The gap purges
       A, but B, C and D are counted nowhere.
     - medium
     - The header carries the flow's count of packet ends modulo 64, so the output counts exactly how
       many packets a gap took.
     - output_r10, output_gap_small, top_crc_small_pkts
   * - R11
     - A node whose next table is not ready at a switch keeps the old epoch. It drops everyone's
       cells passing through it as epoch mismatches, and with a new frame length its later switches
       land on the wrong slot.
     - high
     - The switch registers hold the new epoch and frame length, and every node moves its epoch and
       frame count at the switch frame. Only the input stage of a node without a table stops
       matching.
     - sched_switch, fabric_switch, top_switch_missing_table
   * - R12
     - The egress buffer was too small and had too few ports. A cell of packets of 64 bytes or more
       can need five chunk writes (six with smaller packets), and a 4,096-cycle stall at full load
       brings in about 4,150 chunks, more than 4,096.
     - high
     - 6,144 chunks and six chunk writes per slot. Host egress carries one packet per beat, so
       sustained small packets overflow it by design and are dropped whole.
     - output_stall, output_overload, top_egress_stall, top_egress_fill_one_bank
   * - C1
     - Node 3 loses alignment in frame 999 and relearns its timing in frame 1000, after the switch
       slot. It takes the new epoch number but keeps matching from the old table, and its cells meet
       cells of other inputs at the intermediates in every frame. Every epoch check passes.
     - high
     - Each table stores its epoch number. At every frame start the input stage uses the ready table
       whose epoch is the one in force. If there is none it matches nothing and raises the
       missing-table cause.
     - sched_switch (relearn after the switch frame), fabric protocol model;
       top_switch_during_relock (planned)
   * - C2
     - Asserting one reset alone clears flops between clock edges, and the other domain, still
       running, samples configuration, table addresses or counter events while they change.
     - high
     - A lone reset is synchronized as a request. The domain's outputs and RAM enables are first held
       by clocked isolation, the internal reset asserts a few cycles later, and isolation lasts until
       after the release.
     - top_rst_dp_alone, top_rst_reg_alone, top_rst_iso_dp_short, top_rst_iso_reg_short,
       top_rst_sos_isolation, assertions in the reset sequencer
   * - C3
     - Node 3's slot counter slips by one. Each peer sees mismatches from a single peer, and a rule
       that fences a peer after repeated mismatches has every peer fence node 3 before node 3 has
       heard enough mismatches to blame itself.
     - high
     - A node declares its own loss after mismatching cells in N/2 of the last N slots, its loopback
       slot included, counting a slot from its even cell. It then takes the slot phase from the cell
       that completed the count and is syncing from the next cycle, and its first syncing status
       cell leaves N/2 + 1 slots after the slip. Mismatches never change a peer's state, but only a
       fully checked cell refreshes liveness, so a peer whose stamps stay wrong is fenced by the 2N
       timeout. The worst placed peer needs a good cell within N slots of the slip, which leaves
       N/2 − 1 slots of margin (1 at N = 4, 15 at N = 32). The earlier target of relock within N
       slots was a suggestion and is replaced by this bound.
     - fabric_slip, fabric_slip_n8, fabric_slip_n32, fabric_bad_stamp, fabric_bad_stamp_n8,
       top_slot_slip
   * - C4
     - Node A is reset and numbers a flow from zero again while node B expects 100. B counts a false
       gap of 3,996 cells. Had A sent exactly 4,096 cells, B would see no gap and could join A's new
       data to its own partial packet.
     - high
     - Status cells of a node syncing after a datapath reset carry a reset flag, and a receiver purges
       every context of that source. After that purge or its own reset a context takes the sequence
       number and end count of its next cell as the new baseline.
     - fabric_reset, output_purge, output_reset, top_reset_dp_alone
   * - C5
     - Peer B relocks, sends one syncing status cell and then loses power. As a joining peer it is
       never timed out, so it is never declared down and cells toward it stay held for good.
     - high
     - A joining peer is spared the timeout only until its first good cell after the local reset or
       the fence clear. From then on the 2N timeout applies.
     - fabric_dies_joining, fabric protocol model
   * - C6
     - Node B returns to service 16 slots before frame F. About half of its peers bring it up at F and
       the rest at F + 1, so for a frame inputs send cells toward B through intermediates that still
       drop them.
     - medium
     - B announces one rejoin frame in its status cells, far enough ahead for every peer to hear it,
       and every node brings B up at that frame.
     - fabric_reset (every node brings the node up at its announced frame), fabric protocol
       model
   * - B1
     - A node dies in BvN mode at N = 4. A degraded table of two permutations of weight 2 each meets
       every rule of the selector but can put one of them at positions 1 and 5, which pass through
       the dead intermediate, so every input masks that permutation and its pairs get nothing.
     - high
     - A BvN table carries a mask of excluded intermediates, the same at every node. In a slot whose
       intermediate is excluded the selector gives no match and does not advance, so every entry
       keeps its w_h usable slots and T_b = W·N/(N − d).
     - top_bvn_peer_dies (a degraded table without the dead node, exact ψ_ik for every surviving
       pair), bvn_sel_excluded_x5, bvn_sel_excluded_x3, bvn_sel_n4_uniform_x2
   * - B2
     - A peer in BvN mode relocks, is seen sending good cells and is scheduled to come up at the next
       frame start, then its optics fail. With T_b = 65,536 nothing declares it down for the rest of
       the frame, and cells staged toward it at the boundary are lost. Frame tables have the same
       hole for up to T slots.
     - high
     - The 2N-slot timeout runs for a joining peer from its first good cell, in both modes, and
       firing cancels its pending move to up.
     - top_bvn_joining_frame, top_bvn_joining_long, fabric_joining_timeout, fabric_joining_silent
   * - B3
     - One flipped weight bit, or two equal-weight entries loaded in the other order, at one node
       shifts that node's round robin for the rest of every frame. Conflicts rise at every
       intermediate and nothing points to the node at fault.
     - high
     - SECDED on the table RAM, with an uncorrectable error stopping the input stage as a missing
       table does. A signature of the weights, IDs and excluded set is carried in status cells, and
       a node that differs from most up peers stops its input stage, counts and interrupts.
     - top_bvn_ram_sec, top_bvn_ram_ded, top_bvn_swapped, bvn_sel_sec, bvn_sel_ded, sched_ecc,
       fabric_sig_one, fabric_sig_split_n8
   * - B4
     - A refused switch leaves the selector state of the old table tagged with an old frame, and a
       later switch reads it as current when the frame numbers wrap to the same tag. Power-up, a
       datapath reset and a stretch in frame mode do the same.
     - medium
     - The selector keeps no state per entry. Its running state is reloaded at every BvN frame start
       from a plan that the table check makes for each bank, and every write or new check of the
       bank replaces or clears that plan.
     - top_bvn_refused, top_bvn_modes, top_bvn_rebank, top_bvn_reset_alone, bvn_sel_other_count,
       bvn_sel_other_length, bvn_sel_other_order, bvn_sel_other_ecc
   * - B5
     - At N = 2 with W = 100 and Ψ = [[40, 50], [10, 40]] every completion puts padding on pairs
       with traffic, and exact service needs three entries where N² − 2N + 2 = 2. The worst case is
       N² + 1, one more than 1,024 at N = 32.
     - low
     - The schedule tool pads empty pairs first, splits a permutation that straddles padding and
       traffic into two entries, checks exact ψ_ik and the entry limit and fails otherwise. The
       table check refuses a table with more entries than the bank holds.
     - make bvn-check (the reviewer's case and random N = 32 matrices), top_bvn_refused_over,
       bvn_check_causes
   * - S1
     - At *N* = 32 node 7 takes a datapath reset. Every other node still holds it up for about 2N
       slots and misses its request blocks. If a missed block put the node that missed it out of
       step, every node would stop launching until the next frame start, and CIOQ service would stop
       across the fabric for up to a whole frame.
     - high
     - Rows are applied by agreement. Every node's missed list travels in the list window that
       follows the count window, a row is zeroed at every node when a voter's list names its
       sender, and a missing list is no veto. Only a differing matching signature puts a node out
       of step.
     - top_cioq_reset_alone, top_cioq_peer_dies, top_cioq_lost_block, cioq_sched_lost,
       cioq_sched_dying, cioq_sched_peer_reset, cioq_lost_block, cioq_late_node
   * - S2
     - The path from node 5 to node 9 fails one way. Node 9 declares 5 down and later 5 declares 9
       down, while the other 30 hold both up. Request matrices built from each node's own peer
       states differ, cells meet at intermediates and are dropped, again in every frame.
     - high
     - Local peer states never change the request matrix. Rows change only through the agreement,
       the sender's own counts (zero for destinations it holds down) and a degraded CIOQ bank with
       excluded nodes. Local fences only mask launches. This does not close the case: once the two
       nodes hold each other down neither hears the other's list, and the nodes still split (see
       the known issues).
     - top_cioq_link_cut (failing, see the known issues), cioq_sched_excluded,
       cioq_excluded, sched_cioq
   * - S3
     - Software sets ``CIOQ_CTRL.EN`` while 240-byte cells are queued. The transmitter writes the
       block over the last payload bytes before the CRC, and the output delivers wrong bytes with a
       good CRC.
     - high
     - The bit takes effect only once the packer holds no open cell longer than 229 bytes and the
       cell buffer holds no such cell (``CIOQ_STATUS.LONG_CELLS``), shown by ``CIOQ_STATUS.ACTIVE``.
       The transmitter asserts that no block overlaps valid bytes.
     - top_cioq_enable, pack_cioq_switch, pack_cioq_toggle, fabric_cioq, output_junk
   * - S4
     - A 32-byte block leaves 208 of 240 payload bytes, 86.7%, below the 95% efficiency target, and
       the bit stays set across frame, BvN and CIOQ epochs.
     - high
     - An 11-byte block: eight 8-bit counts of one slice, a one-entry missed list with the voter and
       present bits, and a 16-bit signature, so 229 of 240 bytes (95.4%) carry packet data.
     - top_cioq_efficiency
   * - S5
     - With 7-bit counts A · N must stay under 128, which leaves too little for the fabric latency,
       and no largest λ was stated. A pair matched in every slot reaches zero with its queue still
       backlogged.
     - medium
     - 8-bit counts, one capture in flight per pair (K ≥ A), a stated largest λ with A derived from
       it, and (A − 1 + K) · N ≤ 255 checked for every supported N.
     - cioq_sched_n8_backlog (λ = 6 at N = 8), make cioq-check (the bound at N = 4, 8, 16
       and 32)
   * - S6
     - A missed list sent in the window right after the count window it reports on cannot be
       complete. Window r + 1 starts at the slot after window r ends, and its first cells are built
       four slots before that, while the last block of window r arrives λ slots after its end.
     - high
     - Lists travel in their own window, Δ = λ\ :sub:`max` + 6 slots behind the next count window.
       With A = 4 at *N* = 32 that fixes λ\ :sub:`max` at 6 slots, and a larger ``LAMBDA`` keeps the
       mode from taking effect.
     - every cioq_sched test (lists compared in their own window), fabric_cioq_n8
