// AXI4-Stream bundle of the host ports
`timescale 1ps / 1ps
interface lbs_tb_axis_if #(
    parameter int unsigned USER_W = 8
) (
    input logic clk
);
  logic [1023:0] tdata;
  logic [127:0] tkeep;
  logic tlast;
  logic [USER_W-1:0] tuser;
  logic tvalid;
  logic tready;
endinterface
