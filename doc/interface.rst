Interface specification
=======================

This is the specification of lbs_top, the Cuttyhunk-LBS endpoint, as it is seen at its ports and
registers. It gives every number and rule that a reference model and the tests need, so that they
can be written without reading the RTL. Where this text and the RTL disagree, this text decides
which one is fixed. The architecture page explains the design and the reasons behind these rules.

The block is built from one configuration struct (``lbs_cfg_t``). In the tables below *N* is the
number of nodes (a power of two from 4 to 32), *C* the number of classes (1 or 8) and *T* the frame
length in slots. In BvN mode (see `BvN schedules`_) the frame is the BvN frame of *T*\ :sub:`b`
slots, and in CIOQ mode (see `CIOQ mode`_) a CIOQ frame of *T* slots. Sizes are given for the
default build, and the reduced builds scale them.

Ports
-----

All ports are synchronous to ``clk``. Ingress and egress follow AXI4-Stream and the register port
follows APB4.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - The one clock, 425 MHz in the reference flow. Two cycles make a slot.
   * - ``rst_n``
     - in
     - 1
     - Datapath reset, active low. It resets every unit except the register file and the schedule
       tables, whose ready state and BvN check results it keeps.
   * - ``preset_n``
     - in
     - 1
     - Register reset, active low. It resets the register file, the counters, the ready state of
       the schedule tables and the results and signatures of BvN table checks.
   * - ``s_axis_tdata``
     - in
     - 1024
     - Ingress data. Byte *b* of a beat is ``tdata[8b+7:8b]`` and byte 0 comes first.
   * - ``s_axis_tkeep``
     - in
     - 128
     - Ingress byte enables, see `Ingress rules`_.
   * - ``s_axis_tlast``
     - in
     - 1
     - Last beat of a packet.
   * - ``s_axis_tuser``
     - in
     - 8
     - Destination node in bits 4:0 and class in bits 7:5, read on the first beat of a packet.
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1, 1
     - Ingress handshake.
   * - ``m_axis_tdata``
     - out
     - 1024
     - Egress data, same byte order as ingress.
   * - ``m_axis_tkeep``
     - out
     - 128
     - All ones on every beat but the last, which has bytes 0 to *n* − 1 set.
   * - ``m_axis_tlast``
     - out
     - 1
     - Last beat of a packet.
   * - ``m_axis_tuser``
     - out
     - 9
     - Source node in bits 4:0, class in bits 7:5 and the error flag in bit 8, see `Egress`_.
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1, 1
     - Egress handshake. Egress honours ``tready`` and has no timeout.
   * - ``fab_tx_data``
     - out
     - 2048
     - Fabric transmit word, one cell per cycle, laid out as in `Cells`_.
   * - ``fab_tx_valid``
     - out
     - 1
     - A cell is on ``fab_tx_data``.
   * - ``fab_tx_sos``
     - out
     - 1
     - Slot start. High in the even cycle of every transmit slot while the node is syncing or in
       service and the datapath is not isolated, low otherwise.
   * - ``fab_rx_data``, ``fab_rx_valid``
     - in
     - 2048, 1
     - Fabric receive word and its valid bit. The fabric never applies backpressure.
   * - ``fab_rx_sos``
     - in
     - 1
     - Slot-start marker from the fabric, high in the even cycle of every receive slot whether or not
       a cell is valid.
   * - ``paddr``
     - in
     - 16
     - APB byte address. Registers are 32 bits wide and word aligned.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB control.
   * - ``pwdata``, ``pstrb``, ``pprot``
     - in
     - 32, 4, 3
     - APB write data, byte strobes and protection (``pprot`` is ignored).
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - APB read data, ready and error.
   * - ``irq``
     - out
     - 1
     - Interrupt, high while any enabled cause is pending.

Ingress rules
~~~~~~~~~~~~~

A packet is one or more beats ending with ``tlast``. Every beat but the last must have all 128 bytes
enabled, and the last beat must have bytes 0 to *n* − 1 enabled for some *n* from 1 to 128. A packet
is at least 1 byte and at most ``MAX_PKT`` bytes long. ``tuser`` is read on the first beat only.
With one class the class bits are ignored.

A packet breaks these rules if its destination is *N* or more, if its class is *C* or more, or if a
beat has a ``tkeep`` pattern other than the ones above. What happens then is given under
`Admission`_.

Fabric model
~~~~~~~~~~~~

Serializers, optics and the core are testbench models. The behavioural fabric delays every word by
exactly λ slots (2λ cycles) and routes it by the slot in which it arrives. A word that node *i*
drives in cycle *c* appears at node (*i* + *s*) mod *N* in cycle *c* + 2λ, where *s* is the receive
slot number at cycle *c* + 2λ. Even cycles stay even. The fabric drives ``fab_rx_sos`` in the even
cycle of every slot, and it never changes or reorders a word unless a test injects a fault.

Cells
-----

A cell is 256 bytes, a 16-byte header in bits 127:0 of the word followed by 240 payload bytes.
Payload byte *b* is at bits ``[128 + 8b + 7 : 128 + 8b]``. The same layout is used on both fabric
ports, in the VOQ buffer and in the intermediate store.

Header
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 10 76

   * - Bits
     - Field
     - Meaning
   * - 0
     - is_data
     - 1 for a data cell, 0 for a status cell.
   * - 5:1
     - src
     - Node that made the cell. An intermediate never changes it.
   * - 10:6
     - dst
     - Output node of a data cell. For a status cell, the node it is sent to.
   * - 13:11
     - cls
     - Class of a data cell, 0 in a status cell and with one class.
   * - 17:14
     - epoch
     - Data cell: the epoch of its match slot's frame. Status cell: the epoch in force at its
       transmit slot, 0 while syncing.
   * - 29:18
     - mslot
     - Data cell: bits 11:0 of its match slot *t*. Status cell: bits 11:0 of its transmit slot (of
       the provisional count while the sender is syncing).
   * - 41:30
     - seq
     - Per-flow sequence number (data cells), see `Sequence numbers and launch`_.
   * - 47:42
     - ends
     - Number of packet ends in all earlier cells of the flow, modulo 64 (data cells).
   * - 51:48
     - fence_pair
     - Pair *p* of peers named by this cell's fence report, see `Fence reports`_.
   * - 53:52
     - fence_bits
     - Bit 0 is 1 if the sender holds peer 2\ *p* down, bit 1 the same for peer 2\ *p* + 1.
   * - 61:54
     - valid_bytes
     - Payload bytes that carry data, 1 to 240 in a data cell, 0 in a status cell.
   * - 62
     - starts_pkt
     - Payload byte 0 is the first byte of a packet.
   * - 63
     - aborted
     - The packet ending at the last used end offset is aborted.
   * - 95:64
     - end_off[3:0]
     - Four end offsets, ``end_off[n]`` in bits ``[71+8n : 64+8n]``. Each used entry is the payload
       index (0 to 239) of the last byte of a packet ending in this cell. Used entries come first in
       ascending order and unused ones are 8'hFF.
   * - 127:96
     - crc
     - CRC-32 of the cell, bit 96 being its least significant bit.

Fields that the table marks for data cells are zero in status cells, and the end offsets of a status
cell are all 8'hFF. Payload bytes past ``valid_bytes`` are zero, except the request block that
first-stage cells carry in CIOQ mode (see `Request blocks`_). Receivers ignore them. When ``aborted`` is set, the last
used end offset is ``valid_bytes`` − 1, because an abort closes the cell. A data cell's header field
values satisfy valid_bytes ≥ end_off[last] + 1, and if ``aborted`` is set at least one end offset is
used.

The CRC uses the polynomial 0x04C11DB7, not reflected, with initial value and final XOR of all ones.
It is computed over the whole 2,048-bit word with bits 127:96 taken as zero, starting with bit 2047
and ending with bit 0. Taken as bytes, this is the CRC-32/BZIP2 of bytes 255, 254, ..., 0 of the
word. The intermediate forwards a first-stage cell unchanged, so the CRC is checked end to end.

Status-cell payload
~~~~~~~~~~~~~~~~~~~

A status cell carries its sender's view of the fabric in the low 325 bits of its payload. Payload
bit *p* is bit 128 + *p* of the cell, and the rest of the payload is zero.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Payload bits
     - Field
     - Meaning
   * - 47:0
     - slot
     - Transmit slot of this cell.
   * - 79:48
     - frame
     - Frame number of that slot.
   * - 95:80
     - pos
     - Position of that slot within its frame.
   * - 112:96
     - frame_len
     - Frame length *T* (or *T*\ :sub:`b`) in force.
   * - 116:113
     - epoch
     - Epoch in force.
   * - 117
     - switch_armed
     - A switch is pending.
   * - 149:118
     - switch_frame
     - Frame at which the pending switch takes effect.
   * - 153:150
     - switch_epoch
     - Epoch of the pending switch.
   * - 170:154
     - switch_len
     - Frame length of the pending switch.
   * - 174:171
     - prev_epoch
     - Epoch in force before the last switch.
   * - 222:175
     - epoch_slot
     - First slot of the epoch in force.
   * - 224:223
     - node_state
     - 0 unlocked, 1 syncing, 2 in service.
   * - 225
     - reset_flag
     - The sender's datapath was reset and it has not been in service since.
   * - 226
     - rejoin_valid
     - The sender is returning to service and ``rejoin_frame`` is meaningful.
   * - 258:227
     - rejoin_frame
     - Frame at which every node brings the sender up.
   * - 290:259
     - fence_vec
     - Bit *p* is 1 when the sender holds peer *p* down.
   * - 322:291
     - bvn_sig
     - Signature of the sender's BvN table in force, meaningful when ``bvn_valid`` is 1.
   * - 323
     - bvn_valid
     - The sender's table in force for this cell's slot is a ready BvN table (see `Signature
       exchange`_).
   * - 324
     - cioq_on
     - The sender has ``CIOQ_CTRL.EN`` in effect (see `CIOQ mode`_).

While the sender is syncing only ``node_state``, ``reset_flag`` and ``fence_vec`` are meaningful,
and the other fields, ``bvn_valid`` included, are zero.

Slots, rounds, frames and the matching
--------------------------------------

Slot numbering
~~~~~~~~~~~~~~

A slot is two cycles. The even cycle carries a first-stage cell and the odd cycle a second-stage
cell on both fabric ports. In slot *s* node *i* transmits to node (*i* + *s*) mod *N* and receives
from node (*i* − *s*) mod *N*, and slots congruent to 0 modulo *N* connect a node to itself.

Each node keeps a transmit slot count and a receive slot count whose slot boundaries coincide. The
transmit count is λ ahead (``LAMBDA`` register, 1 in the testbench fabric), so a cell carries the
same slot number at both ends of a hop. Slot numbers are 48 bits and frame numbers 32 bits. Both
wrap, and every comparison between them is modular: *a* is at or after *b* when (*a* − *b*) modulo
2\ :sup:`48` (or 2\ :sup:`32`) is less than half the range.

A round is *N* consecutive slots starting at a multiple of *N*. A frame is *T* slots, where *T* is a
multiple of *N* from *N* to the build's largest frame table (1,024 at full size) for a frame table,
and *T*\ :sub:`b`, a multiple of *N* up to 65,536, for a BvN table. A frame is thus a whole number
of rounds. Frame 0 starts at slot 0 and every later frame starts where the previous one ends. The
frame position of a slot is its offset from the start of its frame.

Pipeline constants
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - Symbol
     - Value
     - Meaning
   * - E
     - 2 slots
     - From append to eligibility. A cell is eligible for match slot *t* if its append happened in
       transmit slot *t* − E or earlier.
   * - L
     - 6 slots
     - Launch lead, from the match slot to the earliest launch slot.
   * - M
     - 1 slot
     - Receive-to-transmit latency of the intermediate in the cut-through case.
   * - R
     - 2 slots
     - From arrival at the output to acceptance by reassembly.
   * - λ
     - ``LAMBDA``
     - Fabric latency in slots, 1 to 15.
   * - H
     - L + N − 1 + λ + M
     - Smallest delivery offset (39 at N = 32 and λ = 1).
   * - D(k)
     - H + ((k − H) mod N)
     - Delivery offset of output *k*, the one value in [H, H + N − 1] congruent to *k* modulo *N*.

The append of a cell is the cycle in which the cell buffer accepts it from the packer. The top-level
testbench observes it on the ports ``enq_valid``, ``enq_ready`` and ``enq`` of the lbs_voq instance
``u_voq`` in lbs_top. The packer holds up to two closed cells for the cell buffer and offers the
older one. A cell closed by the ingress beat accepted in cycle *c* is offered there in cycle *c* + 4,
one cycle later for every cycle in which the packer has to stand still or still holds an earlier
cell, and is appended when the cell buffer takes it. While the packer holds two cells,
``s_axis_tready`` is low.

The interleaved matching
~~~~~~~~~~~~~~~~~~~~~~~~

The schedule table row of node *i* gives, for each frame position, either no entry or one output
*k*. With a BvN table the selector picks that entry for each position (see `Selector`_). For every
match slot *t* the input stage reads the entry at the frame position of *t* and, unless it is masked
(see `Class selection`_), serves one eligible cell of a queue for *k*. All cells of match slot *t*
go through intermediate j(*t*) = (−*t*) mod *N*.

1. Input *i* launches the cell of match slot *t* in the one slot *s*\ :sub:`1` in [*t* + L, *t* + L
   + N − 1] with *s*\ :sub:`1` ≡ −*t* − *i* (mod *N*), in the even cycle.
2. Intermediate j(*t*) receives it in receive slot *s*\ :sub:`1` and holds it.
3. It sends the cell to output *k* in transmit slot *s*\ :sub:`2` = *t* + D(*k*), in the odd cycle.
   When *s*\ :sub:`2` = *s*\ :sub:`1` + λ + M the cell is cut through without being stored.
4. Output *k* receives it in the odd cycle of receive slot *t* + D(*k*), and reassembly accepts it
   2R cycles after that cycle.

From these rules follow the properties the tests check on every data cell:

- A second-stage cell for output *k* with match slot *t* is received in slot *t* + D(*k*) exactly,
  and it is the cell the shadow crossbar serves at *t*.
- Launch to delivery takes *s*\ :sub:`2` − *s*\ :sub:`1` ≤ 2N − 2 + λ + M slot numbers, which is 2N
  at λ = 1. In absolute time the second hop adds λ.
