// Matching of the CIOQ arbiter against the wavefront of the specification, bound to lbs_cioq_arb
module lbs_cioq_arb_props
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    localparam int unsigned N = CFG.nodes,
    localparam int unsigned NODE_BITS = $clog2(CFG.nodes)
) (
    input logic clk,
    input logic rst_n,

    input logic                        start,
    input logic [        N-1:0][N-1:0] req,
    input logic [NODE_BITS-1:0]        diagonal,
    input logic [        N-1:0]        row_allow,
    input logic [        N-1:0]        col_allow,

    input logic                grant_valid,
    input logic [N-1:0][N-1:0] grant,
    input logic [N-1:0][N-1:0] grant_rotated
);

  typedef logic [N-1:0][N-1:0] matrix_t;

  // Inputs of each start, in output coordinates, two cycles on to meet their matching
  typedef struct packed {
    logic                 valid;
    matrix_t              req;
    logic [N-1:0]         row_allow;
    logic [N-1:0]         col_allow;
    logic [NODE_BITS-1:0] diagonal;
  } taken_t;

  taken_t taken_now;
  taken_t taken_q[2];

  always_comb begin
    taken_now.valid     = start;
    taken_now.diagonal  = diagonal;
    taken_now.row_allow = row_allow;
    for (int k = 0; k < N; k++) begin
      taken_now.col_allow[k] = col_allow[(k+N-int'(diagonal))%N];
      for (int i = 0; i < N; i++) taken_now.req[i][k] = req[i][(k+N-int'(diagonal))%N];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q[0] <= '0;
      taken_q[1] <= '0;
    end else begin
      taken_q[0] <= taken_now;
      taken_q[1] <= taken_q[0];
    end
  end

  // Reference: steps x = 0 to N - 1, pairs (i, (i + d + x) mod N) for every input at once
  taken_t          seen;
  matrix_t         open_req;
  matrix_t         expected;
  logic    [N-1:0] row_free;
  logic    [N-1:0] col_free;

  assign seen = taken_q[1];

  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int k = 0; k < N; k++) begin
        open_req[i][k] = seen.req[i][k] && seen.row_allow[i] && seen.col_allow[k];
      end
    end
    row_free = '1;
    col_free = '1;
    expected = '0;
    for (int x = 0; x < N; x++) begin
      for (int i = 0; i < N; i++) begin
        automatic int k = (i + int'(seen.diagonal) + x) % N;
        if (open_req[i][k] && row_free[i] && col_free[k]) begin
          expected[i][k] = 1'b1;
          row_free[i] = 1'b0;
          col_free[k] = 1'b0;
        end
      end
    end
  end

  // Rows and columns the matching takes, and a second grant in any of them
  logic    [N-1:0] row_taken;
  logic    [N-1:0] col_taken;
  logic    [N-1:0] row_twice;
  logic    [N-1:0] col_twice;
  matrix_t         left_open;
  matrix_t         rotated_back;

  always_comb begin
    row_taken = '0;
    col_taken = '0;
    row_twice = '0;
    col_twice = '0;
    for (int i = 0; i < N; i++) begin
      for (int k = 0; k < N; k++) begin
        if (grant[i][k]) begin
          row_twice[i] |= row_taken[i];
          col_twice[k] |= col_taken[k];
          row_taken[i] = 1'b1;
          col_taken[k] = 1'b1;
        end
      end
    end
    for (int i = 0; i < N; i++) begin
      for (int k = 0; k < N; k++) begin
        left_open[i][k] = open_req[i][k] && !row_taken[i] && !col_taken[k];
        rotated_back[i][k] = grant_rotated[i][(k+N-int'(seen.diagonal))%N];
      end
    end
  end

  logic is_matching;
  logic is_maximal;
  logic is_requested;
  logic is_reference;
  logic is_rotated;
  logic valid_in_time;

  assign is_matching   = (row_twice == '0) && (col_twice == '0);
  assign is_maximal    = left_open == '0;
  assign is_requested  = (grant & ~open_req) == '0;
  assign is_reference  = grant == expected;
  assign is_rotated    = rotated_back == grant;
  assign valid_in_time = grant_valid == seen.valid;

`ifdef FORMAL
  a_matching :
  assert property (@(posedge clk) !rst_n || !grant_valid || is_matching);
  a_maximal :
  assert property (@(posedge clk) !rst_n || !grant_valid || is_maximal);
  a_requested :
  assert property (@(posedge clk) !rst_n || !grant_valid || is_requested);
  a_reference :
  assert property (@(posedge clk) !rst_n || !grant_valid || is_reference);
  a_rotated :
  assert property (@(posedge clk) !rst_n || !grant_valid || is_rotated);
  a_valid_in_time :
  assert property (@(posedge clk) !rst_n || valid_in_time);
  a_idle_empty :
  assert property (@(posedge clk) !rst_n || grant_valid || ((grant == '0) && (grant_rotated == '0)));
`else
  a_matching :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> is_matching);
  a_maximal :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> is_maximal);
  a_requested :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> is_requested);
  a_reference :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> is_reference);
  a_rotated :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> is_rotated);
  a_valid_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ##2 grant_valid);
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !grant_valid |-> grant == '0 && grant_rotated == '0);

  // Checks made, printed at the end so that a run shows the properties were exercised
  int unsigned checks = 0;
  int unsigned grants = 0;

  always_ff @(posedge clk) begin
    if (rst_n && grant_valid) checks <= checks + 1;
    if (rst_n && grant_valid) grants <= grants + $countones(grant);
  end

  final $display("SVA %m: %0d matchings checked, %0d grants", checks, grants);
`endif

endmodule

`ifndef FORMAL
bind lbs_cioq_arb lbs_cioq_arb_props #(
    .CFG(CFG)
) u_cioq_arb_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .req          (req),
    .diagonal     (diagonal),
    .row_allow    (row_allow),
    .col_allow    (col_allow),
    .grant_valid  (grant_valid),
    .grant        (grant),
    .grant_rotated(grant_rotated)
);
`endif
