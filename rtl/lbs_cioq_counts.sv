// Request counts of the CIOQ scheduler, one set per pair (i, k) of the whole matrix. Every pair
// has its live count c, the flags c >= 1 and c >= 2 for the next request, and a pending value p for
// the one capture of its slice in flight. From the start of a capture p counts the pair's grants;
// the count part of the capture turns it into the captured count less those grants, after which
// it falls with every grant, and a row the agreement does not apply is set to 0. The apply loads
// c from p one slot ahead of its match slot, so that its flags are ready like any other count's.
module lbs_cioq_counts
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    localparam int unsigned N = CFG.nodes,
    localparam int unsigned NODE_BITS = $clog2(CFG.nodes),
    localparam int unsigned K = cioq_slice_rounds(CFG),
    localparam int unsigned SLICE_W = $clog2(K)
) (
    input logic clk,
    input logic rst_n,

    // Grants of one match slot, folded in when update is high
    input logic                update,
    input logic [N-1:0][N-1:0] grant,

    // Frame start: every count to 0 and no capture in flight applied
    input logic clear,

    // Start of a capture's grant count, and the apply of a slice's capture
    input logic               start,
    input logic [SLICE_W-1:0] start_slice,
    input logic               start_arm,
    input logic               apply,
    input logic [SLICE_W-1:0] apply_slice,

    // Count part of a received block, and this node's own
    input logic                                          fold_valid,
    input logic [     NODE_BITS-1:0]                     fold_row,
    input logic [       SLICE_W-1:0]                     fold_slice,
    input logic [LBS_CIOQ_SLICE-1:0][LBS_CIOQ_CNT_W-1:0] fold_count,
    input logic                                          own_valid,
    input logic [     NODE_BITS-1:0]                     own_row,
    input logic [       SLICE_W-1:0]                     own_slice,
    input logic [LBS_CIOQ_SLICE-1:0][LBS_CIOQ_CNT_W-1:0] own_count,

    // Rows of a slice that the agreement does not apply
    input logic               zero_valid,
    input logic [SLICE_W-1:0] zero_slice,
    input logic [      N-1:0] zero_rows,

    // Flags of the counts for the next request
    output logic [N-1:0][N-1:0] ge1,
    output logic [N-1:0][N-1:0] ge2
);

  localparam int unsigned SLICES = cioq_slices(CFG);
  localparam int unsigned CNT_W = LBS_CIOQ_CNT_W;
  localparam logic [CNT_W-1:0] CNT_MAX = '1;

  typedef logic [CNT_W-1:0] count_t;

  // Slice controls, decoded once
  logic [SLICES-1:0] start_hit;
  logic [SLICES-1:0] apply_hit;
  logic [SLICES-1:0] zero_hit;
  logic [SLICES-1:0] fold_hit;
  logic [SLICES-1:0] own_hit;
  logic [SLICES-1:0] armed;
  logic [     N-1:0] fold_row_hit;
  logic [     N-1:0] own_row_hit;

  always_comb begin
    for (int s = 0; s < SLICES; s++) begin
      start_hit[s] = start && (start_slice == SLICE_W'(s));
      apply_hit[s] = apply && (apply_slice == SLICE_W'(s)) && armed[s];
      zero_hit[s]  = zero_valid && (zero_slice == SLICE_W'(s));
      fold_hit[s]  = fold_valid && (fold_slice == SLICE_W'(s));
      own_hit[s]   = own_valid && (own_slice == SLICE_W'(s));
    end
    for (int i = 0; i < N; i++) begin
      fold_row_hit[i] = fold_row == NODE_BITS'(i);
      own_row_hit[i]  = own_row == NODE_BITS'(i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= '0;
    end else if (clear) begin
      armed <= '0;
    end else begin
      for (int s = 0; s < SLICES; s++) begin
        if (start_hit[s]) armed[s] <= start_arm;
      end
    end
  end

  // Captured count less the grants counted so far and this cycle's, floored at 0
  function automatic count_t fold_in(count_t captured, count_t counted, logic granted);
    logic [CNT_W:0] diff;
    diff = {1'b0, captured} - {1'b0, counted} - (CNT_W + 1)'(granted);
    return diff[CNT_W] ? '0 : diff[CNT_W-1:0];
  endfunction

  function automatic count_t less_grant(count_t value, logic granted);
    return (granted && (value != '0)) ? value - 1'b1 : value;
  endfunction

  // Per (row, slice): the pending values of the row's slice still count grants
  logic [N-1:0][SLICES-1:0] counting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        for (int s = 0; s < SLICES; s++) begin
          if (start_hit[s]) counting[i][s] <= 1'b1;
          else if ((zero_hit[s] && zero_rows[i]) || (fold_hit[s] && fold_row_hit[i]) ||
                   (own_hit[s] && own_row_hit[i]))
            counting[i][s] <= 1'b0;
        end
      end
    end
  end

  logic [N-1:0][N-1:0][CNT_W-1:0] count_q;
  logic [N-1:0][N-1:0][CNT_W-1:0] pending_q;

  for (genvar i = 0; i < N; i++) begin : gen_row
    for (genvar k = 0; k < N; k++) begin : gen_pair
      localparam int unsigned S = k / LBS_CIOQ_SLICE;
      localparam int unsigned B = k % LBS_CIOQ_SLICE;

      logic   granted;
      count_t count_next;
      count_t pending_next;

      always_comb begin
        granted = update && grant[i][k];

        if (start_hit[S]) pending_next = CNT_W'(granted);
        else if (zero_hit[S] && zero_rows[i]) pending_next = '0;
        else if (fold_hit[S] && fold_row_hit[i] && counting[i][S])
          pending_next = fold_in(fold_count[B], pending_q[i][k], granted);
        else if (own_hit[S] && own_row_hit[i] && counting[i][S])
          pending_next = fold_in(own_count[B], pending_q[i][k], granted);
        else if (counting[i][S]) pending_next = pending_q[i][k] + CNT_W'(granted);
        else pending_next = less_grant(pending_q[i][k], granted);

        if (clear) count_next = '0;
        else if (apply_hit[S]) count_next = pending_next;
        else count_next = less_grant(count_q[i][k], granted);
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[i][k]   <= '0;
          pending_q[i][k] <= '0;
          ge1[i][k]       <= 1'b0;
          ge2[i][k]       <= 1'b0;
        end else begin
          count_q[i][k]   <= count_next;
          pending_q[i][k] <= pending_next;
          ge1[i][k]       <= count_next != '0;
          ge2[i][k]       <= count_next[CNT_W-1:1] != '0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_start_not_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !(start && clear));
  a_start_not_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(start && apply && (start_slice == apply_slice)));
  a_start_slice_range :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> 32'(start_slice) < K);
  a_apply_slice_range :
  assert property (@(posedge clk) disable iff (!rst_n) apply |-> 32'(apply_slice) < K);
  a_own_row_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      fold_valid && own_valid |-> fold_row != own_row);
  for (genvar i = 0; i < N; i++) begin : gen_row_checks
    for (genvar k = 0; k < N; k++) begin : gen_pair_checks
      localparam int unsigned S = k / LBS_CIOQ_SLICE;
      // A grant needs a count, except the one folded in right after an apply, which was made
      // against the count the apply replaced
      a_grant_has_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          update && grant[i][k] |-> ge1[i][k] || $past(
          apply_hit[S], 2
      ));
      a_flags_match :
      assert property (@(posedge clk) disable iff (!rst_n)
          ge1[i][k] == (count_q[i][k] != '0) && ge2[i][k] == (count_q[i][k] > 8'd1));
      a_grant_count_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          counting[i][S] && update && grant[i][k] && !start_hit[S] |-> pending_q[i][k] != CNT_MAX);
      a_count_no_rise :
      assert property (@(posedge clk) disable iff (!rst_n)
          !clear && !apply_hit[S] |=> count_q[i][k] <= $past(
          count_q[i][k]
      ));
    end
  end
`endif

endmodule
