// Request counts of the CIOQ scheduler, one set per pair (i, k) of the whole matrix. Every pair
// has its live count c, the flags c >= 1 and c >= 2 for the next request, and for the one capture
// of its slice in flight the captured count q and the grants g made since the capture started or
// since the last frame start, whichever came later. The apply loads c with q - g, floored at 0,
// one slot ahead of its match slot, so that its flags are ready like any other count's.
module lbs_cioq_counts
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    localparam int unsigned N = CFG.nodes,
    localparam int unsigned K = cioq_slice_rounds(CFG),
    localparam int unsigned SLICE_W = $clog2(K),
    localparam int unsigned SLICES = cioq_slices(CFG)
) (
    input logic clk,
    input logic rst_n,

    // Grants of one match slot, valid for one cycle and zero otherwise
    input logic [N-1:0][N-1:0] grant,

    // Frame start: every count to 0, except a slice applied at the frame start's own match
    // slot, and every grant count restarted
    input logic clear,

    // Time base jump: no capture in flight is applied
    input logic restart,

    // Start of a capture's grant count, and the apply of a slice's capture, one bit per slice
    input logic [SLICES-1:0] start,
    input logic [SLICES-1:0] apply,

    // Count part of a received block and this node's own, with the row and slice one-hot
    input logic [             N-1:0]                     fold_rows,
    input logic [        SLICES-1:0]                     fold_slices,
    input logic [LBS_CIOQ_SLICE-1:0][LBS_CIOQ_CNT_W-1:0] fold_count,
    input logic [             N-1:0]                     own_rows,
    input logic [        SLICES-1:0]                     own_slices,
    input logic [LBS_CIOQ_SLICE-1:0][LBS_CIOQ_CNT_W-1:0] own_count,

    // Rows of a slice that the agreement does not apply
    input logic               zero_valid,
    input logic [SLICE_W-1:0] zero_slice,
    input logic [      N-1:0] zero_rows,

    // Flags of the counts for the next request
    output logic [N-1:0][N-1:0] ge1,
    output logic [N-1:0][N-1:0] ge2
);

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
      start_hit[s] = start[s];
      apply_hit[s] = apply[s] && armed[s];
      zero_hit[s]  = zero_valid && (zero_slice == SLICE_W'(s));
      fold_hit[s]  = fold_slices[s];
      own_hit[s]   = own_slices[s];
    end
    for (int i = 0; i < N; i++) begin
      fold_row_hit[i] = fold_rows[i];
      own_row_hit[i]  = own_rows[i];
    end
  end

  // The apply of the slot before a frame start's clear. A slice applied there belongs to the
  // frame start's match slot, so the clear keeps it at its captured count.
  logic [SLICES-1:0] applied_one;
  logic [SLICES-1:0] applied_two;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed       <= '0;
      applied_one <= '0;
      applied_two <= '0;
    end else begin
      applied_one <= apply_hit;
      applied_two <= applied_one;
      if (restart) begin
        armed <= '0;
      end else begin
        for (int s = 0; s < SLICES; s++) begin
          if (start_hit[s]) armed[s] <= 1'b1;
        end
      end
    end
  end

  function automatic count_t less_grant(count_t value, logic granted);
    return (granted && (value != '0)) ? value - 1'b1 : value;
  endfunction

  // Captured count less the grants counted and this cycle's, floored at 0
  function automatic count_t applied(count_t captured, count_t counted, logic granted);
    logic [CNT_W+1:0] diff;
    diff = {2'b0, captured} - {2'b0, counted} - (CNT_W + 2)'(granted);
    return diff[CNT_W+1] ? '0 : diff[CNT_W-1:0];
  endfunction

  // Per (row, slice): the capture still takes its count part
  logic [N-1:0][SLICES-1:0] open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        for (int s = 0; s < SLICES; s++) begin
          if (start_hit[s]) open[i][s] <= 1'b1;
          else if ((zero_hit[s] && zero_rows[i]) || (fold_hit[s] && fold_row_hit[i]) ||
                   (own_hit[s] && own_row_hit[i]))
            open[i][s] <= 1'b0;
        end
      end
    end
  end

  logic [N-1:0][N-1:0][CNT_W-1:0] count_q;
  logic [N-1:0][N-1:0][CNT_W-1:0] captured_q;
  logic [N-1:0][N-1:0][CNT_W-1:0] granted_q;

  for (genvar i = 0; i < N; i++) begin : gen_row
    for (genvar k = 0; k < N; k++) begin : gen_pair
      localparam int unsigned S = k / LBS_CIOQ_SLICE;
      localparam int unsigned B = k % LBS_CIOQ_SLICE;

      logic   granted;
      count_t count_next;
      count_t captured_next;
      count_t granted_next;

      always_comb begin
        granted = grant[i][k];

        if (start_hit[S]) captured_next = '0;
        else if (zero_hit[S] && zero_rows[i]) captured_next = '0;
        else if (fold_hit[S] && fold_row_hit[i] && open[i][S]) captured_next = fold_count[B];
        else if (own_hit[S] && own_row_hit[i] && open[i][S]) captured_next = own_count[B];
        else captured_next = captured_q[i][k];

        if (start_hit[S]) granted_next = CNT_W'(granted);
        else if (clear) granted_next = '0;
        else if (granted && (granted_q[i][k] != CNT_MAX)) granted_next = granted_q[i][k] + 1'b1;
        else granted_next = granted_q[i][k];

        if (clear) count_next = applied_two[S] ? captured_q[i][k] : '0;
        else if (apply_hit[S]) count_next = applied(captured_q[i][k], granted_q[i][k], granted);
        else count_next = less_grant(count_q[i][k], granted);

      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[i][k]    <= '0;
          captured_q[i][k] <= '0;
          granted_q[i][k]  <= '0;
          ge1[i][k]        <= 1'b0;
          ge2[i][k]        <= 1'b0;
        end else begin
          count_q[i][k]    <= count_next;
          captured_q[i][k] <= captured_next;
          granted_q[i][k]  <= granted_next;
          ge1[i][k]        <= count_next != '0;
          ge2[i][k]        <= count_next[CNT_W-1:1] != '0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_start_not_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !((start != '0) && clear));
  a_apply_not_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !((apply_hit != '0) && clear));
  a_start_not_apply :
  assert property (@(posedge clk) disable iff (!rst_n) (start & apply) == '0);
  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(start) && $onehot0(apply));
  a_own_row_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (fold_rows & own_rows) == '0);
  a_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      fold_rows
  ) && $onehot0(
      own_rows
  ) && $onehot0(
      fold_slices
  ) && $onehot0(
      own_slices
  ));
  // The apply takes the captured count as it stands, because the slice then neither starts,
  // nor takes a count part, nor is zeroed
  a_apply_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (apply & armed & (start | ((fold_rows != '0) ? fold_slices : '0) |
      ((own_rows != '0) ? own_slices : '0) | (zero_valid ? zero_hit : '0))) == '0);
  for (genvar i = 0; i < N; i++) begin : gen_row_checks
    for (genvar k = 0; k < N; k++) begin : gen_pair_checks
      localparam int unsigned S = k / LBS_CIOQ_SLICE;
      // A grant needs a count, except the one folded in right after an apply, which was made
      // against the count the apply replaced
      a_grant_has_count :
      assert property (@(posedge clk) disable iff (!rst_n) grant[i][k] |-> ge1[i][k] || $past(
          apply_hit[S], 2
      ));
      a_flags_match :
      assert property (@(posedge clk) disable iff (!rst_n)
          ge1[i][k] == (count_q[i][k] != '0) && ge2[i][k] == (count_q[i][k] > 8'd1));
      a_count_no_rise :
      assert property (@(posedge clk) disable iff (!rst_n)
          !clear && !apply_hit[S] |=> count_q[i][k] <= $past(
          count_q[i][k]
      ));
      a_clear_keeps_capture :
      assert property (@(posedge clk) disable iff (!rst_n)
          clear |=> count_q[i][k] == ($past(applied_two[S]) ? $past(captured_q[i][k]) : '0));
      a_clear_restarts_grants :
      assert property (@(posedge clk) disable iff (!rst_n)
          clear && !start_hit[S] |=> granted_q[i][k] == '0);
    end
  end
`endif

endmodule
