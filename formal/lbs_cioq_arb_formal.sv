// Proof harness of the CIOQ arbiter: free requests, masks and diagonal in every cycle
module lbs_cioq_arb_formal
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_N4,
    localparam int unsigned N = CFG.nodes,
    localparam int unsigned NODE_BITS = $clog2(CFG.nodes)
) (
    input logic                        clk,
    input logic                        start,
    input logic [        N-1:0][N-1:0] req,
    input logic [NODE_BITS-1:0]        diagonal,
    input logic [        N-1:0]        row_allow,
    input logic [        N-1:0]        col_allow
);

  // Reset in the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic                grant_valid;
  logic [N-1:0][N-1:0] grant;
  logic [N-1:0][N-1:0] grant_rotated;

  lbs_cioq_arb #(
      .CFG(CFG)
  ) u_arb (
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

  lbs_cioq_arb_props #(
      .CFG(CFG)
  ) u_props (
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

  // A full matching, a matching cut short by a taken column, and back-to-back starts
  c_full :
  cover property (@(posedge clk) rst_n && grant_valid && (u_props.row_taken == '1));
  c_blocked :
  cover property (@(posedge clk) rst_n && grant_valid && (u_props.row_taken != '1) &&
                  ((u_props.open_req & ~grant) != '0) && (u_props.row_taken != '0));
  c_back_to_back :
  cover property (@(posedge clk) rst_n && grant_valid && u_props.taken_q[0].valid && (grant != '0));

endmodule
