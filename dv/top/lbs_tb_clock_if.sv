// Clock and the fabric's cycle count, for testbench threads
`timescale 1ps / 1ps
interface lbs_tb_clock_if (
    input logic clk
);
  logic [63:0] cycle;
endinterface
