Architecture
============

Cuttyhunk-LBS is the endpoint of a load-balanced cell fabric. Up to 32 nodes are joined by a passive
core that cycles through a fixed sequence of permutations, and every node carries one endpoint. The
core cannot be configured per packet, so all the intelligence sits in the endpoints. Each endpoint
plays three roles at once: it is an input with virtual output queues, an intermediate that holds
cells on their way between two hops, and an output that rebuilds packets for the host.

The design follows "The Interleaved Matching Switch Architecture" (Lin and Keslassy). The fabric
emulates an input-queued crossbar that is driven by a frame schedule, with every cell reaching its
output a fixed time after the crossbar would have delivered it. Because of that fixed offset, cells
of one flow arrive in order and no output ever resequences. The exact numbers, bit positions and
rules are in the interface specification. This page explains how the parts fit.

Block diagram
-------------

::

                    host ingress (AXI4-Stream)                    APB4      irq
                               |                                    |        ^
                               v                                    v        |
   +----------+   cells   +---------+  dequeue  +--------------+  +------------+
   | lbs_pack |---------->| lbs_voq |<----------| lbs_slot_sel |  |  lbs_csr   |
   +----------+           +---------+           +--------------+  +------------+
                            |     ^                ^       |        |  tables,
                 cell reads |     | frees   match  |       |        |  config,
                            v     |                |       |        |  counters
                    +-------------------+   +---------------+       |
                    |    lbs_fab_tx     |   | lbs_sched_tbl |<------+
                    | launch table, CRC |   +---------------+
                    +-------------------+           ^ masks
                       ^          |                 |
          second stage |          +----> fabric transmit (2,048 bits, valid, marker)
                       |
                  +---------+
                  | lbs_mid |
                  +---------+
                       ^ first stage
                       |
                    +-------------------+   good cells, status   +----------------+
   fabric receive ->|    lbs_fab_rx     |----------------------->| lbs_slot_timer |--> time base
                    | checks, liveness  |                        +----------------+    to all units
                    +-------------------+
                       | second stage
                       v
                  +-----------+  chunks  +------------+
                  | lbs_reasm |--------->| lbs_egress |--> host egress (AXI4-Stream)
                  +-----------+          +------------+

Every unit runs on the one clock. The register file and the BvN table check form a second reset
domain, so that a node can reset its datapath without losing its configuration. The schedule table
RAM and its read port serve both domains and are reset only at power-on (see `Schedule lookups in
both modes`_). The register block registers a write at the end of the cycle in which its access
ends, so a write that ends in the last cycle before the register domain's isolation reaches lbs_top
in the first isolated cycle. lbs_top therefore takes the register block's outputs through that
cycle and holds them from the second one until the isolation lifts. The register block accepts no
transfer while isolated and goes into reset at least two cycles later, so what is held is the
result of its last write.

Slots and the cyclic core
-------------------------

Time on the fabric is divided into slots of two clock cycles. In slot *s* the core connects node *i*
to node (*i* + *s*) mod *N*, so over one round of *N* slots every node talks to every other node
once, and once to itself. The two cycles of a slot carry two cells on the same connection. The even
cycle carries a first-stage cell (input to intermediate) and the odd cycle a second-stage cell
(intermediate to output). This is the combined mesh of Section II-B of the paper, run at twice the
line rate so that both stages fit in one link.

Slot numbers are global and the fabric delays every cell by the same λ slots. A node therefore
numbers its transmit slots λ ahead of its receive slots, and a cell carries the same slot number at
both ends. We count budgets in these slot numbers and add λ per hop where absolute time matters.
Frames are *T* slots long, always a whole number of rounds, and frame numbers are global too.

The interleaved matching
------------------------

Software computes a frame schedule from the rate matrix by edge-colouring, as in Section V-A of the
paper. Each frame position *t* holds one matching of inputs to outputs, and each node loads its own
row, which for every position names the output that the node may serve.

All cells of match slot *t* pass through one intermediate, j(*t*) = (−*t*) mod *N*. The paper uses
j(*t*) = *t* over uniform meshes. On a cyclic core that choice would make the arrival time at an
output depend on *t*, and cells of one round could overtake each other. With j(*t*) = −*t* the
intermediate reaches output *k* in slot *t* + D(*k*), where the offset D(*k*) depends only on *k*.
Cells matched in successive slots therefore leave the intermediates in successive slots, in match
order, and the output sees exactly the departures of the shadow crossbar, shifted by a constant.

The price is on the input side. Input *i* reaches intermediate j(*t*) only in slots congruent to
−*t* − *i*, so it launches the cells of one round in an order that differs from their match order.
It keeps up to 2N dequeued cell pointers (never the cells) in a launch table until their launch slot
comes round. The intermediate holds each cell for at most about one round, in a store of one entry
per output and round parity, and sends it in its drain slot.

