// Classes of the top-level testbench
`timescale 1ps / 1ps
package lbs_tb_pkg;
  import lbs_pkg::*;

  typedef class lbs_tb_model;
  typedef class lbs_tb_cioq;

  `include "lbs_tb_util.svh"
  `include "lbs_tb_axis.svh"
  `include "lbs_tb_apb.svh"
  `include "lbs_tb_model.svh"
  `include "lbs_tb_cioq.svh"
  `include "lbs_tb_fabmon.svh"
  `include "lbs_tb_scoreboard.svh"
  `include "lbs_tb_reasm.svh"
  `include "lbs_tb_traffic.svh"
endpackage
