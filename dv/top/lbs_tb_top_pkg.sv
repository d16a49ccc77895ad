// Testbench pieces shared with the fabric testbench, with its reference reassembly only
`timescale 1ps / 1ps
package lbs_tb_top_pkg;
  import lbs_pkg::*;

  `include "lbs_tb_util.svh"
  `include "lbs_tb_apb.svh"
  `include "lbs_tb_reasm.svh"
endpackage