The delay bound of the paper's Section V-B becomes the requirement's T + 2N − 1 slots plus a
pipeline allowance. A cell waits at most *T* − 1 slots for its match slot when its flow keeps to its
rate over every window of *T* slots (Section VI-B of the paper states the arrivals this way), and
its transit from match to output is then fixed.

How a cell flows
----------------

A packet enters on the host AXI4-Stream port with its destination and class in ``tuser``. The packer
(lbs_pack) appends it to the open cell of its queue, one queue per destination and class, packing
packets back to back and recording where each one ends. A cell is closed when it is full, when it
holds four packet ends, or when it has been open longer than the flush timeout. The admission
decision is made once per packet at its first beat, so an admitted packet is never cut.

Closed cells go into the shared cell buffer (lbs_voq), which keeps a linked list per queue. They
wait for it in a two-cell FIFO at the end of the packer. The packer's pipeline moves on a registered
flag that says the FIFO has room, and the cell buffer's ready only takes cells out of the FIFO, so
no timing path runs from the cell buffer's state into the packer's merge stage. In every slot the
schedule table (lbs_sched_tbl) names the output this node owns in the coming match slot,
with fenced peers masked out. The selector (lbs_slot_sel) picks a class for that output, strict
priority first and deficit round robin after that, and dequeues the head cell. The transmitter
(lbs_fab_tx) gives the cell its per-flow sequence number, parks the pointer in the launch table,
reads the cell when its launch slot comes near, adds the header and CRC-32, and sends it in the even
cycle.

At the intermediate, the receiver (lbs_fab_rx) checks the CRC, the slot stamp and the epoch and
hands the cell to lbs_mid. A cell whose drain slot is the very next one is cut through without being
stored. The intermediate forwards the cell unchanged, so the CRC covers the whole path.

At the output, lbs_fab_rx checks the second-stage cell again and passes it to the reassembly unit
(lbs_reasm). There is one context per source and class, which checks the sequence number, cuts the
payload at the recorded packet ends and sends 128-byte chunks to lbs_egress. The egress buffer keeps
whole packets and releases each one to the host port once its last chunk is in.

When a node has nothing to send on a connection it sends a status cell. Status cells carry the
sender's full timing, its pending epoch switch and its fence vector. They keep peers informed and
let a node that lost its timing relearn everything from a single good cell.

Buffering and rates
-------------------

The host port moves one 128-byte beat per cycle, about 435 Gb/s. The fabric port moves one 256-byte
cell per cycle in each direction (870 Gb/s), which is one first-stage and one second-stage cell per
slot. Only 240 of the 256 bytes are payload, so the fabric carries 408 Gb/s of payload per
direction. Ingress can therefore outrun the fabric, and the VOQ thresholds absorb the difference.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Buffer
     - Size at full build
     - Ports and rate
   * - Cell buffer (lbs_voq)
     - 16,384 cells in two banks
     - one cell read per slot, one write per cycle into a bank that is not being read
   * - Link RAM (lbs_voq)
     - one next pointer per cell
     - one read and one write per cycle
   * - Open cells (lbs_pack)
     - one per queue
     - one read and one write per cycle
   * - Closed cells (lbs_pack)
     - two cells
     - one cell in and one out per cycle
   * - Schedule tables
     - two tables of 1,024 entries
     - loaded over APB, one lookup per slot
   * - Intermediate store (lbs_mid)
     - 2N cells
     - one write and one read per slot
   * - Reassembly contexts
     - one per source and class
     - one read-modify-write per slot, with a bypass
   * - Egress buffer
     - 6,144 chunks of 128 bytes
     - up to six chunk writes per slot, one read per cycle

Every buffer and pointer RAM carries SECDED in the default build. The egress buffer is sized for a
host stall of 4,096 cycles at full guaranteed load. Host egress carries at most one packet per beat,
so a long run of small packets toward one output overflows it by design, and the overflow drops
whole packets.

Epochs
------

A schedule belongs to an epoch. Software loads the idle table, tags it with its epoch number and
marks it ready, then programs a switch frame, the new epoch and the new frame length. Every node
moves to the new epoch at the first slot of that frame, and each frame is matched wholly under one
epoch. A node whose table for the new epoch is missing still follows the epoch and frame count, so
its intermediate and output roles carry on, while its input role matches nothing until a suitable
table is loaded.

The margin is tightest with frames of four slots at N = 4. An arm checked in the last cycle of frame
F − 2 reaches the configuration port of the units three cycles later, in the even cycle of the
second slot of frame F − 1, and the slot timer holds it one cycle after that. The schedule table
steps its look-ahead for the first slot of frame F in that same even cycle, so it cannot wait for the
timer. It therefore applies the timer's rule for changed switch fields to the configuration port
itself and steps from the fields that the timer is about to take. With frames of eight slots or more
the arm is in the timer several slots before the look-ahead needs it.

Long frames
-----------

