// Proof harness of the CIOQ counts after a frame start: two copies, each closed through its own
// arbiter, from any state and with the same inputs
module lbs_cioq_clear_formal
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_N4,
    localparam int unsigned N = CFG.nodes,
    localparam int unsigned NODE_BITS = $clog2(CFG.nodes),
    localparam int unsigned K = cioq_slice_rounds(CFG),
    localparam int unsigned SLICE_W = $clog2(K),
    localparam int unsigned SLICES = cioq_slices(CFG)
) (
    input logic clk,

    input logic                                          tick,
    input logic                                          clear,
    input logic                                          restart,
    input logic [        SLICES-1:0]                     start,
    input logic [        SLICES-1:0]                     apply,
    input logic [             N-1:0]                     fold_rows,
    input logic [        SLICES-1:0]                     fold_slices,
    input logic [LBS_CIOQ_SLICE-1:0][LBS_CIOQ_CNT_W-1:0] fold_count,
    input logic [             N-1:0]                     own_rows,
    input logic [        SLICES-1:0]                     own_slices,
    input logic [LBS_CIOQ_SLICE-1:0][LBS_CIOQ_CNT_W-1:0] own_count,
    input logic                                          zero_valid,
    input logic [       SLICE_W-1:0]                     zero_slice,
    input logic [             N-1:0]                     zero_rows,
    input logic [     NODE_BITS-1:0]                     diagonal,
    input logic [             N-1:0]                     row_allow,
    input logic [             N-1:0]                     col_allow
);

  localparam int unsigned COPIES = 2;

  typedef logic [N-1:0][N-1:0] matrix_t;

  // The units are never reset, so both copies start from any state
  logic rst_n;

  assign rst_n = 1'b1;

  // Bit p of a request row stands for output (p + d) mod N
  function automatic logic [N-1:0] rotate_in(logic [N-1:0] row, logic [NODE_BITS-1:0] d);
    logic [N-1:0] rotated;
    for (int p = 0; p < N; p++) rotated[p] = row[NODE_BITS'(p)+d];
    return rotated;
  endfunction

  // Timing of the scheduler. The arbiter starts in every other cycle, and its grants come back
  // two cycles later, in the next start cycle. A capture starts, a slice is applied and the
  // counts are cleared in start cycles, and the clear comes with the frame start's matching,
  // which is empty. Count parts and vetoes come in the other cycles, each one row and slice.
  logic tick_q = 1'b0;

  always_ff @(posedge clk) tick_q <= tick;

  always_comb begin
    assume (tick != tick_q);
    assume (!start || tick);
    assume (!apply || tick);
    assume (!clear || (tick && (row_allow == '0)));
    assume ((start & apply) == '0);
    assume (!(clear && ((start != '0) || (apply != '0))));
    assume (!tick || ((fold_rows == '0) && (own_rows == '0) && !zero_valid));
    assume (((fold_rows & (fold_rows - 1'b1)) == '0) && ((own_rows & (own_rows - 1'b1)) == '0));
    assume ((fold_rows & own_rows) == '0);
    assume (((fold_slices & (fold_slices - 1'b1)) == '0) &&
            ((own_slices & (own_slices - 1'b1)) == '0) && (32'(zero_slice) < K));
  end

  matrix_t ge1[COPIES];
  matrix_t ge2[COPIES];
  matrix_t grant[COPIES];
  matrix_t grant_rotated[COPIES];
  logic    grant_valid[COPIES];
  matrix_t req_rotated[COPIES];

  for (genvar c = 0; c < COPIES; c++) begin : gen_copy
    // The request of a pair granted in the slot before is its count less that grant, which the
    // counts take only in this cycle
    always_comb begin
      for (int i = 0; i < N; i++) begin
        logic [N-1:0] row;
        for (int k = 0; k < N; k++) row[k] = grant[c][i][k] ? ge2[c][i][k] : ge1[c][i][k];
        req_rotated[c][i] = rotate_in(row, diagonal);
      end
    end

    lbs_cioq_arb #(
        .CFG(CFG)
    ) u_arb (
        .clk          (clk),
        .rst_n        (rst_n),
        .start        (tick),
        .req          (req_rotated[c]),
        .diagonal     (diagonal),
        .row_allow    (row_allow),
        .col_allow    (rotate_in(col_allow, diagonal)),
        .grant_valid  (grant_valid[c]),
        .grant        (grant[c]),
        .grant_rotated(grant_rotated[c])
    );

    lbs_cioq_counts #(
        .CFG(CFG)
    ) u_counts (
        .clk        (clk),
        .rst_n      (rst_n),
        .grant      (grant[c]),
        .clear      (clear),
        .restart    (restart),
        .start      (start),
        .apply      (apply),
        .fold_rows  (fold_rows),
        .fold_slices(fold_slices),
        .fold_count (fold_count),
        .own_rows   (own_rows),
        .own_slices (own_slices),
        .own_count  (own_count),
        .zero_valid (zero_valid),
        .zero_slice (zero_slice),
        .zero_rows  (zero_rows),
        .ge1        (ge1[c]),
        .ge2        (ge2[c])
    );

    // The arbiter starts in step with the tick from its first cycle
    always_comb begin
      assume (u_arb.half_valid == tick_q);
      assume (u_arb.grant_valid == tick);
    end
  end

  // Progress since the start: a capture of every slice, then a clear in a later start cycle
  logic [SLICES-1:0] started = '0;
  logic              started_all;
  logic              cleared = 1'b0;
  logic [       2:0] since_clear = '0;
  logic              started_long = 1'b0;

  assign started_all = started == '1;

  always_ff @(posedge clk) begin
    started <= started | start;
    started_long <= started_all;
    if (clear && started_all) cleared <= 1'b1;
    if (!cleared) since_clear <= '0;
    else if (since_clear != '1) since_clear <= since_clear + 1'b1;
  end

  // Counts, grant counts and flags of both copies, and the arbiters' state
  logic same_counts;
  logic same_killed;
  logic same_arbiter;

  assign same_counts = (gen_copy[0].u_counts.count_q == gen_copy[1].u_counts.count_q) &&
      (gen_copy[0].u_counts.granted_q == gen_copy[1].u_counts.granted_q) &&
      (gen_copy[0].u_counts.captured_q == gen_copy[1].u_counts.captured_q) &&
      (gen_copy[0].u_counts.open == gen_copy[1].u_counts.open) &&
      (gen_copy[0].u_counts.armed == gen_copy[1].u_counts.armed) &&
      (gen_copy[0].u_counts.applied_one == gen_copy[1].u_counts.applied_one) &&
      (gen_copy[0].u_counts.applied_two == gen_copy[1].u_counts.applied_two) &&
      (ge1[0] == ge1[1]) && (ge2[0] == ge2[1]);

  // The arbiter's start in the clear's cycle is for the frame start's empty matching, so its
  // requests may still differ, but no row is free to take them
  assign same_killed = (gen_copy[0].u_arb.half_grant == gen_copy[1].u_arb.half_grant) &&
      (gen_copy[0].u_arb.half_row_free == gen_copy[1].u_arb.half_row_free) &&
      (gen_copy[0].u_arb.half_col_free == gen_copy[1].u_arb.half_col_free) &&
      (gen_copy[0].u_arb.half_diagonal == gen_copy[1].u_arb.half_diagonal) &&
      (grant[0] == grant[1]) && (grant_rotated[0] == grant_rotated[1]);
  assign same_arbiter = same_killed && (gen_copy[0].u_arb.half_req == gen_copy[1].u_arb.half_req);

`ifdef LBS_FORMAL_IN_FLIGHT
  // Without a capture since the start, a capture in flight at the clear can be applied with
  // different counts. The copies then grant differently, and they still differ once the next
  // capture of the slice, started after that apply, is applied in turn.
  logic [2:0] stage = '0;

  always_ff @(posedge clk) begin
    if (restart) stage <= '0;
    else if (clear) stage <= 3'd1;
    else if ((stage == 3'd1) && (apply != '0)) stage <= 3'd2;
    else if ((stage == 3'd2) && (start != '0)) stage <= 3'd3;
    else if ((stage == 3'd3) && (apply != '0)) stage <= 3'd4;
  end

  c_differ_after_apply :
  cover property (@(posedge clk) (stage == 3'd4) &&
                  (gen_copy[0].u_counts.count_q != gen_copy[1].u_counts.count_q));
`else
  // From the capture on, the slice's capture state is alike, and the record of its applies from
  // the cycle after
  a_same_capture :
  assert property (@(posedge clk) !started_all || (
      (gen_copy[0].u_counts.captured_q == gen_copy[1].u_counts.captured_q) &&
      (gen_copy[0].u_counts.open == gen_copy[1].u_counts.open) &&
      (gen_copy[0].u_counts.armed == gen_copy[1].u_counts.armed) &&
      (gen_copy[0].u_counts.applied_one == gen_copy[1].u_counts.applied_one)));
  a_same_applied :
  assert property (@(posedge clk) !started_long ||
      (gen_copy[0].u_counts.applied_two == gen_copy[1].u_counts.applied_two));
  a_same_counts :
  assert property (@(posedge clk) !cleared || same_counts);
  a_same_arbiter :
  assert property (@(posedge clk) !cleared || same_killed);
  // The clear comes in a start cycle, which the induction has to be told
  a_clear_phase :
  assert property (@(posedge clk) !cleared || (since_clear == '1) || (tick == since_clear[0]));
  a_same_requests :
  assert property (@(posedge clk) !cleared || (since_clear < 3'd2) || same_arbiter);

  c_cleared_with_grants :
  cover property (@(posedge clk) cleared && (since_clear >= 3'd3) && (grant[0] != '0));
`endif

endmodule
