// Wrapped wavefront arbiter of the CIOQ scheduler. The requests come with each row rotated by the
// starting diagonal, so that step x of the wavefront always takes the cells (i, (i + x) mod N) of
// the rotated matrix and the diagonals are fixed wiring. About half of the N steps run in the start
// cycle and the rest in the next one, with the free rows and columns registered between them. The
// grants are registered both as they are, for the next requests, and rotated back, and the
// matching is valid for the one cycle after that.
module lbs_cioq_arb
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    localparam int unsigned N = CFG.nodes,
    localparam int unsigned NODE_BITS = $clog2(CFG.nodes)
) (
    input logic clk,
    input logic rst_n,

    // Requests of one match slot: bit p of row i, and bit p of the allowed columns, stand for
    // output (p + diagonal) mod N
    input logic                        start,
    input logic [        N-1:0][N-1:0] req,
    input logic [NODE_BITS-1:0]        diagonal,
    input logic [        N-1:0]        row_allow,
    input logic [        N-1:0]        col_allow,

    // Matching in the second cycle after start, grant[i][k] for input i and output k, and
    // grant_rotated in the coordinates of the requests
    output logic                grant_valid,
    output logic [N-1:0][N-1:0] grant,
    output logic [N-1:0][N-1:0] grant_rotated
);

  // Each half takes N/2 steps. The second half also rotates the grants back, but at N = 32 it
  // still had some 270 ps to spare where the first half missed the clock with one step more.
  // Where the split lies does not change the matching.
  localparam int unsigned HALF = N / 2;

  typedef logic [N-1:0][N-1:0] matrix_t;

  // Back to outputs: bit k takes rotated bit (k - d) mod N
  function automatic logic [N-1:0] rotate_out(logic [N-1:0] row, logic [NODE_BITS-1:0] d);
    logic [N-1:0] rotated;
    for (int k = 0; k < N; k++) rotated[k] = row[NODE_BITS'(k)-d];
    return rotated;
  endfunction

  // First half
  matrix_t first_grant;
  logic    [N-1:0] first_row_free;
  logic    [N-1:0] first_col_free;

  always_comb begin
    first_row_free = row_allow;
    first_col_free = col_allow;
    first_grant = '0;
    for (int x = 0; x < HALF; x++) begin
      for (int i = 0; i < N; i++) begin
        if (req[i][(i+x)%N] && first_row_free[i] && first_col_free[(i+x)%N]) begin
          first_grant[i][(i+x)%N] = 1'b1;
          first_row_free[i] = 1'b0;
          first_col_free[(i+x)%N] = 1'b0;
        end
      end
    end
  end

  // Between the halves we keep only the requests of the second half's cells
  logic                    half_valid;
  matrix_t                 half_req;
  matrix_t                 half_grant;
  logic    [        N-1:0] half_row_free;
  logic    [        N-1:0] half_col_free;
  logic    [NODE_BITS-1:0] half_diagonal;
  matrix_t                 second_cells;

  always_comb begin
    second_cells = '0;
    for (int x = HALF; x < N; x++) begin
      for (int i = 0; i < N; i++) second_cells[i][(i+x)%N] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid    <= 1'b0;
      half_req      <= '0;
      half_grant    <= '0;
      half_row_free <= '0;
      half_col_free <= '0;
      half_diagonal <= '0;
    end else begin
      half_valid <= start;
      if (start) begin
        half_req      <= req & second_cells;
        half_grant    <= first_grant;
        half_row_free <= first_row_free;
        half_col_free <= first_col_free;
        half_diagonal <= diagonal;
      end
    end
  end

  // Second half
  matrix_t         rot_grant;
  matrix_t         result;
  logic    [N-1:0] row_free;
  logic    [N-1:0] col_free;

  always_comb begin
    row_free  = half_row_free;
    col_free  = half_col_free;
    rot_grant = half_grant;
    for (int x = HALF; x < N; x++) begin
      for (int i = 0; i < N; i++) begin
        if (half_req[i][(i+x)%N] && row_free[i] && col_free[(i+x)%N]) begin
          rot_grant[i][(i+x)%N] = 1'b1;
          row_free[i] = 1'b0;
          col_free[(i+x)%N] = 1'b0;
        end
      end
    end
    for (int i = 0; i < N; i++) result[i] = rotate_out(rot_grant[i], half_diagonal);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid   <= 1'b0;
      grant         <= '0;
      grant_rotated <= '0;
    end else begin
      grant_valid   <= half_valid;
      grant         <= half_valid ? result : '0;
      grant_rotated <= half_valid ? rot_grant : '0;
    end
  end

`ifndef SYNTHESIS
  // Requests and masks of the matching on the output, for the checks below, all in the rotated
  // coordinates of the requests
  matrix_t         sva_req_q;
  matrix_t         sva_req;
  logic    [N-1:0] sva_row_allow_q;
  logic    [N-1:0] sva_col_allow_q;
  logic    [N-1:0] sva_row_allow;
  logic    [N-1:0] sva_col_allow;
  matrix_t         sva_open;
  logic    [N-1:0] sva_row_taken;
  logic    [N-1:0] sva_col_taken;
  logic    [N-1:0] sva_row_many;
  logic    [N-1:0] sva_col_many;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sva_req_q       <= '0;
      sva_req         <= '0;
      sva_row_allow_q <= '0;
      sva_col_allow_q <= '0;
      sva_row_allow   <= '0;
      sva_col_allow   <= '0;
    end else begin
      if (start) begin
        sva_req_q       <= req;
        sva_row_allow_q <= row_allow;
        sva_col_allow_q <= col_allow;
      end
      sva_req       <= sva_req_q;
      sva_row_allow <= sva_row_allow_q;
      sva_col_allow <= sva_col_allow_q;
    end
  end

  always_comb begin
    sva_row_taken = '0;
    sva_col_taken = '0;
    sva_row_many  = '0;
    sva_col_many  = '0;
    for (int i = 0; i < N; i++) begin
      for (int k = 0; k < N; k++) begin
        if (grant_rotated[i][k]) begin
          sva_row_many[i] |= sva_row_taken[i];
          sva_col_many[k] |= sva_col_taken[k];
          sva_row_taken[i] = 1'b1;
          sva_col_taken[k] = 1'b1;
        end
      end
    end
    for (int i = 0; i < N; i++) begin
      for (int k = 0; k < N; k++) begin
        sva_open[i][k] = sva_req[i][k] && sva_row_allow[i] && sva_col_allow[k] &&
            !sva_row_taken[i] && !sva_col_taken[k];
      end
    end
  end

  a_one_per_row :
  assert property (@(posedge clk) disable iff (!rst_n) sva_row_many == '0);
  a_one_per_col :
  assert property (@(posedge clk) disable iff (!rst_n) sva_col_many == '0);
  a_grant_has_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> (grant_rotated & ~sva_req) == '0);
  a_grant_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid |-> ((sva_row_taken & ~sva_row_allow) == '0) &&
      ((sva_col_taken & ~sva_col_allow) == '0));
  a_maximal :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> sva_open == '0);
  for (genvar i = 0; i < N; i++) begin : gen_row_checks
    a_row_kept :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        grant[i]
    ) == $countones(
        grant_rotated[i]
    ));
  end
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_valid |-> grant == '0);
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !start);
`endif

endmodule
