// Proof harness of the virtual output queues
module lbs_voq_formal
  import lbs_pkg::*;
  import lbs_formal_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_FORMAL_VOQ,
    localparam int unsigned PtrW = cell_ptr_bits(CFG)
) (
    input logic clk,

    // Held constant after the first cycle
    input logic [PtrW-1:0] track_ptr,

    input logic                            enq_valid,
    input logic          [LBS_QUEUE_W-1:0] enq_qid_in,
    input logic          [            2:0] enq_nends_in,
    input logic          [            1:0] enq_tag_in,
    input logic                            deq_valid,
    input lbs_deq_req_t                    deq,
    input logic                            cbuf_req_valid,
    input lbs_cbuf_req_t                   cbuf_req,
    input logic                            flush_in,
    input logic          [ LBS_NODE_W-1:0] flush_dst_in,
    // The transmitter may hold off any skip
    input logic                            flush_skip_ready,
    input logic                            trunc_skip_ready
);

  localparam int unsigned N = CFG.nodes;
  localparam int unsigned Cells = CFG.voq_cells;
  localparam int unsigned Queues = num_queues(CFG);
  localparam int unsigned ClassW = (CFG.classes > 1) ? $clog2(CFG.classes) : 0;
  localparam int unsigned QueueW = $clog2(Queues);

  // Reset in the first cycle, free constant from then on
  logic            rst_n = 1'b0;
  logic [PtrW-1:0] track_ptr_q;

  always_ff @(posedge clk) begin
    rst_n       <= 1'b1;
    track_ptr_q <= track_ptr;
  end

  always_comb begin
    if (rst_n) assume (track_ptr == track_ptr_q);
  end

  // Unit
  lbs_enq_req_t                                        enq;
  lbs_ctrl_t                                           ctrl;
  logic                                                init_done;
  logic                                                enq_ready;
  logic          [         Queues-1:0]                 queue_over;
  logic                                                free_low;
  logic          [         Queues-1:0]                 queue_nonempty;
  logic                                                deq_rsp_valid;
  lbs_deq_rsp_t                                        deq_rsp;
  logic                                                cbuf_rsp_valid;
  lbs_cbuf_rsp_t                                       cbuf_rsp;
  logic                                                flush_skip_valid;
  logic          [     LBS_NODE_W-1:0]                 flush_skip_dst;
  logic          [LBS_MAX_CLASSES-1:0][ LBS_SEQ_W-1:0] flush_skip_cells;
  logic          [LBS_MAX_CLASSES-1:0][LBS_ENDS_W-1:0] flush_skip_ends;
  logic                                                trunc_skip_valid;
  logic          [    LBS_QUEUE_W-1:0]                 trunc_skip_queue;
  logic          [      LBS_SEQ_W-1:0]                 trunc_skip_cells;
  logic          [     LBS_ENDS_W-1:0]                 trunc_skip_ends;
  logic          [ LBS_CELL_CNT_W-1:0]                 free_count;
  lbs_voq_ev_t                                         ev;

  always_comb begin
    ctrl               = '0;
    ctrl.voq_flush     = flush_in;
    ctrl.voq_flush_dst = flush_dst_in;
  end

  lbs_voq #(
      .CFG(CFG)
  ) u_voq (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl            (ctrl),
      .init_done       (init_done),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq             (enq),
      .queue_over      (queue_over),
      .free_low        (free_low),
      .queue_nonempty  (queue_nonempty),
      .deq_valid       (deq_valid),
      .deq             (deq),
      .deq_rsp_valid   (deq_rsp_valid),
      .deq_rsp         (deq_rsp),
      .cbuf_req_valid  (cbuf_req_valid),
      .cbuf_req        (cbuf_req),
      .cbuf_rsp_valid  (cbuf_rsp_valid),
      .cbuf_rsp        (cbuf_rsp),
      .flush_skip_valid(flush_skip_valid),
      .flush_skip_dst  (flush_skip_dst),
      .flush_skip_cells(flush_skip_cells),
      .flush_skip_ends (flush_skip_ends),
      .flush_skip_ready(flush_skip_ready),
      .trunc_skip_valid(trunc_skip_valid),
      .trunc_skip_queue(trunc_skip_queue),
      .trunc_skip_cells(trunc_skip_cells),
      .trunc_skip_ends (trunc_skip_ends),
      .trunc_skip_ready(trunc_skip_ready),
      .free_count      (free_count),
      .ev              (ev)
  );

  // Packer: an offer holds until it is taken
  logic         enq_wait_q = 1'b0;
  lbs_enq_req_t enq_q;

  always_ff @(posedge clk) begin
    enq_wait_q <= rst_n && enq_valid && !enq_ready;
    enq_q      <= enq;
  end

  always_comb begin
    enq            = '0;
    enq.qid        = enq_qid_in;
    enq.desc.nends = enq_nends_in;
    enq.payload    = LBS_PAYLOAD_W'(enq_tag_in);
    if (enq_valid) begin
      assume (32'(enq.qid[LBS_CLASS_W+:LBS_NODE_W]) < N);
      assume (enq.desc.nends <= 3'(LBS_MAX_ENDS));
    end
    if (enq_wait_q) assume (enq_valid && (enq == enq_q));
  end

  // Slot selector: a request every other cycle at most, to a queue shown non-empty
  logic              deq_last_q = 1'b0;
  logic [QueueW-1:0] deq_queue;

  always_ff @(posedge clk) deq_last_q <= deq_valid;

  always_comb begin
    deq_queue = QueueW'((QueueW'(deq.qid[LBS_CLASS_W+:LBS_NODE_W]) << ClassW) |
        QueueW'(deq.qid[LBS_CLASS_W-1:0] & LBS_CLASS_W'(CFG.classes - 1)));
    if (deq_valid) begin
      assume (rst_n && !deq_last_q);
      assume (32'(deq.qid[LBS_CLASS_W+:LBS_NODE_W]) < N);
      assume (queue_nonempty[deq_queue]);
    end
  end

  // Transmitter: pointers it holds
  logic [Cells-1:0] held = '0;
  logic             req_last_q = 1'b0;

  always_ff @(posedge clk) begin
    for (int p = 0; p < Cells; p++) begin
      if (deq_rsp_valid && deq_rsp.ok && (deq_rsp.ptr[PtrW-1:0] == PtrW'(p))) held[p] <= 1'b1;
      else if (cbuf_req_valid && cbuf_req.free && (cbuf_req.ptr[PtrW-1:0] == PtrW'(p))) begin
        held[p] <= 1'b0;
      end
    end
    req_last_q <= cbuf_req_valid;
  end

  always_comb begin
    if (cbuf_req_valid) begin
      assume (!req_last_q);
      assume (cbuf_req.read || cbuf_req.free);
      assume (cbuf_req.ptr[LBS_PTR_W-1:PtrW] == '0);
      assume (held[cbuf_req.ptr[PtrW-1:0]]);
    end
    if (flush_in) assume (init_done && (32'(flush_dst_in) < N));
  end

  // Properties
  logic reclaim_idle;

  assign reclaim_idle = !u_voq.flush_busy && (u_voq.u_reclaim.count_q == '0) &&
      (u_voq.u_reclaim.push_count == '0) && (u_voq.u_reclaim.inflight_q == '0);

  lbs_voq_props #(
      .CFG      (CFG),
      .TRACK_ALL(1'b0)
  ) u_props (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq             (enq),
      .queue_nonempty  (queue_nonempty),
      .deq_valid       (deq_valid),
      .deq             (deq),
      .deq_rsp_valid   (deq_rsp_valid),
      .deq_rsp         (deq_rsp),
      .cbuf_req_valid  (cbuf_req_valid),
      .cbuf_req        (cbuf_req),
      .cbuf_rsp_valid  (cbuf_rsp_valid),
      .cbuf_rsp        (cbuf_rsp),
      .flush_skip_valid(flush_skip_valid),
      .flush_skip_cells(flush_skip_cells),
      .flush_skip_ends (flush_skip_ends),
      .free_count      (free_count),
      .ev              (ev),
      .alloc_ptr       (u_voq.alloc_ptr),
      .detach          (u_voq.u_flush.detach_q),
      .detach_dst      (u_voq.detach_dst),
      .reclaim_push    (u_voq.reclaim_push_valid && u_voq.reclaim_push_ready),
      .reclaim_ptr     (u_voq.reclaim_push_ptr),
      .reclaim_idle    (reclaim_idle),
      .flush_busy      (u_voq.flush_busy),
      .track_ptr       (track_ptr)
  );

  // Reachability of the cases the properties speak about
  c_taken :
  cover property (@(posedge clk) u_props.gen_track[0].taken);
  c_read_back :
  cover property (@(posedge clk) u_props.gen_track[0].read_back);
  c_flushed :
  cover property (@(posedge clk) u_props.gen_track[0].removed);
  c_reclaimed :
  cover property (@(posedge clk) u_props.gen_track[0].pushed);

endmodule
