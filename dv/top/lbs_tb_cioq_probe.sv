// Bound into lbs_cioq_sched: reports every request matrix and matching it shows
`timescale 1ps / 1ps
module lbs_tb_cioq_probe
  import lbs_pkg::*;
(
    input logic                                        clk,
    input logic                                        obs_valid,
    input logic [                      LBS_SLOT_W-1:0] obs_mslot,
    input logic [LBS_MAX_NODES-1:0][LBS_MAX_NODES-1:0] obs_req,
    input logic [                   LBS_MAX_NODES-1:0] obs_grant_valid,
    input logic [   LBS_MAX_NODES-1:0][LBS_NODE_W-1:0] obs_grant_out
);

  always @(posedge clk) begin
    if (obs_valid === 1'b1) begin
      lbs_tb_pkg::lbs_tb_cioq_log::record($sformatf("%m"), obs_mslot, obs_req, obs_grant_valid,
                                          obs_grant_out);
    end
  end

endmodule
