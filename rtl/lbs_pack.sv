// Host ingress packer. Packets from the AXI4-Stream port are admitted or dropped whole at
// their first beat, cut at the length limit, and packed back to back into the 240-byte
// payloads of their queue ({destination, class}); closed cells go to the VOQ one per cycle.
// While cioq_req is set the cells close at 229 bytes, leaving room for a request block.
// The pipeline runs register, packet checks, queue state with rotation, and merge, so a cell
// closed by the beat accepted in cycle c is offered to the VOQ in cycle c + 4 when nothing
// stalls.
module lbs_pack
  import lbs_pkg::*;
  import lbs_pack_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter type enq_req_t = lbs_enq_req_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  lbs_ctrl_t                          ctrl,
    input  logic                               cioq_req,
    input  logic         [     LBS_BEAT_W-1:0] s_axis_tdata,
    input  logic         [     LBS_KEEP_W-1:0] s_axis_tkeep,
    input  logic                               s_axis_tlast,
    input  logic         [ LBS_TUSER_IN_W-1:0] s_axis_tuser,
    input  logic                               s_axis_tvalid,
    output logic                               s_axis_tready,
    input  logic                               port_open,
    input  logic         [num_queues(CFG)-1:0] queue_over,
    input  logic                               free_low,
    output logic                               enq_valid,
    input  logic                               enq_ready,
    output enq_req_t                           enq,
    output lbs_pack_ev_t                       ev,
    output logic                               long_open
);

  localparam int unsigned Queues = num_queues(CFG);
  localparam int unsigned QueueW = $clog2(Queues);
  localparam int unsigned ClassShift = (CFG.classes > 1) ? LBS_CLASS_W : 0;
  localparam int unsigned KeepIdxW = $clog2(LBS_KEEP_W);
  localparam logic [LBS_PKT_LEN_W-1:0] BuildLimit = LBS_PKT_LEN_W'(CFG.max_packet);

  // Index of the one set bit
  function automatic logic [KeepIdxW-1:0] onehot_index(logic [LBS_KEEP_W-1:0] onehot);
    logic [KeepIdxW-1:0] idx;
    idx = '0;
    for (int i = 0; i < LBS_KEEP_W; i++) begin
      if (onehot[i]) idx = idx | KeepIdxW'(i);
    end
    return idx;
  endfunction

  // Only the flush timeout and the length limit are used here
  logic unused_ctrl;
  assign unused_ctrl = ^ctrl;

  logic advance;
  logic ready_en;
  logic flush_req;
  logic [LBS_QUEUE_W-1:0] flush_qid;
  logic accept;
  logic short_cells;

  // ---------------------------------------------------------------------------------------------
  // Ingress register
  // ---------------------------------------------------------------------------------------------

  // A flush takes the cycle in which tready is held low for it
  logic in_beat;
  logic in_flush;
  logic [LBS_QUEUE_W-1:0] in_flush_qid;
  logic [LBS_BEAT_W-1:0] in_data;
  logic [LBS_KEEP_W-1:0] in_keep;
  logic in_last;
  logic [LBS_TUSER_IN_W-1:0] in_user;

  // The node closes the port through tready alone. Masking tvalid instead would withdraw a beat
  // that was offered and stalled just before isolation.
  assign s_axis_tready = ready_en && advance && !flush_req && port_open;
  assign accept = s_axis_tvalid && s_axis_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_en <= 1'b0;
      in_beat <= 1'b0;
      in_flush <= 1'b0;
      in_flush_qid <= '0;
    end else begin
      ready_en <= 1'b1;
      if (advance) begin
        in_beat <= accept;
        in_flush <= flush_req;
        in_flush_qid <= flush_qid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      in_data <= s_axis_tdata;
      in_keep <= s_axis_tkeep;
      in_last <= s_axis_tlast;
      in_user <= s_axis_tuser;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Packet checks
  // ---------------------------------------------------------------------------------------------

  // Packet state
  logic pkt_busy;
  logic pkt_pass;
  logic [LBS_QUEUE_W-1:0] pkt_qid;
  logic [LBS_PKT_LEN_W-1:0] pkt_len;
  logic [LBS_PKT_LEN_W-1:0] pkt_limit;

  // Keep decode
  logic keep_contig;
  logic keep_full;
  logic keep_bad;
  logic [KeepIdxW-1:0] keep_top;
  logic [PACK_NBYTES_W-1:0] keep_bytes;

  // Admission
  logic [LBS_NODE_W-1:0] user_dst;
  logic [LBS_CLASS_W-1:0] user_cls;
  logic [LBS_QUEUE_W-1:0] user_qid;
  logic dst_bad;
  logic first;
  logic drop_malformed;
  logic drop_thresh;
  logic drop_reserve;
  logic admit;
  logic pass;

  // Length
  logic [LBS_PKT_LEN_W-1:0] len_before;
  logic [LBS_PKT_LEN_W-1:0] limit_cfg;
  logic [LBS_PKT_LEN_W-1:0] limit;
  logic [LBS_PKT_LEN_W:0] len_sum;
  logic cut_broken;
  logic cut_oversize;

  pack_op_e op_kind;
  logic [LBS_QUEUE_W-1:0] op_qid;
  logic [LBS_QUEUE_W-1:0] op_qid_next;
  pack_beat_t op_beat;
  logic [LBS_BEAT_W-1:0] op_data;
  pack_beat_t beat_next;

  assign keep_contig = in_keep[0] && (&(in_keep[LBS_KEEP_W-2:0] | ~in_keep[LBS_KEEP_W-1:1]));
  assign keep_full = &in_keep;
  assign keep_bad = !keep_contig || (!in_last && !keep_full);
  assign keep_top = onehot_index(in_keep & ~(in_keep >> 1));
  assign keep_bytes = PACK_NBYTES_W'(keep_top) + 1'b1;

  assign user_dst = in_user[LBS_NODE_W-1:0];
  assign user_cls = (CFG.classes > 1) ? in_user[LBS_TUSER_IN_W-1-:LBS_CLASS_W] : '0;
  assign user_qid = (LBS_QUEUE_W'(user_dst) << ClassShift) | LBS_QUEUE_W'(user_cls);
  assign dst_bad = (int'(user_dst) >= int'(CFG.nodes));

  assign first = !pkt_busy;
  assign drop_malformed = keep_bad || dst_bad;
  assign drop_thresh = !drop_malformed && queue_over[user_qid[QueueW-1:0]];
  assign drop_reserve = !drop_malformed && !drop_thresh && free_low;
  assign admit = !drop_malformed && !drop_thresh && !drop_reserve;
  assign pass = first ? admit : pkt_pass;

  // A limit of zero or above the build's maximum means the build's maximum
  assign limit_cfg = (ctrl.max_pkt_bytes == '0 || ctrl.max_pkt_bytes > BuildLimit) ?
      BuildLimit : ctrl.max_pkt_bytes;
  assign limit = first ? limit_cfg : pkt_limit;
  assign len_before = first ? '0 : pkt_len;
  assign len_sum = (LBS_PKT_LEN_W + 1)'(len_before) + (LBS_PKT_LEN_W + 1)'(keep_bytes);

  // An accepted packet that breaks a rule later is ended at the breaking byte, flagged aborted:
  // byte 0 of a beat with a bad keep, or the first byte past the limit. The output discards
  // the packet, so the value of that byte does not matter.
  assign cut_broken = !first && pkt_pass && keep_bad;
  assign cut_oversize = pass && !cut_broken && (len_sum > (LBS_PKT_LEN_W + 1)'(limit));

  always_comb begin
    beat_next.first = first;
    beat_next.short_cell = short_cells;
    beat_next.last = in_last || cut_broken || cut_oversize;
    beat_next.abort_end = cut_broken || cut_oversize;
    if (cut_broken) beat_next.nbytes = PACK_NBYTES_W'(1);
    else if (cut_oversize) beat_next.nbytes = PACK_NBYTES_W'(limit - len_before) + 1'b1;
    else beat_next.nbytes = keep_bytes;
  end

  // Fill at which the beat reaches the end of a cell (240 or 229, less nbytes), formed beside
  // each byte count rather than after the selection so that it adds no subtract to the cut
  // decision
  logic [PACK_FILL_W-1:0] full_at_next;
  logic [PACK_FILL_W-1:0] last_byte;

  assign last_byte = short_cells ? PACK_FILL_W'(LBS_CIOQ_PAYLOAD_BYTES - 1) :
      PACK_FILL_W'(LBS_PAYLOAD_BYTES - 1);

  always_comb begin
    if (cut_broken) full_at_next = last_byte;
    else if (cut_oversize)
      full_at_next = last_byte - PACK_FILL_W'(limit) + PACK_FILL_W'(len_before);
    else full_at_next = last_byte - PACK_FILL_W'(keep_top);
  end

  always_comb begin
    if (in_flush) op_qid_next = in_flush_qid;
    else if (in_beat && pass) op_qid_next = first ? user_qid : pkt_qid;
    else op_qid_next = op_qid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_busy <= 1'b0;
      pkt_pass <= 1'b0;
      pkt_qid <= '0;
      pkt_len <= '0;
      pkt_limit <= '0;
      op_kind <= PACK_OP_NONE;
      op_qid <= '0;
      op_beat <= '0;
    end else if (advance) begin
      if (in_beat) begin
        pkt_busy  <= !in_last;
        pkt_pass  <= pass && !cut_broken && !cut_oversize;
        pkt_len   <= LBS_PKT_LEN_W'(len_sum);
        pkt_limit <= limit;
        if (first) pkt_qid <= user_qid;
      end
      op_qid <= op_qid_next;
      if (in_flush) op_kind <= PACK_OP_FLUSH;
      else if (in_beat && pass) op_kind <= PACK_OP_BEAT;
      else op_kind <= PACK_OP_NONE;
      op_beat <= beat_next;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) op_data <= in_data;
  end

  // ---------------------------------------------------------------------------------------------
  // Queue state and datapath
  // ---------------------------------------------------------------------------------------------

  pack_ctl_t ctl;
  logic [LBS_BEAT_W-1:0] ctl_rot;
  logic [LBS_PAYLOAD_BYTES-1:0] ctl_cell_mask;
  logic [LBS_BEAT_BYTES-1:0] ctl_spill_mask;
  logic read_valid;
  logic [LBS_QUEUE_W-1:0] read_qid;
  logic read_capture;
  logic replay;
  logic replay_rot;
  logic ev_sec;
  logic ev_ded;
  logic [1:0] skip_valid;
  logic [1:0][LBS_QUEUE_W-1:0] skip_qid;
  logic enq_flushed;
  logic long_any;
  logic long_queued;

  // The open cell is read for a packet's first beat and for a flush, two stages before the
  // merge, and captured when the op moves on to the merge stage.
  assign read_valid = in_flush || (in_beat && first);
  assign read_qid = in_flush ? in_flush_qid : user_qid;
  assign read_capture = (op_kind == PACK_OP_FLUSH) || (op_kind == PACK_OP_BEAT && op_beat.first);

  // The scanner leaves alone the queues of the packet being checked and of the next beat
  assign skip_valid = {in_beat, pkt_busy};
  assign skip_qid = {user_qid, pkt_qid};

  lbs_pack_ctl #(
      .CFG(CFG)
  ) u_ctl (
      .clk            (clk),
      .rst_n          (rst_n),
      .advance        (advance),
      .replay         (replay),
      .replay_rot     (replay_rot),
      .flush_timeout  (ctrl.flush_timeout),
      .op_kind        (op_kind),
      .op_qid         (op_qid),
      .op_qid_next    (op_qid_next),
      .op_beat        (op_beat),
      .op_short_next  (beat_next.short_cell),
      .op_full_at_next(full_at_next),
      .op_data        (op_data),
      .skip_valid     (skip_valid),
      .skip_qid       (skip_qid),
      .flush_req      (flush_req),
      .flush_qid      (flush_qid),
      .ctl            (ctl),
      .ctl_rot        (ctl_rot),
      .ctl_cell_mask  (ctl_cell_mask),
      .ctl_spill_mask (ctl_spill_mask),
      .long_any       (long_any)
  );

  lbs_pack_data #(
      .CFG      (CFG),
      .enq_req_t(enq_req_t)
  ) u_data (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl           (ctl),
      .read_valid    (read_valid),
      .read_qid      (read_qid),
      .read_capture  (read_capture),
      .ctl_rot       (ctl_rot),
      .ctl_cell_mask (ctl_cell_mask),
      .ctl_spill_mask(ctl_spill_mask),
      .advance       (advance),
      .replay        (replay),
      .replay_rot    (replay_rot),
      .enq_valid     (enq_valid),
      .enq_ready     (enq_ready),
      .enq           (enq),
      .enq_flushed   (enq_flushed),
      .ev_sec        (ev_sec),
      .ev_ded        (ev_ded),
      .long_queued   (long_queued)
  );

  // ---------------------------------------------------------------------------------------------
  // Short cells
  // ---------------------------------------------------------------------------------------------

  // A beat takes the rule in force when it enters the op register. long_open also stays set
  // while the request is low and while an op taken before it rose is still to be decided,
  // because either may still make a long cell.
  logic stale_op;

  assign stale_op = (op_kind == PACK_OP_BEAT) && !op_beat.short_cell;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_cells <= 1'b0;
      long_open   <= 1'b1;
    end else begin
      short_cells <= cioq_req;
      long_open   <= !short_cells || stale_op || long_any || long_queued;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev <= '0;
    end else begin
      ev.pkt_accepted <= advance && in_beat && first && admit;
      ev.drop_thresh <= advance && in_beat && first && drop_thresh;
      ev.drop_reserve <= advance && in_beat && first && drop_reserve;
      ev.malformed <= advance && in_beat && first && drop_malformed;
      ev.oversize <= advance && in_beat && (cut_oversize || cut_broken);
      ev.cell_closed <= enq_valid && enq_ready;
      ev.cell_flushed <= enq_valid && enq_ready && enq_flushed;
      ev.sec <= ev_sec;
      ev.ded <= ev_ded;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !(in_beat && in_flush));
  assert property (@(posedge clk) disable iff (!rst_n) !ready_en |-> !s_axis_tready);
  assert property (@(posedge clk) disable iff (!rst_n) !port_open |-> !s_axis_tready);
  assert property (@(posedge clk) disable iff (!rst_n)
      pkt_busy && pkt_pass |-> pkt_len <= pkt_limit);
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid);
`endif

endmodule
