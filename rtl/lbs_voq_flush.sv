// Flush commands of the VOQ. A command sets its destination's pending flag in any cycle, and the
// pending destinations are detached one at a time, in turn from the one after the destination
// served last. The detached queues wait
// here to be spliced onto the reclaim chain, and each detach sends the transmitter one flow skip.
// The transmitter holds the skips of a single destination, so a destination is detached only
// while it is ready, and the skip is taken in the cycle it is offered. Detaches are also spaced
// SkipGap cycles apart, which leaves the splices their link writes.
module lbs_voq_flush #(
    parameter lbs_pkg::lbs_cfg_t CFG = lbs_pkg::LBS_CFG_DEFAULT,
    parameter int unsigned SkipGap = 2 * CFG.classes + 8,
    localparam int unsigned Nodes = CFG.nodes,
    localparam int unsigned Classes = CFG.classes,
    localparam int unsigned NodeW = $clog2(CFG.nodes),
    localparam int unsigned PtrW = lbs_pkg::cell_ptr_bits(CFG),
    localparam int unsigned CountW = PtrW + 1,
    localparam int unsigned EndsW = CountW + 2,
    localparam int unsigned GapW = $clog2(SkipGap + 1)
) (
    input logic clk,
    input logic rst_n,

    // Command and the dequeue request of this cycle
    input logic             flush,
    input logic [NodeW-1:0] flush_dst,
    input logic             deq_valid,
    input logic [NodeW-1:0] deq_dst,

    // Detach in this cycle, and what it takes from each class of the destination
    output logic [  NodeW-1:0]             detach_dst,
    output logic [  Nodes-1:0]             detach_onehot,
    output logic [Classes-1:0][ Nodes-1:0] count_select,
    output logic [Classes-1:0][ Nodes-1:0] pointer_select,
    input  logic [Classes-1:0][CountW-1:0] class_count,
    input  logic [Classes-1:0][ EndsW-1:0] class_ends,
    input  logic [Classes-1:0][  PtrW-1:0] class_head,
    input  logic [Classes-1:0][  PtrW-1:0] class_tail,

    // Splices onto the reclaim chain
    output logic              splice_valid,
    output logic [  PtrW-1:0] splice_head,
    output logic [  PtrW-1:0] splice_tail,
    output logic [CountW-1:0] splice_count,
    output logic [ EndsW-1:0] splice_ends,
    input  logic              splice_ready,
    output logic              busy,

    // Flow skips
    output logic                                                         skip_valid,
    output logic [     lbs_pkg::LBS_NODE_W-1:0]                          skip_dst,
    output logic [lbs_pkg::LBS_MAX_CLASSES-1:0][ lbs_pkg::LBS_SEQ_W-1:0] skip_cells,
    output logic [lbs_pkg::LBS_MAX_CLASSES-1:0][lbs_pkg::LBS_ENDS_W-1:0] skip_ends,
    input  logic                                                         skip_ready
);

  import lbs_pkg::*;

  // Sequence numbers skipped for n removed cells: never a multiple of 4,096 unless n is zero, so
  // that the gap stays visible at the output
  function automatic logic [LBS_SEQ_W-1:0] seq_skip(logic [CountW-1:0] n);
    logic [LBS_SEQ_W-1:0] low;
    low = LBS_SEQ_W'(n);
    return (n != '0 && low == '0) ? LBS_SEQ_W'(1) : low;
  endfunction

  // Pending flags and the detach decision, made a cycle ahead and registered because the detach
  // fans out to every queue
  logic [  Nodes-1:0] pending_q;
  logic [  Nodes-1:0] pending_next;
  logic [  NodeW-1:0] next_dst;
  logic [  NodeW-1:0] next_low;
  logic [  NodeW-1:0] next_high;
  logic               high_any;
  logic [  NodeW-1:0] served_q;
  logic               next_wait;
  logic               detach_next;
  logic               detach_q;
  logic [  NodeW-1:0] detach_dst_q;
  logic [  Nodes-1:0] detach_onehot_q;
  logic [Classes-1:0] segment_valid_q;
  logic [   GapW-1:0] gap_q;

  // Round robin over the pending flags
  always_comb begin
    next_low  = '0;
    next_high = '0;
    high_any  = 1'b0;
    for (int n = Nodes - 1; n >= 0; n--) begin
      pending_next[n] = (flush && (flush_dst == NodeW'(n))) || (pending_q[n] && !detach_onehot_q[n]);
      if (pending_next[n]) next_low = NodeW'(n);
      if (pending_next[n] && NodeW'(n) > served_q) begin
        next_high = NodeW'(n);
        high_any  = 1'b1;
      end
    end
    next_dst = high_any ? next_high : next_low;
  end

  // A dequeue request to the destination in this cycle would leave its new head in the link
  // RAM until after the detach, so the detach waits one more cycle for it. Segments still to be
  // spliced, the spacing after the previous detach, or a transmitter that still holds the last
  // skip hold the next one off. A detach while the transmitter is busy would let cells appended
  // after the flush be served before their flow skips the removed ones.
  assign next_wait = deq_valid && (deq_dst == next_dst);
  assign detach_next = (|pending_next) && !next_wait && !(|segment_valid_q) && (gap_q == '0) &&
      skip_ready;

  // Copies of the detach and of its destination, one-hot, for the class selects and the segment
  // and skip registers. Each class has its own, one for the counts and one for the pointers, so
  // that no select net carries the fields of all classes and the selects need no decode. Like
  // detach_dst_q, the selects follow the candidate in every cycle, because the class values are
  // only taken in a detach cycle. The dont_touch attribute keeps synthesis from merging the copies
  // with detach_q and each other, and the kept wires let all of them load from one decode.
  (* keep = "true" *) logic take_next;
  (* keep = "true" *) logic [Nodes-1:0] select_next;
  (* dont_touch = "true" *) logic [Classes-1:0] take_q;
  (* dont_touch = "true" *) logic [Classes-1:0][Nodes-1:0] count_select_q;
  (* dont_touch = "true" *) logic [Classes-1:0][Nodes-1:0] pointer_select_q;

  assign take_next   = detach_next;
  assign select_next = Nodes'(1) << next_dst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q        <= '0;
      detach_q         <= 1'b0;
      detach_dst_q     <= '0;
      detach_onehot_q  <= '0;
      take_q           <= '0;
      count_select_q   <= {Classes{Nodes'(1)}};
      pointer_select_q <= {Classes{Nodes'(1)}};
      gap_q            <= '0;
      served_q         <= '1;
    end else begin
      if (detach_next) begin
        gap_q    <= GapW'(SkipGap - 1);
        served_q <= next_dst;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
      pending_q       <= pending_next;
      detach_q        <= take_next;
      detach_dst_q    <= next_dst;
      detach_onehot_q <= detach_next ? Nodes'(1) << next_dst : '0;
      for (int c = 0; c < Classes; c++) begin
        take_q[c]           <= take_next;
        count_select_q[c]   <= select_next;
        pointer_select_q[c] <= select_next;
      end
    end
  end

  assign detach_dst     = detach_dst_q;
  assign detach_onehot  = detach_onehot_q;
  assign count_select   = count_select_q;
  assign pointer_select = pointer_select_q;

  // Detached segments, one per class, spliced lowest class first
  logic [Classes-1:0][  PtrW-1:0] segment_head_q;
  logic [Classes-1:0][  PtrW-1:0] segment_tail_q;
  logic [Classes-1:0][CountW-1:0] segment_count_q;
  logic [Classes-1:0][ EndsW-1:0] segment_ends_q;
  logic [Classes-1:0]             splice_sel;
  logic [Classes-1:0]             segment_take;

  always_comb begin
    splice_sel   = '0;
    splice_head  = '0;
    splice_tail  = '0;
    splice_count = '0;
    splice_ends  = '0;
    for (int c = Classes - 1; c >= 0; c--) begin
      if (segment_valid_q[c]) begin
        splice_sel    = '0;
        splice_sel[c] = 1'b1;
        splice_head   = segment_head_q[c];
        splice_tail   = segment_tail_q[c];
        splice_count  = segment_count_q[c];
        splice_ends   = segment_ends_q[c];
      end
    end
  end

  assign splice_valid = |segment_valid_q;
  assign segment_take = splice_ready ? splice_sel : '0;
  assign busy         = detach_q || (|segment_valid_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segment_valid_q <= '0;
    end else begin
      for (int c = 0; c < Classes; c++) begin
        if (detach_q) begin
          segment_valid_q[c] <= class_count[c] != '0;
        end else if (segment_take[c]) begin
          segment_valid_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Classes; c++) begin
      if (take_q[c]) begin
        segment_head_q[c]  <= class_head[c];
        segment_tail_q[c]  <= class_tail[c];
        segment_count_q[c] <= class_count[c];
        segment_ends_q[c]  <= class_ends[c];
      end
    end
  end

  // Flow skips, the cycle after the detach
  logic                                       skip_valid_q;
  logic [     LBS_NODE_W-1:0]                 skip_dst_q;
  logic [LBS_MAX_CLASSES-1:0][ LBS_SEQ_W-1:0] skip_cells_q;
  logic [LBS_MAX_CLASSES-1:0][LBS_ENDS_W-1:0] skip_ends_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_valid_q <= 1'b0;
    end else begin
      skip_valid_q <= detach_q;
    end
  end

  always_ff @(posedge clk) begin
    if (detach_q) begin
      skip_dst_q   <= LBS_NODE_W'(detach_dst_q);
      skip_cells_q <= '0;
      skip_ends_q  <= '0;
    end
    for (int c = 0; c < Classes; c++) begin
      if (take_q[c]) begin
        skip_cells_q[c] <= seq_skip(class_count[c]);
        skip_ends_q[c]  <= LBS_ENDS_W'(class_ends[c]);
      end
    end
  end

  assign skip_valid = skip_valid_q;
  assign skip_dst   = skip_dst_q;
  assign skip_cells = skip_cells_q;
  assign skip_ends  = skip_ends_q;

`ifndef SYNTHESIS
  a_one_detach_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) detach_q |-> !(|segment_valid_q));
  a_skip_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) skip_valid |=> !skip_valid [* SkipGap - 1]);
  a_skip_taken :
  assert property (@(posedge clk) disable iff (!rst_n) skip_valid |-> skip_ready);
  a_detach_ready :
  assert property (@(posedge clk) disable iff (!rst_n) detach_next |-> skip_ready);
  // The transmitter lowers its ready only after taking a skip
  a_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) skip_ready && !skip_valid |=> skip_ready);
  a_gap_covers_splices :
  assert property (@(posedge clk) disable iff (!rst_n) detach_next |-> !(|segment_valid_q));
  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      detach_onehot_q == (detach_q ? Nodes'(1) << detach_dst_q : '0));
  for (genvar c = 0; c < Classes; c++) begin : gen_copy_checks
    a_copies :
    assert property (@(posedge clk) disable iff (!rst_n)
        take_q[c] == detach_q && count_select_q[c] == Nodes'(1) << detach_dst_q &&
        pointer_select_q[c] == count_select_q[c]);
  end
`endif

endmodule
