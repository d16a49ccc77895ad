// Queue-state stage of the packer. It holds the fill, end count and opening time of every
// queue's open cell in flops and turns each beat or flush into a control decision for the
// merge stage, one per cycle, with the beat rotated to its byte offset. Cells close at 240
// bytes, or at 229 for a beat taken while short cells are asked for, and such a beat first
// closes an open cell that already holds more than 229 bytes. A scanner walks the
// queues one per cycle and asks for a reserved ingress cycle to flush a cell older than the
// flush timeout. After an uncorrectable open cell the merge stage asks for its beat to be
// decided again as the first beat of an empty queue (replay).
module lbs_pack_ctl
  import lbs_pkg::*;
  import lbs_pack_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                advance,
    input  logic                                                replay,
    input  logic                                                replay_rot,
    input  logic       [    LBS_TIMEOUT_W-1:0]                  flush_timeout,
    input  pack_op_e                                            op_kind,
    input  logic       [      LBS_QUEUE_W-1:0]                  op_qid,
    input  logic       [      LBS_QUEUE_W-1:0]                  op_qid_next,
    input  pack_beat_t                                          op_beat,
    input  logic                                                op_short_next,
    input  logic       [      PACK_FILL_W-1:0]                  op_full_at_next,
    input  logic       [       LBS_BEAT_W-1:0]                  op_data,
    input  logic       [                  1:0]                  skip_valid,
    input  logic       [                  1:0][LBS_QUEUE_W-1:0] skip_qid,
    output logic                                                flush_req,
    output logic       [      LBS_QUEUE_W-1:0]                  flush_qid,
    output pack_ctl_t                                           ctl,
    output logic       [       LBS_BEAT_W-1:0]                  ctl_rot,
    output logic       [LBS_PAYLOAD_BYTES-1:0]                  ctl_cell_mask,
    output logic       [   LBS_BEAT_BYTES-1:0]                  ctl_spill_mask,
    output logic                                                long_any
);

  localparam bit Packing = CFG.packing;
  localparam int unsigned Queues = num_queues(CFG);
  localparam int unsigned QueueW = $clog2(Queues);
  localparam int unsigned StampW = LBS_TIMEOUT_W + 1;
  localparam logic [PACK_POS_W-1:0] CellBytes = PACK_POS_W'(LBS_PAYLOAD_BYTES);
  localparam logic [PACK_POS_W-1:0] ShortBytes = PACK_POS_W'(LBS_CIOQ_PAYLOAD_BYTES);
  localparam logic [PACK_FILL_W-1:0] ShortFill = PACK_FILL_W'(LBS_CIOQ_PAYLOAD_BYTES);
  localparam int unsigned RotW = $clog2(LBS_BEAT_BYTES);

  // Rotate a beat left by whole bytes, one mux level per bit of the amount
  function automatic logic [LBS_BEAT_W-1:0] rotate_bytes(logic [LBS_BEAT_W-1:0] data,
                                                         logic [RotW-1:0] amount);
    logic [LBS_BEAT_W-1:0] x;
    x = data;
    for (int s = 0; s < RotW; s++) begin
      if (amount[s]) x = (x << (8 * (1 << s))) | (x >> (LBS_BEAT_W - 8 * (1 << s)));
    end
    return x;
  endfunction

  // Op of this cycle: the registered op, or on a replay the beat of the merge stage, kept from
  // its own decision. A replayed flush becomes no op.
  pack_op_e eff_kind;
  logic [LBS_QUEUE_W-1:0] eff_qid;
  pack_beat_t eff_beat;
  pack_beat_t ctl_beat;
  logic [LBS_BEAT_W-1:0] ctl_raw;
  logic [RotW-1:0] rot_fill;
  logic step;

  always_comb begin
    eff_kind = op_kind;
    eff_qid  = op_qid;
    eff_beat = op_beat;
    if (replay) begin
      eff_kind = (ctl.kind == PACK_OP_BEAT) ? PACK_OP_BEAT : PACK_OP_NONE;
      eff_qid  = ctl.qid;
      eff_beat = ctl_beat;
    end
  end

  assign step = advance || replay;

  // Queue state of the op. A replay finds its queue empty, so the state is read at the
  // registered op's queue and only the writes follow the replay.
  logic [QueueW-1:0] op_q;
  logic [QueueW-1:0] read_q;
  logic [PACK_FILL_W-1:0] fill;
  logic [PACK_END_IDX_W-1:0] nends;
  logic open_starts;
  logic expired;
  logic op_beat_valid;
  logic op_flush_valid;

  // Packet streaming through the working register
  logic busy;
  logic [QueueW-1:0] busy_q;
  logic work_live;
  logic [QueueW-1:0] work_q;

  // Beat arithmetic
  logic [PACK_FILL_W-1:0] op_full_at;
  logic [PACK_FILL_W-1:0] ctl_full_at;
  logic [PACK_FILL_W-1:0] full_at;
  logic [PACK_POS_W-1:0] end_pos;
  logic [PACK_SPILL_W-1:0] spill_bytes;
  logic full;
  logic spill;
  logic end_here;
  logic end_spill;
  logic [2:0] ends_here;
  logic close_early;
  logic complete;
  logic spill_close;
  logic keep_open;
  logic [PACK_FILL_W-1:0] fill_next;
  logic [PACK_END_IDX_W-1:0] nends_next;
  logic short_cell;
  logic [PACK_POS_W-1:0] cap;
  logic long_cell;
  logic at_cap;
  logic long_next;
  logic open_new;
  logic state_write;
  pack_base_e base;
  pack_ctl_t ctl_next;

  assign op_q   = eff_qid[QueueW-1:0];
  assign read_q = op_qid[QueueW-1:0];

  if (QueueW < LBS_QUEUE_W) begin : g_qid_pad
    logic unused_qid;
    assign unused_qid = ^{
        eff_qid[LBS_QUEUE_W-1:QueueW],
        op_qid[LBS_QUEUE_W-1:QueueW],
        op_qid_next[LBS_QUEUE_W-1:QueueW]
    };
  end
  assign op_beat_valid = (eff_kind == PACK_OP_BEAT);

  assign end_pos = PACK_POS_W'(fill) + PACK_POS_W'(eff_beat.nbytes);
  // The fill at which the beat reaches the end of the cell is taken a cycle ahead, so that
  // full and spill compare registers instead of waiting for end_pos
  assign full_at = replay ? ctl_full_at : op_full_at;
  assign full = (fill >= full_at);
  assign spill = (fill > full_at);

  // Short cells
  assign short_cell = eff_beat.short_cell;
  assign cap = short_cell ? ShortBytes : CellBytes;
  assign at_cap = short_cell && (fill >= ShortFill);
  assign long_cell = short_cell && (fill > ShortFill);

  // A long cell closes as it is and the whole beat moves to the next cell, from byte 0
  assign spill_bytes = long_cell ? PACK_SPILL_W'(eff_beat.nbytes) : PACK_SPILL_W'(end_pos - cap);
  assign end_here = eff_beat.last && !spill;
  assign end_spill = eff_beat.last && spill;
  assign ends_here = 3'(nends) + 3'(end_here);
  assign close_early = end_here && (ends_here == 3'(LBS_MAX_ENDS) || eff_beat.abort_end || !Packing);
  assign complete = full || close_early;
  assign spill_close = end_spill && (eff_beat.abort_end || !Packing);

  // Stands for fill_next != 0 on a beat, without waiting for the fill mux on the way into
  // work_live and writeback. A beat always carries a byte, so a cell left open is never empty.
  assign keep_open = !complete || (spill && !spill_close);

  always_comb begin
    if (!op_beat_valid) begin
      fill_next  = '0;
      nends_next = '0;
    end else if (!full) begin
      fill_next  = close_early ? '0 : PACK_FILL_W'(end_pos);
      nends_next = close_early ? '0 : PACK_END_IDX_W'(ends_here);
    end else if (spill && !spill_close) begin
      fill_next  = PACK_FILL_W'(spill_bytes);
      nends_next = PACK_END_IDX_W'(end_spill);
    end else begin
      fill_next  = '0;
      nends_next = '0;
    end
  end

  assign open_new  = op_beat_valid && (((fill == '0) && !complete) || (spill && !spill_close));

  // Stands for fill_next > 229, which only a beat that leaves its cell open can reach
  assign long_next = op_beat_valid && !full && !close_early && (end_pos > ShortBytes);

  // The open cell is in the working register when the last beat op left it there
  always_comb begin
    if (fill == '0) base = PACK_BASE_ZERO;
    else if (work_live && work_q == read_q) base = PACK_BASE_WORK;
    else base = PACK_BASE_RAM;
  end

  // A flush is checked again here because the scanner looked at the queue four cycles ago
  assign op_flush_valid = Packing && (eff_kind == PACK_OP_FLUSH) && (fill != '0) && expired &&
      !(busy && busy_q == op_q) && (flush_timeout != '0);

  assign state_write = step && (op_beat_valid || op_flush_valid);

  // Decision to the datapath
  always_comb begin
    ctl_next = '0;
    ctl_next.qid = LBS_QUEUE_W'(op_q);
    ctl_next.base = base;
    ctl_next.starts_pkt = eff_beat.first;
    ctl_next.fill = fill;
    ctl_next.end_pos = end_pos;
    ctl_next.end_idx = nends;
    ctl_next.open_starts = open_starts;
    if (op_beat_valid) begin
      ctl_next.kind = PACK_OP_BEAT;
      ctl_next.complete = complete;
      ctl_next.spill = spill;
      ctl_next.spill_close = spill_close;
      ctl_next.writeback = Packing && eff_beat.last && keep_open;
      ctl_next.end_here = end_here;
      ctl_next.end_spill = end_spill;
      ctl_next.abort_end = eff_beat.abort_end;
      ctl_next.close_ends = ends_here;
      ctl_next.short_cell = short_cell;
      ctl_next.long_close = long_cell;
      ctl_next.next_starts = eff_beat.first && at_cap;
      ctl_next.spill_bytes = spill_bytes;
      if (!full) ctl_next.close_bytes = LBS_BYTE_IDX_W'(end_pos);
      else if (long_cell) ctl_next.close_bytes = fill;
      else ctl_next.close_bytes = LBS_BYTE_IDX_W'(cap);
    end else if (op_flush_valid) begin
      ctl_next.kind = PACK_OP_FLUSH;
      ctl_next.close_bytes = fill;
      ctl_next.close_ends = 3'(nends);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl <= '0;
      ctl_beat <= '0;
      ctl_full_at <= CellBytes[PACK_FILL_W-1:0];
      busy <= 1'b0;
      busy_q <= '0;
      work_live <= 1'b0;
      work_q <= '0;
    end else if (step) begin
      ctl <= ctl_next;
      ctl_beat <= eff_beat;
      ctl_full_at <= full_at;
      if (op_beat_valid) begin
        busy <= !eff_beat.last;
        busy_q <= op_q;
        work_live <= keep_open;
        work_q <= op_q;
      end else if (op_flush_valid && work_q == op_q) begin
        work_live <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) op_full_at <= CellBytes[PACK_FILL_W-1:0];
    else if (advance) op_full_at <= op_full_at_next;
  end

  // Beat placement: byte i of the beat goes to cell byte fill + i, or to byte fill + i - cap of
  // the next cell, and both are byte (fill + i) mod 128 of the rotated beat. A beat behind a
  // long cell is not rotated and goes to byte i of the next cell.
  logic [LBS_PAYLOAD_BYTES-1:0] cell_mask;
  logic [LBS_BEAT_BYTES-1:0] spill_mask;

  always_comb begin
    for (int p = 0; p < LBS_PAYLOAD_BYTES; p++) begin
      cell_mask[p] = (PACK_POS_W'(p) >= PACK_POS_W'(fill)) && (PACK_POS_W'(p) < end_pos) &&
          (p < LBS_CIOQ_PAYLOAD_BYTES || !short_cell);
    end
    for (int p = 0; p < LBS_BEAT_BYTES; p++) begin
      if (long_cell) spill_mask[p] = (PACK_NBYTES_W'(p) < eff_beat.nbytes);
      else if (short_cell) spill_mask[p] = (PACK_POS_W'(p + LBS_CIOQ_PAYLOAD_BYTES) < end_pos);
      else spill_mask[p] = (PACK_POS_W'(p + LBS_PAYLOAD_BYTES) < end_pos);
    end
  end

  // A replayed beat starts at offset 0, so it takes the merge stage's beat as it arrived. The
  // replay selects after the rotator because its fan-out would not fit in front of it, and it
  // uses its own copy of the replay flag.
  logic step_rot;

  assign step_rot = advance || replay_rot;

  always_ff @(posedge clk) begin
    if (advance) ctl_raw <= op_data;
    if (step_rot) ctl_rot <= replay_rot ? ctl_raw : rotate_bytes(op_data, rot_fill);
    if (step) begin
      ctl_cell_mask  <= cell_mask;
      ctl_spill_mask <= spill_mask;
    end
  end

  if (Packing) begin : g_queues
    logic [Queues-1:0][PACK_FILL_W-1:0] fill_q;
    logic [Queues-1:0][PACK_END_IDX_W-1:0] nends_q;
    logic [Queues-1:0] starts_q;
    logic [Queues-1:0][StampW-1:0] stamp_q;
    logic [Queues-1:0] expired_q;
    logic [Queues-1:0] long_q;
    logic [StampW-1:0] now;

    // A new cell clears its queue's mark one cycle late, which takes the 256-way write enable
    // off the beat arithmetic. Both readers mask the mark in that cycle.
    logic clear_valid;
    logic [QueueW-1:0] clear_q;

    // Scanner: the queue state is read in one cycle and judged in the next
    logic [QueueW-1:0] scan_q;
    logic [QueueW-1:0] scan_next;
    logic [StampW-1:0] scan_stamp;
    logic [QueueW-1:0] visit_q;
    logic visit_live;
    logic visit_expired;
    logic [StampW-1:0] visit_age;
    logic [StampW-1:0] age_limit;
    logic scan_old;
    logic scan_cand;
    logic scan_skip;
    logic scan_issue;

    // The fill and end count of the op's queue are looked up a cycle ahead, when the op enters
    // its register, and a write to that queue in the same cycle is forwarded. This keeps the
    // 256-way read out of the cycle that decides the op and rotates its beat.
    logic [PACK_FILL_W-1:0] op_fill;
    logic [PACK_END_IDX_W-1:0] op_nends;
    logic [QueueW-1:0] next_q;

    // Copy of the low fill bits for the rotator. The attribute keeps synthesis from merging it
    // with op_fill, whose beat arithmetic would otherwise sit behind the rotator's select tree.
    (* dont_touch = "true" *) logic [RotW-1:0] op_rot;
    logic forward;

    // A short beat behind a long cell is not rotated. The mask is looked up with the fill, so
    // that the rotator's selects come straight from a register.
    logic op_long;
    logic next_short;
    logic next_long;
    logic [RotW-1:0] next_rot;

    assign next_q = advance ? op_qid_next[QueueW-1:0] : read_q;
    assign forward = state_write && (op_q == next_q);
    assign next_short = advance ? op_short_next : op_beat.short_cell;
    assign next_long = forward ? long_next : long_q[next_q];
    assign next_rot = forward ? fill_next[RotW-1:0] : fill_q[next_q][RotW-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        op_fill  <= '0;
        op_nends <= '0;
        op_rot   <= '0;
        op_long  <= 1'b0;
      end else begin
        op_fill  <= forward ? fill_next : fill_q[next_q];
        op_nends <= forward ? nends_next : nends_q[next_q];
        op_rot   <= next_rot & ~{RotW{next_short && next_long}};
        op_long  <= next_long;
      end
    end

    assign long_any = |long_q;

    assign fill = replay ? '0 : op_fill;
    assign rot_fill = op_rot;
    assign nends = replay ? '0 : op_nends;
    assign open_starts = starts_q[read_q];
    assign expired = expired_q[read_q] && !(clear_valid && clear_q == read_q);

    // A cell counts as old when its age reaches the timeout, or 2^16 cycles whatever the
    // timeout, so that the mark is set before the stamp difference wraps. The age was taken a
    // cycle earlier, hence the limit one below the timeout. A queue written in the read cycle is
    // left to the next round, because its stamp may be new.
    assign scan_old = visit_live && (visit_age[StampW-1] ||
                                     (flush_timeout != '0 && visit_age >= age_limit));
    assign scan_cand = (flush_timeout != '0) && visit_live && (visit_expired || scan_old);
    assign scan_skip = (skip_valid[0] && skip_qid[0][QueueW-1:0] == visit_q) ||
        (skip_valid[1] && skip_qid[1][QueueW-1:0] == visit_q) ||
        (op_beat_valid && op_q == visit_q) || (busy && busy_q == visit_q);
    assign scan_issue = scan_cand && !scan_skip && (!flush_req || advance);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_q <= '0;
        nends_q <= '0;
        expired_q <= '0;
        long_q <= '0;
        now <= '0;
        clear_valid <= 1'b0;
        clear_q <= '0;
        scan_q <= '0;
        scan_next <= QueueW'(1);
        scan_stamp <= '0;
        visit_q <= '0;
        visit_live <= 1'b0;
        visit_expired <= 1'b0;
        visit_age <= '0;
        age_limit <= '0;
        flush_req <= 1'b0;
        flush_qid <= '0;
      end else begin
        now <= now + 1'b1;
        scan_q <= scan_next;
        scan_next <= scan_next + 1'b1;

        // The stamp is read a cycle ahead of its age so that the 256-way read and the subtract
        // fall in different cycles. A stamp written in that cycle is forwarded.
        if (state_write && open_new && op_q == scan_next) scan_stamp <= now;
        else scan_stamp <= stamp_q[scan_next];

        visit_q <= scan_q;
        visit_live <= (fill_q[scan_q] != '0) && !(state_write && op_q == scan_q);
        visit_expired <= expired_q[scan_q] && !(clear_valid && clear_q == scan_q);
        visit_age <= now - scan_stamp;
        age_limit <= StampW'(flush_timeout) - 1'b1;

        if (scan_issue) begin
          flush_req <= 1'b1;
          flush_qid <= LBS_QUEUE_W'(visit_q);
        end else if (advance) begin
          flush_req <= 1'b0;
        end

        clear_valid <= state_write && open_new;
        clear_q <= op_q;

        // The clear goes after the scanner mark so that a new cell always ends unmarked
        if (scan_old) expired_q[visit_q] <= 1'b1;
        if (clear_valid) expired_q[clear_q] <= 1'b0;
        if (state_write) begin
          fill_q[op_q]  <= fill_next;
          nends_q[op_q] <= nends_next;
          long_q[op_q]  <= long_next;
        end
      end
    end

    // Kept here as well as in the RAM, so that a cell whose copy is lost can still be accounted
    always_ff @(posedge clk) begin
      if (state_write && open_new) begin
        stamp_q[op_q]  <= now;
        starts_q[op_q] <= eff_beat.first && (!spill || at_cap);
      end
    end

  end else begin : g_single
    // Every packet starts a new cell, so only the streaming packet has a fill
    logic [PACK_FILL_W-1:0] fill_cur;
    logic long_cur;

    assign fill = eff_beat.first ? '0 : fill_cur;
    assign rot_fill = (short_cell && !eff_beat.first && long_cur) ? '0 : fill[RotW-1:0];
    assign long_any = long_cur;
    assign nends = '0;
    assign open_starts = 1'b0;
    assign expired = 1'b0;
    assign flush_req = 1'b0;
    assign flush_qid = '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_cur <= '0;
        long_cur <= 1'b0;
      end else if (step && op_beat_valid) begin
        fill_cur <= fill_next;
        long_cur <= long_next;
      end
    end

    logic unused_single;
    assign unused_single = ^{
        skip_valid,
        skip_qid,
        flush_timeout,
        open_new,
        state_write,
        nends_next,
        op_qid_next,
        op_short_next
    };
  end

`ifndef SYNTHESIS
  // A streaming packet keeps its cell in the working register
  assert property (@(posedge clk) disable iff (!rst_n)
      op_beat_valid && !eff_beat.first |-> base != PACK_BASE_RAM);
  assert property (@(posedge clk) disable iff (!rst_n)
      op_beat_valid && !eff_beat.first |-> busy && busy_q == op_q);
  assert property (@(posedge clk) disable iff (!rst_n)
      op_beat_valid && eff_beat.first && !replay |-> !busy);
  // Only a beat that read the RAM is replayed, and it finds the queue empty
  assert property (@(posedge clk) disable iff (!rst_n)
      replay |-> !advance && ctl.kind != PACK_OP_NONE && ctl.base == PACK_BASE_RAM);
  assert property (@(posedge clk) disable iff (!rst_n)
      replay && op_beat_valid |-> eff_beat.first && base == PACK_BASE_ZERO);
  assert property (@(posedge clk) disable iff (!rst_n) replay_rot == replay);
  assert property (@(posedge clk) disable iff (!rst_n)
      op_beat_valid |-> eff_beat.nbytes != '0 && eff_beat.nbytes <= PACK_NBYTES_W'(LBS_BEAT_BYTES));
  assert property (@(posedge clk) disable iff (!rst_n)
      op_beat_valid || op_flush_valid |-> fill < PACK_FILL_W'(LBS_PAYLOAD_BYTES));
  // An open cell never holds a fourth end or an aborted end
  assert property (@(posedge clk) disable iff (!rst_n)
      state_write && fill_next != '0 |-> !(op_beat_valid && eff_beat.abort_end && !spill));
  assert property (@(posedge clk) disable iff (!rst_n) flush_req && !advance |=> flush_req);
  if (Packing) begin : g_lookup_check
    // The early lookups always match the queue state of the registered op and of the scanner
    assert property (@(posedge clk) disable iff (!rst_n)
        g_queues.op_fill == g_queues.fill_q[read_q] && g_queues.op_nends == g_queues.nends_q[read_q]);
    assert property (@(posedge clk) disable iff (!rst_n)
        g_queues.op_rot == ((op_beat.short_cell && g_queues.op_long) ? '0 :
                            g_queues.op_fill[RotW-1:0]));
    assert property (@(posedge clk) disable iff (!rst_n)
        g_queues.op_long == g_queues.long_q[read_q] &&
        g_queues.long_q[read_q] == (g_queues.fill_q[read_q] > ShortFill));
    assert property (@(posedge clk) disable iff (!rst_n)
        g_queues.scan_next == g_queues.scan_q + 1'b1);
    // The scanner never marks a queue whose mark is still to be cleared
    assert property (@(posedge clk) disable iff (!rst_n)
        g_queues.clear_valid && g_queues.scan_old |-> g_queues.visit_q != g_queues.clear_q);
    assert property (@(posedge clk) disable iff (!rst_n)
        g_queues.fill_q[g_queues.scan_q] != '0 |->
        g_queues.scan_stamp == g_queues.stamp_q[g_queues.scan_q]);
  end
  assert property (@(posedge clk) disable iff (!rst_n)
      op_beat_valid |-> keep_open == (fill_next != '0));
  assert property (@(posedge clk) disable iff (!rst_n)
      op_beat_valid |-> full == (end_pos >= cap) && spill == (end_pos > cap));
  assert property (@(posedge clk) disable iff (!rst_n)
      op_kind == PACK_OP_BEAT |-> op_full_at ==
      (op_beat.short_cell ? ShortFill : CellBytes[PACK_FILL_W-1:0]) - op_beat.nbytes);
  // Short cells: no open cell grows past 229 bytes, and the long flag follows the fill
  assert property (@(posedge clk) disable iff (!rst_n)
      op_beat_valid |-> long_next == (fill_next > ShortFill));
  assert property (@(posedge clk) disable iff (!rst_n)
      op_beat_valid && short_cell |-> fill_next <= ShortFill);
  assert property (@(posedge clk) disable iff (!rst_n)
      long_cell |-> full && spill && !end_here && !close_early);
  if (!Packing) begin : g_single_check
    assert property (@(posedge clk) disable iff (!rst_n)
        op_beat_valid && eff_beat.last |-> fill_next == '0);
  end
`endif

endmodule