In BvN mode a frame is the BvN frame, up to 65,536 slots long, so the time base and the status
cells carry positions of 16 bits and frame lengths of 17 bits. Frame tables still run from *N* to
the build's largest frame. A switch changes the length at a frame boundary, from any length to any
other. The age and span of the epoch in force, which the switch rule and the epoch check read, stay
short counts that saturate, and a frame longer than their range simply saturates them.

The time base steps once a cycle, so we find the wrap of the position with one three-input add
(position plus step less frame length) beside the plain sum. The 17-bit length then costs one carry
chain per cycle instead of a compare followed by a subtract.

A node that relearns its timing announces a rejoin frame that every peer must hear before it
starts. The lead of L = 3 + ⌈(λ + 16) / N⌉ frames that release 1.0 used is really a budget of
R = L · N slots, and counted in frames of 65,536 slots it kept the input role waiting for eight long
frames at N = 4 and λ = 1. So the slot timer now takes the first frame start at least R slots after
the entry slot. Far from the end of a long frame that is the next boundary, and within R slots of it
the one after. The choice between f + 1, f + 2 and f + L takes two compares against R and needs no
divide. A switch due at the next boundary counts with its own length, and a switch to long frames
within the lead lets the node rejoin one frame after it. At N = 32 and λ = 1 (R = 128) the input
role waits at most 65,663 slots. Its intermediate and output roles work from its entry to service
on.

BvN signatures
--------------

Every node must run the same BvN sequence, and a node whose table differs from the others' would
cause conflicts everywhere without pointing to itself. Each in-service status cell therefore
carries the signature of the sender's BvN table in force, with a valid bit that is set only when
that table belongs to the epoch of the cell's own slot.

The receiver compares the signature of every good in-service status cell from an up peer of its
own epoch with its own, when both name one, and keeps one differs flag per peer that follows the
last compare. Each difference is counted against that peer. When the up peers that differ are more
than half of all up peers, the node stops its own input stage until the next epoch switch, and the
schedule table counts this once and raises the interrupt. We count a peer that has not been heard
yet as agreeing, so that a healthy node whose first compare of the epoch happens to be with the odd
node does not stop. The flags start over at every epoch switch, at a reload of the node's timing,
when the node leaves service and when its own signature changes.

Errors and recovery
-------------------

Every cell is checked for CRC, slot stamp, destination and epoch, and every RAM read is checked by
SECDED. A cell that fails is dropped and counted, never repaired. Because sequence numbers are given
out in match order, any cell lost between the VOQ and the output shows up as a sequence gap. The
reassembly context then drops the packet it was building, counts the cells and packets lost, and
resumes at the next packet start.

Peers watch each other through the traffic itself, because every slot carries a data or status cell
toward every live peer. A peer that sends nothing good for 2N slots is fenced. No cell goes toward
it, the schedule entries that use it as output or intermediate are masked, and its queued cells wait
in the VOQs until software loads a degraded schedule. Each header also carries two entries of the
sender's fence vector, so that a link failing in one direction is noticed by nodes that cannot see
it themselves.

A joining peer is timed out like an up peer as soon as it has sent one good cell. The flag that
arms the timeout is cleared only by a datapath reset and by a fence clear, so a peer that relocks,
announces its rejoin frame and then falls silent is down within 2N + 2 slots of its last good
cell, well before that frame, and its move to up is dropped. Nothing is sent toward it from then
on. A joining peer that has sent no good cell since the reset or the fence clear is never timed
out.

A node that loses its slot alignment stops transmitting at once and relocks to the marker. After a
missing marker it learns the slot phase from the next good cell (a status cell until its own last
cells have come back), and after its own slip it takes the phase from the cell that completed the
count of disagreeing peers. A cell gives only the slot number modulo N, so the slot timer replaces
the low bits of the transmit count and of the frame position alike and sets the receive count
exactly λ below the new transmit count. Until the node learns its timing, its frames therefore
still start on round boundaries and its two counts keep the distance they have in service. It
then announces itself with syncing status cells, takes its timing from the first status cell of a
node in service, and rejoins at a frame boundary that it announces in advance, so that every peer
brings it up in the same frame. Loss and relock together are short
enough that peers never fence a node for a brief slip.

BvN selector
------------

