// Virtual output queues: a shared cell buffer in two banks with one linked list per
// (destination, class) queue.
//
// Head, second cell, tail and count of every queue live in flops, and the link RAM entry of a
// cell holds the pointer and end count of its successor. A dequeue answers from flops and moves
// the second cell up, and the link RAM is read a cycle later to fetch the new second cell, so
// the read address never depends on the request. An enqueue is applied to its queue in the cycle
// after the handshake and a dequeue request in its own cycle, which gives the fixed append and
// dequeue latencies. A flush detaches every queue of one destination in a single cycle and
// splices them onto the reclaim chain, from which the cells drain back to the free rings.
module lbs_voq #(
    parameter lbs_pkg::lbs_cfg_t CFG = lbs_pkg::LBS_CFG_DEFAULT,
    parameter type enq_req_t = lbs_pkg::lbs_enq_req_t,
    parameter type deq_req_t = lbs_pkg::lbs_deq_req_t,
    parameter type deq_rsp_t = lbs_pkg::lbs_deq_rsp_t,
    parameter type cbuf_req_t = lbs_pkg::lbs_cbuf_req_t,
    parameter type cbuf_rsp_t = lbs_pkg::lbs_cbuf_rsp_t,
    localparam int unsigned Queues = lbs_pkg::num_queues(CFG)
) (
    input logic clk,
    input logic rst_n,

    input  lbs_pkg::lbs_ctrl_t ctrl,
    output logic               init_done,

    // Enqueue from the packer
    input  logic     enq_valid,
    output logic     enq_ready,
    input  enq_req_t enq,

    // Admission
    output logic [Queues-1:0] queue_over,
    output logic              free_low,

    // Dequeue for the slot selector
    output logic     [Queues-1:0] queue_nonempty,
    input  logic                  deq_valid,
    input  deq_req_t              deq,
    output logic                  deq_rsp_valid,
    output deq_rsp_t              deq_rsp,

    // Cell reads and frees for the transmitter
    input  logic      cbuf_req_valid,
    input  cbuf_req_t cbuf_req,
    output logic      cbuf_rsp_valid,
    output cbuf_rsp_t cbuf_rsp,

    // Cells and packet ends removed from each flow by a flush (all classes of one destination)
    // or by a truncation (one queue), for the sequence numbers of the transmitter
    output logic flush_skip_valid,
    output logic [lbs_pkg::LBS_NODE_W-1:0] flush_skip_dst,
    output logic [lbs_pkg::LBS_MAX_CLASSES-1:0][lbs_pkg::LBS_SEQ_W-1:0] flush_skip_cells,
    output logic [lbs_pkg::LBS_MAX_CLASSES-1:0][lbs_pkg::LBS_ENDS_W-1:0] flush_skip_ends,
    input logic flush_skip_ready,
    output logic trunc_skip_valid,
    output logic [lbs_pkg::LBS_QUEUE_W-1:0] trunc_skip_queue,
    output logic [lbs_pkg::LBS_SEQ_W-1:0] trunc_skip_cells,
    output logic [lbs_pkg::LBS_ENDS_W-1:0] trunc_skip_ends,
    input logic trunc_skip_ready,

    // Cells per destination and long cells, for the CIOQ capture
    output logic [lbs_pkg::LBS_MAX_NODES-1:0][lbs_pkg::LBS_CELL_CNT_W-1:0] dst_cells,
    output logic [lbs_pkg::LBS_CELL_CNT_W-1:0] long_cells,

    // Status and events
    output logic                 [lbs_pkg::LBS_CELL_CNT_W-1:0] free_count,
    output lbs_pkg::lbs_voq_ev_t                               ev
);

  import lbs_pkg::*;

  localparam int unsigned Nodes = CFG.nodes;
  localparam int unsigned Classes = CFG.classes;
  localparam int unsigned QueueW = $clog2(Queues);
  localparam int unsigned NodeW = $clog2(Nodes);
  localparam int unsigned ClassW = (Classes > 1) ? $clog2(Classes) : 0;
  localparam int unsigned PtrW = cell_ptr_bits(CFG);
  localparam int unsigned IdxW = PtrW - 1;
  localparam int unsigned CountW = PtrW + 1;
  localparam int unsigned EndsW = CountW + 2;
  localparam int unsigned LinkW = PtrW + 4;
  localparam int unsigned DataW = LBS_PAYLOAD_W + $bits(lbs_desc_t);

  // Cycles between two flow skips of one kind. The transmitter keeps one pending flush
  // destination and one truncated queue and says when it can take the next skip. It writes a
  // skip back within 2 cycles per class plus a few, so in the block the spacing alone paces them.
  localparam int unsigned SkipGap = 2 * Classes + 8;
  localparam int unsigned GapW = $clog2(SkipGap + 1);

  typedef logic [QueueW-1:0] queue_t;
  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [EndsW-1:0] ends_t;

  function automatic queue_t queue_index(logic [LBS_QUEUE_W-1:0] qid);
    logic [ LBS_NODE_W-1:0] dst;
    logic [LBS_CLASS_W-1:0] cls;
    dst = qid[LBS_CLASS_W+:LBS_NODE_W];
    cls = qid[LBS_CLASS_W-1:0];
    return queue_t'((QueueW'(dst) << ClassW) | QueueW'(cls & LBS_CLASS_W'(Classes - 1)));
  endfunction

  // Sequence numbers skipped for n removed cells: never a multiple of 4,096 unless n is zero, so
  // that the gap stays visible at the output
  function automatic logic [LBS_SEQ_W-1:0] seq_skip(count_t n);
    logic [LBS_SEQ_W-1:0] low;
    low = LBS_SEQ_W'(n);
    return (n != '0 && low == '0) ? LBS_SEQ_W'(1) : low;
  endfunction

  function automatic logic [NodeW-1:0] dst_of(queue_t q);
    return NodeW'(q >> ClassW);
  endfunction

  function automatic logic [LBS_QUEUE_W-1:0] queue_id(queue_t q);
    logic [LBS_CLASS_W-1:0] cls;
    cls = (Classes > 1) ? LBS_CLASS_W'(q) & LBS_CLASS_W'(Classes - 1) : '0;
    return {LBS_NODE_W'(dst_of(q)), cls};
  endfunction

  function automatic queue_t queue_of_class(logic [NodeW-1:0] dst, queue_t cls);
    return (queue_t'(dst) << ClassW) | cls;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Free rings and cell buffer
  // -----------------------------------------------------------------------------------------------

  logic                    enq_fire;
  logic                    alloc_bank;
  logic [   1:0]           avail;
  logic [   1:0][IdxW-1:0] head_idx;
  logic                    wbuf_full;
  logic                    bank1_emptier;
  logic [PtrW:0]           free_total;
  logic                    free_sec;
  logic                    free_ded;
  logic                    reclaim_push_valid;
  ptr_t                    reclaim_push_ptr;
  logic                    reclaim_push_ready;
  logic                    hold_q;
  ptr_t                    alloc_ptr;

  assign enq_ready = init_done && !wbuf_full && (|avail) && !hold_q;
  assign enq_fire  = enq_valid && enq_ready;
  assign alloc_ptr = {alloc_bank, head_idx[alloc_bank]};

  lbs_voq_free #(
      .CFG(CFG)
  ) u_free (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .alloc_valid  (enq_fire),
      .alloc_bank   (alloc_bank),
      .avail        (avail),
      .head_idx     (head_idx),
      .free_valid   (cbuf_req_valid && cbuf_req.free),
      .free_ptr     (cbuf_req.ptr[PtrW-1:0]),
      .reclaim_valid(reclaim_push_valid),
      .reclaim_ptr  (reclaim_push_ptr),
      .reclaim_ready(reclaim_push_ready),
      .free_count   (free_total),
      .bank1_emptier(bank1_emptier),
      .ev_sec       (free_sec),
      .ev_ded       (free_ded)
  );

  logic [DataW-1:0] cbuf_rsp_data;
  logic             cbuf_rsp_ded;
  logic             cbuf_sec;
  logic             cbuf_ded;

  lbs_voq_cbuf #(
      .CFG(CFG)
  ) u_cbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (enq_fire),
      .wr_data      ({enq.desc, enq.payload}),
      .avail        (avail),
      .head_idx     (head_idx),
      .bank1_emptier(bank1_emptier),
      .alloc_bank   (alloc_bank),
      .wbuf_full    (wbuf_full),
      .rd_valid     (cbuf_req_valid && cbuf_req.read),
      .rd_ptr       (cbuf_req.ptr[PtrW-1:0]),
      .rsp_valid    (cbuf_rsp_valid),
      .rsp_data     (cbuf_rsp_data),
      .rsp_ded      (cbuf_rsp_ded),
      .ev_sec       (cbuf_sec),
      .ev_ded       (cbuf_ded)
  );

  always_comb begin
    cbuf_rsp         = '0;
    cbuf_rsp.ded     = cbuf_rsp_ded;
    cbuf_rsp.desc    = cbuf_rsp_data[LBS_PAYLOAD_W+:$bits(lbs_desc_t)];
    cbuf_rsp.payload = cbuf_rsp_data[LBS_PAYLOAD_W-1:0];
  end

  // -----------------------------------------------------------------------------------------------
  // Queue state
  // -----------------------------------------------------------------------------------------------

  count_t [Queues-1:0]      count_q;
  count_t [Queues-1:0]      count_now;
  ends_t  [Queues-1:0]      ends_q;
  logic   [Queues-1:0]      nonempty_q;
  logic   [Queues-1:0]      multi_q;
  logic   [Queues-1:0]      three_q;
  logic   [Queues-1:0]      taken_q;
  ptr_t   [Queues-1:0]      head_q;
  logic   [Queues-1:0][2:0] head_nends_q;
  ptr_t   [Queues-1:0]      second_q;
  logic   [Queues-1:0][2:0] second_nends_q;
  ptr_t   [Queues-1:0]      tail_q;

  // Link RAM ports and read data
  logic                     link_we;
  ptr_t                     link_waddr;
  logic   [ LinkW-1:0]      link_wdata;
  logic                     link_re;
  ptr_t                     link_raddr;
  logic   [ LinkW-1:0]      link_rdata;
  logic                     link_sec;
  logic                     link_ded;
  logic                     link_walk_ded;
  ptr_t                     link_next_ptr;
  logic   [       2:0]      link_next_nends;

  // Queue views after this cycle's link word
  logic   [Queues-1:0]      append_hit;
  logic   [Queues-1:0]      detach_hit;
  count_t [Queues-1:0]      count_live;
  ends_t  [Queues-1:0]      ends_live;
  ends_t  [Queues-1:0]      ends_current;
  ptr_t   [Queues-1:0]      head_live;

  // Append stage, the cycle after the handshake
  logic                     append_q;
  queue_t                   append_queue_q;
  ptr_t                     append_ptr_q;
  logic   [       2:0]      append_nends_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_q       <= 1'b0;
      append_queue_q <= '0;
      append_ptr_q   <= '0;
      append_nends_q <= '0;
    end else begin
      append_q <= enq_fire;
      if (enq_fire) begin
        append_queue_q <= queue_index(enq.qid);
        append_ptr_q   <= alloc_ptr;
        append_nends_q <= enq.desc.nends;
      end
    end
  end

  // Long flag of the appended cell, for the CIOQ counts below
  logic             append_long_q;
  logic [LinkW-1:0] append_word;

  assign append_word = {append_long_q, append_ptr_q, append_nends_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      append_long_q <= 1'b0;
    end else if (enq_fire) begin
      append_long_q <= enq.desc.valid_bytes > LBS_BYTE_IDX_W'(LBS_CIOQ_PAYLOAD_BYTES);
    end
  end

  // Flush commands
  logic   [  NodeW-1:0]             detach_dst;
  logic   [  Nodes-1:0]             detach_onehot;
  logic   [Classes-1:0][ Nodes-1:0] count_select;
  logic   [Classes-1:0][ Nodes-1:0] pointer_select;
  logic   [Classes-1:0][CountW-1:0] class_count;
  logic   [Classes-1:0][ EndsW-1:0] class_ends;
  logic   [Classes-1:0][  PtrW-1:0] class_head;
  logic   [Classes-1:0][  PtrW-1:0] class_tail;
  logic                             splice_valid;
  ptr_t                             splice_head;
  ptr_t                             splice_tail;
  count_t                           splice_count;
  ends_t                            splice_ends;
  logic                             splice_ready;
  logic                             flush_busy;

  // Refill reads. A dequeue that leaves two or more cells reads the link entry of its new head
  // in the next cycle, from registers, and the word comes back two cycles later as the new
  // second cell. If the queue is dequeued again before that, the word becomes its head instead
  // and the next read takes its address straight from the word.
  logic                             read_q;
  queue_t                           read_queue_q;
  ptr_t                             read_addr_q;
  logic                             read_forward_q;
  logic                             read_live_q;
  logic                             flight_q;
  queue_t                           flight_queue_q;
  logic                             flight_live_q;
  logic                             arrive_q;
  queue_t                           arrive_queue_q;
  logic                             arrive_live_q;
  logic                             arrive;
  logic                             step_trunc;
  logic                             read_issue;

  function automatic logic cleared(queue_t q, logic [Nodes-1:0] onehot, logic trunc,
                                   queue_t trunc_queue);
    return onehot[dst_of(q)] || (trunc && trunc_queue == q);
  endfunction

  assign arrive     = arrive_q && arrive_live_q;
  assign step_trunc = arrive && link_ded;

  // Dequeue request stage
  logic   trunc_block;
  queue_t deq_queue;
  logic   deq_flushed;
  logic   deq_ok;
  logic   deq_read;
  logic   deq_forward;
  logic   deq_arrive;
  ptr_t   deq_second;

  assign deq_queue   = queue_index(deq.qid);
  assign deq_flushed = detach_onehot[dst_of(deq_queue)];
  assign deq_ok      = deq_valid && nonempty_q[deq_queue] && !deq_flushed && !trunc_block;
  assign deq_read    = deq_ok && three_q[deq_queue];
  assign deq_forward = flight_q && flight_live_q && (flight_queue_q == deq_queue);
  assign deq_arrive  = arrive && (arrive_queue_q == deq_queue);
  assign deq_second  = deq_arrive ? link_next_ptr : second_q[deq_queue];

  // Response stage, the cycle after the request
  logic       adv_q;
  logic       adv_ok_q;
  ptr_t       adv_ptr_q;
  logic [2:0] adv_nends_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adv_q       <= 1'b0;
      adv_ok_q    <= 1'b0;
      adv_ptr_q   <= '0;
      adv_nends_q <= '0;
    end else begin
      adv_q    <= deq_valid;
      adv_ok_q <= deq_ok;
      if (deq_valid) begin
        adv_ptr_q   <= deq_ok ? head_q[deq_queue] : '0;
        adv_nends_q <= deq_ok ? head_nends_q[deq_queue] : '0;
      end
    end
  end

  // Read pipeline. A read is dropped on its way when its queue is flushed or cut, and a
  // forwarded read is not issued when the word it needs is bad.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q         <= 1'b0;
      read_queue_q   <= '0;
      read_addr_q    <= '0;
      read_forward_q <= 1'b0;
      read_live_q    <= 1'b0;
      flight_q       <= 1'b0;
      flight_queue_q <= '0;
      flight_live_q  <= 1'b0;
      arrive_q       <= 1'b0;
      arrive_queue_q <= '0;
      arrive_live_q  <= 1'b0;
    end else begin
      read_q      <= deq_read;
      read_live_q <= deq_read;
      if (deq_read) begin
        read_queue_q   <= deq_queue;
        read_addr_q    <= deq_second;
        read_forward_q <= deq_forward;
      end

      flight_q <= read_issue;
      flight_queue_q <= read_queue_q;
      flight_live_q <= read_live_q && !cleared(
          read_queue_q, detach_onehot, step_trunc, arrive_queue_q
      );

      arrive_q <= flight_q;
      arrive_queue_q <= flight_queue_q;
      arrive_live_q <= flight_live_q && !cleared(
          flight_queue_q, detach_onehot, step_trunc, arrive_queue_q
      );
    end
  end

  assign link_next_ptr   = link_rdata[3+:PtrW];
  assign link_next_nends = link_rdata[2:0];

  lbs_voq_link #(
      .CFG(CFG)
  ) u_link (
      .clk      (clk),
      .rst_n    (rst_n),
      .we       (link_we),
      .waddr    (link_waddr),
      .wdata    (link_wdata),
      .re       (link_re),
      .walk_read(!read_q),
      .raddr    (link_raddr),
      .rdata    (link_rdata),
      .rd_sec   (link_sec),
      .rd_ded   (link_ded),
      .walk_ded (link_walk_ded)
  );

  // Truncation skips wait here and leave SkipGap cycles apart, once the transmitter is ready.
  // Every dequeue is refused from a truncation until its skip has left. One refill may already
  // be on its way then and cut a second queue, so two entries are enough.
  typedef struct packed {
    logic [LBS_QUEUE_W-1:0] qid;
    logic [LBS_SEQ_W-1:0]   cells;
    logic [LBS_ENDS_W-1:0]  ends;
  } trunc_skip_t;

  trunc_skip_t            trunc_in;
  trunc_skip_t            trunc_out;
  logic                   trunc_room;
  logic                   trunc_waiting;
  logic                   trunc_emit;
  logic        [     1:0] trunc_count;
  logic        [GapW-1:0] trunc_gap_q;

  assign trunc_in.qid   = queue_id(arrive_queue_q);
  assign trunc_in.cells = seq_skip(count_now[arrive_queue_q]);
  assign trunc_in.ends  = LBS_ENDS_W'(ends_current[arrive_queue_q]);

  lbs_fifo #(
      .T    (trunc_skip_t),
      .DEPTH(2)
  ) u_trunc_skip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (step_trunc),
      .in_ready (trunc_room),
      .in_data  (trunc_in),
      .out_valid(trunc_waiting),
      .out_ready(trunc_emit),
      .out_data (trunc_out),
      .count    (trunc_count)
  );

  assign trunc_emit = trunc_waiting && (trunc_gap_q == '0) && trunc_skip_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trunc_gap_q <= '0;
    end else if (trunc_emit) begin
      trunc_gap_q <= GapW'(SkipGap - 1);
    end else if (trunc_gap_q != '0) begin
      trunc_gap_q <= trunc_gap_q - 1'b1;
    end
  end

  assign trunc_block      = step_trunc || (trunc_count != '0);
  assign trunc_skip_valid = trunc_emit;
  assign trunc_skip_queue = trunc_out.qid;
  assign trunc_skip_cells = trunc_out.cells;
  assign trunc_skip_ends  = trunc_out.ends;

  // Per-queue next state
  for (genvar q = 0; q < Queues; q++) begin : gen_queue
    logic              deq_hit;
    logic              arrive_hit;
    logic              trunc_hit;
    logic              clear;
    logic              at_least_4;
    count_t            count_next;
    logic              nonempty_next;
    logic              multi_next;
    logic              three_next;
    logic        [2:0] append_ends;
    logic signed [3:0] ends_step;
    logic signed [3:0] ends_step_q;
    ends_t             ends_now;

    // Local terms only, so that the 256-way selection of the request stays off these paths
    assign append_hit[q] = append_q && (append_queue_q == queue_t'(q));
    assign deq_hit = deq_valid && (deq_queue == queue_t'(q)) && nonempty_q[q] && !detach_hit[q]
        && !trunc_block;
    assign arrive_hit = arrive && (arrive_queue_q == queue_t'(q));
    assign trunc_hit = arrive_hit && link_ded;
    assign detach_hit[q] = detach_onehot[q/Classes];

    // The end count lags one cycle behind: ends_q plus the change of the previous cycle is the
    // count now. The change is decided late in the cycle, so no adder follows that decision.
    assign ends_now = ends_q[q] + ends_t'(ends_step_q);
    assign ends_current[q] = ends_now;

    // The queue after the link word of this cycle, as a flush sees it
    assign count_live[q] = trunc_hit ? '0 : count_now[q];
    assign ends_live[q] = trunc_hit ? '0 : ends_now;
    assign head_live[q] = (arrive_hit && taken_q[q]) ? link_next_ptr : head_q[q];

    // Counts: cleared by a flush or a truncation, then one dequeue and one append at most. Like
    // the end count, the count takes a dequeue one cycle late (count_q less taken_q is the count
    // now), and the flags are kept by their own logic, because the dequeue decision comes late.
    assign count_now[q] = count_q[q] - count_t'(taken_q[q]);
    assign at_least_4 = count_now[q] > count_t'(3);
    assign clear = detach_hit[q] || trunc_hit;
    assign count_next = clear ? count_t'(append_hit[q]) : count_now[q] + count_t'(append_hit[q]);

    always_comb begin
      nonempty_next = nonempty_q[q];
      multi_next = multi_q[q];
      three_next = three_q[q];
      if (clear) begin
        nonempty_next = append_hit[q];
        multi_next = 1'b0;
        three_next = 1'b0;
      end else if (append_hit[q] && !deq_hit) begin
        nonempty_next = 1'b1;
        multi_next = nonempty_q[q];
        three_next = multi_q[q];
      end else if (deq_hit && !append_hit[q]) begin
        nonempty_next = multi_q[q];
        multi_next = three_q[q];
        three_next = at_least_4;
      end
    end

    assign append_ends = append_hit[q] ? append_nends_q : 3'd0;
    assign ends_step = (deq_hit && !clear) ? $signed(
        {1'b0, append_ends}
    ) - $signed(
        {1'b0, head_nends_q[q]}
    ) : $signed(
        {1'b0, append_ends}
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[q]    <= '0;
        taken_q[q]    <= 1'b0;
        multi_q[q]    <= 1'b0;
        three_q[q]    <= 1'b0;
        ends_q[q]     <= '0;
        ends_step_q   <= '0;
        nonempty_q[q] <= 1'b0;
      end else begin
        count_q[q]    <= count_next;
        taken_q[q]    <= deq_hit;
        multi_q[q]    <= multi_next;
        three_q[q]    <= three_next;
        ends_q[q]     <= clear ? '0 : ends_now;
        ends_step_q   <= ends_step;
        nonempty_q[q] <= nonempty_next;
      end
    end

    // Head: a new cell in an empty queue, else the second cell on a dequeue, else the word
    // that arrives after a dequeue found the second cell still on its way. The dequeue decision
    // comes late (the request's queue, and a cut by this cycle's link word), so it makes the
    // outer selection here and in the second cell. A dequeue never meets a flush or a cut of its
    // own queue.
    always_ff @(posedge clk) begin
      if (deq_hit) begin
        if (append_hit[q] && !multi_q[q]) begin
          head_q[q]       <= append_ptr_q;
          head_nends_q[q] <= append_nends_q;
        end else begin
          head_q[q]       <= arrive_hit ? link_next_ptr : second_q[q];
          head_nends_q[q] <= arrive_hit ? link_next_nends : second_nends_q[q];
        end
      end else if (append_hit[q] && (clear || !nonempty_q[q])) begin
        head_q[q]       <= append_ptr_q;
        head_nends_q[q] <= append_nends_q;
      end else if (arrive_hit && taken_q[q]) begin
        head_q[q]       <= link_next_ptr;
        head_nends_q[q] <= link_next_nends;
      end
    end

    // Second cell: a new cell behind a lone head, else the word of a refill
    always_ff @(posedge clk) begin
      if (deq_hit) begin
        if (append_hit[q] && multi_q[q] && !three_q[q]) begin
          second_q[q]       <= append_ptr_q;
          second_nends_q[q] <= append_nends_q;
        end
      end else if (append_hit[q] && !clear && nonempty_q[q] && !multi_q[q]) begin
        second_q[q]       <= append_ptr_q;
        second_nends_q[q] <= append_nends_q;
      end else if (arrive_hit && !taken_q[q]) begin
        second_q[q]       <= link_next_ptr;
        second_nends_q[q] <= link_next_nends;
      end
    end

    always_ff @(posedge clk) begin
      if (append_hit[q]) begin
        tail_q[q] <= append_ptr_q;
      end
    end
  end

  logic append_link;

  // The old tail's link entry is written whenever the queue held a cell before this cycle. If
  // that cell leaves in this cycle (dequeued, flushed or cut off) the entry is dead anyway, and
  // the write enable stays clear of the late dequeue decision.
  assign append_link = append_q && nonempty_q[append_queue_q];

  // The detached destination's queues, picked by the flush unit's one-hot copies of its choice
  for (genvar c = 0; c < Classes; c++) begin : gen_class
    always_comb begin
      class_count[c] = '0;
      class_ends[c]  = '0;
      class_head[c]  = '0;
      class_tail[c]  = '0;
      for (int n = 0; n < Nodes; n++) begin
        if (count_select[c][n]) begin
          class_count[c] = class_count[c] | count_live[queue_of_class(NodeW'(n), queue_t'(c))];
          class_ends[c]  = class_ends[c] | ends_live[queue_of_class(NodeW'(n), queue_t'(c))];
        end
        if (pointer_select[c][n]) begin
          class_head[c] = class_head[c] | head_live[queue_of_class(NodeW'(n), queue_t'(c))];
          class_tail[c] = class_tail[c] | tail_q[queue_of_class(NodeW'(n), queue_t'(c))];
        end
      end
    end
  end

  lbs_voq_flush #(
      .CFG    (CFG),
      .SkipGap(SkipGap)
  ) u_flush (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (ctrl.voq_flush),
      .flush_dst     (ctrl.voq_flush_dst[NodeW-1:0]),
      .deq_valid     (deq_valid),
      .deq_dst       (dst_of(deq_queue)),
      .detach_dst    (detach_dst),
      .detach_onehot (detach_onehot),
      .count_select  (count_select),
      .pointer_select(pointer_select),
      .class_count   (class_count),
      .class_ends    (class_ends),
      .class_head    (class_head),
      .class_tail    (class_tail),
      .splice_valid  (splice_valid),
      .splice_head   (splice_head),
      .splice_tail   (splice_tail),
      .splice_count  (splice_count),
      .splice_ends   (splice_ends),
      .splice_ready  (splice_ready),
      .busy          (flush_busy),
      .skip_valid    (flush_skip_valid),
      .skip_dst      (flush_skip_dst),
      .skip_cells    (flush_skip_cells),
      .skip_ends     (flush_skip_ends),
      .skip_ready    (flush_skip_ready)
  );

  // Reclaim chain
  logic   reclaim_wr_req;
  ptr_t   reclaim_wr_addr;
  ptr_t   reclaim_wr_ptr;
  logic   reclaim_rd_req;
  ptr_t   reclaim_rd_addr;
  count_t reclaim_leaked;

  lbs_voq_reclaim #(
      .CFG(CFG)
  ) u_reclaim (
      .clk         (clk),
      .rst_n       (rst_n),
      .splice_valid(splice_valid),
      .splice_head (splice_head),
      .splice_tail (splice_tail),
      .splice_count(splice_count),
      .splice_ready(splice_ready),
      .link_wr_req (reclaim_wr_req),
      .link_wr_addr(reclaim_wr_addr),
      .link_wr_ptr (reclaim_wr_ptr),
      .link_wr_gnt (!append_q),
      .link_rd_req (reclaim_rd_req),
      .link_rd_addr(reclaim_rd_addr),
      .link_rd_gnt (!read_q),
      .link_rd_ptr (link_next_ptr),
      .link_rd_ded (link_walk_ded),
      .push_valid  (reclaim_push_valid),
      .push_ptr    (reclaim_push_ptr),
      .push_ready  (reclaim_push_ready),
      .leaked      (reclaim_leaked)
  );

  // Link RAM ports: appends and refills first. A splice waits for a cycle without an append, so
  // that port selection does not depend on whether the append goes to an empty queue. Every read
  // address comes from a register, because the RAM wrapper compares it with its pending write.
  assign read_issue = read_q && !(read_forward_q && link_ded);
  assign link_we    = append_link || (reclaim_wr_req && !append_q);
  assign link_waddr = append_q ? tail_q[append_queue_q] : reclaim_wr_addr;
  assign link_wdata = append_q ? append_word : {1'b0, reclaim_wr_ptr, 3'b000};
  assign link_re    = read_issue || (reclaim_rd_req && !read_q);
  assign link_raddr = !read_q ? reclaim_rd_addr : read_forward_q ? link_next_ptr : read_addr_q;

  // Ingress pauses while segments wait, so that splices find the link write port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= flush_busy;
    end
  end

  // -----------------------------------------------------------------------------------------------
  // CIOQ counts
  // -----------------------------------------------------------------------------------------------

  // Cells per destination. Each count is the sum of its queues' counts as the next cycle will
  // see them, so it takes this cycle's dequeue. That decision comes late, and it only picks
  // between two values formed beforehand.
  localparam int unsigned DstW = LBS_CELL_CNT_W;

  logic [Nodes-1:0][DstW-1:0] dst_cells_q;
  logic [Nodes-1:0][DstW-1:0] dst_base;
  logic [NodeW-1:0]           trunc_dst;
  logic [ DstW-1:0]           trunc_value;

  assign trunc_dst   = dst_of(arrive_queue_q);
  assign trunc_value = dst_base[trunc_dst] - DstW'(count_now[arrive_queue_q]);

  for (genvar k = 0; k < Nodes; k++) begin : gen_dst
    logic append_here;
    logic deq_here;

    assign append_here = append_q && (dst_of(append_queue_q) == NodeW'(k));
    assign deq_here = deq_ok && (dst_of(deq_queue) == NodeW'(k));
    assign dst_base[k] = dst_cells_q[k] + DstW'(append_here);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dst_cells_q[k] <= '0;
      end else if (detach_onehot[k]) begin
        dst_cells_q[k] <= DstW'(append_here);
      end else if (step_trunc && trunc_dst == NodeW'(k)) begin
        dst_cells_q[k] <= trunc_value;
      end else if (deq_here) begin
        dst_cells_q[k] <= dst_base[k] - 1'b1;
      end else begin
        dst_cells_q[k] <= dst_base[k];
      end
    end
  end

  always_comb begin
    dst_cells = '0;
    for (int k = 0; k < Nodes; k++) dst_cells[k] = dst_cells_q[k];
  end

  // Long cells, of more than 229 bytes. A cell's long flag travels with its end count, in the
  // link word and in head and second flags beside head_nends_q and second_nends_q, and every
  // queue counts its long cells. The total takes a cell from the cycle after its handshake and
  // lets it go two cycles after its dequeue or truncation and three after a flush, so every term
  // is registered.
  logic                        link_next_long;
  logic   [        Queues-1:0] head_long_q;
  logic   [        Queues-1:0] second_long_q;
  count_t [        Queues-1:0] long_count_q;
  logic                        deq_long_q;
  count_t [       Classes-1:0] flush_part_q;
  count_t                      flush_long;
  count_t                      flush_long_q;
  count_t                      trunc_long_q;
  logic   [LBS_CELL_CNT_W-1:0] long_total_q;

  assign link_next_long = link_rdata[PtrW+3];

  for (genvar q = 0; q < Queues; q++) begin : gen_long
    logic   deq_hit;
    logic   arrive_hit;
    logic   clear;
    logic   append_long;
    count_t long_kept;
    count_t long_left;

    assign deq_hit = gen_queue[q].deq_hit;
    assign arrive_hit = gen_queue[q].arrive_hit;
    assign clear = gen_queue[q].clear;
    assign append_long = append_hit[q] && append_long_q;

    // Both sums come from registers, and the late dequeue and clear only pick among them
    assign long_kept = long_count_q[q] + count_t'(append_long);
    assign long_left = long_kept - count_t'(head_long_q[q]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        long_count_q[q] <= '0;
      end else if (deq_hit) begin
        long_count_q[q] <= long_left;
      end else if (clear) begin
        long_count_q[q] <= count_t'(append_long);
      end else begin
        long_count_q[q] <= long_kept;
      end
    end

    // Same choices as the head and second cell above
    always_ff @(posedge clk) begin
      if (deq_hit) begin
        if (append_hit[q] && !multi_q[q]) begin
          head_long_q[q] <= append_long_q;
        end else begin
          head_long_q[q] <= arrive_hit ? link_next_long : second_long_q[q];
        end
      end else if (append_hit[q] && (clear || !nonempty_q[q])) begin
        head_long_q[q] <= append_long_q;
      end else if (arrive_hit && taken_q[q]) begin
        head_long_q[q] <= link_next_long;
      end
    end

    always_ff @(posedge clk) begin
      if (deq_hit) begin
        if (append_hit[q] && multi_q[q] && !three_q[q]) begin
          second_long_q[q] <= append_long_q;
        end
      end else if (append_hit[q] && !clear && nonempty_q[q] && !multi_q[q]) begin
        second_long_q[q] <= append_long_q;
      end else if (arrive_hit && !taken_q[q]) begin
        second_long_q[q] <= link_next_long;
      end
    end
  end

  // A flush's long cells are picked out in its own cycle and added up in the next, which keeps
  // the wide select and the sum in separate cycles. The total lets them go a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_part_q <= '0;
    end else begin
      for (int c = 0; c < Classes; c++) begin
        flush_part_q[c] <= detach_hit[queue_of_class(detach_dst, queue_t'(c))] ?
            long_count_q[queue_of_class(detach_dst, queue_t'(c))] : '0;
      end
    end
  end

  always_comb begin
    flush_long = '0;
    for (int c = 0; c < Classes; c++) flush_long = flush_long + flush_part_q[c];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_long_q   <= 1'b0;
      flush_long_q <= '0;
      trunc_long_q <= '0;
      long_total_q <= '0;
    end else begin
      deq_long_q <= deq_ok && head_long_q[deq_queue];
      flush_long_q <= flush_long;
      trunc_long_q <= (step_trunc && !detach_hit[arrive_queue_q]) ?
          long_count_q[arrive_queue_q] : '0;
      long_total_q <= long_total_q + LBS_CELL_CNT_W'(enq_fire &&
          enq.desc.valid_bytes > LBS_BYTE_IDX_W'(LBS_CIOQ_PAYLOAD_BYTES)) -
          LBS_CELL_CNT_W'(deq_long_q) - LBS_CELL_CNT_W'(flush_long_q) -
          LBS_CELL_CNT_W'(trunc_long_q);
    end
  end

  assign long_cells = long_total_q;

  // -----------------------------------------------------------------------------------------------
  // Outputs
  // -----------------------------------------------------------------------------------------------

  // Dequeue response
  logic     deq_rsp_valid_q;
  deq_rsp_t deq_rsp_q;
  deq_rsp_t deq_rsp_next;

  always_comb begin
    deq_rsp_next       = '0;
    deq_rsp_next.ok    = adv_ok_q;
    deq_rsp_next.ptr   = LBS_PTR_W'(adv_ptr_q);
    deq_rsp_next.nends = adv_nends_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_rsp_valid_q <= 1'b0;
      deq_rsp_q       <= '0;
    end else begin
      deq_rsp_valid_q <= adv_q;
      if (adv_q) begin
        deq_rsp_q <= deq_rsp_next;
      end
    end
  end

  assign deq_rsp_valid  = deq_rsp_valid_q;
  assign deq_rsp        = deq_rsp_q;
  assign queue_nonempty = nonempty_q;

  // Admission, one cycle behind the queue counts
  logic [Queues-1:0] queue_over_q;
  logic              free_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_over_q <= '0;
      free_low_q   <= 1'b1;
    end else begin
      for (int q = 0; q < Queues; q++) begin
        queue_over_q[q] <= LBS_THRESH_W'(count_now[q]) >= ctrl.class_thresh[q%Classes];
      end
      free_low_q <= LBS_THRESH_W'(free_total) < ctrl.reserve_cells;
    end
  end

  assign queue_over = queue_over_q;
  assign free_low   = free_low_q;
  assign free_count = LBS_CELL_CNT_W'(free_total);

  // Events. The leaked cells are added up a cycle later, because the count of a truncated
  // queue comes out of a 256-way selection. A double error counts only in a word that is used:
  // a refill dropped by a flush leaves its entry to the reclaim walk, which reads it again.
  lbs_voq_ev_t ev_q;
  count_t      trunc_leaked_q;
  count_t      reclaim_leaked_q;
  logic        free_leaked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trunc_leaked_q   <= '0;
      reclaim_leaked_q <= '0;
      free_leaked_q    <= 1'b0;
      ev_q             <= '0;
    end else begin
      trunc_leaked_q <= step_trunc ? count_now[arrive_queue_q] : '0;
      reclaim_leaked_q <= reclaim_leaked;
      free_leaked_q <= free_ded;
      ev_q.cbuf_sec <= cbuf_sec;
      ev_q.cbuf_ded <= cbuf_ded;
      ev_q.link_sec <= link_sec;
      ev_q.link_ded <= step_trunc || link_walk_ded;
      ev_q.free_sec <= free_sec;
      ev_q.free_ded <= free_ded;
      ev_q.leaked <= LBS_CELL_CNT_W'(trunc_leaked_q) + LBS_CELL_CNT_W'(reclaim_leaked_q)
          + LBS_CELL_CNT_W'(free_leaked_q);
      ev_q.flushed <= splice_valid && splice_ready ? LBS_CELL_CNT_W'(splice_count) : '0;
      ev_q.flushed_pkts <= splice_valid && splice_ready ? LBS_CELL_CNT_W'(splice_ends) : '0;
    end
  end

  assign ev = ev_q;

  // Only the admission and flush fields of the configuration are used here
  logic unused_ctrl;

  assign unused_ctrl = ^ctrl;

`ifndef SYNTHESIS
  // Sum of one destination's queue counts. The counts are an argument, so that the assertion
  // samples them.
  function automatic logic [DstW-1:0] dst_sum(count_t [Queues-1:0] counts, logic [NodeW-1:0] k);
    logic [DstW-1:0] sum;
    sum = '0;
    for (int c = 0; c < Classes; c++) sum = sum + DstW'(counts[queue_of_class(k, queue_t'(c))]);
    return sum;
  endfunction

  a_enq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && enq_valid && !enq_ready |=> enq_valid);
  a_enq_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) enq_ready |-> !wbuf_full && (|avail));
  a_deq_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && deq_valid |-> ##LBS_DEQ_LAT deq_rsp_valid);
  a_cbuf_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && cbuf_req_valid && cbuf_req.read |-> ##LBS_CBUF_RD_LAT cbuf_rsp_valid);

  a_enq_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) enq_fire |-> init_done);
  a_deq_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |=> !deq_valid);
  a_cbuf_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) cbuf_req_valid |=> !cbuf_req_valid);
  a_deq_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_rsp_valid && deq_rsp.ok |-> deq_rsp.ptr < LBS_PTR_W'(CFG.voq_cells));
  a_trunc_room :
  assert property (@(posedge clk) disable iff (!rst_n) step_trunc |-> trunc_room);
  a_trunc_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      trunc_skip_valid |=> !trunc_skip_valid [* SkipGap - 1]);
  a_trunc_taken :
  assert property (@(posedge clk) disable iff (!rst_n) trunc_skip_valid |-> trunc_skip_ready);
  a_flush_taken :
  assert property (@(posedge clk) disable iff (!rst_n) flush_skip_valid |-> flush_skip_ready);
  a_link_ded_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(step_trunc && link_walk_ded));
  a_ok_visible :
  assert property (@(posedge clk) disable iff (!rst_n) deq_ok |-> count_live[deq_queue] != '0);
  for (genvar c = 0; c < Classes; c++) begin : gen_select_assert
    a_class_select :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_select[c] == Nodes'(1) << detach_dst && pointer_select[c] == count_select[c]);
  end
  for (genvar q = 0; q < Queues; q++) begin : gen_assert
    a_multi_count :
    assert property (@(posedge clk) disable iff (!rst_n) multi_q[q] == (count_now[q] > count_t'(1)));
    a_three_count :
    assert property (@(posedge clk) disable iff (!rst_n) three_q[q] == (count_now[q] > count_t'(2)));
    a_nonempty_count :
    assert property (@(posedge clk) disable iff (!rst_n) nonempty_q[q] == (count_now[q] != '0));
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) count_now[q] <= count_t'(CFG.voq_cells));
    a_long_count :
    assert property (@(posedge clk) disable iff (!rst_n) long_count_q[q] <= count_now[q]);
  end
  for (genvar k = 0; k < Nodes; k++) begin : gen_dst_assert
    a_dst_cells :
    assert property (@(posedge clk) disable iff (!rst_n) dst_cells_q[k] == dst_sum(
        count_now, NodeW'(k)
    ));
  end
`endif

endmodule
