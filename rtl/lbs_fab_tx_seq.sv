// Per-flow sequence numbers and counts of earlier packet ends, assigned in launch order, in a
// one-read-one-write RAM cleared after reset. A launch reads its flow's counts and writes them
// back advanced in the next cycle, with the write of that cycle bypassed to a launch of the same
// flow right behind it. Skips reported by the VOQ are added on the way.
module lbs_fab_tx_seq
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    localparam int unsigned NODE_BITS = node_bits(CFG),
    localparam int unsigned CLASS_BITS = class_bits(CFG),
    localparam int unsigned FLOW_W = NODE_BITS + CLASS_BITS,
    localparam int unsigned IDX_W = NODE_BITS + 1,
    localparam int unsigned COUNT_W = LBS_SEQ_W + LBS_ENDS_W
) (
    input logic clk,
    input logic rst_n,

    input logic              launch_valid,
    input logic [FLOW_W-1:0] launch_flow,
    input logic [ IDX_W-1:0] launch_idx,
    input logic [       2:0] launch_nends,

    input  logic                                       flush_skip_valid,
    input  logic [     LBS_NODE_W-1:0]                 flush_skip_dst,
    input  logic [LBS_MAX_CLASSES-1:0][ LBS_SEQ_W-1:0] flush_skip_cells,
    input  logic [LBS_MAX_CLASSES-1:0][LBS_ENDS_W-1:0] flush_skip_ends,
    output logic                                       flush_skip_ready,
    input  logic                                       trunc_skip_valid,
    // Class bits past the configured classes are zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    LBS_QUEUE_W-1:0]                 trunc_skip_queue,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [      LBS_SEQ_W-1:0]                 trunc_skip_cells,
    input  logic [     LBS_ENDS_W-1:0]                 trunc_skip_ends,
    output logic                                       trunc_skip_ready,

    // Counts of the launch of the previous cycle: {seq, ends}
    output logic               count_valid,
    output logic [  IDX_W-1:0] count_idx,
    output logic [COUNT_W-1:0] count,

    output logic init_done
);

  localparam int unsigned CLASSES = 1 << CLASS_BITS;
  localparam int unsigned FLOWS = 1 << FLOW_W;

  typedef struct packed {
    logic [LBS_SEQ_W-1:0]  seq;
    logic [LBS_ENDS_W-1:0] ends;
  } count_t;


  logic   [    FLOW_W-1:0] init_addr_q;
  logic                    init_busy_q;
  logic   [    FLOW_W-1:0] flow_in;
  logic                    seq_re;
  logic   [    FLOW_W-1:0] seq_raddr;
  logic                    seq_we;
  logic   [    FLOW_W-1:0] seq_waddr;
  count_t                  seq_wdata;
  count_t                  seq_rdata;
  count_t                  seq_old;
  count_t                  seq_eff;
  count_t                  last_write_q;
  logic   [    FLOW_W-1:0] last_addr_q;
  logic                    last_valid_q;
  logic                    stage_valid_q;
  logic   [    FLOW_W-1:0] read_flow_q;
  logic   [     IDX_W-1:0] stage_idx_q;
  logic   [           2:0] stage_nends_q;

  // Skips after a VOQ flush (every class of one destination) or truncation (one queue). They
  // wait here and are added by the next launch of the flow, or written back by the walker in
  // a cycle without a launch, whichever comes first. Each kind is ready for its next skip once
  // nothing of the last one waits. A cell dequeued before the flush or the truncating dequeue
  // is still launched up to two (flush) or one (truncation) cycles after the message and must
  // keep its old number, so a skip is held back that long.
  logic   [   CLASSES-1:0] flush_pend_q;
  logic   [   CLASSES-1:0] flush_pend_next;
  logic   [ NODE_BITS-1:0] flush_dst_q;
  count_t                  flush_skip_q    [CLASSES];
  count_t                  flush_skip_next [CLASSES];
  logic   [           1:0] flush_hold_q;
  logic   [           1:0] trunc_hold_q;
  logic                    flush_ready;
  logic                    trunc_ready;
  logic                    trunc_pend_q;
  logic                    trunc_pend_next;
  logic   [    FLOW_W-1:0] trunc_flow_q;
  count_t                  trunc_skip_q;
  count_t                  trunc_skip_next;
  logic                    flush_ready_q;
  logic                    trunc_ready_q;
  logic                    walk_read;
  logic                    walk_q;
  logic   [CLASS_BITS-1:0] walk_class;
  logic   [    FLOW_W-1:0] walk_flow;
  logic   [    FLOW_W-1:0] trunc_flow_in;
  logic                    flush_hit;
  logic                    trunc_hit;
  count_t                  skip_sum;
  logic   [CLASS_BITS-1:0] read_class;

  always_comb begin
    flow_in       = launch_flow;
    trunc_flow_in = {trunc_skip_queue[LBS_CLASS_W+:NODE_BITS], trunc_skip_queue[CLASS_BITS-1:0]};

    flush_ready   = (flush_pend_q != '0) && (flush_hold_q == '0);
    trunc_ready   = trunc_pend_q && (trunc_hold_q == '0);

    // Walker target: the lowest pending class of the flush, else the truncated queue
    walk_class    = '0;
    for (int c = CLASSES - 1; c >= 0; c--) if (flush_pend_q[c]) walk_class = CLASS_BITS'(c);
    walk_flow = flush_ready ? {flush_dst_q, walk_class} : trunc_flow_q;
    walk_read = !launch_valid && !init_busy_q && (flush_ready || trunc_ready);

    seq_re = launch_valid || walk_read;
    seq_raddr = launch_valid ? flow_in : walk_flow;

    // Value read last cycle, with the write of that cycle bypassed, plus any pending skip
    read_class = read_flow_q[CLASS_BITS-1:0];
    seq_old = (last_valid_q && (last_addr_q == read_flow_q)) ? last_write_q : seq_rdata;
    flush_hit  = flush_pend_q[read_class] && (flush_hold_q == '0) &&
        (read_flow_q[FLOW_W-1:CLASS_BITS] == flush_dst_q);
    trunc_hit = trunc_ready && (trunc_flow_q == read_flow_q);
    skip_sum = '0;
    if (flush_hit) skip_sum = flush_skip_q[read_class];
    if (trunc_hit) begin
      skip_sum.seq  = skip_sum.seq + trunc_skip_q.seq;
      skip_sum.ends = skip_sum.ends + trunc_skip_q.ends;
    end
    seq_eff.seq  = seq_old.seq + skip_sum.seq;
    seq_eff.ends = seq_old.ends + skip_sum.ends;

    if (init_busy_q) begin
      seq_we    = 1'b1;
      seq_waddr = init_addr_q;
      seq_wdata = '0;
    end else begin
      seq_we         = stage_valid_q || walk_q;
      seq_waddr      = read_flow_q;
      seq_wdata.seq  = seq_eff.seq + LBS_SEQ_W'(stage_valid_q);
      seq_wdata.ends = seq_eff.ends + (stage_valid_q ? LBS_ENDS_W'(stage_nends_q) : '0);
    end

    // Pending skips: consumed by this cycle's write, then new messages added
    flush_pend_next = flush_pend_q;
    trunc_pend_next = trunc_pend_q;
    for (int c = 0; c < CLASSES; c++) flush_skip_next[c] = flush_skip_q[c];
    trunc_skip_next = trunc_skip_q;
    if ((stage_valid_q || walk_q) && flush_hit) begin
      flush_pend_next[read_class] = 1'b0;
      flush_skip_next[read_class] = '0;
    end
    if ((stage_valid_q || walk_q) && trunc_hit) begin
      trunc_pend_next = 1'b0;
      trunc_skip_next = '0;
    end
    if (flush_skip_valid) begin
      for (int c = 0; c < CLASSES; c++) begin
        if ((flush_skip_cells[c] != '0) || (flush_skip_ends[c] != '0)) begin
          flush_pend_next[c]      = 1'b1;
          flush_skip_next[c].seq  = flush_skip_next[c].seq + flush_skip_cells[c];
          flush_skip_next[c].ends = flush_skip_next[c].ends + flush_skip_ends[c];
        end
      end
    end
    if (trunc_skip_valid) begin
      trunc_pend_next      = 1'b1;
      trunc_skip_next.seq  = trunc_skip_next.seq + trunc_skip_cells;
      trunc_skip_next.ends = trunc_skip_next.ends + trunc_skip_ends;
    end
  end

  lbs_ram_1r1w #(
      .DEPTH(FLOWS),
      .WIDTH(COUNT_W)
  ) u_seq_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (seq_re),
      .raddr(seq_raddr),
      .rdata(seq_rdata),
      .we   (seq_we),
      .waddr(seq_waddr),
      .wdata(seq_wdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_addr_q   <= '0;
      init_busy_q   <= 1'b1;
      init_done     <= 1'b0;
      last_valid_q  <= 1'b0;
      last_addr_q   <= '0;
      last_write_q  <= '0;
      stage_valid_q <= 1'b0;
      walk_q        <= 1'b0;
      read_flow_q   <= '0;
      stage_idx_q   <= '0;
      stage_nends_q <= '0;
      flush_pend_q  <= '0;
      flush_dst_q   <= '0;
      trunc_pend_q  <= 1'b0;
      flush_hold_q  <= '0;
      trunc_hold_q  <= '0;
      trunc_flow_q  <= '0;
      trunc_skip_q  <= '0;
      flush_ready_q <= 1'b1;
      trunc_ready_q <= 1'b1;
      for (int c = 0; c < CLASSES; c++) flush_skip_q[c] <= '0;
    end else begin
      if (init_busy_q) begin
        init_addr_q <= init_addr_q + 1'b1;
        if (init_addr_q == FLOW_W'(FLOWS - 1)) init_busy_q <= 1'b0;
      end
      init_done     <= !init_busy_q;
      last_valid_q  <= seq_we && !init_busy_q;
      last_addr_q   <= seq_waddr;
      last_write_q  <= seq_wdata;
      stage_valid_q <= launch_valid && !init_busy_q;
      walk_q        <= walk_read;
      read_flow_q   <= seq_raddr;
      stage_idx_q   <= launch_idx;
      stage_nends_q <= launch_nends;
      flush_pend_q  <= flush_pend_next;
      trunc_pend_q  <= trunc_pend_next;
      trunc_skip_q  <= trunc_skip_next;
      flush_ready_q <= flush_pend_next == '0;
      trunc_ready_q <= !trunc_pend_next;
      for (int c = 0; c < CLASSES; c++) flush_skip_q[c] <= flush_skip_next[c];
      if (flush_skip_valid) flush_dst_q <= flush_skip_dst[NODE_BITS-1:0];
      if (trunc_skip_valid) trunc_flow_q <= trunc_flow_in;
      if (flush_skip_valid) flush_hold_q <= 2'd2;
      else if (flush_hold_q != '0) flush_hold_q <= flush_hold_q - 1'b1;
      if (trunc_skip_valid) trunc_hold_q <= 2'd1;
      else if (trunc_hold_q != '0) trunc_hold_q <= trunc_hold_q - 1'b1;
    end
  end

  // -----------------------------------------------------------------------------------------

  assign flush_skip_ready = flush_ready_q;
  assign trunc_skip_ready = trunc_ready_q;

  assign count_valid      = stage_valid_q;
  assign count_idx        = stage_idx_q;
  assign count            = seq_eff;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) launch_valid |-> init_done);
  // A new flush skip for another destination waits for the previous one to be written back
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_skip_valid && (flush_pend_q != '0) |-> (flush_skip_dst[NODE_BITS-1:0] == flush_dst_q));
  assert property (@(posedge clk) disable iff (!rst_n)
      trunc_skip_valid && trunc_pend_q |-> (trunc_flow_in == trunc_flow_q));
  // The walker and a launch never share the write port
  assert property (@(posedge clk) disable iff (!rst_n) !(walk_q && stage_valid_q));
  a_flush_skip_taken :
  assert property (@(posedge clk) disable iff (!rst_n) flush_skip_valid |-> flush_skip_ready);
  a_trunc_skip_taken :
  assert property (@(posedge clk) disable iff (!rst_n) trunc_skip_valid |-> trunc_skip_ready);
  a_flush_ready_empty :
  assert property (@(posedge clk) disable iff (!rst_n) flush_skip_ready |-> flush_pend_q == '0);
  a_trunc_ready_empty :
  assert property (@(posedge clk) disable iff (!rst_n) trunc_skip_ready |-> !trunc_pend_q);
`endif

endmodule
