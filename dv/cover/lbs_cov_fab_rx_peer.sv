// Cover point of a joining peer declared down by its liveness timeout
module lbs_cov_fab_rx_peer
  import lbs_pkg::*;
#(
    parameter int unsigned N       = 4,
    parameter int unsigned COUNT_W = 4
) (
    input logic                          clk,
    input logic                          rst_n,
    input lbs_peer_state_e               state     [N],
    input lbs_peer_state_e               state_next[N],
    input logic            [COUNT_W-1:0] count     [N],
    input logic            [COUNT_W-1:0] timeout
);

  logic timed_out;

  always_comb begin
    timed_out = 1'b0;
    for (int p = 0; p < N; p++) begin
      if ((state[p] == LBS_PEER_JOINING) && (state_next[p] == LBS_PEER_DOWN) &&
          (count[p] == timeout))
        timed_out = 1'b1;
    end
  end

  covergroup joining_peer with function sample (logic timed_out_in);
    timed_out: coverpoint timed_out_in {bins hit = {1};}
  endgroup

  joining_peer joining = new();

  always @(posedge clk) if (rst_n) joining.sample(timed_out);

endmodule
