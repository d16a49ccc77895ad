// Conservation and order of the cell pointers, bound to lbs_voq
// Only some fields of the unit's structs are read
/* verilator lint_off UNUSEDSIGNAL */
module lbs_voq_props
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter bit TRACK_ALL = 1'b1,
    localparam int unsigned Queues = num_queues(CFG),
    localparam int unsigned PtrW = cell_ptr_bits(CFG)
) (
    input logic clk,
    input logic rst_n,

    input logic init_done,

    input logic         enq_valid,
    input logic         enq_ready,
    input lbs_enq_req_t enq,

    input logic         [Queues-1:0] queue_nonempty,
    input logic                      deq_valid,
    input lbs_deq_req_t              deq,
    input logic                      deq_rsp_valid,
    input lbs_deq_rsp_t              deq_rsp,

    input logic          cbuf_req_valid,
    input lbs_cbuf_req_t cbuf_req,
    input logic          cbuf_rsp_valid,
    input lbs_cbuf_rsp_t cbuf_rsp,

    input logic                                       flush_skip_valid,
    input logic [LBS_MAX_CLASSES-1:0][ LBS_SEQ_W-1:0] flush_skip_cells,
    input logic [LBS_MAX_CLASSES-1:0][LBS_ENDS_W-1:0] flush_skip_ends,

    input logic        [LBS_CELL_CNT_W-1:0] free_count,
    input lbs_voq_ev_t                      ev,

    // Inside lbs_voq: the pointer taken by an enqueue, the flush detach, the cells going back to
    // the free rings, and a reclaim chain with nothing left on it
    input logic [             PtrW-1:0] alloc_ptr,
    input logic                         detach,
    input logic [$clog2(CFG.nodes)-1:0] detach_dst,
    input logic                         reclaim_push,
    input logic [             PtrW-1:0] reclaim_ptr,
    input logic                         reclaim_idle,
    input logic                         flush_busy,

    input logic [PtrW-1:0] track_ptr
);

  localparam int unsigned Cells = CFG.voq_cells;
  localparam int unsigned Classes = CFG.classes;
  localparam int unsigned NodeW = $clog2(CFG.nodes);
  localparam int unsigned ClassW = (Classes > 1) ? $clog2(Classes) : 0;
  localparam int unsigned QueueW = $clog2(Queues);
  localparam int unsigned OrdW = PtrW + 2;
  localparam int unsigned EndsW = 8;
  localparam int unsigned TotalW = PtrW + 8;
  // In simulation at most the first 1,024 pointers get a tracker, to keep large builds quick
  localparam int unsigned Trackers = !TRACK_ALL ? 1 : (Cells > 1024) ? 1024 : Cells;
  localparam int unsigned DataW = $bits(lbs_desc_t) + LBS_PAYLOAD_W;

  // A double error in a link or free-list pointer truncates a queue or a free ring, and the
  // counts are no longer exact after it, so every check stops there. A cell read with a double
  // error is only reported.
  logic fatal_q;
  logic live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fatal_q <= 1'b0;
    else if (ev.link_ded || ev.free_ded) fatal_q <= 1'b1;
  end

  assign live = rst_n && !fatal_q && !ev.link_ded && !ev.free_ded;

  typedef logic [QueueW-1:0] queue_t;
  typedef logic [OrdW-1:0] ord_t;
  typedef logic [EndsW-1:0] ends_t;

  typedef enum logic [1:0] {
    PTR_FREE     = 2'd0,
    PTR_QUEUED   = 2'd1,
    PTR_INFLIGHT = 2'd2,
    PTR_RECLAIM  = 2'd3
  } ptr_state_e;

  function automatic queue_t queue_of_id(logic [LBS_QUEUE_W-1:0] qid);
    logic [ LBS_NODE_W-1:0] dst;
    logic [LBS_CLASS_W-1:0] cls;
    dst = qid[LBS_CLASS_W+:LBS_NODE_W];
    cls = qid[LBS_CLASS_W-1:0];
    return queue_t'((QueueW'(dst) << ClassW) | QueueW'(cls & LBS_CLASS_W'(Classes - 1)));
  endfunction

  function automatic queue_t class_queue(logic [NodeW-1:0] dst, int c);
    return queue_t'((queue_t'(dst) << ClassW) | queue_t'(c));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference queue counts
  // ---------------------------------------------------------------------------------------------

  logic                enq_fire;
  queue_t              enq_queue;
  logic   [       2:0] enq_nends;
  logic                last_enq_q;
  queue_t              last_queue_q;
  logic   [       2:0] last_nends_q;

  // Dequest requests, answered two cycles later
  logic   [       1:0] req_pipe;
  queue_t [       1:0] req_queue_pipe;
  logic                rsp_ok;
  queue_t              rsp_queue;

  // Ordinals: cells appended and cells taken out, with their packet ends
  ord_t   [Queues-1:0] enq_ord;
  ord_t   [Queues-1:0] out_ord;
  ends_t  [Queues-1:0] enq_ends;
  ends_t  [Queues-1:0] out_ends;

  // Per queue after this cycle's dequeue response: the flush boundary and what a flush removes
  ord_t   [Queues-1:0] head_ord;
  ends_t  [Queues-1:0] head_ends;
  ord_t   [Queues-1:0] keep_ord;
  ends_t  [Queues-1:0] keep_ends;
  logic   [Queues-1:0] flushed;

  always_comb begin
    enq_fire  = enq_valid && enq_ready;
    enq_queue = queue_of_id(enq.qid);
    enq_nends = enq.desc.nends;
    rsp_ok    = deq_rsp_valid && deq_rsp.ok;
    rsp_queue = req_queue_pipe[1];

    for (int q = 0; q < Queues; q++) begin
      head_ord[q] = out_ord[q] + ord_t'(rsp_ok && (rsp_queue == queue_t'(q)));
      head_ends[q] = out_ends[q] + ((rsp_ok && (rsp_queue == queue_t'(q))) ?
          ends_t'(deq_rsp.nends) : '0);

      // A flush removes the cells appended two or more cycles before the detach
      keep_ord[q] = enq_ord[q] - ord_t'(last_enq_q && (last_queue_q == queue_t'(q)));
      keep_ends[q] = enq_ends[q] - ((last_enq_q && (last_queue_q == queue_t'(q))) ?
          ends_t'(last_nends_q) : '0);
      flushed[q] = detach && (NodeW'(q >> ClassW) == detach_dst);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_ord        <= '0;
      out_ord        <= '0;
      enq_ends       <= '0;
      out_ends       <= '0;
      last_enq_q     <= 1'b0;
      last_queue_q   <= '0;
      last_nends_q   <= '0;
      req_pipe       <= '0;
      req_queue_pipe <= '0;
    end else begin
      last_enq_q     <= enq_fire;
      last_queue_q   <= enq_queue;
      last_nends_q   <= enq_nends;
      req_pipe       <= {req_pipe[0], deq_valid};
      req_queue_pipe <= {req_queue_pipe[0], queue_of_id(deq.qid)};
      for (int q = 0; q < Queues; q++) begin
        if (enq_fire && (enq_queue == queue_t'(q))) begin
          enq_ord[q]  <= enq_ord[q] + 1'b1;
          enq_ends[q] <= enq_ends[q] + ends_t'(enq_nends);
        end
        out_ord[q]  <= flushed[q] ? keep_ord[q] : head_ord[q];
        out_ends[q] <= flushed[q] ? keep_ends[q] : head_ends[q];
      end
    end
  end

  // Removed cells and ends of the last detach, by class, for the flow skips a cycle later
  logic  [LBS_MAX_CLASSES-1:0][ LBS_SEQ_W-1:0] skip_cells_q;
  logic  [LBS_MAX_CLASSES-1:0][LBS_ENDS_W-1:0] skip_ends_q;
  logic                                        detach_q;
  ord_t                                        removed_total;
  logic  [         TotalW-1:0]                 flushed_total;
  logic  [         TotalW-1:0]                 pushed_total;

  // What a detach in this cycle removes from each class of its destination
  ord_t  [        Classes-1:0]                 class_cells;
  ends_t [        Classes-1:0]                 class_ends;

  always_comb begin
    for (int c = 0; c < Classes; c++) begin
      class_cells[c] = keep_ord[class_queue(detach_dst, c)] - head_ord[class_queue(detach_dst, c)];
      class_ends[c] = keep_ends[class_queue(detach_dst, c)] - head_ends[class_queue(detach_dst, c)];
    end
  end

  always_comb begin
    removed_total = '0;
    for (int q = 0; q < Queues; q++) begin
      if (flushed[q]) removed_total = removed_total + (keep_ord[q] - head_ord[q]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detach_q      <= 1'b0;
      skip_cells_q  <= '0;
      skip_ends_q   <= '0;
      flushed_total <= '0;
      pushed_total  <= '0;
    end else begin
      detach_q <= detach;
      if (detach) begin
        skip_cells_q <= '0;
        skip_ends_q  <= '0;
        for (int c = 0; c < Classes; c++) begin
          skip_cells_q[c] <= LBS_SEQ_W'(class_cells[c]);
          skip_ends_q[c]  <= LBS_ENDS_W'(class_ends[c]);
        end
      end
      flushed_total <= flushed_total + TotalW'(removed_total);
      pushed_total  <= pushed_total + TotalW'(reclaim_push);
    end
  end

  // Free count: every pointer not taken by an enqueue, or given back, shows two cycles later
  logic [TotalW-1:0] taken_total;
  logic [TotalW-1:0] freed_total;
  logic [TotalW-1:0] held_hist     [2];
  logic [       2:0] init_hist;
  logic              count_checked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_total <= '0;
      freed_total <= '0;
      held_hist   <= '{default: '0};
      init_hist   <= '0;
    end else begin
      taken_total <= taken_total + TotalW'(enq_fire);
      freed_total <= freed_total + TotalW'(cbuf_req_valid && cbuf_req.free) + TotalW'(reclaim_push);
      held_hist[0] <= taken_total + TotalW'(enq_fire) - freed_total -
          TotalW'(cbuf_req_valid && cbuf_req.free) - TotalW'(reclaim_push);
      held_hist[1] <= held_hist[0];
      init_hist <= {init_hist[1:0], init_done};
    end
  end

  assign count_checked = &init_hist;

  // A queue that holds a cell appended two or more cycles ago, with no dequeue of the queue in
  // flight, shows non-empty, so no queued cell is stranded. Cycles of a flush are left out.
  ord_t [Queues-1:0] enq_ord_hist[LBS_APPEND_LAT];
  logic [Queues-1:0] stranded;

  always_ff @(posedge clk) begin
    enq_ord_hist[0] <= enq_ord;
    for (int k = 1; k < LBS_APPEND_LAT; k++) enq_ord_hist[k] <= enq_ord_hist[k-1];
  end

  always_comb begin
    for (int q = 0; q < Queues; q++) begin
      ord_t visible;
      visible = enq_ord_hist[LBS_APPEND_LAT-1][q] - out_ord[q] -
          ord_t'(req_pipe[0] && (req_queue_pipe[0] == queue_t'(q))) -
          ord_t'(req_pipe[1] && (req_queue_pipe[1] == queue_t'(q)));
      stranded[q] = init_hist[LBS_APPEND_LAT] && !flush_busy && (visible != '0) &&
          !visible[OrdW-1] && !queue_nonempty[q];
    end
  end

`ifdef FORMAL
  a_nonempty :
  assert property (@(posedge clk) !live || (stranded == '0));
`else
  a_nonempty :
  assert property (@(posedge clk) disable iff (!live) stranded == '0);
`endif

`ifdef FORMAL
  a_free_count :
  assert property (@(posedge clk) !live || !count_checked ||
      (TotalW'(free_count) == TotalW'(Cells) - held_hist[1]));
  a_skip_cells :
  assert property (@(posedge clk) !live || !detach_q ||
      (flush_skip_valid && (flush_skip_cells == skip_cells_q) && (flush_skip_ends == skip_ends_q)));
  a_reclaim_complete :
  assert property (@(posedge clk)
      !live || !reclaim_idle || detach || (flushed_total == pushed_total));
`else
  a_free_count :
  assert property (@(posedge clk) disable iff (!live)
      count_checked |-> TotalW'(free_count) == TotalW'(Cells) - held_hist[1]);
  a_skip_cells :
  assert property (@(posedge clk) disable iff (!live)
      detach |=> flush_skip_valid && flush_skip_cells == skip_cells_q &&
      flush_skip_ends == skip_ends_q);
  a_reclaim_complete :
  assert property (@(posedge clk) disable iff (!live)
      reclaim_idle && !detach |-> flushed_total == pushed_total);
`endif

  // ---------------------------------------------------------------------------------------------
  // Pointer trackers
  // ---------------------------------------------------------------------------------------------

  // Cell reads, answered LBS_CBUF_RD_LAT cycles later
  logic [LBS_CBUF_RD_LAT-1:0]           read_pipe;
  logic [LBS_CBUF_RD_LAT-1:0][PtrW-1:0] read_ptr_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pipe     <= '0;
      read_ptr_pipe <= '0;
    end else begin
      read_pipe     <= {read_pipe[LBS_CBUF_RD_LAT-2:0], cbuf_req_valid && cbuf_req.read};
      read_ptr_pipe <= {read_ptr_pipe[LBS_CBUF_RD_LAT-2:0], cbuf_req.ptr[PtrW-1:0]};
    end
  end

  for (genvar i = 0; i < Trackers; i++) begin : gen_track
    logic       [ PtrW-1:0] ptr;
    ptr_state_e             state;
    queue_t                 queue;
    ord_t                   ord;
    logic       [DataW-1:0] data;

    assign ptr = TRACK_ALL ? PtrW'(i) : track_ptr;

    logic alloc;
    logic taken;
    logic head;
    logic skipped;
    logic removed;
    logic pushed;
    logic given_back;
    logic read_back;
    logic wrong_alloc;
    logic wrong_take;
    logic wrong_push;
    logic wrong_data;

    always_comb begin
      alloc = enq_fire && (alloc_ptr == ptr);
      taken = rsp_ok && (deq_rsp.ptr[PtrW-1:0] == ptr);
      head = (state == PTR_QUEUED) && (ord == out_ord[queue]);
      skipped = rsp_ok && !taken && head && (rsp_queue == queue);
      removed = (state == PTR_QUEUED) && flushed[queue] && !taken &&
          ((keep_ord[queue] - ord - 1'b1) < (keep_ord[queue] - head_ord[queue]));
      pushed = reclaim_push && (reclaim_ptr == ptr);
      given_back = cbuf_req_valid && cbuf_req.free && (cbuf_req.ptr[PtrW-1:0] == ptr);
      read_back = read_pipe[LBS_CBUF_RD_LAT-1] && (read_ptr_pipe[LBS_CBUF_RD_LAT-1] == ptr);

      wrong_alloc = alloc && (state != PTR_FREE);
      wrong_take = taken && !(head && (rsp_queue == queue));
      wrong_push = pushed && (state != PTR_RECLAIM);
      wrong_data = read_back && !(cbuf_rsp_valid &&
          (cbuf_rsp.ded || ({cbuf_rsp.desc, cbuf_rsp.payload} == data)));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state <= PTR_FREE;
        queue <= '0;
        ord   <= '0;
      end else begin
        if (alloc) begin
          state <= PTR_QUEUED;
          queue <= enq_queue;
          ord   <= enq_ord[enq_queue];
        end else if (taken) begin
          state <= given_back ? PTR_FREE : PTR_INFLIGHT;
        end else if (removed) begin
          state <= PTR_RECLAIM;
        end else if (pushed || given_back) begin
          state <= PTR_FREE;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc) data <= {enq.desc, enq.payload};
    end

`ifdef FORMAL
    a_alloc_free :
    assert property (@(posedge clk) !live || !wrong_alloc);
    a_deq_head :
    assert property (@(posedge clk) !live || !wrong_take);
    a_deq_in_order :
    assert property (@(posedge clk) !live || !skipped);
    a_push_reclaimed :
    assert property (@(posedge clk) !live || !wrong_push);
    a_cell_data :
    assert property (@(posedge clk) !live || !wrong_data);
`else
    a_alloc_free :
    assert property (@(posedge clk) disable iff (!live) alloc |-> state == PTR_FREE);
    a_deq_head :
    assert property (@(posedge clk) disable iff (!live)
        taken |-> state == PTR_QUEUED && rsp_queue == queue && ord == out_ord[queue]);
    a_deq_in_order :
    assert property (@(posedge clk) disable iff (!live)
        rsp_ok && rsp_queue == queue && head |-> taken);
    a_push_reclaimed :
    assert property (@(posedge clk) disable iff (!live) pushed |-> state == PTR_RECLAIM);
    a_cell_data :
    assert property (@(posedge clk) disable iff (!live)
        (cbuf_req_valid && cbuf_req.read && cbuf_req.ptr[PtrW-1:0] == ptr) |->
        ##LBS_CBUF_RD_LAT cbuf_rsp_valid &&
        (cbuf_rsp.ded || {cbuf_rsp.desc, cbuf_rsp.payload} == data));
`endif
  end

`ifndef FORMAL
  // Checks made, printed at the end so that a run shows the properties were exercised
  int unsigned checks = 0;

  always_ff @(posedge clk) begin
    if (rst_n && (rsp_ok || detach)) checks <= checks + 1;
  end

  final $display("SVA %m: %0d checks", checks);
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */

`ifndef FORMAL
bind lbs_voq lbs_voq_props #(
    .CFG(CFG)
) u_voq_props (
    .clk(clk),
    .rst_n(rst_n),
    .init_done(init_done),
    .enq_valid(enq_valid),
    .enq_ready(enq_ready),
    .enq(enq),
    .queue_nonempty(queue_nonempty),
    .deq_valid(deq_valid),
    .deq(deq),
    .deq_rsp_valid(deq_rsp_valid),
    .deq_rsp(deq_rsp),
    .cbuf_req_valid(cbuf_req_valid),
    .cbuf_req(cbuf_req),
    .cbuf_rsp_valid(cbuf_rsp_valid),
    .cbuf_rsp(cbuf_rsp),
    .flush_skip_valid(flush_skip_valid),
    .flush_skip_cells(flush_skip_cells),
    .flush_skip_ends(flush_skip_ends),
    .free_count(free_count),
    .ev(ev),
    .alloc_ptr(alloc_ptr),
    .detach(u_flush.detach_q),
    .detach_dst(detach_dst),
    .reclaim_push(reclaim_push_valid && reclaim_push_ready),
    .reclaim_ptr(reclaim_push_ptr),
    .reclaim_idle    (!flush_busy && (u_reclaim.count_q == '0) && (u_reclaim.push_count == '0) &&
                      (u_reclaim.inflight_q == '0)),
    .flush_busy(flush_busy),
    .track_ptr('0)
);
`endif
