// Storage shaped like a RAM wrapper's flop array, for the self-test of the RAM probe
`timescale 1ps / 1ps
module lbs_tb_ram_stub #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 8
);

  if (1) begin : gen_flops
    logic [WIDTH-1:0] mem_q[DEPTH];
  end

endmodule
