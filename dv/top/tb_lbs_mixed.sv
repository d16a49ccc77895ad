// One lbs_top as node 0 among behavioral stand-ins, for the full-size build
`define LBS_TB_MIXED
`define LBS_TB_MODULE tb_lbs_mixed
`ifndef LBS_TB_CFG
`define LBS_TB_CFG LBS_CFG_DEFAULT
`endif
`include "tb_lbs_fabric.sv"
