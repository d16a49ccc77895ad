Formal proofs
=============

We prove six properties of the datapath with SymbiYosys at N = 4: conservation through the virtual
output queues, no overwrite in the intermediate store, per-flow order through two nodes, exact gap
counts in reassembly, one epoch and one table mode per frame, and the BvN selector's sequence. Three
more proofs cover the scheduler of the CIOQ mode: its arbiter gives a maximal matching, two copies
fed the same inputs stay alike, and the counts of two copies that differ are alike again after a
capture and a frame start. Each proof has a harness
(``formal/lbs_<proof>_formal.sv``) that instantiates the units and replaces their neighbours by free
inputs held to the specification's rules, and property modules (``formal/*_props.sv``) that hold the
checks. The same property modules are bound into the units of the top-level testbench, so every
property also runs as a concurrent assertion in simulation.

Running the proofs
------------------

``make formal`` runs every task of every ``formal/*.sby`` file, ``FORMAL_JOBS`` at a time (by
default ``JOBS``), and prints one line per task with its kind and depth, then ``N passed, N
failed``. A task passes only if SymbiYosys reports PASS. A failed, undecided or timed-out task and a
cover that is not reached within its depth all fail, and the target exits with 1. A task named under
"Failing tests" in the known-issues list (for example ``formal.lbs_mid.service``) is printed as
``KNOWN`` and does not fail the run. ``make formal P=lbs_mid`` runs one proof and
``P=lbs_mid.steady`` one task, and ``FORMAL_RTL=dir`` proves another copy of the RTL. Work folders
and counterexample traces are kept in ``build/formal/<proof>_<task>/``.

``make formal-faults`` applies each planted fault of ``formal/faults.tsv`` to a copy of the RTL and
runs the proof that must catch it. It passes when every fault fails its proof on an assertion.

How the proofs are built
------------------------

The proofs read the RTL as simulation does, without the ``SYNTHESIS`` define, so every RAM wrapper
is a flop array. The units' own concurrent assertions use implications, which the formal front end
cannot read, so the proofs take a copy of the RTL in which each ``ifndef SYNTHESIS`` block is
switched off. Nothing else in the copy changes.

A property module has each check twice: a clocked ``assert property`` of one expression for the
proof (under ``FORMAL``) and the concurrent form with implications and delays for simulation. Where
a unit holds many elements, the module tracks one of them in the proof, chosen by a free constant
input, and every one of them in simulation. The slot count of a harness starts from a free value, so
sequence numbers, match slots and frame numbers cross their wrap points in the proofs as anywhere
else. The order proof is the exception: it starts at slot 4,080, 16 slots before the 12-bit
match-slot stamp wraps, because a free start made each of its steps many times slower.

Depths are clock cycles counted from the reset in the first cycle. The bounded tasks use ABC's
``bmc3``, except ``lbs_order.skips``, which runs faster on Yices through ``smtbmc``. Every proof has
a ``cover`` task (Yices) that must reach, within the depth of its bounded tasks, the cases its
properties speak about, so that no bounded pass is empty.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 12 22 36 30

   * - Proof
     - Units and build
     - Properties
     - Environment
   * - ``lbs_voq``
     - lbs_voq, N = 4, one class, 8 cells, SECDED left out
     - A pointer is allocated only when free. A dequeue returns the head of its queue, so every
       cell leaves once and in order. Only flushed cells go back through the reclaim chain, and a
       read returns the cell's data. The free count, the non-empty flags, the flow skips of a
       flush and the cells the reclaim chain gives back agree with a reference count of every
       queue.
     - An enqueue is held until taken. A dequeue comes every other cycle at most, to a queue shown
       non-empty. The transmitter reads and frees only pointers it was given, each once. Flushes
       come at any time after initialization.
   * - ``lbs_mid``
     - lbs_mid, N = 4, SECDED left out
     - The cell that leaves for an entry is the first that arrived for its match slot, and each
       later one is counted as a conflict. Each cell has exactly one outcome. A cell due while the
       node can send is shown or dropped with a count by its drain slot, and a cell still held
       when the node stops sending is counted as a stale drop within 2N slots of that departure,
       or 2N + 1 slots of a later slot count reload or change of ``NODE_ID`` or ``LAMBDA``.
       Nothing leaves without an arrival, a first arrival is a conflict only with a cell of its own
       match slot, and cells leave only in service.
     - Cells come in even cycles as lbs_fab_rx passes them: two cycles after a port cycle in
       service, L to L + N − 1 slots after their match slot, with this node as their intermediate.
       The slot count may jump while the node is out of service, which lasts at least N + 2 slots.
   * - ``lbs_order``
     - lbs_fab_tx of a source node (1), lbs_mid of an intermediate (0), lbs_reasm of an output (3),
       N = 4, one class, λ = 1
     - Each launch of a flow gets the next sequence number and end count in match order, with
       flush skips added, and its first-stage cell carries them. First-stage cells leave L to
       L + N − 1 slots after their match slot toward j(t), and the intermediate presents each
       cell in slot t + D(k) for the output it is connected to then. At the output the flow's cells
       arrive in strictly increasing match slots and in launch order, each by t + D(k) + 2, with
       the numbers it was launched with, and reassembly reports no gap for them. The reference
       also expects a gap of the right size after a flush skip. The cover reaches one, but no
       bounded task checks one within its depth.
     - Launches come as the slot selector makes them: one a slot at most, in its match slot or the
       next, in increasing match slots, toward any output. Flush skips of the output's flow come
       at most once in eight cycles. Match slots whose intermediate is not node 0 pass through an
       ideal intermediate that delivers at t + D(k). The receive checks of lbs_fab_rx are modelled
       in the harness, and the CRC generators are cut, since nothing here reads a CRC.
   * - ``lbs_reasm``
     - lbs_reasm, N = 4, eight classes, SECDED left out
     - For every cell of the tracked context the gap flag, the lost cells, the lost packets and the
       purge count equal those of a reference written from the rules of the specification.
     - Cells every other cycle at most with a legal boundary descriptor and any source, class,
       sequence number and end count. Purges of any source at any time.
   * - ``lbs_epoch``
     - lbs_slot_timer driving lbs_sched_tbl, with stand-ins for lbs_bvn_sel and lbs_cioq_sched,
       N = 4, frames of up to 8 slots and CIOQ frames of 256
     - Every lookup made in service carries the epoch in force at its match slot, and the lookups
       of one frame carry one epoch. The time base changes its epoch only at a frame start. Every
       lookup of a frame takes its entry from the mode of the table picked for that frame (a step
       to the selector in a BvN frame, an active step to the scheduler in a CIOQ frame, a RAM read
       of the picked bank in a frame-table frame, none of them without a table), a valid match of
       a BvN lookup is the pick the selector gave for it, one of a CIOQ lookup is the scheduler's
       grant, a valid match of a frame-table lookup is never a pick or a grant, and the lookups of
       one frame are of one mode.
     - Markers, good cells and misalignment reports are free. A good status cell carries legal
       frame and switch lengths, a position inside its frame, and an epoch that began at a frame
       start. Switches are armed as the register file allows them (in service, none pending, at
       least two frames ahead), and an arm reaches the units three cycles after its check, as it
       does through the register file and the top level. Table contents, ready bits, epochs and
       modes, peer states and fence reports are free. The stand-in passes a BvN bank's check at any
       time while software has it ready in BvN mode, with any legal T_b and excluded set, drops it
       at a table write or any change of the bank's configuration, and answers each step two cycles
       later with a free pick. Bank modes take all four values, a CIOQ bank's frame length is
       one of 4, 8 and 256 slots for the whole run, and the CIOQ bit in effect comes and goes at
       any time. The scheduler stand-in answers every step two cycles later for its own match
       slot with a free grant.
   * - ``lbs_bvn_sel``
     - two copies of lbs_bvn_sel with their lbs_bvn_check, N = 4, tables of up to 4 entries of
       weight 1 to 4, SECDED left out
     - The check accepts exactly the tables that are legal by the specification's rules. Over every
       BvN frame each entry is used exactly w_h times, counted over the picks and checked at the
       next restart. Every pick equals the entry of a reference written from the selector's rules in
       the specification. A second copy, whose check starts at any time and which may be reset or
       miss steps at any time, gives the same pick as the first at every position from its next
       restart on.
     - The table (weights, VALID, OUT, ID, H, T_b and the excluded set) is a free constant, and only
       bank 0 is used. Every table read is granted and answered two cycles later. The first copy's
       check starts in the first cycle after reset, and once it is ready one step comes every slot,
       positions in order from 0 to T_b − 1, as the schedule table sends them.
   * - ``lbs_cioq_arb``
     - lbs_cioq_arb, N = 4 (``LBS_CFG_N4``)
     - The grants of every start are a matching (at most one per input and one per output), every
       grant is requested and allowed, and no requesting pair that is allowed has its input and
       its output both free. The grants equal the wrapped wavefront of the specification with the
       start's diagonal, come two cycles after the start, and agree with the rotated grants.
     - Start, requests, masks and diagonal are free in every cycle, starts back to back included.
   * - ``lbs_cioq_copies``
     - two copies of lbs_cioq_sched, N = 4 (``LBS_CFG_N4``)
     - Every register of one copy equals the same register of the other in every cycle after
       reset, so both give the same matching in every slot, and the same picks, request blocks,
       voter states and events.
     - Reset in the first cycle. The time base, node number, CIOQ bit, capture inputs, steps and
       received blocks are free in every cycle and the same for both copies.
   * - ``lbs_cioq_clear``
     - two copies of lbs_cioq_counts, each closed through its own lbs_cioq_arb, N = 4
       (``LBS_CFG_N4``)
     - Once a capture of the slice has started and a frame-start clear has followed, the counts,
       captured counts, grant counts, apply records and request flags of both copies are equal
       from the cycle after the clear on, and their arbiters two cycles later. A cover shows that
       without the capture the copies can still differ after the second apply that follows the
       clear.
     - No reset, so both copies start from any state. Captures, applies, clears, count parts,
       vetoes, the diagonal and the masks are free and shared, in the cycles the scheduler gives
       them: the arbiter starts every other cycle, captures, applies and clears come in start
       cycles, a clear comes with the frame start's empty matching, and count parts and vetoes
       come one row at a time in the other cycles.

The ``lbs_voq`` proof splits its checks over two bounded tasks: ``pointer`` checks the tracked
pointer and ``count`` the reference counts of every queue. The ``lbs_order`` proof has two:
``order`` runs without flush skips to the depth at which the flow's cells reach the output, and
``skips`` adds flush skips and checks the numbering at the source to a smaller depth, because the
sums of skips make each step far slower. The ``lbs_mid`` proof has three bounded tasks. In
``steady`` the node enters service once and stays, with λ = 1 and node 0, and every property is
checked. In ``service`` the node may leave and re-enter service and the slot count may jump, with
any λ and node, and the in-service property is checked. In ``relock`` the same transitions come with
λ = 1 and node 0, and the tracker properties are checked.

The store's trackers follow the first cell of an entry to its one outcome. The proof follows one
entry, chosen by a free constant, and the testbench follows every entry. A cell that is still
undecided when the node stops sending (it leaves service, or the transmitter is held in the cycle
before) is owed a stale drop, whether the store drops it at its drain check, replaces it after a
slot count reload or counts it late. A stale drop that belongs to no arrival's write stage and to no
followed cell's drain check pays the oldest debt, and every debt must be paid within 2N slots (4N
cycles) of its departure (``a_late_in_time``). A slot count reload while a debt is open moves the
drain checks, so it gives every open debt a new window of 2N + 1 slots (4N + 2 cycles). A change of
``NODE_ID`` or ``LAMBDA`` in a cycle in which the node cannot send does the same. The proof holds
both constant, so only simulation meets such a change. A late drop may wait for a cycle with no
other store event, so past its window a debt is overdue only in a cycle in which the store is free.
The store is busy in an even cycle when an arrival's write stage falls in it, and in an odd cycle
when a followed cell is at its drain check or the store counts a fenced drop. A cell fenced at its
drain check in the last cycle in service is credited with that drop in the cycle in which it is
handed to the late account. In simulation every entry is followed, so a stale drop with no debt
behind it is a double count and fails ``a_late_owed``. The proof follows one entry, so the stale
drops of other cells can pay its debt as well, and it does not see a double count.

The ``lbs_bvn_sel`` proof has two bounded tasks. ``uses`` runs the first copy alone against the
reference and the use counts. ``copies`` adds the second copy and checks that its picks follow the
first copy's. A copy restarted after a partial frame, a datapath reset or a late check must start
clean at the restart, so this is the task that sees state left over from before a restart. The
reference (``formal/lbs_bvn_sel_ref.sv``) models strata 0 to 2 in the proof, which is all that
weights of 1 to 4 reach, and all 16 in simulation. The first copy's check ends about 20 cycles after
reset, and the depth of 49 cycles then takes in a whole frame of up to 12 slots of any table before
the next restart, where the uses are checked. ``cover`` reaches checked frames of 4 slots, with an
excluded intermediate and with the second use of a weight of 3, at 29 cycles, both copies agreeing
after a reset of the second and after a gap in its steps at 32, a checked frame of 12 slots at 45,
and one of a table of four entries at 48. The two copies make each step of ``copies`` about twice as
large as one of ``uses``. A run at a depth of 48 was still on its 43rd step after 526 s, so the task
stops at 40 cycles, which takes in the second copy's first frame after a reset or a gap in a frame
of 4 slots and part of one of 8.

We first let the steps come at any spacing of two cycles or more and let the read port deny
requests before the run. The proof then slowed by a factor of two at every step from about 25
cycles on and did not reach a whole frame. The schedule table sends one step a slot in a BvN frame
and grants every selector request there, so the harness now does the same.

The ``lbs_epoch`` proof has two bounded tasks. ``bmc`` starts both units from reset. ``relock``
starts them without a reset, from any state of a node that has just lost its alignment: the node is
syncing with its marker locked and its slot phase known, its timing load (catch-up, finish, entry
and epoch fix) has not begun, and its input role and rejoin frame are cleared, as the slot timer leaves them when the node
drops out of service. Every other register, the slot count, the switch registers and the table
contents included, starts from a free value. Every lookup that ``relock`` checks therefore follows a
return to service through a status cell, and ``relock_cover`` reaches the first one at 8 cycles. A
free start also holds states that no run reaches, so a failure of this task has to be replayed from
reset before it is taken for a design fault. After the timing master's provisional syncing was
added to the slot timer (commit c7aef9c), the four tasks passed again in one ``make formal
P=lbs_epoch FORMAL_JOBS=2``: ``bmc`` in 92 s, ``cover`` in 84 s, ``relock`` in 76 s and
``relock_cover`` in 3 s.

The epoch proof also switches into and out of the CIOQ mode. A CIOQ frame is at least 64 rounds
(256 slots at N = 4) long, so the harness admits that length beside those of up to 8 slots, for
the cold start, status cells and switches. From reset a node enters service at a frame start, so
``bmc`` sees switches from a short frame-table or BvN frame into a CIOQ frame, but never the end of
one. The ``relock`` task starts from a free state and can return to service late in a CIOQ frame,
so it is the task that checks the lookups after a switch out of the mode. The covers reach a
checked match in a CIOQ frame after a frame-table frame at 54 cycles in ``cover``, and one in a
frame of another mode after a CIOQ frame at 10 cycles in ``relock_cover``.

The three CIOQ proofs run with ``LBS_CFG_N4``, where K = A = 11 and one slice holds every
destination. ``lbs_cioq_arb.prove`` is a k-induction of depth 6. Every register of the arbiter is
loaded from its inputs within two cycles, so the induction needs no help.

``lbs_cioq_copies.prove`` shows that the scheduler is a function of its inputs, so no register of it
escapes the reset and no undefined value reaches its state. The assertion compares every register
of the two copies, which the harness lists by name, and a k-induction of depth 4 proves it for all
time. A register left out of the list can only make the induction fail. We first compared the
outputs alone in a bounded task (ABC ``bmc3``). Each step took about four times as long as the one
before from 10 cycles on, step 13 took 134 s, and a grant needs about 90 cycles from reset, because
a capture is applied A − 1 rounds after it starts. The task therefore asserts the registers.

The specification says that a node which holds a frame's first K + A rounds computes the same
matchings as every voter ("Voters and staying in step"). Two copies that start from different
count and request states would have to be followed for K + A rounds, 176 cycles at N = 4, which is
far beyond the 13 cycles that the two schedulers reached above. We split the claim instead. The
counts and the arbiter hold all the state of the request path, and ``lbs_cioq_clear`` runs two
copies of them from any state with shared inputs. Its ``prove`` task shows by k-induction (depth 8)
that once a capture of the slice has started and a clear has followed in a later start cycle, the
two copies are equal from the cycle after the clear and stay so, and their arbiters from two cycles
later. The scheduler starts a capture of the slice every K rounds and clears at every frame start.
Two schedulers whose count and request states differ, while their agreement and their own captures
stay alike, therefore give the same matchings from the first frame start that comes a slot or more
after a capture start. The matchings made before that clear also enter the signatures of their
rounds, and through the signature rule the voter state, which decides the node's own captures.
The proof does not follow that path, and ``lbs_cioq_copies`` shows only that equal states stay
equal. The tasks of this proof are small (about 20 s) because the harness gives the events of the
counts directly and needs no time base.

The capture start is needed, and the specification does not name it. The ``in_flight`` task covers
a trace in which no capture starts after the states were chosen. At the clear the capture in flight
differs between the copies, it is applied with different counts, the copies then grant differently,
and after the next capture of the slice is applied they still differ. The harness lets these events
come in any start cycles, closer together than in the scheduler, so the trace shows the sequence
and not a run of the whole scheduler. In the scheduler a capture in flight at a frame start is
applied up to A − 1 rounds into the frame, and the grants made from it are subtracted from the next
capture, so such a difference can last to the next frame start, past K + A rounds. A joining node
that holds the blocks of the captures in flight as the voters do meets the condition. Whether every
node that starts holding at a frame start does was not checked.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 18 10 8 10 54

   * - Task
     - Kind
     - Depth
     - Result
     - Notes
   * - ``lbs_voq.pointer``
     - bmc
     - 20
     - pass
     - 25 s
   * - ``lbs_voq.count``
     - bmc
     - 16
     - pass
     - 13 s
   * - ``lbs_voq.cover``
     - cover
     - 20
     - pass
     - 11 s. Flushed at 11, dequeued at 13, reclaimed at 14 and read back at 17 cycles.
   * - ``lbs_mid.steady``
     - bmc
     - 26
     - pass
     - 51 s
   * - ``lbs_mid.service``
     - bmc
     - 20
     - pass
     - 7 s
   * - ``lbs_mid.relock``
     - bmc
     - 30
     - pass
     - 109 s
   * - ``lbs_mid.cover``
     - cover
     - 26
     - pass
     - 7 s. A stored cell delivered at 11, a drop at the drain check at 12 and a second arrival
       at 13 cycles.
   * - ``lbs_order.order``
     - bmc
     - 48
     - pass
     - 69 s
   * - ``lbs_order.skips``
     - bmc
     - 18
     - pass
     - 29 s. A depth of 30 was still on its 24th step after five minutes.
   * - ``lbs_order.cover``
     - cover
     - 48
     - pass
     - 76 s. Three arrivals in order at 40 cycles, the third of them or a later one through the
       real intermediate at 44, and the gap of a flush reported at 46.
   * - ``lbs_reasm.bmc``
     - bmc
     - 20
     - pass
     - 37 s
   * - ``lbs_reasm.cover``
     - cover
     - 20
     - pass
     - 11 s. Gaps, a gap while hunting and a gap across the wrap of the sequence number are
       checked by 12 cycles.
   * - ``lbs_epoch.bmc``
     - bmc
     - 60
     - pass
     - 544 s with the CIOQ mode (148 s before it)
   * - ``lbs_epoch.cover``
     - cover
     - 60
     - pass
     - 550 s with the CIOQ mode (212 s before it). The first lookup checked in service and one
       without a table at 48 cycles, the first BvN frame after a frame-table frame at 50, the
       latest arm of a four-slot frame at 51, a lookup in the first slot of a new epoch at 52, a
       valid match from a pick, the first CIOQ frame after a frame-table frame and a valid match
       from a grant at 54, and a BvN frame followed by a frame-table frame and by a BvN frame of
       the other bank at 58.
   * - ``lbs_epoch.relock``
     - bmc
     - 24
     - pass
     - 378 s with the CIOQ mode (105 s before it)
   * - ``lbs_epoch.relock_cover``
     - cover
     - 24
     - pass
     - 18 s with the CIOQ mode (4 s before it). The first lookup checked after a return to
       service at 8 cycles, and a match of a frame of another mode after one of a CIOQ frame at 10.
   * - ``lbs_bvn_sel.uses``
     - bmc
     - 49
     - pass
     - 292 s, in a second run beside two other proofs
   * - ``lbs_bvn_sel.copies``
     - bmc
     - 40
     - pass
     - 361 s
   * - ``lbs_bvn_sel.cover``
     - cover
     - 49
     - pass
     - 312 s, in that second run. Whole frames checked at 29 cycles (4 slots, an excluded
       intermediate, a second use), the copies agreeing after a reset and after a gap at 32, and
       whole 12-slot frames at 45 and, for a table of four entries, at 48.
   * - ``lbs_cioq_arb.prove``
     - prove
     - k = 6
     - pass
     - 5 s, base case and induction
   * - ``lbs_cioq_arb.cover``
     - cover
     - 6
     - pass
     - 3 s. A full matching, one cut short by a taken column, and the matching of a start that
       followed another directly.
   * - ``lbs_cioq_copies.prove``
     - prove
     - k = 4
     - pass
     - 208 s, base case and induction
   * - ``lbs_cioq_copies.cover``
     - cover
     - 12
     - pass
     - 24 s. A matching and a pick compared.
   * - ``lbs_cioq_clear.prove``
     - prove
     - k = 8
     - pass
     - 13 s, base case and induction
   * - ``lbs_cioq_clear.cover``
     - cover
     - 12
     - pass
     - 7 s. Grants of both copies after a clear that followed a capture.
   * - ``lbs_cioq_clear.in_flight``
     - cover
     - 16
     - pass
     - 8 s. Counts that still differ after a clear, an apply, a capture start and a second
       apply, with no capture started before the clear.

A whole ``make formal JOBS=2`` with the CIOQ proofs then passed all 26 tasks in about 39 minutes,
under a load of about 20 on eight cores. There the ``lbs_epoch`` tasks took 472, 514, 309 and 17 s
(``bmc``, ``cover``, ``relock``, ``relock_cover``), ``lbs_cioq_copies.prove`` 107 s, and the BvN
selector's tasks 720, 1,185 and 582 s, more than twice their times in the table.

The three ``prove`` tasks of the CIOQ proofs are unbounded, by k-induction with Yices. Every other
proof is bounded, and ABC ``pdr`` was not tried on them. The CIOQ tasks and the four ``lbs_epoch``
tasks with the CIOQ mode were run with ``make formal P=...``, one or two at a time, while the
machine carried a load of about 21 on eight cores, and their times are wall-clock times of those
runs. The other run times are
wall-clock times of one ``make formal FORMAL_JOBS=2`` on the RTL with the BvN selector, its check
and the schedule table's BvN lookups, on the shared build machine while it carried a load of 13 to
17 on eight cores, and include the front end's reading of each design. The whole run took about 15
minutes, and its tasks add up to 1,683 s, of which the three BvN selector tasks take 769 s. That run
had ``lbs_bvn_sel.uses`` and ``lbs_bvn_sel.cover`` at a depth of 48, where ``uses`` passed in 209 s
and ``cover`` missed only the whole frame of a four-entry table, one cycle beyond its depth. The two
tasks were then run again at 49 beside two other proofs, and their rows give those times. With a
core per task (``FORMAL_JOBS`` is the number of cores by default) the longest task,
``lbs_bvn_sel.copies``, sets the time of the whole target. Earlier runs of the release 1.0 proofs
under a load of 80 to 170 took up to ten times as long.

Faults found
------------

Two tasks of ``lbs_mid`` found faults of the store that are since fixed in the RTL. The last
failures of ``lbs_mid.relock`` were resolved in the specification and in the properties.

The epoch harness used to hand an accepted arm to the units one cycle after its check, two cycles
sooner than the register file and the top level do. A switch armed in the last cycle of a four-slot
frame therefore reached the slot timer in time in the proof, while in the design it arrived one cycle
after the schedule table had stepped its look-ahead for the switch frame's first slot. That slot was
matched under the old epoch and the switch was not counted, which a top-level test found first. With
the arm's real latency and a depth of 60, ``lbs_epoch.bmc`` fails ``a_match_epoch`` at 56 cycles on
the earlier schedule table (the planted fault ``epoch_late_arm``). The table now steps from the
switch fields that the timer takes in the next cycle, and the task passes.

The BvN selector proof and the table modes of the epoch proof found no fault of the design. With
the CIOQ mode added, ``lbs_epoch.bmc`` first failed ``a_lookup_mode`` at 44 cycles. Software
changed bank 0 from BvN to CIOQ mode while the bit was not in effect, and in that cycle the stand-in
still showed the bank's BvN check as passed. The property took that as a usable bank in any mode,
while the schedule table rightly found no table. The property now counts the check for a BvN bank
only, and simulation binds the same module. The
first run of the extended ``lbs_epoch.relock`` failed ``a_match_source`` at 3 cycles, because from
its free start a match was already in the schedule table's pipeline, from a lookup made before the
properties left reset. The property now judges only matches whose lookup came after its reset.

``lbs_mid.service`` failed ``a_in_service`` at 9 cycles. A first-stage cell that came through the
receive checks for the cut-through in the cycle in which the node left service was still presented
at the store's output, and since lbs_fab_tx sends nothing out of service and the store counted no
stale drop for it, the cell was lost without a count. The same assertion failed in simulation in
``top_lock_loss_short`` and ``top_peer_dies_joining``. The store now presents a cell only in
service and outside the transmit hold, and counts every cell it does not present as a stale drop.
The task passes.

``lbs_mid.relock`` failed ``a_first_no_conflict`` at 25 cycles. A cell stored as the node left
service stayed valid past a reload of the slot count, and the first new cell for its entry, of
another match slot, was dropped as a conflict. The store now replaces such a left-behind cell and
counts it as stale.

The task then failed ``a_accounted`` at 12 cycles, because that property wanted a cell due in the
slot in which the node leaves service to be counted in its drain cycle, where the specification lets
the store count it a few cycles late. The property was changed to take any stale drop within 2N
slots of the departure, and the task failed ``a_late_in_time`` at 24 cycles instead. There the node
left service at cycle 7, a cell that was on the fabric port in service was stored as left behind,
and the slot count was reloaded at cycles 10 and 12. At cycle 24, 17 cycles after the departure, the
cell was still in its entry, because the store drops such a cell at its entry's first drain check
after the last reload. The specification now counts the 2N slots from the last slot count reload out
of service, and the property starts its window again at every reload.

The task then failed ``a_late_in_time`` at 27 cycles, by one cycle. The node left service at
cycle 8, a cell was stored as left behind, and the slot count was reloaded at cycle 10. The store
works out the entry of each drain check a slot ahead, so the check in the first slot of the new
count still follows the old one, and the checks of the new count begin a slot later. The cell's
entry was the last of them. It was checked at cycle 26 and its drop was counted at cycle 27, 17
cycles after the reload. We kept the store and gave the specification a bound of 2N + 1 slots from
the last reload.

With that bound the task failed at 28 cycles on a fault of the trackers. A cell fenced at its drain
check in the last cycle in service had its drop counted in the first cycle out of service, in which
the tracker had already handed the cell to the late account, so the fenced drop was not credited and
a stale drop was wrongly owed. The drain check is now taken from the tracker's registered state, so
it is credited in that cycle as well.

Behind it lay one more case. A left-behind cell replaced by a new arrival 15 cycles after the last
reload had its stale drop counted 18 cycles after the reload, because the count waits for a cycle
with no other store event. The property now lets a debt past its window wait only through busy
store cycles, as described above, and the task passes at its depth of 30. We ran the task once
each on two copies of the properties to see that neither allowance is larger than it must be. With
a window of 4N + 1 cycles after a reload it fails ``a_late_in_time`` at 28 cycles. With no wait for
busy cycles it fails at 29 cycles, where a debt opened by a reload at cycle 10 is paid at cycle 29
because the write stage of an arrival takes the stale count of cycle 28.

In simulation ``top_reg_reset_alone`` and ``top_reg_reset_alone_n8`` then failed ``a_late_in_time``
in the node whose register domain alone was reset. The reset returns ``NODE_ID`` to 0 in the cycle
in which the cleared ``CTRL.ENABLE`` stops the node sending. At N = 4 node 2 left service with cells
held in entries 1 and 2. Under node number 0 the checks of the new order began a slot after the
change, entry 2 came last in it, and its stale drop was counted 17 cycles after the departure, one
cycle past the window of 4N cycles. The entry checked in a slot follows the node number and D(*k*)
exactly as it follows the slot count, so the store behaves as it does after a reload. Holding the
2N-slot bound would need the store to keep the old node number for its drain checks after the
datapath has taken the new configuration. We kept the store, the specification now names the change
beside the reload, and the property restarts its window at a change of either value while the node
cannot send. Both tests then pass, with three and six late stale drops matched. The failure showed
only once the recent changes of the packer, the VOQ and the transmitter came together, because the
testbench draws its traffic seed from the simulator and the merged design drew another one. With
that seed (``+seed=1089226976``) ``top_reg_reset_alone`` fails in the same cycle on the RTL from
before those changes as well.

Planted faults
--------------

Each proof was shown to fail on a copy of the RTL with one fault planted in it. The faults are
listed in ``formal/faults.tsv`` and run by ``make formal-faults``. They are test faults for the
proofs only and never a switch in the design. The five faults of ``lbs_epoch`` and ``lbs_bvn_sel``
were run again on the RTL with the BvN selector, and each failed its task at the cycle shown. The
other four were not run again. The faults of the CIOQ proofs and ``epoch_cioq_mid_frame`` were run
on the RTL with the CIOQ mode, and the three older faults of ``lbs_epoch`` were run again with the
CIOQ mode in the harness, each failing at the cycle shown.

.. list-table::
   :header-rows: 1
   :widths: 18 18 40 24

   * - Fault
     - Task
     - Change
     - Caught
   * - ``voq_head_stuck``
     - ``lbs_voq.pointer``
     - lbs_voq keeps a queue's head when it is dequeued, so the head cell is given out twice
     - ``a_deq_head``, 19 cycles
   * - ``mid_overwrite``
     - ``lbs_mid.steady``
     - lbs_mid stores a second cell for an entry that is already held
     - ``a_second_counted``, 13 cycles
   * - ``reasm_gap_wrap``
     - ``lbs_reasm.bmc``
     - lbs_reasm reports no lost cells when the sequence number wrapped past 4,095 in the gap
     - ``a_gap_counts``, 12 cycles
   * - ``epoch_lookup_time``
     - ``lbs_epoch.bmc``
     - lbs_sched_tbl tags a lookup with the epoch of the lookup cycle instead of its match slot
     - ``a_match_epoch``, 52 cycles
   * - ``epoch_late_arm``
     - ``lbs_epoch.bmc``
     - lbs_sched_tbl steps its look-ahead from the slot timer's switch fields alone, so an arm
       that the timer takes in the odd cycle of the lookup is missed
     - ``a_match_epoch``, 56 cycles
   * - ``order_no_bypass``
     - ``lbs_order.order``
     - lbs_fab_tx_seq loses the bypass of its count RAM, so two launches of one flow in a row get
       the same sequence number
     - ``a_count_in_order``, 14 cycles
   * - ``bvn_tie_both``
     - ``lbs_bvn_sel.uses``
     - lbs_bvn_sel lets both strata of a credit tie win, so the pick is the OR of two heads
     - ``a_pick_reference``, 23 cycles
   * - ``bvn_credit_kept``
     - ``lbs_bvn_sel.copies``
     - lbs_bvn_sel starts the credits at a restart from what they were plus the uses, instead of
       from the uses alone. That is the same after a whole frame, where every credit ends at 0,
       and after a reset, so only a copy restarted after a partial frame differs.
     - ``a_copies_agree``, 30 cycles
   * - ``epoch_mode_mid_frame``
     - ``lbs_epoch.bmc``
     - lbs_sched_tbl takes the mode of every lookup from the bank it would pick now, not from the
       pick made at the frame start
     - ``a_lookup_mode``, 46 cycles
   * - ``epoch_cioq_mid_frame``
     - ``lbs_epoch.bmc``
     - lbs_sched_tbl takes the CIOQ mode of every lookup from the bank it would pick now, not from
       the pick made at the frame start
     - ``a_lookup_mode``, 46 cycles
   * - ``cioq_arb_row_reused``
     - ``lbs_cioq_arb.prove``
     - lbs_cioq_arb hands the second half the rows as allowed, not as the first half left them, so
       an input can be granted twice
     - ``a_matching``, 4 cycles
   * - ``cioq_arb_second_half``
     - ``lbs_cioq_arb.prove``
     - lbs_cioq_arb skips the last step of the wavefront
     - ``a_maximal``, 4 cycles
   * - ``cioq_capture_reset_x``
     - ``lbs_cioq_copies.prove``
     - lbs_cioq_counts resets its captured counts to an undefined value
     - ``a_same_registers``, 2 cycles
   * - ``cioq_grants_kept``
     - ``lbs_cioq_clear.prove``
     - lbs_cioq_counts keeps its grant counts at a frame-start clear
     - ``a_same_counts``, 4 cycles

Simulation
----------

The property modules are listed in ``formal/lbs_sva.f``, which the top-level testbench
``tb_lbs_fabric`` compiles, and bind themselves into every instance of their unit. In simulation
they check every entry, pointer, context and flow, and each prints the number of checks it made at
the end of the run (``SVA ... checks``), which shows that it was exercised.

.. list-table::
   :header-rows: 1
   :widths: 24 16 60

   * - Module
     - Bound into
     - Properties
   * - ``lbs_voq_props``
     - lbs_voq
     - the pointer and count properties of ``lbs_voq``
   * - ``lbs_mid_props``
     - lbs_mid
     - the properties of ``lbs_mid``
   * - ``lbs_order_props``
     - lbs_fab_tx
     - numbering in match order and the launch and drain slots of ``lbs_order``
   * - ``lbs_arrival_props``
     - lbs_reasm
     - arrival of every context in increasing match slots of ``lbs_order``
   * - ``lbs_reasm_props``
     - lbs_reasm
     - the gap counts of ``lbs_reasm``
   * - ``lbs_epoch_props``
     - lbs_sched_tbl
     - the properties of ``lbs_epoch``
   * - ``lbs_bvn_sel_props``
     - lbs_bvn_sel
     - the uses per frame and the picks against the reference of ``lbs_bvn_sel``, and every pick
       equal to the pick at the same position of an earlier frame of the same plan
   * - ``lbs_cioq_arb_props``
     - lbs_cioq_arb
     - the properties of ``lbs_cioq_arb``

``lbs_cioq_arb_props`` is also compiled into the scheduler's unit test, where
``cioq_sched_random`` and ``cioq_sched_random_init`` passed with it bound and each checked 1,379
matchings with 17,221 grants at N = 32. In the fabric, ``top_cioq_switches`` passed with every
module bound and the changed ``lbs_epoch_props``: each node checked 7,522 matchings with 5,859
grants in its arbiter and about 7,360 matches of the schedule table, 1,536 of them in BvN frames.
It and ``top_cioq_reset_alone`` passed again once lbs_cioq_counts had ``a_clear_restarts_grants``.
The unit keeps its own assertions of a matching and of
maximality as well. The two-copy properties of ``lbs_cioq_copies`` and ``lbs_cioq_clear`` have no
form inside one module. In simulation the scheduler's signature rule compares the matchings of
every node, the unit test compares them with the reference model, and lbs_cioq_counts checks the
clear itself (``a_clear_keeps_capture``, and ``a_clear_restarts_grants``, which the planted fault
``cioq_grants_kept`` breaks).

Each instance of ``lbs_mid_props`` also prints the late stale drops it matched to a debt, which
shows that the departure path was exercised.

In simulation ``lbs_bvn_sel_props`` keeps a copy of each bank's words as the check reads them, runs
the reference over all 16 strata, and compares every pick of a run that began with a restart on a
checked bank and has had its positions in order since. It stops comparing a run at a fetch that is
denied or uncorrectable, where the selector may give an error instead, and it checks that the
selector gives no error otherwise. The pick at every position is also kept until the bank's plan
goes, through datapath resets, and each later frame must pick the same there. This is the
simulation form of the proof's second copy. ``lbs_epoch_props`` reads the look-ahead time, the
steps, the picks and the RAM reads inside lbs_sched_tbl through its bind, and prints how many of
its checked matches were in BvN frames.

The two modules were run as follows, with no assertion of theirs failing. The BvN tests come from
the branch that adds them, merged for the run and not kept.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Checks per node
   * - ``top_n4_uniform_t8``
     - pass. 8,336 to 8,347 matches of frame tables checked, and no pick.
   * - ``top_bvn_modes``
     - pass. 6,161 to 6,172 matches checked, 3,072 of them in BvN frames, and 3,072 picks and 10
       whole frames checked against the reference.
   * - ``top_bvn_rebank``
     - pass. 5,529 picks and 21 whole frames checked.
   * - ``top_bvn_lock_short``
     - pass. 7,796 to 7,917 picks and 29 to 30 whole frames checked.
   * - ``top_bvn_reset_alone``
     - fails on a counter check of the testbench (``SIG_PEER`` is 1 at node 2 a frame after it
       rejoined, where the testbench counted 0), which none of these modules checks. 8,840 picks and
       34 whole frames were checked at node 2, whose datapath alone was reset, and 9,218 picks and
       36 frames at the other nodes.

``top_bvn_rebank`` and ``top_bvn_lock_short`` ran before the last small change to
``lbs_bvn_sel_props`` (the record's keys and the removal of an unused signal). The other three ran
with the modules as they are.

The tests of ``tb_lbs_fabric`` were last run with every module bound before the store's
accounting properties were changed. Every module instance reported thousands of checks in every
test (for example 3,129 to 5,445 cells checked by the store trackers of each node in
``top_n4_uniform_t8``), so none of them holds vacuously. The tests that move a node out of service,
and a few others, were run again after that change (third row), most of them once more after
``a_late_in_time`` began to restart its window at a slot count reload (second row), and a few after
the last changes to the late account (first row):

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Tests
     - Result with the modules bound
   * - ``top_slot_slip``, ``top_lock_loss_short``, ``top_lock_loss_long``, ``top_rejoin_frame``,
       ``top_switch_during_relock``, ``top_peer_dies``, ``mid_stale``, ``mid_fenced``
     - pass, with no assertion failing. ``top_lock_loss_short``, ``top_lock_loss_long``,
       ``top_rejoin_frame``, ``top_slot_slip`` and ``top_switch_during_relock`` matched three,
       three, three, two and two late stale drops, and ``top_peer_dies`` none.
   * - ``top_slot_slip``, ``top_slot_slip_n32``, ``top_lock_loss_short``, ``top_lock_loss_long``,
       ``top_rejoin_frame``, ``top_switch_during_relock``, ``top_peer_dies``,
       ``top_reset_dp_alone``, ``top_reset_twice``
     - pass, with no assertion failing. ``top_lock_loss_short``, ``top_lock_loss_long``,
       ``top_rejoin_frame``, ``top_slot_slip`` and ``top_switch_during_relock`` matched three,
       three, three, two and two late stale drops. ``top_slot_slip_n32`` runs in
       ``tb_lbs_mixed``, which printed no line of ``lbs_mid_props``.
   * - ``top_slot_slip``, ``top_lock_loss_short``, ``top_lock_loss_long``, ``top_rejoin_frame``,
       ``top_switch_during_relock``, ``top_peer_dies``, ``top_peer_dies_joining``,
       ``top_reset_dp_alone``, ``top_reset_twice``, ``top_switch_straddle``, ``top_n4_uniform_t8``
     - pass, with no assertion failing (``top_rejoin_frame`` on a second run, after the first was
       ended by the machine's memory limit). ``top_lock_loss_short``, ``top_switch_during_relock``
       and ``top_peer_dies_joining`` matched two, one and one late stale drops.
   * - the other tests of ``tb_lbs_fabric``
     - not run again. Before the change, the ``top_n4_*`` tests, ``top_crc_s2_mid_pkt``,
       ``top_crc_small_pkts``, ``top_reset_master``, ``top_link_cut_oneway`` and
       ``top_switch_missing_table`` passed with no assertion of these modules failing.

The end-to-end reference of ``lbs_order`` (``formal/lbs_order_ref.sv``) needs both ends of a flow
and runs in the proof only. In simulation the testbench's scoreboard checks the same thing on every
delivered cell.

What the proofs leave out
-------------------------

The CIOQ proofs run at N = 4 only, where one slice holds every destination, so a capture of one
slice beside the apply of another is not seen. ``lbs_cioq_clear`` takes the events of the counts
from its harness, in the cycles the scheduler gives them but at any spacing, and leans on
``lbs_cioq_copies`` for the rest of the scheduler. No proof checks the agreement's decisions
against the rules of the specification. The unit test does that against the reference model.

SECDED is left out of the intermediate store, the VOQ and reassembly, because decoding a 2,048-bit
word through a RAM makes each proof step too slow. The VOQ proof uses one class and eight cells, so
it does not see a flush that detaches several classes. The order proof fixes the three nodes and λ =
1, keeps them in service with every peer up, and models the receive checks of lbs_fab_rx and the
second-stage transmit of the intermediate in the harness. It runs from one start slot, so the 12-bit
match-slot stamp wraps within the proof but the 48-bit count does not, and flush skips are checked
at the source only, to 18 cycles.

The store proof follows one entry. It checks that entry's cells to one outcome each and that a cell
left undecided by a departure is followed by a stale drop in time, but a stale drop of another cell
can stand for it, and a double count is seen only in simulation, where every entry is followed. The
proof also sees only its own entry's drain checks as busy store cycles, so a late drop held back by
the drain check of another entry that sends its cell would fail there. That errs on the strict side,
and in simulation every held cell is seen at its check.

The BvN selector proof uses one bank, tables of up to four entries with weights of 1 to 4 (strata 0
to 2) and frames of up to 12 slots, and grants every read. It does not see a table error, a refused
table, a second bank or a frame of the other bank in between, a fetch that must wait for the port,
or a stratum with more than four entries, whose visits the fetch engine reads from the RAM in later
rounds. The unit testbench and the top-level BvN tests run those with ``lbs_bvn_sel_props`` bound.
The second copy is compared from its first restart after a reset or a gap, over whatever part of the
frame fits in the depth of 40 cycles, which is a whole frame of 4 slots and part of one of 8.

The epoch proof replaces the selector by a stand-in, so it checks where each match comes from and
not which entry the selector picks. The stand-in's check and plan follow software's configuration
in any way the specification allows, which includes sequences the real check cannot produce, such
as a bank that passes its check in the cycle after its configuration was written.

The epoch proof's ``bmc`` task starts the slot timer from reset, and the first lookup in service is
checked at 48 cycles, after the quiet time of 2N + λ + 4 slots and the syncing time. Its depth of 60
therefore checks the first lookups after the node enters service with any learned timing, an epoch
switch learned from a status cell, a missing table, and the latest arm of a four-slot frame, which
the slot timer takes in the odd cycle of the lookup for the switch frame's first slot (reached at
51 cycles by ``c_late_arm``, with that slot's match checked at 56). The ``relock`` task covers the return to
service after a loss of alignment, from a free start, to a depth of 24 cycles, which is 16 cycles
of lookups after the earliest return. Apart from the end of a CIOQ frame in which the node
returns, it does not check a switch or a missing table after the return, and it starts past the
moment the node drops out of service. A switch out of the CIOQ mode is checked only there, because
from reset the node enters service at a frame start and a CIOQ frame lasts 512 cycles. Lookups across a longer stay
in service after a relock are covered in simulation, where ``lbs_epoch_props`` runs in
``top_switch_during_relock`` and the lock-loss tests.
