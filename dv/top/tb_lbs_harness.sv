// The top-level testbench on behavioral nodes, to check its own checks
`define LBS_TB_IDEAL_NODES
`define LBS_TB_MODULE tb_lbs_harness
`include "tb_lbs_fabric.sv"