In BvN mode the schedule table no longer names an output per frame position. Instead lbs_bvn_sel
chooses a table entry for every match slot, and lbs_sched_tbl masks that entry's output exactly as
it masks a frame entry. The schedule table sends one step per slot (the bank, the frame position,
whether it is position 0, and whether the slot's intermediate is excluded) and takes the pick two
cycles later. The selector also holds the table check, lbs_bvn_check, which reads a bank once after
software marks it ready and leaves a plan for it: the stratum boundaries and uses, the first four
visits of every stratum and where the fetches continue after them.

The selector keeps no state per entry. Each stratum's entry stream is a sequence of visits, one per
entry and round, and a visit is used twice in a row when its entry gets its extra use in that
round. Every stratum has a queue of up to four visits, kept as a shift register so that its head is
always a flop, and a fetch engine refills the queues from the table RAM.

Step pipeline
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Work
   * - step
     - Every credit gets its stratum's uses added, 16 adds side by side. A restart step takes the
       uses from the plan instead and loads the queue heads.
   * - select
     - All 120 pairs of credits are compared at once, and the winner is the stratum that beats
       every other one (the higher stratum on a tie). Its head visit goes to the pick register. The
       pops, second-use flags and credits are loaded per stratum from the winner bit.
   * - pick
     - The pick is presented. The winner's queue shifts if its visit is used up.

A credit is held as its value after the last add plus a flag saying that W is still owed, so that
the select cycle only loads registers and the subtraction of W folds into the next step's add. For
the same reason each queue entry holds the entry's offset in its stratum, and every stratum adds its
start to its own head beside the compare, before the winner is known. The queue shift waits a
cycle after the select, which is free because the next select comes two cycles later at the
earliest. Credits are 19-bit signed values and stay within ±2W.

Fetch engine
~~~~~~~~~~~~

The fetch engine counts, per stratum, the visits queued and those on their way. When it has no
request pending it asks for the stratum with the lowest count below four, the higher stratum on a
tie, and it makes at most one read every other cycle. The word returns two cycles after the grant
and is registered before any arithmetic, because the corrected data arrives late in its cycle. The
extra bit is then worked out over two cycles. With w the entry's weight in stratum s and r the
visit's round, the test ((r·e) mod 2^s) + e ≥ 2^s on e = w − 2^s becomes (r·w mod 2^s) ≥ 2^(s+1) − w,
so the first cycle forms the low half of r·w from two small products together with the threshold,
and the second cycle adds the products and compares. The visit enters its queue five cycles after
its grant.

Four visits per queue are enough. A step takes at most one visit and steps are at least two cycles
apart, while the engine can fetch a visit every two cycles, so the shortfall over all queues stays
small. A queue gives up at most three visits while its refill is on the way. The table RAM's read
port gives our fetches priority over the check's reads, so the check still gets at least every
other cycle. A denied fetch is held and retried. The schedule table denies reads only in slots that
look up a frame bank, so in a BvN frame every fetch is granted and no pick finds its queue empty.

Restart and errors
~~~~~~~~~~~~~~~~~~

A restart step reloads everything from its bank's plan. Its own add takes the uses straight from
the plan, and the credits and second-use flags start over in its select cycle. The queue heads take
the plan's first visits with the step itself and the other three in the next cycle, and the fetch
positions and levels are loaded in that next cycle too. Reads still in flight are dropped as they
return. Spreading the reload over two cycles keeps the step's input paths short. Since every part of the running state comes from the plan, and the plan is rebuilt by
every check and cleared by every load or clear of its bank, nothing from before a reset, a refused
switch or a stretch in frame mode can be read as current.

A pick carries an error flag when the selector cannot give the slot's entry. That happens after a
reset or a change of the running bank's plan until the next restart step, for a step of the other
bank, and when the winner's head visit came with an uncorrectable error (counted as an event once)
or is missing after denied fetches. The flag stays set until the next restart, and lbs_sched_tbl
then stops the input stage for the rest of the epoch. Single-bit errors on fetched words are
corrected by the RAM's decoder and counted.

BvN table check
---------------

A BvN bank becomes usable only after a check of its contents. When software writes READY = 1 with
MODE = BvN, lbs_bvn_check reads entries 0 to H − 1 of the bank through the table read port that it
shares with the selector's fetches, one read per cycle, and repeats a denied read in the next cycle.
Each word then passes a short pipeline. The first stage forms the weight w = WCODE + 1. The second
normalizes it, so that the leading zeros give the stratum s and the bits below the leading one give
the fraction f = e / 2^s. The third adds the weight to the sum W, compares the stratum with the one
before it for the order rule, and keeps the start, count and uses of the stratum run it belongs to.
The word's ID and WCODE are folded into the signature CRC in a separate two-stage path, with the
cell CRC's polynomial and 32 bits per cycle.

The selector needs the first four visits of every stratum ready at a frame start, so the check
keeps the first four entries of each stratum as they go by, each with its second-use bit for rounds
0 to 3. Round r gives entry h a second use when ⌊(r + 1)f⌋ > ⌊rf⌋, and for r < 4 that takes 2f,
3f and 4f, of which only 3f needs an adder. For example a weight of 5 is in stratum 2 with f = 1/4,
and only round 3 gets the second use. Once the count n of a stratum is known, its visits follow from
a small table by n = 1, 2, 3 and 4 or more, as do the entry and round of visit 4 where the
selector's own fetches carry on. Those rounds are given modulo 2^s, as the selector counts them.

After the last entry the check feeds the excluded mask and T_b into the signature and tests the
length rule. T_b · (N − d) is formed by shift and add, one bit of N − d per cycle, and compared with
W · N, which is only a shift because N is a power of two. The cause is taken in the priority COUNT,
ECC, LENGTH, ORDER and registered, and in the next cycle the bank becomes ready with its plan, or
stays not ready with the cause shown and a refused event. A check with every read granted finishes
within H + 16 cycles of its start pulse. A table whose H is 0 or above the build's limit is refused
for its count without any read.

There is one check engine. The two banks are checked one after the other, and when both wait, the
bank checked less recently goes first. A bank that waits for the other bank's check can therefore
take up to that check's H + 16 cycles longer, and software sees CHECKING set for that time.

A window or configuration write to a bank (the clear pulse) makes the bank not ready and clears its
plan and cause in the next cycle. If the bank was waiting for its check or under check, the check
is dropped without a result, because the write may have changed a word that was already read, and
software starts a new one by writing READY = 1 again. A check uses H, T_b and the excluded mask as
they were at its start, which is safe because every change of them comes with a clear. If
software's READY bit falls or the mode leaves BvN, the check is dropped in the same way.

The check, its plans and the ready state are in the register reset domain, so they survive a
datapath reset. A check that is started during a datapath reset, or that is running when one
begins, goes on reading its words and ends with its result as usual. The datapath reads the plans
and ready flags, and it must see a register reset as one change at the edge where isolation lifts.
So the results are reset only at power-on and are held with the datapath's copy of the
configuration, from the second isolated cycle to the lift. In the
first cycle after the lift the configuration reads its reset value, which drops both banks at the
same edge at which the datapath takes its new copy of the configuration. The register block takes a
BvN bank's READY, CHECKING, cause and signature straight from the check. lbs_sched_tbl keeps a
ready view of its own for picking banks, but it is built from the datapath's copy of the
configuration, which reads zero while the datapath is in reset, so the registers never see it.

Schedule lookups in both modes
------------------------------

The schedule table looks up each match slot three slots ahead. In the odd cycle of slot t − 3 it
knows the time of slot t and the bank that slot's frame uses. For a frame bank we read the word at
the slot's position from the table RAM in that cycle. For a BvN bank there is no position in the RAM
to read, so we send lbs_bvn_sel a step instead: the bank, the position, a restart flag at position 0,
and whether the slot's intermediate j(t) is in the bank's excluded set. Both answers come back two
cycles later, the RAM word through a SECDED decode register and the pick from the selector. From
there on the modes share one path. The entry's output and the intermediate must both be up, the
intermediate must not report the output fenced, and the match goes to lbs_slot_sel in the even cycle
of slot t − 1, exactly as in release 1.0.

The bank is picked at every frame start by its epoch, bank 0 first when both qualify. A frame bank
is ready when software has set READY. A BvN bank is ready only when READY is set and its check has
accepted it, and it is used only in a frame whose length equals its T_b. Otherwise the frame counts
as a table miss, as a missing table does. The steps go to the selector in every slot of a BvN frame,
whether or not the input role is on, so the selector's sequence stays in step with the frame
position. A frame lookup only reads positions below the build's maximum frame, even though
positions now run to 65,535.

The epoch and length compares of the pick are made a cycle before the lookup. lbs_top hands the
schedule table the bank configurations that ``ctrl`` will hold in the next cycle (the register
block's copy, or the held one from the second cycle of its isolation), and the table compares them
with the time that ``ahead`` is about to hold. The pick is therefore exactly the one that ``ctrl``
gives in the lookup cycle. Only the selector's ready bits and the CIOQ mode in effect still come in
that cycle, which keeps the path from the configuration port to the CIOQ step short, because
lbs_cioq_sched takes the step in the same cycle.

The table RAM holds both banks, each max_frame words of 32 bits, plus 7 check bits in builds with
SECDED. Words are encoded as the register file writes them and decoded on every read. The RAM has
one read port. The frame lookup takes it first, and it only reads in odd cycles of frame-bank slots.
The selector's requests (its fetches and the table check's reads) get every other cycle, and every
cycle while a BvN bank is in use. A request is granted in its own cycle and its word follows two
cycles later.

The read port has readers in both reset domains: the frame lookup and the selector's fetches in the
datapath, and the table check in the register domain. Its flags are therefore reset only when both
domains are. These are the RAM wrapper's read and pending-write flags, the read owners and the
decode register's error flags. Their reset is the OR of the two domains' internal resets, which is
low from power-on until the first domain leaves reset. A lone register reset that begins on the edge
where a datapath reset ends can also pulse it low for that edge. No read is in flight then, because
the datapath has not issued one yet and the register domain is going into reset, so the pulse only
clears idle flags (see the known issues). Each reader follows its own reads in its own domain and
ignores words it did not ask for, so a reset of one domain never cuts the other's reads. While the
register block alone is in reset the frame lookups and fetches go on from the tables, with the RAM
macros exactly as with flops, and while the datapath alone is in reset a table check still gets
every word it is granted. A domain in reset sends no request, and the register block's last table
write reaches the RAM in the first cycle of its isolation, at least two cycles before its reset
asserts, so no write is pending then.

A write to the bank in use is refused in both modes. Every window write also comes with a clear
pulse that takes the bank's check result away. The pulse reaches the schedule table straight from
the register block in the cycle of the write, and we drop the clear of a refused write, so that a
stray write to the BvN bank in use leaves it running. The selector takes the bank configuration and
the check start from the register block as well, not from the datapath's copy of the
configuration. The check and its plans belong to the register domain, and a datapath reset must
not clear them.

Errors and stops are counted as follows.

================== =================================================================================
Event              When it is counted
================== =================================================================================
``bvn_sec``        A corrected error in any word read from the table RAM, for either mode.
``bvn_ded``        A frame lookup whose word is uncorrectable (that slot matches nothing), and a BvN
                   stop for a pick error or an uncorrectable fetch, once per epoch.
``sig_stop``       A stop because this node's signature differs from most peers, once per epoch.
``table_miss``     A frame with no usable bank, once per frame.
================== =================================================================================

A BvN bank refused by its check is counted from the check itself, which reaches the register block
without the datapath's isolation gate in lbs_top, so a check that ends during a datapath reset is
counted and raises its cause. The check's corrected words come the same way beside ``bvn_sec``.
Such a word is also in ``bvn_sec`` in the same cycle when the datapath is running, and lbs_top ORs
the two, so it is counted once.

A pick error, an uncorrectable fetch or a signature stop stops the input stage for the rest of the
epoch. We keep each stop together with the first slot of the epoch it belongs to, rather than as a
flag cleared at the switch. A stop raised in the last slots before a switch therefore cannot reach
into the new epoch, and a node that relearns its timing within the same epoch stays stopped. A pick
error only counts in a slot that the input stage would have used. After a jump in time the selector
runs without a restart until the next frame start, and the input role only resumes at a frame
boundary anyway.

For status cells the unit also gives the signature of the table in force for the current slot's
frame. It takes the bank over from the look-ahead when the slot timer reaches that frame, and marks
the signature valid while that frame uses a ready BvN bank.

CIOQ scheduler
--------------

In CIOQ mode the matching of every match slot comes from lbs_cioq_sched instead of a table. Every
node runs the same scheduler over the whole *N* × *N* request matrix, and every input of the
scheduler is either a request block that all nodes receive alike, the agreement on those blocks,
or the scheduler's own earlier matchings. Nodes that hold the same blocks therefore compute the
same matchings without talking to each other, and each one serves its own row. The unit is split
into the wavefront arbiter (lbs_cioq_arb), the request counts (lbs_cioq_counts), the agreement
records and voter state (lbs_cioq_agree), and a small helper that gives the slice of a round
(lbs_cioq_round).

Slot pipeline
~~~~~~~~~~~~~

The schedule table sends a step for match slot *t* in the odd cycle of slot *t* − 3, as it does for
a BvN bank, and takes this node's grant in the odd cycle of slot *t* − 2. The arbiter of *t* has to
start before that step arrives, so it takes the rotation, the frame start and the excluded set
from the step of *t* − 1. The first slot of a frame matches nothing, so the excluded set, which is
one slot late there, is the new frame's from its second slot on.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Work for match slot *t*
   * - odd, slot *t* − 4
     - The step of *t* − 1 arrives. We register the starting diagonal d = *t* mod *N*, the rows and
       columns allowed (none when *t* starts a frame or j(*t*) is excluded) and the frame clear,
       and the count flags ``ge1`` and ``ge2`` rotated by d.
   * - even, slot *t* − 3
     - The grants of *t* − 1 come out of the arbiter. Each request is the rotated ``ge2`` where
       *t* − 1 granted the pair and the rotated ``ge1`` otherwise, and the first *N*/2 + 1
       wavefront steps run. In the same cycle the counts fold in the grants of *t* − 1.
   * - odd, slot *t* − 3
     - The step of *t* arrives. The other *N*/2 − 1 steps run, and the grants are registered both as
       the arbiter found them and rotated back.
   * - even, slot *t* − 2
     - The grants of *t* are valid. They become the next requests, this node's row becomes the
       pick, and every row's output is encoded for the signature.
   * - odd, slot *t* − 2
     - The pick is presented, and the signature of the round takes the matching of *t*.

The recurrence from one matching to the next request closes in one slot because nothing between
the grant register and the arbiter is arithmetic. Every pair keeps its count ``c`` together with
the flags ``c ≥ 1`` and ``c ≥ 2`` of the count before the grants of *t* − 1, so the request of *t*
is one multiplexer. The arbiter works on rows rotated by d, so that its wavefront is fixed wiring,
step *x* taking the cells (*i*, (*i* + *x*) mod *N*) of every row at once. The flags are rotated in
the odd cycle before the arbiter starts, and the grants of *t* − 1 are kept in the arbiter's own
coordinates, which are one position off from those of *t*, so no barrel shifter sits in the
recurrence. There is no loop in the arbiter either, because the wavefront is unrolled rather than
built as a torus.

Counts and captures
~~~~~~~~~~~~~~~~~~~

A pair's count has at most one capture in flight, because K ≥ A. Beside ``c`` every pair therefore
keeps the captured count ``q`` of that capture and the count ``g`` of its grants. From match slot
(*r* + 1)\ *N* on, ``g`` counts the pair's grants, and every frame start sets it back to 0. When the
first count part of C(*r*) from input *i* arrives, the row's values of ``q`` are written and the row
stops taking count parts, and at the decision point the rows that are not applied are set to 0. The
apply is done one slot ahead of match slot (*r* + *A*)\ *N*: ``c`` is loaded with ``q`` − ``g``,
floored at 0, together with its flags, so that the request of (*r* + *A*)\ *N* is formed exactly
like any other, and the grant of (*r* + *A*)\ *N* − 1 is folded into the applied value in the next
slot. Keeping ``q`` apart from ``g`` is what lets a capture in flight over a frame start be applied
less only the grants made since that frame start.

The frame clear comes in the even cycle of slot *F* − 3 for a frame starting at *F*, one cycle
after the apply that belongs to match slot *F*. The clear sets every count to 0 except those of a
slice applied there, which it sets to ``q``, since no grant of the new frame has been made yet.
The matching of *F* is empty, so the request of *F* + 1 is simply ``q`` > 0 for that slice.

This node's own counts are taken from ``dst_cells`` in the odd cycle of slot (*r* + 1)\ *N* − 1,
saturated to 8 bits and zeroed for destinations held down, excluded or missing, or all of them
while the node is not a voter for round *r*. They go straight into the node's own row and into the
blocks it sends in C(*r*). Both kept captures are cleared while the node is out of service or the
bit is not in effect, because after a relock a round of the new time can read a capture made
before the node left service. The slice of a round is *r* mod K. K is not a power of two at *N* ≤ 16,
so lbs_cioq_round adds up the residues of the round number's 4-bit chunks from a constant table
and reduces the sum by a second table after a register.

Agreement records
~~~~~~~~~~~~~~~~~

lbs_cioq_agree keeps one record per round in flight, four at *N* ≥ 16 and eight below. A record
opens when the first cell of C(*r*) reaches the receive port, and it takes the round's excluded set
which comes from the step of the round's first slot, kept in a ring of the same size, because a
round belongs to the frame that holds its first slot and frames in the other modes can be as short
as one round. Count parts set the sender's received bit and whether its signature differs from
our own of round *r*. List parts from nodes that are not excluded set the sender's listed bit and
voter bit and add the named node (or every node, for 63) to two veto sets, one from voters' lists
and one from all lists. A count part whose sender's received bit is set, or a list part whose
sender's listed bit is set, is ignored, so the sender's first part of each kind is the one that
counts. Our own list is worked out from the record itself, and is used both in the blocks we send
and at the decision. A received block is placed in the cycle after it arrives, and only a block of
the previous receive slot is taken.

The decision of round *r* starts in the even cycle after the last list part of L(*r*) has been
placed, at receive slot (*r* + 3)\ *N* + W + Δ + 1. Its first cycle takes the record into flops, the
second forms the vetoed rows, the applied rows, the peers that count in *h* and *m*, and the hold
test, and the third counts them, sets the captured counts of the rows not applied to 0 and keeps
what the node found (held, *h* and *m*) by round. With λ = λ\ :sub:`max` this is one slot before
the apply at slot (*r* + *A*)\ *N* − 4, and the record is free for round *r* + 4 (or *r* + 8) at
least two slots before that round opens it.

The voter state changes at the apply point of round *r*, in the odd cycle of slot (*r* + *A*)\ *N*
− 3, where the step of match slot (*r* + *A*)\ *N* tells whether that slot starts a frame. The new
state is written for match round *r* + *A* into a small ring, which the pick of (*r* + *A*)\ *N*
reads in the next cycle, so that a capture, a list part or a launch of a round always reads the
state during that round. The ``voter`` and ``holding`` outputs follow one cycle later, in the odd
cycle of slot (*r* + *A*)\ *N* − 2 where that pick is presented. Leaving service, losing the lock,
a jump of the time base or losing the bit clears the whole ring at once.

A count window that began before the node entered service gets a list of 63 and no missed count.
We mark each window at its first transmit slot while in service, and clear the marks when the node
leaves service.

Time base jumps
~~~~~~~~~~~~~~~

The window decodes are made a cycle ahead so that they come from flops, and the time base jumps at
a relock, a timing relearn and a reset. We therefore compare the slot and the receive slot with the
previous cycle's plus one and use a decode only in a cycle whose time follows on. A jump closes
every open record, so that no decision uses a record from before it, drops the decisions waiting
for their apply points and the captures in flight, and leaves the node waiting. The scheduler then
takes up its windows from the next round boundary.

The arbiter also skips the even cycle after a jump. Its request takes the grants of the run before
as one diagonal behind its own, which holds only while the time runs on. A slip can move the time
by one slot in an odd cycle, and then the next run still has the old time's diagonal while the run
after it has the new one. That second run would read a grant of the slot before at the wrong
output and request a pair whose last cell had just been granted. With the first run after the
jump left out, the run on the new time finds no grants of a slot before and requests from the
counts alone, into which every grant so far has been folded.

The scheduler runs in every node state and in every mode, and its decodes stay apart only while
frames start on round boundaries and the receive count trails the transmit count by at most
λ\ :sub:`max`. A frame clear then comes in slot *N* − 3 of a round, a capture start in slot
*N* − 2 and an apply in slot *N* − 4, and a decision lands 9 − λ slots before its own round's apply
point. The slot timer keeps both conditions through a relock or a slip, as described above. With
``LAMBDA`` above λ\ :sub:`max`, which is legal while the mode is off, a decision can meet its own
apply point, and nothing uses the records then.

State
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - State
     - Bits at *N* = 32
     - Contents
   * - counts ``c``
     - 8,192
     - 8 bits per pair
   * - flags
     - 2,048
     - ``c ≥ 1`` and ``c ≥ 2`` per pair
   * - captured counts ``q`` and grant counts ``g``
     - 16,384
     - 8 + 8 bits per pair, and one open bit per row and slice
   * - arbiter
     - about 3,100
     - second-half requests, first-half grants, free rows and columns, the grants rotated and
       rotated back
   * - rotated flags
     - about 2,150
     - ``ge1`` and ``ge2`` rotated for the next arbiter, and the allowed rows and columns
   * - agreement
     - about 1,350
     - four records of received, differing and voter bits, two veto sets and the excluded set,
       the excluded set of each round, and the decision's pipeline
   * - observation
     - about 2,300
     - request matrix and matching for the testbenches, removed in lbs_top

Synthesis of the unit alone at *N* = 32 gives 28,215 registers, of which the observation
registers are dropped once the unit sits in lbs_top with its ``obs_*`` outputs open.

Signature and blocks
~~~~~~~~~~~~~~~~~~~~

The signature is a CRC-16 over 6\ *N* bits per match slot. It is linear in the running value and
the slot's bits, so each result bit is the parity of those bits under a constant mask, worked out
from the serial rule at elaboration, and one match slot takes one cycle. The value of each round is
kept in a ring of four or eight by round.

The block for the first-stage cell of transmit slot *s* holds the own capture and signature of the
count window that holds *s*, and our missed list and voter state for the list window that holds
*s*. It is made in three register steps. The rounds of the two windows are taken from the time in
the even cycle of slot *s* − 4, the parts are read in its odd cycle, and in the even cycle of slot
*s* − 3 the block is registered with its slot number, which comes from the time of that cycle.
lbs_fab_tx puts it into a data cell built in the odd cycle of *s* − 3 or a status cell built in the
even cycle of *s* − 2, and only into cells that it builds in service. The block's valid bit is the
CIOQ bit in effect while the node is syncing or in service.

This lead of three slots is the shortest that the transmitter allows, and the entry to service
needs it. The slot timer loads the new time in the even cycle of the entry slot *e*, and the node
is in service from the odd cycle. Its first cell in service goes out in slot *e* + 3, and the block
of that slot is the first one made on the new time. Say a node syncs on a count that is 37 rounds
off and enters service in slot 1,000. The block of slot 1,003 gets its slot number in the even
cycle of slot 1,000, after the jump, but its parts were read on the old time. In the cycle of a
jump the parts are therefore replaced by those of a node that was in service for none of their
rounds: counts 0, list 63 and voter bit 0, as the specification gives them for the first blocks
after an entry, and the signature's initial value 0xFFFF. From the block of slot 1,004 on the parts
are read on the new time. The own captures, the voter ring and the window marks were cleared while
the node was out of service, so those blocks are right as well.

Time-base decodes throughout the unit are made a cycle ahead and registered, because the time base
arrives late in the cycle. While the node is locked its time only runs forward, and a node whose
time jumps leaves service, so a decode that is one cycle late after a jump does no harm.

Status cells carry the node's CIOQ bit in effect. The receive side compares it in every good status
cell of an up peer in service, and like every counter of the mode the difference is counted only
while our own bit is in effect and we are in service. A node that has not turned the mode on yet
therefore counts nothing, while its peers that have count each of its status cells.
