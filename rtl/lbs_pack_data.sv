// Merge stage of the packer. The rotated beat is merged into the open cell taken from zero,
// the working register or the partial-cell RAM, and a closed cell waits for the VOQ in a
// two-entry FIFO. Bytes that run past the cell end start the next cell of the same queue in the
// working register, and an open cell goes back to the RAM at its packet's last beat. The RAM is
// read two stages ahead and its word is corrected as it is captured; an open cell with an
// uncorrectable error is replaced by one aborted one-byte cell per packet end it held, and the
// beat that found it is then decided again as the first beat of an empty queue.
module lbs_pack_data
  import lbs_pkg::*;
  import lbs_pack_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter type enq_req_t = lbs_enq_req_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              read_valid,
    input  logic      [      LBS_QUEUE_W-1:0] read_qid,
    input  logic                              read_capture,
    input  pack_ctl_t                         ctl,
    input  logic      [       LBS_BEAT_W-1:0] ctl_rot,
    input  logic      [LBS_PAYLOAD_BYTES-1:0] ctl_cell_mask,
    input  logic      [   LBS_BEAT_BYTES-1:0] ctl_spill_mask,
    output logic                              advance,
    output logic                              replay,
    output logic                              replay_rot,
    output logic                              enq_valid,
    input  logic                              enq_ready,
    output enq_req_t                          enq,
    output logic                              enq_flushed,
    output logic                              ev_sec,
    output logic                              ev_ded,
    output logic                              long_queued
);

  localparam bit Packing = CFG.packing;
  localparam int unsigned Queues = num_queues(CFG);
  localparam int unsigned QueueW = $clog2(Queues);
  localparam int unsigned CellBytes = LBS_PAYLOAD_BYTES;
  localparam int unsigned ShortBytes = LBS_CIOQ_PAYLOAD_BYTES;
  localparam int unsigned BeatBytes = LBS_BEAT_BYTES;
  localparam int unsigned OpenW = $bits(pack_open_desc_t) + LBS_PAYLOAD_W;
  localparam int unsigned CodeW = CFG.secded ? OpenW + secded_check_bits(OpenW) : OpenW;
  localparam logic [LBS_BYTE_IDX_W-1:0] NoEnd = LBS_NO_END;

  typedef logic [LBS_PAYLOAD_W-1:0] payload_t;

  // Queues are numbered densely inside the packer; the VOQ takes {destination, class}, with
  // class 0 in a one-class build.
  function automatic logic [LBS_QUEUE_W-1:0] voq_qid(logic [LBS_QUEUE_W-1:0] qid);
    return (CFG.classes > 1) ? qid : (qid << LBS_CLASS_W);
  endfunction

  // The merge works on the registered decision of the queue-state stage
  pack_ctl_t dat;
  logic [LBS_BEAT_W-1:0] dat_rot;
  logic [CellBytes-1:0] dat_cell_mask;
  logic [BeatBytes-1:0] dat_spill_mask;

  assign dat = ctl;
  assign dat_rot = ctl_rot;
  assign dat_cell_mask = ctl_cell_mask;
  assign dat_spill_mask = ctl_spill_mask;

  // ---------------------------------------------------------------------------------------------
  // Partial-cell RAM
  // ---------------------------------------------------------------------------------------------

  logic ram_we;
  logic [OpenW-1:0] ram_wdata;
  logic [OpenW-1:0] ram_fixed;
  logic ram_sec;
  logic ram_ded;
  logic use_ram;
  payload_t work_data;
  pack_open_desc_t work_desc;
  payload_t work_data_next;
  pack_open_desc_t work_desc_next;

  assign ram_we = advance && (dat.kind == PACK_OP_BEAT) && dat.writeback;
  assign ram_wdata = {work_desc_next, work_data_next};
  assign use_ram = (dat.kind != PACK_OP_NONE) && (dat.base == PACK_BASE_RAM);

  // The offset is used by the rotation stage only
  logic unused_fill;
  assign unused_fill = ^dat.fill;

  if (Packing) begin : g_ram
    logic ram_re;
    logic [CodeW-1:0] ram_wcode;
    logic [CodeW-1:0] ram_rcode;
    logic [CodeW-1:0] fresh_code;
    logic [OpenW-1:0] fresh_data;
    logic [CodeW-1:0] written_q;
    logic [OpenW-1:0] fixed_q;
    logic bypass_q;
    logic fresh_sec;
    logic fresh_ded;
    logic sec_q;
    logic ded_q;

    // The read is made when the op leaves the ingress stage, and the read data holds while the
    // pipeline stands still. A write in the cycle of the read is not in the read data, so that
    // word is kept aside. Later writes to the queue are covered by the working register.
    assign ram_re = advance && read_valid;

    lbs_ram_1r1w #(
        .DEPTH    (Queues),
        .WIDTH    (CodeW),
        .LATE_ADDR(1'b1)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (ram_re),
        .raddr(read_qid[QueueW-1:0]),
        .rdata(ram_rcode),
        .we   (ram_we),
        .waddr(dat.qid[QueueW-1:0]),
        .wdata(ram_wcode)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) bypass_q <= 1'b0;
      else if (ram_re) bypass_q <= ram_we && (dat.qid[QueueW-1:0] == read_qid[QueueW-1:0]);
    end

    always_ff @(posedge clk) begin
      if (ram_re && ram_we) written_q <= ram_wcode;
    end

    assign fresh_code = bypass_q ? written_q : ram_rcode;

    // The word is corrected on its way into the capture register, so that the merge and the
    // encoder of the write-back word share the next cycle alone
    always_ff @(posedge clk) begin
      if (advance && read_capture) begin
        fixed_q <= fresh_data;
        sec_q   <= fresh_sec;
        ded_q   <= fresh_ded;
      end
    end

    assign ram_fixed = fixed_q;

    if (CFG.secded) begin : g_secded
      lbs_secded_enc #(
          .DATA_W(OpenW)
      ) u_enc (
          .data(ram_wdata),
          .code(ram_wcode)
      );

      lbs_secded_dec #(
          .DATA_W(OpenW)
      ) u_dec (
          .code      (fresh_code),
          .data      (fresh_data),
          .single_err(fresh_sec),
          .double_err(fresh_ded)
      );
    end else begin : g_plain
      assign ram_wcode  = ram_wdata;
      assign fresh_data = fresh_code;
      assign fresh_sec  = 1'b0;
      assign fresh_ded  = 1'b0;
    end

    assign ram_sec = use_ram && sec_q;
    assign ram_ded = use_ram && ded_q;
  end else begin : g_no_ram
    assign ram_fixed = '0;
    assign ram_sec   = 1'b0;
    assign ram_ded   = 1'b0;
    logic unused_ram;
    assign unused_ram = ^{ram_we, ram_wdata, read_valid, read_qid, read_capture, use_ram};
  end

  // ---------------------------------------------------------------------------------------------
  // Merge
  // ---------------------------------------------------------------------------------------------

  payload_t base_data;
  pack_open_desc_t base_desc;
  payload_t merged;
  payload_t spill_data;
  pack_open_desc_t merged_desc;
  lbs_desc_t close_desc;
  lbs_desc_t flush_desc;
  lbs_desc_t spill_desc;
  logic [LBS_BYTE_IDX_W-1:0] end_val;
  logic [LBS_BYTE_IDX_W-1:0] spill_end_val;
  logic emit;

  always_comb begin
    unique case (dat.base)
      PACK_BASE_WORK: begin
        base_data = work_data;
        base_desc = work_desc;
      end
      PACK_BASE_RAM: begin
        {base_desc, base_data} = ram_fixed;
      end
      default: begin
        base_data = '0;
        base_desc.starts_pkt = dat.starts_pkt;
        base_desc.end_off = {PACK_OPEN_ENDS{NoEnd}};
      end
    endcase
  end

  always_comb begin
    for (int p = 0; p < CellBytes; p++) begin
      merged[8*p+:8] = dat_cell_mask[p] ? dat_rot[8*(p%BeatBytes)+:8] : base_data[8*p+:8];
    end
    // Cell byte p of the next cell is byte p + 240 of the shifted beat, p + 229 for a short
    // cell, and byte p of the beat behind a long cell, which is not shifted
    spill_data = '0;
    for (int p = 0; p < BeatBytes; p++) begin
      if (!dat_spill_mask[p]) spill_data[8*p+:8] = 8'h00;
      else if (dat.long_close) spill_data[8*p+:8] = dat_rot[8*p+:8];
      else if (dat.short_cell) spill_data[8*p+:8] = dat_rot[8*((p+ShortBytes)%BeatBytes)+:8];
      else spill_data[8*p+:8] = dat_rot[8*((p+CellBytes)%BeatBytes)+:8];
    end
  end

  assign end_val = LBS_BYTE_IDX_W'(dat.end_pos - 1'b1);
  assign spill_end_val = LBS_BYTE_IDX_W'(dat.spill_bytes) - 1'b1;

  always_comb begin
    merged_desc = base_desc;
    for (int i = 0; i < PACK_OPEN_ENDS; i++) begin
      if (dat.end_here && dat.end_idx == PACK_END_IDX_W'(i)) merged_desc.end_off[i] = end_val;
    end

    close_desc = '0;
    close_desc.valid_bytes = dat.close_bytes;
    close_desc.starts_pkt = base_desc.starts_pkt;
    close_desc.aborted = dat.abort_end && dat.end_here;
    close_desc.nends = dat.close_ends;
    for (int i = 0; i < LBS_MAX_ENDS; i++) begin
      close_desc.end_off[i] = (i < PACK_OPEN_ENDS) ? merged_desc.end_off[i] : NoEnd;
    end
    if (dat.end_here && dat.end_idx == PACK_END_IDX_W'(LBS_MAX_ENDS - 1)) begin
      close_desc.end_off[LBS_MAX_ENDS-1] = end_val;
    end

    flush_desc = close_desc;
    flush_desc.aborted = 1'b0;
    for (int i = 0; i < LBS_MAX_ENDS; i++) begin
      flush_desc.end_off[i] = (i < PACK_OPEN_ENDS) ? base_desc.end_off[i] : NoEnd;
    end

    spill_desc = '0;
    spill_desc.valid_bytes = LBS_BYTE_IDX_W'(dat.spill_bytes);
    spill_desc.starts_pkt = dat.next_starts;
    spill_desc.nends = 3'd1;
    spill_desc.aborted = dat.abort_end;
    spill_desc.end_off = {LBS_MAX_ENDS{NoEnd}};
    spill_desc.end_off[0] = spill_end_val;
  end

  // Next content of the working register
  always_comb begin
    work_data_next = merged;
    work_desc_next = merged_desc;
    if (dat.spill) begin
      work_data_next = spill_data;
      work_desc_next.starts_pkt = dat.next_starts;
      work_desc_next.end_off = {PACK_OPEN_ENDS{NoEnd}};
      if (dat.end_spill) work_desc_next.end_off[0] = spill_end_val;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && dat.kind == PACK_OP_BEAT) begin
      work_data <= work_data_next;
      work_desc <= work_desc_next;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------------------------

  // Closed cells wait for the VOQ in a two-entry FIFO. The pipeline moves on the FIFO's
  // registered room flag, so the VOQ's ready only steps the FIFO's read side and stays off the
  // merge and the RAM write. One entry keeps a cell per cycle going while the VOQ takes one, and
  // the second takes the cell that is already in the merge stage when the VOQ stops.
  typedef struct packed {
    enq_req_t req;
    logic     flushed;
  } out_cell_t;

  logic            out_push;
  logic            out_room;
  out_cell_t       out_cell;
  out_cell_t       out_head;
  logic      [1:0] out_count;

  lbs_fifo #(
      .T    (out_cell_t),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_room),
      .in_data  (out_cell),
      .out_valid(enq_valid),
      .out_ready(enq_ready),
      .out_data (out_head),
      .count    (out_count)
  );

  assign enq         = out_head.req;
  assign enq_flushed = out_head.flushed;

  // A beat whose spilled bytes close at once leaves a second cell in the working register.
  // It goes out in the next cycle with room while the pipeline stands still.
  logic pending;
  lbs_desc_t pending_desc;
  logic [LBS_QUEUE_W-1:0] pending_qid;

  // Repair of an open cell with an uncorrectable error. The first lost-end cell keeps the start
  // flag of the cell it replaces, so that a packet begun in an earlier cell ends there.
  logic out_free;
  logic repair;
  logic repair_start;
  logic repair_emit;
  logic [PACK_END_IDX_W-1:0] repair_left;
  lbs_desc_t lost_desc;

  assign out_free = out_room;
  assign repair_start = !repair && !pending && out_free && ram_ded;
  assign repair_emit = repair && (repair_left != '0) && out_free;

  // The replay follows the last replacement cell. It is a flop because it steers the queue
  // state, whose read-modify-write fills the cycle. The rotator's 1,024 selects take a copy of
  // it, so that the queue-state arithmetic does not start behind their buffer tree. The
  // attribute keeps synthesis from merging the two equal registers.
  (* dont_touch = "true" *) logic replay_rot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      repair <= 1'b0;
      repair_left <= '0;
      replay <= 1'b0;
      replay_rot_q <= 1'b0;
    end else if (repair_start) begin
      repair <= 1'b1;
      repair_left <= dat.end_idx - 1'b1;
      replay <= (dat.end_idx == PACK_END_IDX_W'(1));
      replay_rot_q <= (dat.end_idx == PACK_END_IDX_W'(1));
    end else if (repair_emit) begin
      repair_left <= repair_left - 1'b1;
      replay <= (repair_left == PACK_END_IDX_W'(1));
      replay_rot_q <= (repair_left == PACK_END_IDX_W'(1));
    end else if (replay) begin
      repair <= 1'b0;
      replay <= 1'b0;
      replay_rot_q <= 1'b0;
    end
  end

  assign replay_rot = replay_rot_q;

  always_comb begin
    lost_desc = '0;
    lost_desc.valid_bytes = LBS_BYTE_IDX_W'(1);
    lost_desc.starts_pkt = repair_start ? dat.open_starts : 1'b1;
    lost_desc.aborted = 1'b1;
    lost_desc.nends = 3'd1;
    lost_desc.end_off = {LBS_MAX_ENDS{NoEnd}};
    lost_desc.end_off[0] = '0;
  end

  assign emit = (dat.kind == PACK_OP_FLUSH) || (dat.kind == PACK_OP_BEAT && dat.complete);
  assign advance = out_free && !pending && !repair && !ram_ded;

  // Cell into the FIFO: the pending second cell, a replacement cell, or the cell the op closes
  assign out_push = (pending && out_free) || repair_start || repair_emit || (advance && emit);

  always_comb begin
    out_cell = '0;
    if (pending) begin
      out_cell.req.qid = voq_qid(pending_qid);
      out_cell.req.desc = pending_desc;
      out_cell.req.payload = work_data;
    end else if (repair || ram_ded) begin
      out_cell.req.qid  = voq_qid(dat.qid);
      out_cell.req.desc = lost_desc;
    end else if (dat.kind == PACK_OP_FLUSH) begin
      out_cell.req.qid = voq_qid(dat.qid);
      out_cell.req.desc = flush_desc;
      out_cell.req.payload = base_data;
      out_cell.flushed = 1'b1;
    end else begin
      out_cell.req.qid = voq_qid(dat.qid);
      out_cell.req.desc = close_desc;
      out_cell.req.payload = merged;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (pending) begin
      if (out_free) pending <= 1'b0;
    end else if (advance) begin
      pending <= (dat.kind == PACK_OP_BEAT) && dat.spill_close;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      pending_desc <= spill_desc;
      pending_qid  <= dat.qid;
    end
  end

  // One count per use of a corrected word, and one per repair
  assign ev_sec = advance && ram_sec;
  assign ev_ded = repair_start;

  // Long cells on their way to the VOQ: the one this op closes and those in the FIFO
  logic long_close_now;
  logic long_push;
  logic long_pop;
  logic [1:0] long_fifo;

  assign long_close_now = emit && (dat.close_bytes > LBS_BYTE_IDX_W'(ShortBytes));
  assign long_push = advance && long_close_now;
  assign long_pop = enq_valid && enq_ready && (enq.desc.valid_bytes > LBS_BYTE_IDX_W'(ShortBytes));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) long_fifo <= '0;
    else long_fifo <= long_fifo + 2'(long_push) - 2'(long_pop);
  end

  assign long_queued = long_close_now || (long_fifo != '0);

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && enq_valid && !enq_ready |=> enq_valid && $stable(
      enq
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid |-> enq.desc.valid_bytes != '0 &&
      enq.desc.valid_bytes <= LBS_BYTE_IDX_W'(LBS_PAYLOAD_BYTES) &&
      enq.desc.nends <= 3'(LBS_MAX_ENDS));
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid |-> 32'(enq.qid >> LBS_CLASS_W) < CFG.nodes &&
      32'(enq.qid[LBS_CLASS_W-1:0]) < CFG.classes);
  // The working register is the base only for the queue it holds, never over a pending cell
  assert property (@(posedge clk) disable iff (!rst_n)
      pending |-> dat.kind == PACK_OP_NONE || dat.base != PACK_BASE_WORK);
  assert property (@(posedge clk) disable iff (!rst_n) pending && out_free |=> !pending && enq_valid);
  // Output FIFO: nothing enters without room, a full FIFO holds the pipeline, and a cell that
  // enters an empty FIFO is offered in the next cycle
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_room);
  assert property (@(posedge clk) disable iff (!rst_n) out_count == 2'd2 |-> !advance && !out_push);
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_push && out_count == 2'd0 |=> enq_valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      dat.kind == PACK_OP_BEAT && dat.spill_close |-> dat.complete);
  // An open cell in the RAM always holds at least one packet end
  assert property (@(posedge clk) disable iff (!rst_n) repair_start |-> dat.end_idx != '0);
  assert property (@(posedge clk) disable iff (!rst_n) repair |-> !pending && !advance);
  assert property (@(posedge clk) disable iff (!rst_n) replay |-> repair && repair_left == '0);
  assert property (@(posedge clk) disable iff (!rst_n) long_fifo <= out_count);
  assert property (@(posedge clk) disable iff (!rst_n)
      dat.kind == PACK_OP_BEAT && dat.spill |-> dat.spill_bytes != '0 &&
      dat.spill_bytes <= PACK_SPILL_W'(BeatBytes));
`endif

endmodule