- From append to acceptance a cell waits at most *T* + 2N − 1 slots plus E + L + 2λ + M + R − 1 (12
  slots at λ = 1), provided that the pair (*i*, *k*) keeps to ψ\ :sub:`ik` cells in every window of
  *T* slots and uses one class. With several classes the classes share the pair's entries, so a low
  class can wait longer, and its delay is reported but not held to this bound. The bound assumes
  that the pair's queue starts empty under one schedule. After an epoch switch, and while the input
  matches nothing (a missing table or a relock), the bound applies to the pair again once its
  queue has emptied, because cells queued over the change are matched under the new schedule and
  later cells wait behind them. With a BvN table the bound is B\ :sub:`ik` + 2N − 1 slots plus
  the same allowance, where B\ :sub:`ik` is the pair's service-lag bound (see `Selector
  properties`_).
- A flow that stays backlogged is served exactly as many cells per frame as its row has entries for
  its output, in every frame after the first, while nothing is masked. With a BvN table that is
  the sum of the weights of the entries that give it its output.

Worked example
~~~~~~~~~~~~~~

Take *N* = 4, *T* = 8 and λ = 1. Then H = 6 + 3 + 1 + 1 = 11 and the delivery offsets are D(0) = 12,
D(1) = 13, D(2) = 14 and D(3) = 11. Match slot *t* = 8 is position 0 of frame 1, and its
intermediate is j(8) = 0. Say its matching is 0→1, 1→2, 2→0 and 3→3.

.. list-table::
   :header-rows: 1

   * - Input
     - Output
     - Launch slot *s*\ :sub:`1`
     - Drain slot *t* + D(*k*)
     - Transit
   * - 0
     - 1
     - 16
     - 21
     - 5
   * - 1
     - 2
     - 15
     - 22
     - 7
   * - 2
     - 0
     - 14
     - 20
     - 6
   * - 3
     - 3
     - 17
     - 19
     - 2, cut through

Every launch slot lies in [14, 17] and satisfies *i* + *s*\ :sub:`1` ≡ 0, so each cell reaches node
0. Node 0 reaches output *k* when *s*\ :sub:`2` ≡ *k*, which the drain slots satisfy. Input 3's cell
arrives in slot 17 and can leave in slot 17 + λ + M = 19, which is its drain slot, so it is cut
through. The next match slot, 9, uses intermediate 3, and its cell for output 1 arrives at node 1 in
slot 22, right after the cell of match slot 8. Input 0 launches its cell of match slot 9 in slot 15,
one slot before its cell of match slot 8, which is why inputs keep a launch table.

Input side
----------

Admission
~~~~~~~~~

Each packet is judged once, at its first beat, against the queue of its destination and class. The
checks are made in this order, and the first that applies decides:

1. Destination *N* or more, class *C* or more, or a broken ``tkeep`` on the first beat: the packet
   is dropped whole and counted in ``CNT_MALFORMED``. This is the only case ``CNT_MALFORMED``
   counts.
2. The queue holds as many cells as the threshold of its class *c* (``THRESH0`` to ``THRESH7``) or
   more: dropped whole, counted in ``CNT_DROP_THRESH``.
3. Fewer than ``RESERVE`` cells are free in the cell buffer: dropped whole, counted in
   ``CNT_DROP_RESERVE``.
4. Otherwise the packet is accepted and counted in ``CNT_PKT_ACCEPTED``.

A queue's occupancy counts the cells appended and not yet dequeued, and the free count the cells not
allocated. The decision may use counts up to 4 cycles old, so a test treats a packet whose first
beat falls within 4 cycles of a threshold crossing as free to go either way. A beat has a broken
``tkeep`` when it is not the last beat and has fewer than 128 bytes, when its enabled bytes do not
start at byte 0 or have a hole, or when none is enabled. ``MAX_PKT`` = 0, or a value above the
build's largest packet, means the build's largest packet. A dropped packet's beats are still
accepted on the port and discarded. An accepted packet is never cut short by the buffer, which is
why ``RESERVE`` must be at least one maximum packet in cells (⌈``MAX_PKT`` / 240⌉ + 1).

An accepted packet that later breaks a rule is aborted. The packer keeps its bytes up to and
including the first byte that breaks the rule, puts an end with the ``aborted`` flag there, and
discards the rest of the packet on the port. The breaking byte is the first byte past ``MAX_PKT`` or
byte 0 of a later beat with a broken ``tkeep``, and both cases are counted in ``CNT_OVERSIZE``. The
output discards an aborted packet and counts it in ``CNT_ABORTED``.

Packing
~~~~~~~

The packer keeps at most one open cell per queue. An accepted packet's bytes are appended to its
queue's open cell, or to a new cell if none is open, at byte granularity. A new cell starts with
``starts_pkt`` set exactly when its byte 0 is the first byte of a packet. Each packet end is
recorded in the next unused end offset.

An open cell is closed and appended to its queue when any of these happens:

- its 240th byte is written, or its 229th while ``CIOQ_CTRL.EN`` is set (see `Turning the mode
  on`_);
- its fourth end is written;
- an aborted end is written;
- it has been open ``FLUSH_TIMEOUT`` cycles, counted from the cycle its first byte was written
  (``FLUSH_TIMEOUT`` = 0 disables this);
- packing is left out of the build and a packet ends.

After a close the next byte of the queue starts a new cell. With packing left out of the build every
packet starts a new cell, so no cell holds bytes of two packets. A beat usually closes at most one
cell. When a beat fills a cell and its remaining bytes carry an aborted end, or a packet end without
packing, it closes two. The full cell is offered first and the second one a cycle later, with
``s_axis_tready`` low for that cycle.

A cell closed by the timeout is offered to the cell buffer no earlier than ``FLUSH_TIMEOUT`` + 7
cycles and no later than ``FLUSH_TIMEOUT`` + 2 · *N* · *C* + 8 cycles after the beat that wrote its
first byte, while the cell buffer is ready. If a packet of that queue is arriving at the time, the
upper bound counts from that packet's last beat. Each flush holds ``s_axis_tready`` low for one
cycle. A flush and a packet's first beat on the same queue may happen in either order, and in both
cases every byte is sent once and in order. Flushes are counted in ``CNT_CELL_FLUSHED``.

The open cells are kept in a RAM with SECDED. A queue's open cell is read back from the RAM when the
queue's next packet starts and when the cell is flushed, except for the queue that took the latest
accepted beat, whose open cell is served from a register. A single-bit error is corrected and
counted in ``CNT_PACK_SEC``. A double-bit error is counted in ``CNT_PACK_DED`` and the open cell is
replaced by one cell for each packet end it held. Each replacement cell holds one byte with an
aborted end at that byte, so the output discards every packet that ended in the lost cell and counts
it like any aborted packet. The first replacement cell keeps the ``starts_pkt`` of the lost cell, so
a packet begun in an earlier cell ends there, and the others have ``starts_pkt`` set. The packet
that found the error then starts a new cell as if the queue had been empty, and a flush that found
it sends nothing more. The packer stands still for one cycle per replacement cell and one more.

For example, an open cell holding the tail of packet A and the whole of packets B and C is found in
error when packet D of its queue starts. It goes out as three one-byte aborted cells, the first with
``starts_pkt`` clear, so reassembly ends A, B and C as aborted, and D follows in a new cell with
``starts_pkt`` set and is delivered.

Cell buffer and queues
~~~~~~~~~~~~~~~~~~~~~~

There is one queue per destination and class (*N* · *C* queues), each a FIFO of cells in the shared
buffer. The banks and free lists inside lbs_voq are not visible at the ports, apart from the free
count in ``VOQ_FREE``.

Software can flush all queues of one destination with ``VOQ_FLUSH``. Every write is accepted, one
per cycle, and marks its destination as pending. The pending destinations are flushed one at a time,
in turn starting from the destination after the one flushed last, with at least *G* = 2 · *C* + 8
cycles between two flushes (24 cycles at *C* = 8). A flush takes effect in the second cycle after
its register write when nothing else is pending and the previous flush was at least *G* cycles
earlier, and in every case within *N* · *G* + 2 cycles of the write (770 cycles at *N* = 32 and *C* = 8). It
takes one cycle longer when the selector dequeues from that destination in the cycle it would be
picked. A write for a destination that is already pending and not yet picked is merged with the
pending flush, so the one flush serves both writes. A write that comes after its destination was
picked is served again later.

A flush removes the cells appended at least two cycles before it takes effect, counting them in
``CNT_FLUSHED`` and their packet ends in ``CNT_FLUSHED_PKTS``, and keeps later ones. Cells already
dequeued are not affected. Ingress may stall for up to *C* + 3 cycles per flush while the queues
are emptied, and ``VOQ_FREE`` recovers the removed cells gradually. For each flushed queue the
flow's next sequence number and end count are advanced by the number of cells and packet ends
removed, so the output sees the flush as a gap and discards the packets concerned. If the number of
removed cells is a non-zero multiple of 4,096, the sequence number is advanced by one more so that
the gap cannot be hidden.

``CNT_FLUSHED_PKTS`` counts the ends in the removed cells, which makes it the number of packets
whose end was flushed. A packet that lost only its head or a middle cell to a flush and kept its end
is not in it, and is counted at the output in ``CNT_PURGED`` when its end arrives (see
`Reassembly`_ and `Counters and interrupts`_).

The VOQ hands the transmitter each flush's sequence and end-count advance (its flow skip) over a
valid and ready handshake. The transmitter is ready while it holds no skip of an earlier flush, and
the VOQ picks a destination only while the transmitter is ready, so the skip is always taken in the
cycle it is offered, before any later cell of that destination can be served. The transmitter
writes a skip back in cycles that the launch path leaves free, and because the selector launches at
most one cell per slot it is ready again within 2 · *C* + 4 cycles, before *G* has passed. In the
block the handshake therefore never delays a flush, and *G* and the bounds above are unchanged. The
skips of queue cuts (see `Errors`_) use a handshake of their own in the same way.

A fence never flushes. Cells queued for a fenced peer stay in their queues until the fence is
cleared or software flushes them. For example, software that fences node 5 and then flushes it
(``FENCE_SET`` and ``VOQ_FLUSH`` in consecutive writes) gets the same result in either order: no cell
is sent toward node 5, and every cell queued for it by the time the flush takes effect is removed
and counted.

The cells of the buffer are always accounted for. ``VOQ_FREE`` plus the cells in the queues, the
cells dequeued and not yet sent or dropped, the flushed cells not yet returned and the cells
counted in ``CNT_LEAKED`` since the last datapath reset equal the buffer size. Once traffic has
stopped and about three cycles per flushed cell have passed, ``VOQ_FREE`` equals the buffer size
less those leaked cells.

Class selection
~~~~~~~~~~~~~~~

For match slot *t* the entry of the table in use gives an output *k*. The entry is masked, and
nothing is served, when any of these holds:

- the entry is not valid, or no table is in use for the frame of *t*;
- with a BvN table, the intermediate j(*t*) is excluded, or the input stage is stopped for the
  epoch (see `Signature exchange`_ and `Errors in BvN tables`_);
- with a CIOQ bank, this node is not a voter for the match round of *t* (see `Voters and staying in
  step`_);
- the input role is disabled (the node has not reached its rejoin frame, see `Node states`_);
- output *k* or intermediate j(*t*) is not up at this node (this node and its own role are always
  up);
- intermediate j(*t*) reports output *k* as down (see `Fence reports`_).

Otherwise a class is chosen among the queues (*k*, *c*) that hold an eligible cell. Each class is
either strict (its bit in ``CLASS_STRICT``) or weighted, with a quantum of cells per visit from
``QUANTUM_LO`` and ``QUANTUM_HI``. For each output *k* the selector keeps a current class p(*k*),
initially 0, and a remaining credit r(*k*), initially 0. Let S be the eligible strict classes and A
the eligible weighted classes with a non-zero quantum.

1. If S is not empty, the highest class number in S is served. Nothing else changes.
2. Otherwise, if A is empty, nothing is served.
3. Otherwise, if p(*k*) is in A and r(*k*) > 0, p(*k*) is served and r(*k*) drops by one.
4. Otherwise p(*k*) becomes the first class of A after p(*k*) in increasing order, wrapping from 7
   to 0 (p(*k*) itself comes last), r(*k*) becomes its quantum minus one, and it is served.

Serving a class dequeues the head cell of its queue. A weighted class with quantum 0 is never
served, and with one class in the build the only class is served whenever it has an eligible cell.

Sequence numbers and launch
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A flow is a (source, destination, class) triple. Each flow of this node has a 12-bit sequence number
and a 6-bit end count, both zero after a datapath reset. They are given to the served cells in match
order. A cell gets the current values, and then the sequence number steps by one and the end count
by the number of packet ends in the cell.

The served cell waits in the launch table (2N entries, by *t* mod 2N) until its launch slot. If
intermediate j(*t*) is not up at this node by then, or the node has left service, the cell is
dropped, its buffer entry freed and the drop counted in ``CNT_TX_FENCED_DROP``. Its sequence number
is used up, so the output sees a gap.

Fabric side
-----------

Transmit
~~~~~~~~

In transmit slot *s* node *i* sends to peer *q* = (*i* + *s*) mod *N*. What it sends depends on its
own state and on the state of *q* at this node.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Case
     - Even cycle
     - Odd cycle
   * - Node unlocked
     - nothing (``fab_tx_valid`` low)
     - nothing
   * - Node syncing
     - syncing status cell, unless *q* is down
     - syncing status cell, unless *q* is down
   * - In service, *q* down
     - nothing
     - nothing
   * - In service, *q* joining
     - status cell
     - status cell
   * - In service, *q* up
     - the first-stage cell whose launch slot is *s*, else a status cell
     - the held cell for output *q* with drain slot *s*, else a status cell

The node itself is always up, so in its own slot it sends to itself like to any up peer.

Status cells
~~~~~~~~~~~~

A status cell has ``is_data`` = 0, ``src`` this node, ``dst`` = *q*, ``mslot`` the low bits of its
transmit slot and the fence report of the slot in its header, and the payload described under
`Status-cell payload`_. ``reset_flag`` is set from a datapath reset until the node next enters
service. ``rejoin_valid`` and ``rejoin_frame`` are set from the slot in which the node enters
service until its rejoin frame begins.

An in-service status cell is built in the even cycle two slots before its slot, and a syncing one
in the cycle before the port register. A status cell goes out only while the node is in the state
it carries, and nothing prepared in a cycle at the end of which the node changes state or replaces
its slot count is sent at all. A node that enters service in the odd cycle of slot *e* (see `Node
states`_) therefore sends nothing in that cycle and no status cell in slots *e* + 1 and *e* + 2.
Its first in-service status cell goes out in the even cycle of the first slot from *e* + 3 on
whose peer is not down. A node that relocks sends its first syncing status cell in the slot after
the relock.

Receive checks
~~~~~~~~~~~~~~

The receive slot *r* of a cell is the receive count in its cycle. The sender of a slot is *p* = (*i*
− *r*) mod *N*. Every valid cell goes through these checks in order, and the first that fails
decides:

1. CRC. A cell with a bad CRC is dropped and counted in ``CNT_CRC_ERR_S1`` (even cycle) or
   ``CNT_CRC_ERR_S2`` (odd cycle). Nothing else is learned from it.
2. Connection. The cell must come from *p*. For a status cell or an even-cycle data cell ``src``
   must equal *p*. For an odd-cycle data cell the intermediate of its match slot must be *p*, that
   is (−``mslot``) mod *N* = *p*. A cell that fails is dropped and counted in ``CNT_STAMP_ERR``.
3. Stamp. Let *d* = (*r* − ``mslot``) mod 4096. A status cell from a node in service needs *d* = 0.
   A status cell from a syncing node is not stamp-checked. An even-cycle data cell needs *d* in [L,
   L + N − 1] and ``mslot`` ≡ −*i* (mod *N*). An odd-cycle data cell needs *d* = D(*i*). A cell that
   fails is dropped and counted in ``CNT_STAMP_ERR``.
4. Destination. An odd-cycle data cell or a status cell needs ``dst`` = *i*, and an even-cycle data
   cell needs ``dst`` < *N*. Otherwise the cell is dropped and counted in ``CNT_DST_ERR``.
5. Service. A data cell that arrives while this node is not in service is dropped and counted in
   ``CNT_NOT_IN_SERVICE``.
6. Epoch. The full match slot of a data cell is *t* = *r* − *d*. Its ``epoch`` must equal the epoch
   in force at *t*, which is ``epoch`` if *t* is at or after the first slot of the epoch in force
   and ``prev_epoch`` otherwise. A cell that fails is dropped and counted in ``CNT_EPOCH_ERR``.

A cell that passes goes to the intermediate store (even cycle), to reassembly (odd cycle) or to the
status logic (status cell). Such a cell is a good cell and refreshes the liveness of *p*, a check
that does not apply to it counting as passed. A cell that fails any check does not, so a peer whose
cells always fail, say through a wrong ``LAMBDA``, is timed out like a silent one. An unlocked node
without the marker lock applies none of these checks. With the lock it applies check 1 and counts
every CRC-good data cell in ``CNT_NOT_IN_SERVICE``, and a CRC-good status cell or even-cycle data
cell teaches it the slot phase. A syncing node knows its slot count only modulo *N*, so it applies
checks 1, 2, 4 and 5 (see `Node states`_).

A cell is checked in the node state of the cycle in which it arrives at the port, and as unlocked
from the cycle in which a cleared ``CTRL.ENABLE`` reaches the datapath (cycle *a* + 2 of a write
whose access ends in cycle *a*, or the edge where the isolation of a register reset lifts).

Intermediate store
~~~~~~~~~~~~~~~~~~

The store has 2N entries, one for each output *k* and each round parity *b* = ⌊*t* / *N*⌋ mod 2. A
first-stage cell that passes the checks claims entry (*b*, ``dst``) for its match slot. Any later
cell for the same output and match slot is a conflict. It is dropped and counted in
``CNT_CONFLICT``, and the first cell is never overwritten. Conflicts are decided before the drops
below. The two banks are enough because a cell always leaves λ slots before the cell of match slot
*t* + 2N can arrive.

A cell arriving in receive slot *a* with drain slot *t* + D(*k*) = *a* + λ + M is cut through, one
with a later drain slot is stored, and it leaves in the odd cycle of its drain slot. Whether output
*k* is up at this node is sampled one slot before the drain slot. If it is not, the cell is dropped
and counted in ``CNT_MID_FENCED_DROP``. When the node leaves service, every held cell, and every
cell that arrives while it is not in service, is dropped within 2N slots and counted in
``CNT_STALE_DROP``. This includes a cell that passed its drain check but is due in the slot in
which the node leaves, because the transmitter sends nothing out of service. The store shows a cell
only in a cycle in which the node is in service and the transmitter is not held, so such a cell is
never shown and lost without a count.

A slot count reload while the node is out of service moves the drain checks. So does a change of
``NODE_ID`` or ``LAMBDA`` while the node is out of service or in the cycle in which it stops
sending, because the output that a slot connects to and D(*k*) follow from them. A register reset
alone is such a change (see `Resets`_). A held cell is then dropped at the first drain check of its
entry after the last such reload or change, within 2N + 1 slots of it rather than 2N slots of the
departure. The extra slot is there because the store works out the entry of each drain check one
slot ahead, so the check in the first slot after a reload or change still follows the old values.
The cell may still be in its entry when the node returns. If the first cell of a later match slot
arrives for that entry, the held cell is replaced and counted as a stale drop, and the new cell is
stored. This is not a conflict, which is counted only for a second cell of the same match slot. The
stale drops of these two cases can be counted a few cycles late, in the first cycle with no other
store event, that is, in which the store neither takes an arrival through its write stage nor finds
a held cell at a drain check.

Node states
~~~~~~~~~~~

A node is unlocked, syncing or in service.

.. list-table::
   :header-rows: 1
   :widths: 16 16 44 24

   * - From
     - To
     - Condition
     - Bound
   * - any
     - unlocked
     - Datapath reset
     - nothing is sent from the first isolated cycle on (see `Resets`_)
   * - any
     - unlocked
     - ``CTRL.ENABLE`` cleared by a write whose access ends in cycle *a*
     - nothing is sent from cycle *a* + 3 on
   * - any
     - unlocked
     - Two consecutive receive slots with a missing or misplaced marker
     - nothing is sent from the second cycle after the second fault on
   * - syncing
     - unlocked
     - No good cell for 2N receive slots, while no timing is being loaded from a status cell and
       the slot phase is known
     - within one slot
   * - in service
     - syncing
     - The majority rule below
     - see below
   * - unlocked
     - syncing
     - ``CTRL.ENABLE`` is set, the quiet time after a datapath reset (2N + λ + 4 slots) has passed, a
       marker has been seen in an even cycle, and a CRC-good status cell or even-cycle data cell has
       given the slot phase (*r* ≡ *i* − ``src``)
     - by the end of the slot after that cell
   * - unlocked
     - syncing
     - Timing master only: ``CTRL.ENABLE`` and ``CTRL.MASTER`` are set, the quiet time has passed
       and a marker has been seen in an even cycle, with no cell yet to give the slot phase (see
       cold start below)
     - in the next cycle
   * - syncing
     - in service
     - At least *N* slots spent syncing, and a good status cell from a node in service, whose timing
       fields are loaded (advanced by λ for the transmit count)
     - by the end of the slot after that cell
   * - syncing
     - in service
     - Timing master only, see cold start below
     - 

A missing marker is a low ``fab_rx_sos`` in an even cycle and a misplaced one a high ``fab_rx_sos``
in an odd cycle. Each slot with either is counted in ``CNT_DRIFT``, and every entry to unlocked from
service or syncing is counted in ``CNT_LOCK_LOST``, whatever its cause, except a datapath reset,
which counts nothing. The marker is registered at the port, so a missing marker is acted on in the
odd cycle of its slot and a misplaced one in the even cycle of the next slot. When the marker fails
in the even cycles of slots *b* and *b* + 1, the node sends nothing from slot *b* + 2 on. When the
second fault is a misplaced marker in the odd cycle of slot *b* + 1, the even cycle of slot *b* + 2
can still carry a cell and nothing is sent from its odd cycle on. Every cell that does go out was
prepared while the node was in the state it carries.

Marker lock. Apart from its state, a node holds a lock on the marker phase, which
``NODE_STATUS.LOCKED`` shows. A datapath reset clears it. The first cycle after the reset in which
``fab_rx_sos`` is high takes the lock, and that cycle is the even cycle of a slot. The lock is lost
at the second of two consecutive faulty slots, in the cycle in which that fault is acted on, and
this happens in every node state, with ``CTRL.ENABLE`` set or clear. Marker faults are looked for
and counted in ``CNT_DRIFT`` only while the lock is held. After a loss, the first cycle from the one
in which the loss is acted on in which ``fab_rx_sos`` is high takes the lock again, again as an
even cycle. This is a relock, and ``CNT_RELOCKED`` counts every relock once. The first lock after a
datapath reset is not a relock, and a loss that a datapath reset follows before the marker returns
is never counted in ``CNT_RELOCKED``. For example, a marker that is missing for two slots or more
and then comes back counts 2 in ``CNT_DRIFT`` and, for its return, 1 in ``CNT_RELOCKED``. A marker that moves by one cycle for good also gives two faulty slots, so
``CNT_DRIFT`` counts 2, the lock is lost and at once regained on the moved marker, and
``CNT_RELOCKED`` counts 1.

The counters of a loss therefore pair up as follows. A marker loss of a node that is syncing or in
service counts once in ``CNT_LOCK_LOST`` and, once the marker is back, once in ``CNT_RELOCKED``. A
marker loss of a node that is already unlocked (``CTRL.ENABLE`` clear, or in the quiet time) counts
only in ``CNT_RELOCKED``. A move to unlocked for any other reason (``CTRL.ENABLE`` cleared, or a
syncing node that hears nothing) keeps the marker lock and counts only in ``CNT_LOCK_LOST``. A loss of
alignment by the majority rule below keeps the marker lock and does not pass through unlocked, so
it counts only in ``CNT_MISALIGN``. The later return to service is counted in ``CNT_IN_SERVICE``
and not in ``CNT_RELOCKED``.

A cleared ``CTRL.ENABLE`` reaches the slot timer in cycle *a* + 2, as other configuration does
(see `Register port`_), and the node is unlocked from cycle *a* + 3. The cell prepared in cycle
*a* + 2 is held back because the state is about to change. ``fab_tx_sos`` follows the node state
of its own cycle, so it is low from the first cycle in which the node is unlocked.

The cells that a node sent just before it lost the lock can come back to it through its loopback
slot after it has relocked. When the marker moved because the node's fabric path moved, they come
back one cycle off, so a second-stage cell of its own can arrive in an even cycle. Its ``src`` is
the cell's original source and not the sender, and it would give a wrong slot phase. In its first
2λ + 1 cycles as unlocked after syncing or service, a node therefore takes the slot phase from
status cells only. For example, at λ = 1 a node that is unlocked from cycle *c* on ignores a data
cell that arrives in cycles *c* to *c* + 2 for its slot phase, and learns it from a status cell
in those cycles or from any good cell after them.

Majority rule. A receive slot mismatches when one of its cells passes the CRC but fails the
connection or stamp check. A node in service declares its own loss of alignment, counted in
``CNT_MISALIGN``, when at least *N*/2 of the last *N* receive slots mismatch, its own loopback slot
included. A slot counts from its even cell on. Mismatches never change the state of a peer. The node
does not go through unlocked: it takes the slot phase from the sender of the cell that completed the
count, as an unlocked node would, and is syncing from the next cycle with nothing sent in between.

Say node *i* slips in receive slot *b*, so that every slot from *b* on mismatches. The count reaches
*N*/2 at the even cell of slot *b* + *N*/2 − 1, the declaration follows two cycles later in the even
cycle of slot *b* + *N*/2, and the first syncing status cell leaves in the odd cycle of slot

    b + N/2 + 1.

A slot that brings no CRC-good cell does not mismatch, and then everything above comes one slot
later. One such slot is common: when the slip moves the node's slot count, the status cell it had
prepared for the next slot no longer matches the new count and is not sent, so unless a data or
intermediate cell goes out in that slot, the node's own loopback slot comes back empty. The margin
below is then one slot less.

A peer sees no good cell from *i* from slot *b* on. The worst placed peer is the one *i* visits in
slot *b*, whose last good cell came in slot *b* − N. It declares *i* down at the end of slot *b* + N
unless a good cell comes in that slot, which is its next visit, so the syncing status cell must
leave by slot *b* + N. The margin is N/2 − 1 slots, and no peer goes more than 2N slots without a
good cell from *i*:

.. list-table::
   :header-rows: 1

   * - *N*
     - First syncing status cell, slots after *b*
     - Latest slot that keeps every peer, after *b*
     - Margin in slots
   * - 4
     - 3
     - 4
     - 1
   * - 8
     - 5
     - 8
     - 3
   * - 16
     - 9
     - 16
     - 7
   * - 32
     - 17
     - 32
     - 15

Each peer then takes *i* as joining from its syncing status cells, and *i* rejoins at its rejoin
frame as after any relock. When only the receive path of *i* gained the slot, its transmit count
is one slot behind after the relock, so its syncing status cells fail the destination check at
every peer. The peers then time *i* out, and it rejoins only once software has cleared its fence at
each of them, as after a long loss of lock. The bound needs the mismatches of a slip: a peer that is silent toward
*i*, or fenced by it, contributes no mismatch, and with more than half of the peers silent the slip
is not detected at all.

On entering service the node loads the slot, frame, position, frame length, epoch, previous epoch,
first slot of the epoch and pending switch from the status cell. The loaded timing takes over at a
slot boundary, and the node enters service in the odd cycle of that slot, which we call the entry
slot *e*. Let *f* be the frame of *e* on the node's own transmit slot count (the receive count is
not used), *p* its position, *T* the frame length in force and L = 3 + ⌈(λ + 16) / N⌉. The
announcement needs R = L · N slots to reach every peer, which is L frames when frames are *N*
slots long. The node takes as its rejoin frame F the first of these rules that applies.

.. list-table::
   :header-rows: 1
   :widths: 64 36

   * - Condition
     - Rejoin frame F
   * - T − p ≥ R
     - f + 1
   * - T ≥ R, and frame f + 1 has at least R slots
     - f + 2
   * - A switch to a length of at least R slots is pending for frame *s*, with f < s < f + L
     - s + 1
   * - Otherwise
     - f + L

Frame f + 1 has the pending switch's length if the switch is due at its start, and *T* otherwise.
A pending switch counts only if it will not be skipped (see `Epochs`_), which is already known in
frame *f*. Note that *f* can be one frame before the frame of the first in-service status cell. For
example, at T = 16, N = 4 and λ = 2 we have L = 8 and R = 32. A node that enters service in slot
2847 (frame 177, position 15) sends its first in-service status cell in slot 2850 (frame 178) and
announces F = 177 + 8 = 185, which starts in slot 2960. At N = 32, λ = 1 and BvN frames of 65,536
slots we have L = 4 and R = 128. A node that enters service at position 1,000 rejoins at f + 1,
64,536 slots later, and one that enters at position 65,500 rejoins at f + 2, 65,572 slots later.

F starts at least R slots after *e* under the first three rules and at least 2N + λ + 17 slots
after it under the last, so every peer receives the announcement in at least two rounds before it.
The node's intermediate and output roles work from the moment it enters service, and its input role
from the first slot of frame F. The entry to service is counted in ``CNT_IN_SERVICE``.

Cold start. Software enables every node and sets ``CTRL.MASTER`` on exactly one. Nobody transmits
yet, so the master, once it has seen the marker, goes syncing with a provisional slot count and
sends syncing status cells in every slot. ``NODE_STATUS`` reads syncing from the cycle after the
master's conditions are met, and its first syncing status cell goes out at the earliest in the cycle
after that. Until the slot phase is known, the master checks received cells as an unlocked node does
and has no 2N-slot time-out. Its own cells come back to it in the slot that connects it to itself,
and the first CRC-good cell it receives (its own or another node's) gives it the slot phase. At that
slot its receive count takes the value (*i* − ``src``) mod *N*. A move to unlocked before the phase
is known is counted in ``CNT_LOCK_LOST`` like any other move from syncing. After *N* more slots
without a status cell from a node in service, it enters service at its next slot that is 0 modulo
*N*, which becomes transmit slot 0 (receive slot −λ), the first slot of frame 0 and of its epoch,
with the epoch and frame length of ``COLD_FRAME`` and no switch pending. If a status cell from a
node in service comes first, it syncs to that like any other node. The other nodes learn the slot
phase from the master's cells and their timing from its first status cells in service.
``CTRL.MASTER`` is cleared when the node first enters service by either path, and a node whose
``CTRL.MASTER`` is clear never originates timing.

Peer states
~~~~~~~~~~~

For every other node *p* a node keeps a state (up, joining or down) and a heard flag. A good cell
from *p* sets the heard flag and refreshes *p*'s liveness. The node itself is always up. Its own
loopback cells never time it out, even when they fail their checks, and the bit of its own id is
ignored in ``FENCE_SET`` and ``FENCE_CLEAR``. It reads 1 in ``PEER_UP`` and 0 in ``PEER_JOINING``,
``PEER_DOWN`` and ``FENCE_VEC``.

.. list-table::
   :header-rows: 1
   :widths: 14 14 72

   * - From
     - To
     - Condition
   * - (reset)
     - joining
     - Datapath reset of this node. The heard flag is cleared.
   * - up
     - joining
     - A good status cell from *p* in the syncing state.
   * - joining
     - up
     - At the first slot of frame F, if a good status cell from *p* announced rejoin frame F before
       it began. If *p* announced nothing, at the first frame start *f* (on the transmit count)
       with *f* − *r* ≥ λ + 2, where *r* is the receive slot of a good cell from *p* in service. At
       λ = 1 a good cell of receive slot 61 brings *p* up at a frame start in transmit slot 64, and
       one of receive slot 62 does not.
   * - up, joining
     - down
     - The heard flag is set and no good cell has come from *p* for 2N receive slots.
   * - any
     - down
     - ``FENCE_SET`` bit *p*.
   * - down
     - joining
     - ``FENCE_CLEAR`` bit *p*. The heard flag is cleared.

A joining peer whose heard flag is clear is never timed out. Once it has sent one good cell the
timeout applies as for an up peer, in both table modes. When a joining peer is declared down, its
pending move to up at its rejoin frame is cancelled, so a peer that relocks and falls silent again
before its rejoin frame is down within 2N + 2 slots of its last good cell. If the last good cell
from *p* came in receive slot *g*, *p* is declared down by the end of receive slot *g* + 2N + 1, and
from then on ``fab_tx_valid`` is low in every cycle toward *p*. This is within 2N + 2 slots of the
last good cell. Each move to down, by the timeout or by ``FENCE_SET``, is counted in
``CNT_PEER_DOWN`` and each move to up in ``CNT_PEER_UP``.

While the node itself is not in service the peer states do not change and no timeout runs. When it
leaves service every up peer becomes joining with its heard flag kept, and when it enters service
every liveness timer restarts from that slot.

A down peer gets no cell of any kind, its cells wait in their queues, and the intermediate drops
held cells for it. Good cells from a down peer are still received and checked, and they do not
change its state.

Reset flag and purge. When a good status cell with ``reset_flag`` set comes from *p*, and the last
good status cell before it from *p* had the flag clear (or none has come since this node's own
reset), reassembly purges every context of source *p* (see `Reassembly`_). Because of the quiet time
after a reset, every cell that *p* launched before its reset has arrived by then.

Fence reports
~~~~~~~~~~~~~

A node's fence vector has bit *p* set while it holds peer *p* down. Every header of a cell that the
node originates (first-stage data cells and status cells) reports two entries of it. In transmit
slot *s* it reports pair *p* = ⌊*s* / *N*⌋ mod (*N* / 2) in ``fence_pair``, with the bits of peers
2\ *p* and 2\ *p* + 1 in ``fence_bits``. A status cell also carries the whole vector. Second-stage
cells carry the report of their source, which is not used.

Each node keeps the latest report it has received from every intermediate about every output. A good
status cell or even-cycle data cell from *j* updates the two entries it names, and a good status
cell from *j* in service updates all of them. An input masks schedule entry (*t*, *k*) while j(*t*)
reports *k* down. Every sender reaches every peer with an even-cycle cell once per round, so a
report reaches every peer within *N* / 2 rounds. Cells sent toward a fenced output before it arrives
are dropped at the intermediate and counted there.

Output side
-----------

Reassembly
~~~~~~~~~~

Reassembly keeps one context for each source and class. A context is in one of four states: no
baseline, idle (the next byte starts a packet), in packet, or hunting (skipping the rest of a packet
whose start was not seen). It also holds the expected sequence number and end count and the packet
bytes gathered so far.

A cell's payload is cut at its used end offsets. Bytes up to and including an end belong to one
packet, and bytes after the last end continue into the flow's next cell. An in-order cell (sequence
number and end count as expected) is handled as follows:

- In packet with ``starts_pkt`` clear, or idle with ``starts_pkt`` set: the bytes extend the partial
  packet or start new ones as cut.
- In packet or hunting, with ``starts_pkt`` set: the open packet can no longer end. It is discarded
  and ``CNT_PURGED`` counts one, and the cell is then cut as in the idle state.
- Idle or hunting, with ``starts_pkt`` clear: the context hunts. The bytes up to the first end are
  skipped and the rest are cut as usual. A cell without an end is skipped whole and the context
  keeps hunting.

A packet that is received whole and whose last end carries ``aborted`` is discarded and counted in
``CNT_ABORTED``. Every other packet that completes is passed to egress and counted in
``CNT_PKT_DONE``.

A packet that lost bytes is counted once, where its end is decided, and never when it starts to be
skipped:

- Its end reaches reassembly while the context hunts. The packet is counted in ``CNT_PURGED`` by the
  cell that carries the end, also when that end is aborted.
- Its end is lost in a gap. The packet is one of the δ counted in ``CNT_LOST_PKTS`` (see Gap below).
- A cell in order with ``starts_pkt`` set cuts it off, as in the list above, and it is counted in
  ``CNT_PURGED``.

A hunt over several cells therefore counts its packet once, in the cell with its end, and a packet
still being skipped is not yet counted.

After a datapath reset, a purge of its source and a double-bit error in its control word, a context
has no baseline. Its next cell sets the expected sequence number to ``seq`` + 1 and the expected end
count to ``ends`` plus the cell's ends, and no gap is counted. If that cell does not start a packet,
the context hunts from it as above, and the packet whose end comes first is counted in
``CNT_PURGED`` at that end. Packets that ended in cells lost before the baseline are not counted at
the output.

Gap. A cell whose sequence number differs from the expected one shows a gap. Reassembly counts one
in ``CNT_GAP``, adds *g* = (``seq`` − expected) mod 4096 to ``CNT_LOST_CELLS`` and discards the
partial packet. With δ = (``ends`` − expected end count) mod 64, it adds δ to ``CNT_LOST_PKTS``. A
gap adds nothing to ``CNT_PURGED``. The context then hunts if the cell does not start a packet and
is idle otherwise. When δ > 0 the end of the open packet, partial or hunted, was in the lost cells,
and that packet is one of the δ. When δ = 0 and the cell does not start a packet, the cell continues
the open packet, which the hunt counts in ``CNT_PURGED`` at its end. Every packet lost this way is
counted exactly once in ``CNT_LOST_PKTS`` or ``CNT_PURGED`` as long as fewer than 64 ends and 4,096
cells are lost in one gap.

The table shows where a packet P is counted when it spans three cells of one flow, its head *h*, a
middle cell *m* and the cell *e* with its end, and the flow delivers cells before *h* and after *e*.
"Flushed" means removed by ``VOQ_FLUSH`` at the input, and two flushed cells with a delivered cell
between them were removed by two flushes. A cell lost for any other reason (a CRC error, a drop at
the intermediate) counts like a flushed one at the output.

.. list-table::
   :header-rows: 1
   :widths: 13 13 13 37 24

   * - *h*
     - *m*
     - *e*
     - Output
     - ``CNT_FLUSHED_PKTS``
   * - delivered
     - delivered
     - delivered
     - ``CNT_PKT_DONE`` and later ``CNT_PKT_SENT`` (``CNT_ABORTED`` if the end is aborted)
     - no
   * - flushed
     - delivered
     - delivered
     - ``CNT_PURGED``, by *e*
     - no
   * - delivered
     - flushed
     - delivered
     - ``CNT_PURGED``, by *e*
     - no
   * - flushed
     - flushed
     - delivered
     - ``CNT_PURGED``, by *e*
     - no
   * - any
     - any
     - flushed
     - ``CNT_LOST_PKTS``, in the δ of the gap seen by the flow's next cell
     - yes, at the flush of *e*
   * - flushed
     - delivered
     - flushed (second flush)
     - ``CNT_LOST_PKTS``, in the δ of the second gap
     - yes, at the second flush
   * - CRC error
     - delivered
     - flushed
     - ``CNT_LOST_PKTS``, in the δ of the second gap
     - yes
   * - flushed
     - delivered
     - CRC error
     - ``CNT_LOST_PKTS``, in the δ of the second gap
     - no
   * - flushed
     - CRC error
     - delivered
     - ``CNT_PURGED``, by *e*
     - no

The output rows assume that the context has a baseline before *h* and that each gap loses fewer than
64 ends. Where it has none, a lost end is counted nowhere at the output, and a gap of 64 ends or more
is counted modulo 64. `Counters and interrupts`_ gives the account that holds in every case.

A purge of source *p* applies to every cell of *p* that reaches reassembly after the status cell
that caused it. The partial packets of the *C* contexts are discarded without being counted, because
the reset of *p* already lost them. Their chunks in the egress buffer are freed. Purges of one source
may follow each other as closely as one per cycle, and a gap purge of a context may follow a purge of
its source at once. Each one discards exactly the bytes that arrived before it, and every chunk is
freed.

Double-bit errors. A double-bit error in a context's control word is counted in ``CNT_CTX_DED``. The
context goes back to no baseline, as after a purge, and its partial packet is discarded with its
chunks freed. Packets lost with it are not counted, so the lost-packet counts are no longer exact. A
double-bit error in the partial beat is also counted in ``CNT_CTX_DED``. The packet is still
delivered, and its beats from the damaged one on carry the error flag (see `Egress`_). Errors in the
control word and the partial beat of two cells in one cycle are counted as two.

Back-to-back cells of one context (one per slot) are handled in order, each seeing every change the
previous one made.

Egress
~~~~~~

Egress is store-and-forward. A packet is offered on ``m_axis`` only when all its bytes are in the
egress buffer, and packets leave in the order in which they were completed. Within a flow that is
the order in which they entered the source. Each packet starts a new beat, so egress carries at most
one packet per beat. ``tuser`` gives the source and class on every beat.

Buffer space is taken chunk by chunk as a packet arrives. The buffer has six banks of *B* chunks
each (*B* = 1,024 at full size, one sixth of the buffer), each with its own free list, and any chunk
of a packet can go to any bank. A chunk is in use from the cycle it is taken until the reader reads
it. That covers the stored chunks of every packet waiting for egress or being sent, the stored
chunks of every partial packet whose first chunk is stored, plus one chunk reserved for its next
chunk, and the chunks of every purged or dropped packet until the reader has walked them. Bytes
that do not yet fill a packet's first chunk wait in reassembly and take none. Every other chunk is
free, except those lost to double-bit errors (see below). ``EGRESS_FREE`` shows the free chunks, up
to three cycles late.

A cell's chunks are stored three per cycle. A cycle takes at most four free chunks, all from
different banks: the first chunk of each packet whose first chunk is stored in it, and the chunk
reserved for the next chunk of each chunk stored in it that does not end its packet. The allocator
takes them from the banks with the most free chunks, so in normal traffic the banks fill alike.

Overflow. A packet is dropped whole when a chunk that it needs finds no bank left with a free
chunk. Its stored chunks are freed, and ``CNT_OVERFLOW_DROP`` counts it once, when its last chunk
arrives. A cycle needs at most four banks, so a drop can only happen in a cycle in which at least
three banks have no free chunk ready to be taken. A freed chunk is ready four cycles after the
reader reads it, so the rule seen from outside is this: no packet is dropped while more than 3\ *B* + 4 chunks
(3,076 at full size) are free. At or below that bound a drop may happen but need not, and one or
two banks without a free chunk never cause one. Free-list entries damaged by a double-bit error
count as lost from the moment of the error. A free list reads past them at one entry per cycle, and
until it has done so the free chunks queued behind them are not yet usable and are not covered by
the bound. Chunks go back to the bank they came from, in egress order, so the
banks need not stay level. Nothing of a packet that is not dropped is ever cut. Space of purged or
dropped packets is freed in egress order, one chunk per cycle, without driving the port.

``m_axis_tuser[8]`` is set on the beat whose data had an uncorrectable error, in the egress buffer
or in the part-filled beat held by reassembly, and on every later beat of that packet.

Double-bit errors. Egress keeps packet data in the chunk banks and three kinds of pointers: the
free lists, the link stored with each chunk, and the completion queue that holds each stored
packet's first chunk, chunk count and length. Every word is read with SECDED, and each RAM read
with an error counts once, so several errors in one cycle are all counted. A double-bit error has
these outcomes:

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Word
     - Outcome
     - Counted in
   * - Chunk data
     - The beat and every later beat of the packet carry the error flag.
     - ``CNT_EGRESS_DED``
   * - Link of a packet's last chunk
     - The packet is delivered whole with the error flag on its last beat.
     - ``CNT_EGRESS_DED``
   * - Link of any other chunk
     - The packet ends at that chunk with ``tlast`` and the error flag set, and is counted in
       ``CNT_PKT_SENT``. Its chunks that were not yet read are lost (for a discarded chain, all of
       its unread chunks).
     - ``CNT_EGRESS_PTR_DED``, the lost chunks in ``CNT_EGRESS_LEAKED``
   * - Free-list entry
     - That chunk is lost. No packet is affected.
     - ``CNT_EGRESS_PTR_DED``, one in ``CNT_EGRESS_LEAKED``
   * - Completion-queue entry
     - The packet (or discarded chain) is dropped and all its chunks are lost. A second copy of the
       entry's discard flag and chunk count, coded on its own, says what was lost.
     - ``CNT_EGRESS_PTR_DED``, its chunks in ``CNT_EGRESS_LEAKED``, the packet in ``CNT_EGRESS_LOST``
   * - Second copy alone
     - Nothing is lost.
     - ``CNT_EGRESS_PTR_DED``

Every ``CNT_EGRESS_PTR_DED`` event raises ``ECC_FATAL``. Lost chunks stay out of the free lists until
a datapath reset, which is the recovery. Once the buffer has drained, ``EGRESS_FREE`` plus
``CNT_EGRESS_LEAKED`` (counted since the last datapath reset) equals the buffer size.

Epochs
------

Each schedule table (``TABLE0`` and ``TABLE1``) has an epoch number and a ready bit in
``TABLE0_CFG`` and ``TABLE1_CFG``. At the first slot of every frame (transmit count) the input stage
picks the table for that frame. It is the ready table whose epoch equals the epoch in force, or
table 0 if both qualify. A frame table is ready while its ``READY`` bit is set, and a BvN table once
its check has accepted it (see `Table check`_). A picked BvN table is used only if its *T*\ :sub:`b`
equals the frame length in force. Otherwise it is not the active table:
``TABLE_STATUS.ACTIVE_VALID`` reads 0 and status cells carry ``bvn_valid`` = 0. If no table
qualifies, or the picked BvN table's length differs, the input stage matches nothing for the whole
frame, counts one in ``CNT_TABLE_MISS`` and raises the missing-table cause. ``CNT_TABLE_MISS``
counts once per frame and only while the node is in service. A picked table that is used is the
active table, shown in ``TABLE_STATUS``, whose ``MODE`` shows the ``TABLEn_CFG.MODE`` of the active
table. Its window cannot be written, and neither can the configuration of an active BvN table or
CIOQ bank (see `Concurrent requests`_). A picked CIOQ bank, like a BvN table, is used only if its
``TABLEn_BVN.FRAME`` equals the frame length in force. The pick is made 3 slots before the frame
starts, so clearing a ready bit or changing an epoch applies from the next pick.

Neither reset initializes the table words. A register reset clears the ready bits and the results
of BvN table checks, and a datapath reset keeps both. A word that has not been written since
power-on is undefined, and so is the match that the input stage makes at its frame position.
Software therefore writes every position below the frame length, or the first *H* words of a BvN
table, before it sets the ready bit. A BvN check that reads a word never written gives an undefined
result. The windows read 0 through the register port whatever they hold, so a read never shows an
undefined word.

A switch is programmed by writing ``SWITCH_FRAME`` and then ``SWITCH_CFG`` with the new epoch, the
new frame length and ``ARMED`` set. The arm is refused, and nothing changes, if the node is not in
service, a switch is already pending, the frame length is not a multiple of *N* in [*N*, maximum],
or ``SWITCH_FRAME`` is less than two frames after the current frame. The maximum is the largest
frame table, or 65,536 for a length that a checked BvN table of the new epoch has (see `Long frames
and switches`_). ``SWITCH_CFG.ARMED`` reads back the pending switch as the datapath holds it, and a
node syncing after a reset or loss of lock takes its pending switch from the status cell it learns
from.

At the first slot of the switch frame every node in service makes the previous epoch the current
epoch, takes the new epoch and frame length, records that slot as the first slot of the epoch and
clears the pending switch, and counts one in ``CNT_EPOCH_SWITCH`` (an epoch learned from a status
cell is not counted). This happens whether or not a table is ready, so the intermediate and output
roles of a node without a table carry on. The switch is skipped instead, at every node alike, if the
switch frame starts fewer than H + N slots after the first slot of the epoch in force. Then the
pending switch is cleared and ``CNT_SWITCH_SKIPPED`` counts it. This keeps at most two epochs in
flight, which the epoch check relies on.

Every frame is matched wholly under one epoch, and a cell matched before a switch finishes its path
under its own epoch, because its intermediate depends only on its match slot.

BvN schedules
-------------

A schedule table bank holds either a frame table, as described so far, or a Birkhoff–von Neumann
(BvN) table. A BvN table is a list of *H* weighted permutations. Every node holds the same weights
and its own row of every permutation, that is, the output it sends to in that permutation. For
every frame position a selector picks one entry, so that entry *h* is used exactly
*w*\ :sub:`h` times per BvN frame, and the input stage serves the entry's output as it would serve
a frame-table entry. A BvN frame has *T*\ :sub:`b` slots, up to 65,536, so rates are set in steps
of 1/65,536 of the link while the table holds at most ``BUILD.BVN_ENTRIES`` entries (1,024 at full
size and in the layout build, 128 at *N* = 8, 64 at *N* = 4). The two banks are configured
separately, so one can hold a frame table while the other holds a BvN table. Every other part of
the fabric works as in frame mode: each entry is a permutation, so conflict freedom, j(*t*), D(*k*),
launch, the intermediate store and the output stage are unchanged.

BvN tables
~~~~~~~~~~

Each bank *n* is set up by three registers. The fields that a frame table ignores are stored and
read back all the same.

.. list-table::
   :header-rows: 1
   :widths: 18 12 30 40

   * - Register
     - Field
     - Frame table (``MODE`` = 0)
     - BvN table (``MODE`` = 1)
   * - ``TABLEn_CFG``
     - ``EPOCH``
     - epoch of the table
     - epoch of the table
   * - ``TABLEn_CFG``
     - ``READY``
     - the table may be picked
     - written 1, starts the check (below)
   * - ``TABLEn_CFG``
     - ``ENTRIES``
     - ignored
     - *H*, from 1 to ``BUILD.BVN_ENTRIES``
   * - ``TABLEn_BVN``
     - ``FRAME``
     - ignored
     - *T*\ :sub:`b` in slots, a multiple of *N* up to 65,536
   * - ``TABLEn_EXCL``
     - ``NODES``
     - ignored
     - excluded intermediates *X*, bit *j* for node *j* (bits at *N* and above are ignored)

The window of a bank holds as many words as the largest frame table in both modes, one word per
address, 4 bytes apart. The whole 32-bit word written is stored, with SECDED check bits in builds
that have SECDED, and it is read as a frame word or a BvN word according to the mode of the bank
when it is used. A BvN table uses words 0 to *H* − 1.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Bits
     - Field
     - BvN word
   * - 15:0
     - ``WCODE``
     - Weight minus one, so *w*\ :sub:`h` = ``WCODE`` + 1 runs from 1 to 65,536.
   * - 20:16
     - ``OUT``
     - Output of this node in the permutation.
   * - 21
     - ``VALID``
     - 1 when the permutation has an output at this node. An entry with ``VALID`` = 0 is used like
       any other but gives this node no match.
   * - 31:22
     - ``ID``
     - Number of the permutation, the same at every node. It only enters the signature.

A frame word keeps its release 1.0 format, ``OUT`` in bits 4:0 and ``VALID`` in bit 8, and its other
bits are ignored.

Let *W* = Σ *w*\ :sub:`h` and let *d* be the number of excluded nodes below *N*. The table must
satisfy *W* · *N* = *T*\ :sub:`b` · (*N* − *d*), so every frame has exactly *W* usable slots (see
`Excluded intermediates`_). Software fills unused capacity with entries whose ``VALID`` is 0 at
every node. The entries are ordered by stratum, where stratum(*w*) = min(⌊log\ :sub:`2` *w*\ ⌋, 15),
and the stratum never increases from one entry to the next. Heaviest first is one such order.
Within a stratum any order is allowed, but every node must load the same order, because the order
decides the sequence.

Table check
~~~~~~~~~~~

A frame bank is ready while its ``READY`` bit is set, as in release 1.0. A BvN bank becomes ready
only through its check. A write of ``TABLEn_CFG`` that leaves ``READY`` and ``MODE`` both set (byte
strobes applied) starts the check of bank *n*. Every accepted write to the bank's window or to
``TABLEn_CFG``, ``TABLEn_BVN`` or ``TABLEn_EXCL`` clears the check's result, so the bank is not
ready until ``READY`` is written 1 again. A write that starts a check therefore also ends any
earlier one.

The check reads entries 0 to *H* − 1 once each, one per cycle at most. It takes at most *H* + 64
cycles plus the cycles in which the table RAM serves frame lookups of the other bank. The two banks
share one check engine, so a check started while the other bank's check runs or waits can wait for
it as well, up to *H*\ ′ + 64 cycles more, where *H*\ ′ is the other table's entry count. The check
then either accepts the table or refuses it with the first cause of this list that applies (the
list is in order of priority, so its codes are not in numerical order):

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Code
     - Cause
     - Condition
   * - 0
     - NONE
     - The table is accepted.
   * - 1
     - COUNT
     - *H* = 0, or *H* is above ``BUILD.BVN_ENTRIES``.
   * - 4
     - ECC
     - An uncorrectable error in an entry that the check read. It ranks above LENGTH and ORDER,
       because a weight read with such an error gives a meaningless sum and order.
   * - 2
     - LENGTH
     - *T*\ :sub:`b` = 0, *T*\ :sub:`b` above 65,536, *T*\ :sub:`b` not a multiple of *N*,
       *d* = *N*, or *W* · *N* ≠ *T*\ :sub:`b` · (*N* − *d*).
   * - 3
     - ORDER
     - stratum(*w*\ :sub:`h+1`) > stratum(*w*\ :sub:`h`) for some *h*.

A refused table is counted in ``CNT_TABLE_REFUSED`` and raises ``TABLE_REFUSED``. The registers show
the check as follows:

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Bank *n*
     - ``TABLE_STATUS.READY`` bit *n*
     - ``TABLE_STATUS.CHECKING`` bit *n*
     - ``TABLE_CAUSE.CAUSEn``, ``TABLEn_SIG``
   * - Frame table
     - ``TABLEn_CFG.READY``
     - 0
     - 0, 0
   * - BvN table, check running
     - 0
     - 1
     - 0, 0
   * - BvN table, accepted
     - 1
     - 0
     - 0, signature
   * - BvN table, refused
     - 0
     - 0
     - cause, 0
   * - BvN table, cleared and not checked
     - 0
     - 0
     - 0, 0

The cleared and running rows hold from the cycle after the access of the write that brings them
about. A check shows as running for at least 4 cycles, and its result shows within *H* + 70 cycles
of that access, plus the cycles lost to frame lookups and to a check of the other bank. A ready BvN bank keeps its result and signature until it is written or
checked again. The plan that the check makes for the selector goes with the result, so a table that
is written, cleared or checked again never starts a frame from state of an earlier table.

A refused or unchecked BvN bank is not ready, so a frame that would use it is a frame without a
table (see `Epochs`_).

Signature
~~~~~~~~~

The check computes a 32-bit signature of the table. It is a CRC-32 with the polynomial, initial
value, bit order and final XOR of the cell CRC (CRC-32/BZIP2) over this byte stream:

1. for *h* = 0 to *H* − 1, the 32-bit word {6'b0, ``ID``, ``WCODE``} of entry *h*, least
   significant byte first;
2. the excluded mask *X*, its bits below *N* zero-extended to 32 bits, least significant byte first;
3. *T*\ :sub:`b`, zero-extended to 32 bits, least significant byte first.

``OUT`` and ``VALID`` are left out, because they differ from node to node. For example, a table at
*N* = 4 with no node excluded, entries of ``ID`` 0 to 3 and weights 3, 2, 2 and 1, and *T*\ :sub:`b`
= 8 gives the stream ``02 00 00 00 01 00 01 00 01 00 02 00 00 00 03 00 00 00 00 00 08 00 00 00`` and
the signature 0xC0ABA6AE.

Selector
~~~~~~~~

The selector picks the entry of every frame position of a BvN frame. It keeps a little state per
stratum and none per entry, and it starts afresh at position 0 of every BvN frame, so the pick at
position *p* depends on the table, *X* and *p* alone.

Stratum *s* (0 to 15) holds the entries with stratum(*w*\ :sub:`h`) = *s*. The order rule makes them
a contiguous range of the table, from start\ :sub:`s` to start\ :sub:`s` + *n*\ :sub:`s` − 1, where
*n*\ :sub:`s` may be 0. Let *U*\ :sub:`s` be the sum of their weights, so Σ *U*\ :sub:`s` = *W*. At
position 0 of every BvN frame, for every stratum *s*, the signed credit *c*\ :sub:`s`, the pointer
ptr\ :sub:`s`, the round *r*\ :sub:`s` and the second-use flag *q*\ :sub:`s` are 0. Frames start at
multiples of *N*, so the match slot of position *p* has intermediate *j* = (−*p*) mod *N*. For *p* = 0,
1, ..., *T*\ :sub:`b` − 1 in order:

1. If *X*\ [*j*] = 1, the slot matches nothing and nothing changes.
2. Otherwise every credit grows, *c*\ :sub:`s` += *U*\ :sub:`s`.
3. The stratum *s*\ * with the largest credit is picked. Among equal credits the larger *s* wins.
4. Its credit drops, *c*\ :sub:`s*` −= *W*.
5. The slot uses entry *h* = start\ :sub:`s*` + ptr\ :sub:`s*`. Its match is the entry's ``OUT``
   when ``VALID`` is 1 and nothing otherwise, and it is masked like a frame entry (see `Class
   selection`_).
6. Stratum *s* = *s*\ * moves on. Let *e* = *w*\ :sub:`h` − 2\ :sup:`s`, so that 0 ≤ *e* ≤
   2\ :sup:`s`. If *q*\ :sub:`s` = 1, it becomes 0 and the pointer advances. Otherwise let *x* = 1
   when ((*r*\ :sub:`s` · *e*) mod 2\ :sup:`s`) + *e* ≥ 2\ :sup:`s`. If *x* = 1, *q*\ :sub:`s`
   becomes 1 and the next use of stratum *s* is entry *h* again. If *x* = 0, the pointer advances.
7. When the pointer advances, ptr\ :sub:`s` += 1, and when it reaches *n*\ :sub:`s` it returns to 0
   and *r*\ :sub:`s` becomes (*r*\ :sub:`s` + 1) mod 2\ :sup:`s`.

Take the table of the signature example, whose entries 0, 1 and 2 form stratum 1 (*U*\ :sub:`1` =
7) and entry 3 stratum 0 (*U*\ :sub:`0` = 1), with *W* = 8 and *T*\ :sub:`b` = 8:

.. list-table::
   :header-rows: 1

   * - *p*
     - *j*
     - *c*\ :sub:`0`, *c*\ :sub:`1` after step 2
     - *s*\ *
     - Entry
     - Note
   * - 0
     - 0
     - 1, 7
     - 1
     - 0
     - round 0 of stratum 1, *x* = 0
   * - 1
     - 3
     - 2, 6
     - 1
     - 1
     -
   * - 2
     - 2
     - 3, 5
     - 1
     - 2
     - stratum 1 enters round 1
   * - 3
     - 1
     - 4, 4
     - 1
     - 0
     - tie won by stratum 1; *x* = 1 for entry 0 in round 1
   * - 4
     - 0
     - 5, 3
     - 0
     - 3
     -
   * - 5
     - 3
     - −2, 10
     - 1
     - 0
     - second use of entry 0
   * - 6
     - 2
     - −1, 9
     - 1
     - 1
     -
   * - 7
     - 1
     - 0, 8
     - 1
     - 2
     - every credit ends at 0

Entry 0 is used 3 times, entries 1 and 2 twice and entry 3 once. If node 3 is excluded instead, with
weights 2, 2, 1 and 1 (so *W* = 6, *d* = 1 and *T*\ :sub:`b` = 8), positions 1 and 5 match nothing
and the other positions use entries 0, 2, 1, 0, 3 and 1 in order.

Selector properties
~~~~~~~~~~~~~~~~~~~

These facts follow from the steps above:

- Entry *h* is used exactly *w*\ :sub:`h` times per BvN frame and stratum *s* exactly *U*\ :sub:`s`
  times. Every credit is 0 at the end of the frame and always stays within −2\ *W* < *c*\ :sub:`s`
  < 2\ *W*.
- Stratum *s* visits each of its entries once per round for 2\ :sup:`s` rounds. Entry *h* gets a
  second use, the next use of its stratum, in exactly *e* of those rounds, namely in round *r* when
  ⌊(*r* + 1) · *e* / 2\ :sup:`s`\ ⌋ > ⌊\ *r* · *e* / 2\ :sup:`s`\ ⌋.
- The pick at position *p* depends on the table, *X* and *p* only. Every node with the same weights,
  order and *X* picks the same entry in every slot, whatever happened before the frame started.

The *j*-th use of entry *h* (*j* = 0 to *w*\ :sub:`h` − 1) has the ideal position *j* ·
*T*\ :sub:`b` / *w*\ :sub:`h`, and we measure its lag as the distance between its position and that
ideal, in periods of *T*\ :sub:`b` / *w*\ :sub:`h` slots. The design target is a lag of at most 4
periods for every use. It is a design expectation, not a proven bound. A prototype of the selector
stayed within 2.4 periods on random tables at *T*\ :sub:`b` = 65,536 and within 2.0 on the uniform
table at *N* = 32 and load 0.9.

Delay bound. Let pair (*i*, *k*) be served by *m* entries whose ``OUT`` at node *i* is *k* with
``VALID`` set, and let ψ\ :sub:`ik` be the sum of their weights. Each such entry is used at least
τ · *w*\ :sub:`h` / *T*\ :sub:`b` − 9 times in any τ consecutive slots under one table, because its
first use in the window can come 4 periods late, its last 4 periods early and one more is lost to
rounding. A pair whose arrivals are shaped to ψ\ :sub:`ik` / *T*\ :sub:`b` cells per slot with a
burst of one cell therefore waits at most

    B\ :sub:`ik` = ⌈(9\ *m* + 1) · *T*\ :sub:`b` / ψ\ :sub:`ik`\ ⌉ slots

for its use, and from append to acceptance a cell takes at most B\ :sub:`ik` + 2N − 1 slots plus E +
L + 2λ + M + R − 1 (12 slots at λ = 1). This is the frame-mode bound with B\ :sub:`ik` in place of *T*,
under the same conditions (one class, and a queue that starts empty under one table). For a pair
served by one entry B\ :sub:`ik` is 10 periods. A lag of 4 periods alone gives no less, since two
consecutive uses of an entry can then lie 9 periods apart.

Excluded intermediates
~~~~~~~~~~~~~~~~~~~~~~

A degraded schedule must leave a dead node out as intermediate. A BvN table has no positions, so it
carries the mask *X* instead, the same at every node. In a slot whose intermediate is excluded the
selector gives no match and does not advance (step 1), so every entry keeps its *w*\ :sub:`h` uses and
the frame grows to *T*\ :sub:`b` = *W* · *N* / (*N* − *d*). For example, at *N* = 32 with node 7
excluded, a table of *W* = 3,100 uses has *T*\ :sub:`b` = 3,200 slots, and one match slot in every
32, the one whose intermediate is node 7, matches nothing at any node.

Long frames and switches
~~~~~~~~~~~~~~~~~~~~~~~~

Frame positions are 16 bits and frame lengths 17 bits wherever they appear: ``SWITCH_CFG.LEN``,
``COLD_FRAME.LEN``, ``TABLE_STATUS.FRAME_LEN``, ``POS_EPOCH.POS`` and the status cells. The length
of a frame that uses a frame table is still a multiple of *N* from *N* to the largest frame table. A
BvN frame is *T*\ :sub:`b` slots.

The table of a frame is picked by epoch as in frame mode (see `Epochs`_). A picked BvN bank is used
only if its *T*\ :sub:`b` equals the frame length in force. Otherwise the frame is a frame without a
table: it matches nothing, counts once in ``CNT_TABLE_MISS`` and raises ``TABLE_MISS``. An epoch
switch may go from either mode to either mode, always at a frame boundary.

An arm with ``LEN`` up to the largest frame table is judged as in release 1.0. An arm with a longer
``LEN``, a multiple of *N* up to 65,536, is accepted only if, in the wait cycle of its access, a bank
has ``MODE`` = 1 or 2 (BvN or CIOQ), its ``READY`` bit set in ``TABLE_STATUS``, the ``EPOCH`` of the
arm and ``TABLEn_BVN.FRAME`` equal to ``LEN``. Otherwise it is refused with ``PSLVERR`` and counted in
``CNT_WRITE_REFUSED``, like any refused arm, and nothing changes. The bank is looked at only at the
arm, so a bank that is cleared after the arm gives frames without a table once the switch happens.

A node that relearns its timing in BvN frames rejoins its input role at the next frame boundary
that lies at least R slots away (see `Node states`_). With frames of T ≥ R slots and no switch, the
longest wait from the entry slot to the rejoin frame is T + R − 1 slots. At N = 32, λ = 1 and
T\ :sub:`b` = 65,536 that is 65,663 slots, or about 0.31 ms at 425 MHz. In frames shorter than R the
wait stays that of release 1.0, at most L frames.

Signature exchange
~~~~~~~~~~~~~~~~~~

Every status cell carries ``bvn_valid`` and ``bvn_sig`` (see `Status-cell payload`_). ``bvn_valid``
is 1 when the sender's active table of its latest frame start (see `Epochs`_) is a ready BvN bank
whose epoch is the epoch of the cell's slot, and ``bvn_sig`` is then that bank's signature. With
``bvn_valid`` = 0, ``bvn_sig`` has no meaning. Because the pick is made for the frame and the cell's
epoch changes at the switch slot, a node sends ``bvn_valid`` = 0 in up to three slots at the start
of an epoch, and from entering service in mid-frame until three slots after its next frame start.
Receivers skip such cells.

A node compares the signature of a good status cell with its own when the cell comes from an up
peer other than itself, its ``epoch`` equals the node's epoch in force, and both the cell and the
node have ``bvn_valid`` set for that epoch. For each peer it keeps a differs flag. A cell whose
signature differs sets the flag and is counted in ``CNT_SIG_PEER`` each time, and a matching cell
clears it. When twice the number of up peers with the flag set is more than the number of up
peers, the node's input stage stops for the rest of the epoch. It then matches nothing,
``CNT_SIG_STOP`` counts one and ``BVN_STOP`` is raised. The intermediate and output roles go on.
Peers not heard yet count as agreeing, so the first status cell that a healthy node compares after
a switch can never stop it on its own. The flags are cleared when the epoch changes, when the node
leaves service and when its own signature changes.

For example, in a fabric of eight nodes where node 7 loaded a weight one lower than the others,
every other node counts node 7 in ``CNT_SIG_PEER`` at each of its status cells and keeps running,
because one peer out of seven is not a majority. Node 7 finds that all seven peers differ and stops
its input stage at once.

Errors in BvN tables
~~~~~~~~~~~~~~~~~~~~

The table RAM carries SECDED in builds that have it. A single-bit error in a word read for a lookup,
a check or the selector is corrected and counted in ``CNT_TABLE_SEC``. An uncorrectable error in an
entry read by the check refuses the table with cause ECC. An uncorrectable error in an entry that
the selector fetches during a BvN frame, after the check, stops the input stage for the rest of the
epoch, as a differing signature does, counted once in ``CNT_TABLE_DED`` and raising ``BVN_STOP``. An
uncorrectable error in a frame word makes its position match nothing and is counted in
``CNT_TABLE_DED`` too. A stopped input stage starts again with the next epoch.

CIOQ mode
---------

A table bank can also be a CIOQ bank (``TABLEn_CFG.MODE`` = 2). A frame that uses one has no table
words. Its matchings are computed online, one per match slot, by a scheduler of which every node
runs an identical copy over the whole *N* × *N* request matrix, and each node acts on its own row.
The fabric then emulates a combined input-output queued crossbar with speedup two, as in Section
III-B of "The Interleaved Matching Switch Architecture". The shadow crossbar's time slot is two
match slots, so match slot *t* is phase *t* mod 2 of shadow slot ⌊*t* / 2⌋. Every cell of match
slot *t* still passes through intermediate j(*t*) = (−*t*) mod *N* and reaches output *k* at
*t* + D(*k*), so launch, the intermediate store, the output stage and the delivery offsets are those
of frame mode. Because each link carries one first-stage cell per slot and the scheduler needs two
matchings per shadow slot, the mode carries at most half of the host rate of frame mode.

The matchings stay identical at every node because they depend only on values that every node
holds alike. These are the request blocks that every node sends in its first-stage cells, the
agreement on which of them count, and the node's own earlier matchings. Local peer states, fences
and fence reports never change the request matrix. They only mask the node's own launches.

Constants
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - Symbol
     - Value
     - Meaning
   * - λ\ :sub:`max`
     - 6 slots
     - Largest fabric latency the mode supports. With a larger ``LAMBDA`` the mode does not take
       effect.
   * - W
     - 6 slots
     - Lead of a count window, from the end of its round to its first slot.
   * - Δ
     - λ\ :sub:`max` + 6 = 12 slots
     - Lag of a list window behind the next count window.
   * - A
     - 3 + ⌈(W + Δ + λ\ :sub:`max` + 8) / N⌉
     - Rounds from a capture to the match round that applies it: 4 at *N* = 32, 5 at 16, 7 at 8
       and 11 at 4.
   * - K
     - max(⌈N / 8⌉, A)
     - Rounds between two captures of one destination slice: 4 at *N* = 32, 5 at 16, 7 at 8 and
       11 at 4. Only slices below ⌈N / 8⌉ hold destinations.
   * - *T*
     - multiple of *N*, 64 · *N* to 65,536
     - Length of a CIOQ frame (``TABLEn_BVN.FRAME`` of the bank).

A round *r* is match slots *rN* to *rN* + *N* − 1. Slice *s* holds destinations 8\ *s* to
8\ *s* + 7, and the slice of round *r* is *r* mod K. K ≥ A, so a pair's count has at most one
capture in flight. The counts are 8 bits and saturate at 255, which covers the (A − 1 + K) · N
matches that a pair matched in every slot gets between a capture and the next apply of its slice
(224 at *N* = 32, 144 at 16, 104 at 8 and 84 at 4), so a backlogged queue never reads as empty.

Δ is the time a receiver needs to close its missed list after the last block of a count window
reaches it (λ, the receive checks and the four slots in which a cell is built ahead of its slot).
The term W + Δ + λ\ :sub:`max` + 8 of A is the time from the end of a round to the last list that
decides on its capture (W + Δ + N − 1 slots, counted in A's first three rounds), plus λ, the receive
checks, a decision of at most 5 slots and the arbiter's lead of 3 slots.

Turning the mode on
~~~~~~~~~~~~~~~~~~~

``CIOQ_CTRL.EN`` asks for the mode. While it is set the packer closes every data cell at 229
payload bytes, the last 11 bytes being kept for the request block. The bit takes effect once the
packer holds no open cell of more than 229 bytes and the cell buffer holds no such cell, and only
while ``LAMBDA`` is at most λ\ :sub:`max`. ``CIOQ_STATUS.ACTIVE`` shows that it is in effect, and
``CIOQ_STATUS.LONG_CELLS`` counts the long cells still queued. Clearing ``EN`` takes effect at once,
in cycle *a* + 2 of a write whose access ends in cycle *a*, but a block is made three slots ahead of
its cell, so the first-stage cells of slots that start up to cycle *a* + 7 still carry one. Until the
bit is in effect the node sends no blocks, is not a voter, and a CIOQ bank is not ready for it, so a
frame that picks a CIOQ bank is a frame without a table (``CNT_TABLE_MISS``). Frame and BvN frames
run as before with the bit in effect.

The long cells drain only while the input stage serves them, so software sets ``EN`` while a frame
or BvN table is in use and switches to a CIOQ bank once ``ACTIVE`` reads 1 at every node. For
example, software that sets ``EN`` while 40 cells of 240 bytes sit in the VOQs of node 2 reads
``LONG_CELLS`` = 40, which falls as frame mode serves them. ``ACTIVE`` reads 1 only once the last one
has been dequeued, every open cell longer than 229 bytes has been closed and sent to the cell
buffer, and 2N + 8 more slots have passed, in which the last dequeued long cell leaves the launch
table. No byte of a packet is ever overwritten by a block. An open cell longer than 229 bytes on a
queue that gets no more packets is closed by the flush timeout, so with ``FLUSH_TIMEOUT`` = 0 the bit
can wait for that queue's next packet.

Request blocks
~~~~~~~~~~~~~~

While the bit is in effect and the node is in service, every first-stage cell that it sends, data
or status, carries a request block in payload bytes 229 to 239. A data cell's ``valid_bytes`` is then
at most 229, and a status cell's payload is unchanged below byte 229. Second-stage cells are
forwarded as they arrived, and status cells in odd cycles carry no block.

A block has two parts that belong to two windows. The count part of the cell sent in transmit slot
*s* belongs to the count window C(*r*) that holds *s*, transmit slots (*r* + 1)\ *N* + W to
(*r* + 2)\ *N* + W − 1. The list part belongs to the list window L(*r*′) that holds *s*, transmit
slots (*r*′ + 2)\ *N* + W + Δ to (*r*′ + 3)\ *N* + W + Δ − 1. In *N* consecutive slots a node sends
once to every node, itself included, so every node receives each part of every peer once per
window, unless the cell is lost, fails a receive check or is not sent (toward a peer the sender
holds down). A node uses its own parts directly, so it never misses them.

.. list-table::
   :header-rows: 1
   :widths: 18 16 66

   * - Payload bytes
     - Field
     - Meaning
   * - 229 to 236
     - count[0..7]
     - Count part of C(*r*). Byte 229 + *b* is Q\ :sub:`i`\ (*r*)[8\ *s* + *b*], the sender's cells
       for destination 8\ *s* + *b* captured for round *r*, where *s* = *r* mod K. Zero for a
       destination that does not exist.
   * - 238, 239
     - sig
     - Count part of C(*r*). Signature of the sender's matchings of round *r*, byte 238 its low
       byte.
   * - 237, bits 5:0
     - missed
     - List part of L(*r*′). The sender's missed list for C(*r*′): the node whose count part of
       C(*r*′) it did not receive (0 to 31), 62 for none, 63 for more than one.
   * - 237, bit 6
     - voter
     - List part of L(*r*′). The sender was a voter during round *r*′.
   * - 237, bit 7
     - present
     - 1 in every block.

A receiver takes a block from a good first-stage cell (see `Receive checks`_) whose ``valid_bytes``
is at most 229 and whose ``present`` bit is 1. It places both parts by the cell's receive slot, which
is the sender's transmit slot. From each sender it takes at most one count part of C(*r*) and one
list part of L(*r*′), the first that passes these checks, and it ignores any later one. The missed
list names the nodes, other than the sender and those excluded for round *r*′, whose count part of
C(*r*′) the sender did not receive. A node that entered service after the first slot of C(*r*′)
sends 63 for it and counts nothing for it in ``CNT_CIOQ_MISSED``. Every node closes
its list of C(*r*′) before L(*r*′) begins, because the last count part of C(*r*′) has passed its
receive checks at least Δ − λ\ :sub:`max` − 4 = 2 slots before the first cell of L(*r*′) is built.

Capture. Q\ :sub:`i`\ (*r*)[*k*] counts the cells for *k*, over all classes, whose append happened in
transmit slot (*r* + 1)\ *N* − 2 or earlier, less the cells dequeued for match slots up to
(*r* + 1)\ *N* − 1 and the cells removed by flushes and truncations that took effect by the even
cycle of transmit slot (*r* + 1)\ *N* − 1. It saturates at 255. It is 0 when the sender holds *k*
down at that cycle, when *k* is excluded for round *r*, and when the sender is not a voter during
round *r*. Every cell counted in a capture is eligible for every match slot from (*r* + 1)\ *N* on.

Signature. The signature of round *r* is the CRC-16 with polynomial 0x1021, initial value 0xFFFF, no
reflection and no final XOR, over 6 · *N* bits for each match slot *t* = *rN* to *rN* + *N* − 1 in
order. For each *t* they are, for *i* = 0 to *N* − 1 in order, the bit g and the 5 bits of o, most
significant first, where g is 1 when input *i* is granted in the matching of *t* and o is its output
(0 when g is 0).

The agreement
~~~~~~~~~~~~~

Each node decides at the decision point D(*r*), after L(*r*) ends and before it computes match round
*r* + A, whether the rows captured for round *r* count. It uses the count parts of C(*r*) and the list
parts of L(*r*). The last list part of L(*r*) arrives in receive slot (*r* + 3)\ *N* + W + Δ − 1,
which with λ ≤ λ\ :sub:`max` leaves the decision at least 5 slots.

1. The vetoing lists are those of L(*r*) whose ``voter`` bit is 1, this node's own included. If no
   received list part of L(*r*) has ``voter`` set, every received list of L(*r*) vetoes instead,
   which is how a fabric in which no node is a voter yet gets started.
2. A list that names node *p* vetoes the row of *p*. A list of 63 vetoes every row of round *r*.
3. The applied count of pair (*i*, *k*) for *k* in slice *r* mod K is Q\ :sub:`i`\ (*r*)[*k*] when
   this node received the count part of C(*r*) from *i* and the row of *i* is not vetoed, and 0
   otherwise. Rows of excluded nodes are 0.
4. At match slot (*r* + A)\ *N*, the apply point of round *r*, the count of every pair of the slice
   becomes the applied count less the grants of the pair in match slots (*r* + 1)\ *N* to
   (*r* + A)\ *N* − 1 that came at or after the last frame start, floored at 0.
   ``CNT_CIOQ_VETOED`` counts the rows that a veto zeroed, among the rows whose count part this
   node received.

A missing list is no veto, so a dead voter vetoes nothing, and a peer that dies has its rows zeroed
because every voter misses its blocks. Only a second fault in the same window, such as a voter
that missed a count part and also lost its list to one node, can split the nodes, and the signature
rule below catches that.

For example, at *N* = 4 node 2's cell to node 1 in C(7) fails its CRC. Node 1's list in L(7) is 2,
every node receives it, node 1 being a voter, and every node applies 0 for the row of node 2 at
match round 7 + A. Had node 1's cell to node 3 in L(7) been lost as well, node 3 would apply node 2's
counts while nodes 0, 1 and 2 apply 0, and the first signature that node 3 compares after the
difference shows in a matching puts it out of step.

Requests and the arbiter
~~~~~~~~~~~~~~~~~~~~~~~~

Every node keeps a count c(*i*, *k*) for every pair. At the first slot of every frame, whatever its
table, all counts are set to 0 and every count of grants since a capture starts again from 0.
Captures in flight are still applied at their apply points, less only the grants made since the
frame start. Between applies a count falls by one with every grant of its pair. The request of
pair (*i*, *k*) for match slot *t* is 1 when c(*i*, *k*) > 0 before the grants of *t*, neither *i*
nor *k* is excluded, intermediate j(*t*) is not excluded and *t* is not the first slot of a
frame. In a slot whose intermediate is excluded, and in the first slot of every frame, the
matching is empty. The table of a frame, and with it the excluded set, is known only from that first
slot on, which is why it matches nothing.

The matching of slot *t* is the wrapped wavefront over the requests with starting diagonal
d = *t* mod *N*. For step *x* = 0, 1, ..., *N* − 1 in order and for every input *i* at once, let
*k* = (*i* + d + *x*) mod *N*. Pair (*i*, *k*) is granted when it requests and neither input *i* nor
output *k* has been granted in an earlier step. The matching is maximal: no requesting pair has
both its input and its output free at the end.

Take *N* = 4 and *t* = 9, so d = 1, with requests (0, 1), (0, 2), (1, 2), (2, 2), (3, 0) and
(3, 1). Step 0 takes the pairs (0, 1), (1, 2), (2, 3) and (3, 0), and grants (0, 1), (1, 2) and
(3, 0). Step 1 takes (0, 2), (1, 3), (2, 0) and (3, 1), and grants nothing, because output 2 and
inputs 0 and 3 are taken. Steps 2 and 3 grant nothing either, and input 2 stays unmatched because
its only request is for output 2.

The match of this node *i* for slot *t* is its granted output. It is served like a frame-table
entry, masked as described in `Class selection`_, and not served at all while the node is not a
voter. A grant that is not masked and finds no eligible cell of any class is counted in
``CNT_CIOQ_EMPTY_GRANT``. Such a grant still lowers the count, and the next capture corrects it.

Voters and staying in step
~~~~~~~~~~~~~~~~~~~~~~~~~~

A node is a voter, waiting or holding. After a datapath reset, on entering service, whenever the bit
is not in effect and after leaving service it is waiting. Its state changes only at apply points,
where at match slot (*r* + A)\ *N* it acts on what it found at D(*r*), and a change applies at once
to its launches. Its state during match round *r* decides its capture of round *r* and the
``voter`` bit of its list parts of L(*r*). At D(*r*) a node finds whether it held round *r*, that is,
whether it received the count part of C(*r*) from every node whose row it applied (every node that
is not excluded, not vetoed and not itself). It also takes its own signature of round *r* and counts
h, the other nodes from which it received the count part of C(*r*) and a list part of L(*r*) with
``voter`` set, and m, those among them whose signature differs from its own. At the apply point of
round *r*:

- A voter with 2m > h is out of step. It becomes waiting and ``CNT_CIOQ_OUT_OF_STEP`` counts one.
  ``CNT_CIOQ_SIG`` counts m at every decision point of a voter.
- A waiting node whose apply point is the first slot of a frame starts holding, and is then judged
  as holding at the same apply point. A voter that becomes waiting at such an apply point starts
  holding no earlier than the next frame.
- A holding node that did not hold round *r* is waiting again. One that held it has held one more
  round, and once it has held K + A rounds in a row from the frame start, at an apply point with
  2m ≤ h, it is a voter.

The counts rebuild from the captures applied after a frame start, so after K rounds every count
is again a function of agreed blocks and of matchings made since the frame start. A node that
joins holds a frame's first K + A rounds and so computes the same matchings as every voter.
``CIOQ_STATUS.VOTER`` and ``CIOQ_STATUS.HOLDING`` show the state. A node that missed a voter's list
cannot see it, can hold its round all the same and enter with a count that differs, and then leaves
again at the first decision point at which its signature differs from most voters.

Excluded nodes and fences
~~~~~~~~~~~~~~~~~~~~~~~~~

A CIOQ bank's ``TABLEn_EXCL`` names excluded nodes, the same at every node. An excluded node has no
row and no column, the matching is empty in the slots whose intermediate it is, its blocks are not
expected and its lists are ignored. A frame that does not use a CIOQ bank excludes no node. A round
belongs to the frame that holds its first slot.

A node holds fenced destinations at zero in its own counts, which is its own data and so the same
everywhere. A one-way link failure between nodes *a* and *b* makes *a* miss *b*'s blocks and *b*
miss *a*'s, so both rows are vetoed at every node alike until software loads a degraded CIOQ bank
that excludes one of them. Grants toward an intermediate or output that this node does not hold
up, or that the intermediate reports fenced, are masked and not served. Nothing is dequeued, and
the count is corrected at the next capture.

Status cells carry ``cioq_on`` (payload bit 324), the bit in effect. A good status cell from an up
peer other than this node whose ``cioq_on`` differs from this node's is counted in
``CNT_CIOQ_SIG``.

Delay
~~~~~

A cell appended to an empty queue is counted by the next capture of its slice, at most K rounds
later, and requested from the apply of that capture A rounds after it. With the fabric otherwise
idle such a cell is delivered within (K + A) · N + 2N − 1 slots plus 32 cycles of its append (319
slots at *N* = 32, 127 at 8 and 95 at 4, each plus 32 cycles). The worst case is a cell appended in
the last slot of a round that its slice's capture has just closed. It is matched (K + A − 1) · N + 1
slots later, in the first slot of the round of the next apply (one slot later if that slot starts a
frame), and reaches reassembly D(*k*) + R slots after that, which is at most (K + A) · N + N + 9 + λ
slots and so within the bound for every λ ≤ λ\ :sub:`max`.

Counters of the mode
~~~~~~~~~~~~~~~~~~~~

Each counter below raises the interrupt cause of the same name whenever it counts. They count only
while the bit is in effect and the node is in service.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Counts
   * - ``CNT_CIOQ_MISSED``
     - At the end of every count window, each node other than this one and not excluded whose count
       part this node did not receive.
   * - ``CNT_CIOQ_VETOED``
     - At every decision point, the rows zeroed by a veto.
   * - ``CNT_CIOQ_OUT_OF_STEP``
     - Entries of a voter into waiting by the signature rule.
   * - ``CNT_CIOQ_SIG``
     - Voters' blocks whose signature differs from this node's, and status cells whose ``cioq_on``
       differs.
   * - ``CNT_CIOQ_EMPTY_GRANT``
     - Grants of this node that were not masked and found no eligible cell.

Errors
------

Every error is counted, and most raise an interrupt cause. Dropped data cells always surface later
as a sequence gap at their output, which is where their packets are counted.

.. list-table::
   :header-rows: 1
   :widths: 22 14 30 18 16

   * - Error
     - Unit
     - Action
     - Counter
     - Cause
   * - CRC error
     - lbs_fab_rx
     - drop the cell
     - ``CNT_CRC_ERR_S1``, ``CNT_CRC_ERR_S2``
     - ``CRC``
   * - Connection or stamp mismatch
     - lbs_fab_rx
     - drop the cell, majority rule
     - ``CNT_STAMP_ERR``
     - ``STAMP_EPOCH``
   * - Wrong destination
     - lbs_fab_rx
     - drop the cell
     - ``CNT_DST_ERR``
     - ``STAMP_EPOCH``
   * - Epoch mismatch
     - lbs_fab_rx
     - drop the cell
     - ``CNT_EPOCH_ERR``
     - ``STAMP_EPOCH``
   * - Data cell while not in service
     - lbs_fab_rx
     - drop the cell
     - ``CNT_NOT_IN_SERVICE``
     - none
   * - Intermediate conflict
     - lbs_mid
     - drop the second cell, keep the first
     - ``CNT_CONFLICT``
     - ``CONFLICT``
   * - Held cell for an output not up
     - lbs_mid
     - drop at the drain slot
     - ``CNT_MID_FENCED_DROP``
     - none
   * - Held cells when leaving service
     - lbs_mid
     - drop all
     - ``CNT_STALE_DROP``
     - none
   * - Launch toward an intermediate not up
     - lbs_fab_tx
     - drop and free the cell
     - ``CNT_TX_FENCED_DROP``
     - none
   * - SECDED single-bit error
     - every RAM
     - correct and go on
     - ``CNT_PACK_SEC``, ``CNT_CBUF_SEC``, ``CNT_LINK_SEC``, ``CNT_FREE_SEC``, ``CNT_MID_SEC``, ``CNT_CTX_SEC`` and ``CNT_EGRESS_SEC``, which count every word read with an error
     - ``ECC_CORRECTED``
   * - SECDED double-bit error in an open cell
     - lbs_pack
     - send one aborted one-byte cell per packet end of the cell
     - ``CNT_PACK_DED``
     - ``ECC_DATA``
   * - SECDED double-bit error in a VOQ cell
     - lbs_voq, lbs_fab_tx
     - drop the cell at launch
     - ``CNT_CBUF_DED``, ``CNT_CBUF_DED_DROP``
     - ``ECC_DATA``
   * - SECDED double-bit error in a held cell
     - lbs_mid
     - drop the cell
     - ``CNT_MID_DED``
     - ``ECC_DATA``
   * - SECDED double-bit error in egress data
     - lbs_egress
     - deliver with the error flag
     - ``CNT_EGRESS_DED``
     - ``ECC_DATA``
   * - SECDED double-bit error in an egress link, free list or completion queue
     - lbs_egress
     - cut or drop the packet, count the lost chunks and packets (see `Egress`_)
     - ``CNT_EGRESS_PTR_DED``, ``CNT_EGRESS_LEAKED``, ``CNT_EGRESS_LOST``
     - ``ECC_FATAL``
   * - SECDED double-bit error in a link pointer of a queue
     - lbs_voq
     - cut the queue, count the cut cells as leaked
     - ``CNT_LINK_DED``, ``CNT_LEAKED``
     - ``ECC_FATAL``
   * - SECDED double-bit error in a link pointer of flushed cells
     - lbs_voq
     - drop the rest of the flushed cells, count them as leaked
     - ``CNT_LINK_DED``, ``CNT_LEAKED``
     - ``ECC_FATAL``
   * - SECDED double-bit error in a free-list entry
     - lbs_voq
     - skip the entry, count its cell as leaked
     - ``CNT_FREE_DED``, ``CNT_LEAKED``
     - ``ECC_FATAL``
   * - SECDED double-bit error in a context
     - lbs_reasm
     - control word: back to no baseline; partial beat: mark the chunk in error
     - ``CNT_CTX_DED``
     - ``ECC_FATAL``
   * - Sequence gap
     - lbs_reasm
     - discard the partial packet, resume at the next packet start
     - ``CNT_GAP``, ``CNT_LOST_CELLS``, ``CNT_LOST_PKTS``, ``CNT_PURGED``
     - ``GAP``
   * - Dead peer
     - lbs_fab_rx
     - fence the peer
     - ``CNT_PEER_DOWN``
     - ``PEER_DOWN``
   * - Marker fault
     - lbs_slot_timer
     - count, lose lock on the second in a row
     - ``CNT_DRIFT``
     - none
   * - Loss of slot alignment
     - lbs_slot_timer
     - stop transmitting, relock, sync, rejoin
     - ``CNT_LOCK_LOST``, ``CNT_MISALIGN``
     - ``LOCK_LOST``
   * - Missing table, or a BvN table whose length differs from the frame's
     - lbs_sched_tbl
     - match nothing for the frame
     - ``CNT_TABLE_MISS``
     - ``TABLE_MISS``
   * - BvN table refused by its check
     - lbs_bvn_check
     - leave the table not ready, show the cause
     - ``CNT_TABLE_REFUSED``
     - ``TABLE_REFUSED``
   * - SECDED single-bit error in a table word
     - lbs_sched_tbl
     - correct and go on
     - ``CNT_TABLE_SEC``
     - ``ECC_CORRECTED``
   * - SECDED double-bit error in a frame word
     - lbs_sched_tbl
     - match nothing at its position
     - ``CNT_TABLE_DED``
     - ``BVN_STOP``
   * - SECDED double-bit error in a BvN entry fetched by the selector
     - lbs_sched_tbl, lbs_bvn_sel
     - stop the input stage for the rest of the epoch
     - ``CNT_TABLE_DED``
     - ``BVN_STOP``
   * - BvN signature that differs from a peer's
     - lbs_fab_rx
     - count against the peer
     - ``CNT_SIG_PEER``
     - none
   * - BvN signature that differs from most peers
     - lbs_fab_rx, lbs_sched_tbl
     - stop the input stage for the rest of the epoch
     - ``CNT_SIG_STOP``
     - ``BVN_STOP``
   * - Egress overflow
     - lbs_egress
     - drop the whole packet
     - ``CNT_OVERFLOW_DROP``
     - ``EGRESS_OVERFLOW``
   * - Tail drop
     - lbs_pack
     - drop the whole packet
     - ``CNT_DROP_THRESH``, ``CNT_DROP_RESERVE``
     - ``TAIL_DROP``
   * - Oversize or malformed packet
     - lbs_pack
     - drop at the first beat or abort
     - ``CNT_OVERSIZE``, ``CNT_MALFORMED``
     - ``TAIL_DROP``
   * - Refused register write
     - lbs_csr
     - ``PSLVERR``, nothing written
     - ``CNT_WRITE_REFUSED``
     - ``WRITE_REFUSED``

Recovery follows from the rules above. A gap heals at the next packet start. A dead peer stays
fenced until software clears it, normally after loading a degraded schedule, and it then rejoins
through the joining state. A node that lost alignment rejoins by itself at its announced rejoin
frame. An input stage stopped by a BvN table error or a differing signature starts again at the
next epoch switch, normally after software has reloaded the table. When the build leaves SECDED
out, its counters read zero. After a fatal error in a
reassembly context the lost-packet counts are no longer exact. Chunks leaked in the egress buffer
are unusable until the next datapath reset, but there every lost packet is counted.

Pointer errors in the cell buffer. The link RAM holds the successor of every queued or flushed cell,
and each bank of the buffer keeps its free cells in a ring. A double-bit error in any of these
entries loses the cells that can only be reached through it. They are counted in ``CNT_LEAKED``,
stay unusable until the next datapath reset (the documented recovery), and keep the account of
buffer cells above closed. The cases are:

- A dequeue that leaves two or more cells in its queue reads the link entry of the new head to
  find the cell after it. If that entry is bad, the queue is cut three cycles after the dequeue.
  Cells dequeued before the cut are sent normally, and every cell still in the queue at the cut is
  leaked. The flow's sequence number and end count are advanced as for a flush, so the output sees
  a gap and counts the lost packets in ``CNT_LOST_PKTS``, and the packet account stays exact. Cells
  appended later start the queue afresh. The transmitter is told of one cut at a time, *G* cycles
  apart, and every dequeue is answered empty from a cut until it has been told. The input stage
  therefore sends no data cell from its queues for up to 2 · *G* + 2 cycles after a cut.
- The flushed cells are returned to the free rings by following their links. A bad entry there
  loses the flushed cells still behind it. They were already counted in ``CNT_FLUSHED``.
- A refill read whose queue is flushed before its word returns, two cycles after the read, is
  dropped, and an error in its word is not counted. The flushed cells start at the entry
  that the read named, so the reclaim walk reads that entry again and counts a double error there
  once in ``CNT_LINK_DED``, with the cells behind it in ``CNT_LEAKED``.
- A bad free-ring entry loses the one free cell it named. No packet is lost. An error is seen
  only when the entry is read, and each ring reads up to four entries ahead of allocation. An
  entry that has been read and not yet written again names no cell, so an error in it is never
  counted and is cleared by the next write.

``CNT_LINK_DED`` thus counts one for each link word with a double error that a refill of a queue
that is neither flushed nor cut uses, or that the reclaim walk uses. An entry behind the first bad
entry of the reclaim chain is never read, so an error in it is not counted.

Each of the cell buffer, the link RAM and the free rings reports at most one error per cycle, and
errors of several RAMs in one cycle are each counted in their own counter.

Resets
------

The two reset inputs may be asserted together or alone. Asserted together (power-on) they reset
everything at once. A reset input that falls while the other one is still low makes a power-on as
well, from the edge at which it falls. The logic of both domains is then reset at once, without the
synchronizer and isolation steps below, so no port completes a transfer from that cycle on and a
cell on the fabric transmit port can be cut after its first cycle. We cannot tell this case from a
true power-on, because the history that would tell them apart is held in flops that have no known
value at power-up. Each domain then leaves reset with the rise of its own input, as in steps 3 and
4 below. A lone reset is a normal operation with the clock running, and it must be held
low for at least 4 cycles. Each domain has a sequencer that works as follows:

1. The reset input passes a two-flop synchronizer, and 3 to 4 cycles after it falls the domain is
   isolated. Its outputs into the other domain hold their values, its event outputs are zero, its
   RAM enables are off and its ports accept nothing.
2. At least two cycles later the domain's internal reset asserts, on a clock edge.
3. The internal reset is released 2 to 3 cycles after the input rises, again on a clock edge.
4. Isolation lifts 3 cycles after the release. The datapath then initializes its RAMs, which takes
   at most one cycle per two cells of the cell buffer (8,192 cycles at full size), before its ports
   accept transfers. ``NODE_STATUS.INIT_DONE`` shows when it is done.

No port accepts a transfer while the logic behind it is isolated, in reset or initializing.
``s_axis_tready`` stays low and ``fab_tx_valid`` and ``m_axis_tvalid`` are low for the datapath, and
``pready`` stays low for the register domain. A transfer may still complete in the cycles between
the fall of the reset input and isolation, and it then takes effect like any other. When
``preset_n`` changes with the clock and is first low in cycle *c*, the register domain is isolated
from cycle *c* + 3. A register write whose access ends in *c* + 2 reaches the datapath in *c* + 3,
and the datapath holds what the register block gives it from *c* + 4 until the isolation lifts. The first cycle in which a port is ready again takes a
transfer normally. At ingress, the first beat taken after a datapath reset starts a packet and its
``tuser`` is read, even when the host is in the middle of a packet whose earlier beats were taken
before isolation. Those earlier beats are lost with the rest of the node's buffers.

The fabric transmit port stops as a whole. When ``rst_n`` changes with the clock and is first low in
cycle *c* while ``preset_n`` is high, the datapath is isolated from cycle *c* + 3. In cycles *c* to *c* + 2 the port behaves as
if no reset were coming, with the marker and cells of the node's current state. From cycle *c* + 3
``fab_tx_sos`` and ``fab_tx_valid`` are both low, through the internal reset, the release and
initialization, and they stay low until the node is syncing again, which it cannot be before the
quiet time after initialization has passed. The marker therefore never runs on without the node's
cells, and no cell goes out after the last marker. When cycle *c* + 3 is odd, the last slot has its marker
and its even cycle, and its odd cycle carries nothing. When it is even, the last slot is the one
that ends in cycle *c* + 2.

Datapath reset alone (``rst_n``). The configuration, the schedule tables, the counters and the
interrupt state are kept, and so are the ready state, check results, plans and signatures of the BvN
tables. The selector starts every BvN frame from the table's plan, so nothing of a frame cut by
the reset is used again. Every packet and cell in the node's buffers is lost without being counted.
The node becomes unlocked, its flows restart at sequence number 0, every peer is joining with its
heard flag clear, and every reassembly context has no baseline. After initialization the node stays
quiet for 2N + λ + 4 slots, then locks and syncs with ``reset_flag`` set in its status cells, and
rejoins at its announced rejoin frame. Its peers declare it down during the initialization, so it
syncs and rejoins only once software has cleared its fence at its peers, as after a register reset.
Register accesses work throughout. A BvN table check started during the reset, or running when
it begins, ends with its result as usual, and a BvN bank's ``READY`` and ``CHECKING`` bits,
``TABLE_CAUSE`` and ``TABLEn_SIG`` read as they would without the reset. The fields of
``TABLE_STATUS`` that show the active table (``ACTIVE``, ``ACTIVE_VALID``, ``MODE``, ``EPOCH`` and
``FRAME_LEN``) and a CIOQ bank's ``READY`` bit follow the datapath and read their reset values
while it is in reset. Writes of commands that act on the datapath (``VOQ_FLUSH``,
``FENCE_SET``, ``FENCE_CLEAR``, the arm of a switch) are refused while the datapath is isolated or
initializing.

Register reset alone (``preset_n``). Every register returns to its reset value while the datapath
runs, and the datapath sees this as one configuration change at the edge where isolation lifts.
``NODE_ID`` and ``LAMBDA`` alone are taken one cycle later, in the first cycle in which the node
sends nothing, so the cell already on the fabric port keeps the numbering it was built with. Until
then it keeps the old values and the input stage keeps matching from the schedule tables. Events of
the datapath during the reset are not counted. Because ``CTRL.ENABLE`` resets to 0 the node becomes
unlocked and stops transmitting, and its peers fence it after 2N slots. Both tables become not ready
and both are frame tables again, because ``TABLEn_CFG`` resets to 0, and the BvN check results,
plans and signatures are cleared. A BvN table must then be configured and checked afresh. The
counters read zero and ``irq`` is low. Packets in the buffers are kept, ingress goes on under the
default thresholds and egress keeps draining. Software then programs the node again, sets
``CTRL.ENABLE`` and clears the node's fence at its peers, and the node rejoins like after a long
loss of lock.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - Enqueue and dequeue of one queue in one cycle
     - Both take effect. The dequeue takes the old head, and the new cell is not eligible before
       E slots have passed.
   * - Two first-stage cells for one intermediate entry
     - The first is kept and the second dropped and counted in ``CNT_CONFLICT``. They never arrive in the
       same cycle.
   * - APB write to the active table's window
     - Refused with ``PSLVERR``, the table is unchanged and ``CNT_WRITE_REFUSED`` counts it.
   * - APB write of ``TABLEn_CFG``, ``TABLEn_BVN`` or ``TABLEn_EXCL`` while table *n* is the active
       table and ``TABLE_STATUS.MODE`` is 1 or 2
     - Refused with ``PSLVERR``, nothing changes and ``CNT_WRITE_REFUSED`` counts it. The same
       write to an active frame table is accepted and applies from the next pick.
   * - ``CIOQ_CTRL.EN`` cleared while a CIOQ bank is in use
     - The bank is not ready from the cycle after the access, so ``READY`` reads 0 and the next
       frame that picks it is a frame without a table. An arm of its length is refused from then
       on. The bit itself leaves effect as given in `Turning the mode on`_.
   * - APB write to a BvN table, or of its configuration, while its check runs
     - The write takes effect and the check ends without a result. The table stays not ready
       until ``READY`` is written 1 again.
   * - Arm of a long frame in the cycle after a write that clears the matching BvN table
     - The arm is refused, because ``READY`` reads 0 from the cycle after that write's access.
   * - APB write to a table that the input stage picks between the wait cycle of the write and
       the cycle after its access
     - The write completes without ``PSLVERR`` but the entry is not written, and
       ``CNT_WRITE_REFUSED`` counts it. Software avoids this by writing only a table that is not
       ready.
   * - Counter event in the cycle the counter is read
     - The read returns the value before the event, and the event is counted.
   * - Counter event in the cycle of a counter clear
     - The clear takes effect and the event is counted after it.
   * - Interrupt cause set in the cycle software clears it
     - A cause from an event in the cycle before the clear or later stays pending.
   * - Purge of a source while a cell of the same context still has an earlier purge to apply
     - Both purges take effect, so the next cell of the context after the second purge still starts
       from no baseline.
   * - Switch armed for the current or the next frame
     - Refused with ``PSLVERR``, as any arm with ``SWITCH_FRAME`` less than two frames ahead.
   * - Flush timeout and a packet on the same queue
     - Either order. Each byte is sent once and in order.
   * - ``VOQ_FLUSH`` and packets arriving for that destination
     - Cells appended before the flush takes effect are removed, later ones are kept. A packet in the
       packer is not affected, so its tail may follow in a cell that the output discards after the gap.
   * - ``VOQ_FLUSH`` writes in consecutive cycles, for different destinations
     - Every write takes effect. The destinations are flushed one at a time, *G* cycles apart, in
       turn after the destination flushed last.
   * - ``VOQ_FLUSH`` for a destination already pending
     - Merged with the pending flush, which takes effect once. A write after the pending flush was
       picked causes a second flush.
   * - ``VOQ_FLUSH`` of a destination whose queue has a refill read in flight
     - The read is dropped, and the flush removes the cells from the entry the read named on. A
       double error in that entry is counted once in ``CNT_LINK_DED``, by the reclaim walk.
   * - ``VOQ_FLUSH`` and a fence of the same destination
     - Both take effect in either order. A fence never flushes, and a flush never changes a fence.
   * - ``FENCE_SET`` or ``FENCE_CLEAR`` and a timeout or good cell of the same peer in one slot
     - The software command wins.
   * - Good cell and liveness timeout of the same peer in one slot
     - The good cell wins and the peer stays up.
   * - Purge of a source and a cell of that source in one cycle
     - The cell is handled first, the purge applies to later cells.
   * - Second purge of a source before the chunks of the first one's partial packets are freed
     - Both take effect. The chains of the first purge are freed as well as those of packets
       started between the two.
   * - Purge of a source, then a gap in one of its contexts a few slots later
     - Both take effect. The gap discards the partial packet started after the purge.
   * - Back-to-back cells of one reassembly context
     - Handled in order. The second sees the result of the first.
   * - Cell of match slot *t* and the drain of *t* − 2N in the same entry
     - Both carry the same slot number, but the drain happens λ slots earlier in time, so the entry
       is free when the new cell arrives.

Protocol models
---------------

The fabric protocol and the reassembly pipeline are model-checked with Rumur, outside CI (``make
model``). Each model finishes within a minute.

The message model (model/lbs_fabric.m) runs three nodes slot by slot, with a frame of three slots, λ
= M = 1 and a launch lead of one slot, since none of the properties depends on L. Two schedules
whose matchings differ in every position are switched in frame 2. Each run serves at most two cells,
ends at slot 30 and has one fault: a corrupted word (data or status), the death of a node, a loss of
alignment (possibly followed by the death of that node) or a node without the table of the new
epoch. The model checks that an intermediate never receives a second cell for one output and match
slot, that every cell reaches its output at *t* + D(*k*) in order and every gap is counted exactly,
that no cell is dropped for an epoch mismatch or left behind its launch or drain slot, that a dead
peer is fenced within 2N + 2 slots and a live one never, and that no input matches a cell toward a
node that another node has not yet brought up. It leaves out fence reports, datapath resets and the
restart of sequence numbers, the cold start, classes and packing, the VOQs (a cell comes into being
when it is matched), changes of frame length and the skipped switch, the timing fields of status
cells (time is global in the model), marker faults, and runs with more than one fault other than a
loss of alignment followed by death.

The message model showed that the launch table of a node leaving service must be emptied, which is
why those cells are dropped and counted, and that the drain of match slot *t* and the arrival for
*t* + 2N share one slot number. With the rules of rows C1, C5 and C6 of the design review replaced
by the earlier ones (tables swapped only at the switch slot, joining peers spared the timeout, a
peer brought up at the next frame after each node hears it), it finds each of those failures.

The pipeline model (model/lbs_reasm_pipe.m) follows two contexts cycle by cycle. A cell comes in an
odd cycle, reads its context in that cycle, computes in the next and writes in the one after, and
the RAM returns the old word when a read meets a write of the same address. The only bypass is from
the write stage to a read of the same context, and a purge of a source sets a flag that the compute
stage of the next cell of that context consumes. Every cell must see the state that an atomic
reference reaches in presentation order. The model showed that the bypass is needed, that a purge
arriving while a cell consumes an earlier one must stay pending, and that a hunt must end at a cell
that starts with a packet. It leaves out payload bytes and chunking, egress, SECDED errors, more
than one class, and sequence numbers beyond modulo 2.

Register port
-------------

The register port is an APB4 completer with one wait state. The request is registered in the
setup cycle, so that no port drives more than the handshake logic before a flop. In the first
access cycle (the wait state) the address is decoded, a write is checked against the refusal rules
and the read data is sampled. In the second access cycle ``pready`` is high and registers drive
``prdata`` and ``pslverr``. A transfer takes three cycles, and a new one can start in the cycle
after it ends.

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 10 60

   * - Cycle
     - ``psel``
     - ``penable``
     - ``pready``
     - What happens
   * - 0
     - 1
     - 0
     - 0
     - Setup. The request is registered.
   * - 1
     - 1
     - 1
     - 0
     - Wait. The address is decoded, a write is checked and the read data is sampled.
   * - 2
     - 1
     - 1
     - 1
     - ``prdata`` and ``pslverr`` are valid. A write takes effect at the end of this cycle.

A read therefore returns the counters and status as they stood in the wait cycle, and a write is
refused or accepted on the state of that cycle. The configuration and commands that a write carries
reach the datapath one cycle after the access, so the datapath acts on them from the second cycle
after it. While the register domain is isolated or in reset,
``pready`` stays low (see `Resets`_). The sampling is repeated in every further cycle of such a
wait, so a transfer that waits through a reset completes on the state of the cycle before
``pready`` rises.

Counters and interrupts
-----------------------

Every event named in this specification has a 32-bit counter that saturates at its maximum. Counters
that count amounts (``CNT_LOST_CELLS``, ``CNT_LOST_PKTS``, ``CNT_LEAKED``, ``CNT_FLUSHED``,
``CNT_FLUSHED_PKTS``, ``CNT_EGRESS_LEAKED``, ``CNT_CIOQ_MISSED``, ``CNT_CIOQ_VETOED``,
``CNT_CIOQ_SIG``) and the error counters, several of whose events can meet in one cycle, add the
amount. ``COUNTER_CLEAR`` clears all of them.

Besides the error counters there are counters of normal traffic: ``CNT_PKT_ACCEPTED``,
``CNT_CELL_CLOSED``, ``CNT_CELL_FLUSHED``, ``CNT_DATA_SENT``, ``CNT_MID_SENT``, ``CNT_STATUS_SENT``,
``CNT_DATA_S1``, ``CNT_DATA_S2``, ``CNT_PKT_DONE``, ``CNT_PKT_SENT``, ``CNT_EPOCH_SWITCH``,
``CNT_PEER_UP``, ``CNT_IN_SERVICE`` and ``CNT_RELOCKED``.

Conservation. In a run without resets and fatal errors, once traffic has drained, every packet on
the host ingress port is counted in exactly one of ``CNT_PKT_ACCEPTED``, ``CNT_DROP_THRESH``,
``CNT_DROP_RESERVE`` and ``CNT_MALFORMED``. At the outputs of all nodes together the accepted
packets then equal the sum of ``CNT_PKT_SENT``, ``CNT_ABORTED``, ``CNT_LOST_PKTS``, ``CNT_PURGED``,
``CNT_OVERFLOW_DROP`` and ``CNT_EGRESS_LOST``. This also holds after double-bit errors in the egress
pointers. While traffic is still flowing the difference is held in named buffers: open cells in the
packer, the VOQs, the launch tables, the intermediate stores, the reassembly contexts and the egress
buffers.

Every lost packet is counted once, by where its end went. A packet whose end reached reassembly
after some of its bytes were lost is counted in ``CNT_PURGED``, and a packet whose end was lost on
the way is counted in ``CNT_LOST_PKTS`` (see `Reassembly`_). A flush removes whole cells, so
``CNT_FLUSHED_PKTS`` counts exactly the packets whose end was flushed, and none of them is ever
counted in ``CNT_PURGED``. The output also counts them in ``CNT_LOST_PKTS``, but only where it
measures the flush as a gap: the flow's context must have a baseline when the flow's next cell after
the flush arrives, and the gap must lose fewer than 64 ends. A flow flushed before its first cell
reaches the output, a flow that sends no cell after the flush, and a gap of 64 ends or more leave
some of them uncounted at the output. The account therefore takes the flushed packets from the input
and leaves their share out of ``CNT_LOST_PKTS``::

    accepted = PKT_SENT + ABORTED + PURGED + OVERFLOW_DROP + EGRESS_LOST
               + FLUSHED_PKTS + (LOST_PKTS - F)

Here *F* is the number of flushed ends that the output counted in ``CNT_LOST_PKTS``, that is, the
flushed ends of every gap seen in a context with a baseline that loses fewer than 64 ends in all.
In a run in which cells are lost only to flushes, ``CNT_LOST_PKTS`` is *F*, so the account needs no
such share and is exact whatever the baselines and however many ends one gap loses::

    accepted = PKT_SENT + ABORTED + PURGED + OVERFLOW_DROP + EGRESS_LOST + FLUSHED_PKTS

With other losses as well, it is exact as long as every gap that includes a cell lost for another
reason loses fewer than 64 ends.

For example, a packet of 600 bytes whose head cell is flushed by one ``VOQ_FLUSH``, whose middle
cell is sent, and whose end cell is removed by a second ``VOQ_FLUSH`` adds one to
``CNT_FLUSHED_PKTS`` at the second flush and nothing to ``CNT_PURGED``. At the output the middle
cell starts a hunt that counts nothing, and the flow's next cell shows the second gap, whose δ
includes the packet. Likewise a node that flushes a backlog of 906 cells holding 456 packet ends,
while five of its eight classes have not yet delivered a cell, counts 456 in ``CNT_FLUSHED_PKTS``.
Those five classes take their baselines from their first cells after the flush, so
``CNT_LOST_PKTS`` counts only ends of the other three and falls short of 456. The 456 packets and the purged
packets, which lost their heads to the flush and ended in later cells, account for every missing
packet.

``IRQ_STATUS`` holds one sticky bit per cause, set by any event of that cause and cleared by writing
1. ``irq`` is high while any bit of ``IRQ_STATUS`` is set with its bit in ``IRQ_ENABLE``. Each cause
is set by the counter events below, and the causes that share a name with a counter are set by that
counter's event alone.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Cause
     - Events
   * - ``LOCK_LOST``
     - ``CNT_LOCK_LOST``, ``CNT_MISALIGN``
   * - ``ECC_FATAL``
     - ``CNT_LINK_DED``, ``CNT_FREE_DED``, ``CNT_CTX_DED``, ``CNT_EGRESS_PTR_DED``
   * - ``ECC_DATA``
     - ``CNT_CBUF_DED``, ``CNT_CBUF_DED_DROP``, ``CNT_MID_DED``, ``CNT_EGRESS_DED``
   * - ``ECC_CORRECTED``
     - every ``CNT_*_SEC``
   * - ``CRC``
     - ``CNT_CRC_ERR_S1``, ``CNT_CRC_ERR_S2``
   * - ``STAMP_EPOCH``
     - ``CNT_STAMP_ERR``, ``CNT_EPOCH_ERR``, ``CNT_DST_ERR``
   * - ``GAP``
     - ``CNT_GAP``
   * - ``EGRESS_OVERFLOW``
     - ``CNT_OVERFLOW_DROP``
   * - ``TAIL_DROP``
     - ``CNT_DROP_THRESH``, ``CNT_DROP_RESERVE``, ``CNT_OVERSIZE``, ``CNT_MALFORMED``
   * - ``BVN_STOP``
     - ``CNT_TABLE_DED``, ``CNT_SIG_STOP``

The register map follows.

.. include:: registers.rst
