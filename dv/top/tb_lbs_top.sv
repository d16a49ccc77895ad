// One lbs_top on a looped-back fabric: resets, port gating, registers and schedule tables
`timescale 1ps / 1ps

`ifndef LBS_TB_CFG
`define LBS_TB_CFG LBS_CFG_N4
`endif

module tb_lbs_top;
  import lbs_pkg::*;
  import lbs_reg_pkg::*;
  import lbs_tb_top_pkg::*;

  localparam lbs_cfg_t CFG = lbs_pkg::`LBS_TB_CFG;
  localparam int unsigned N = CFG.nodes;
  localparam int unsigned C = CFG.classes;
  localparam int unsigned BEAT = LBS_BEAT_BYTES;
  localparam longint PERIOD = 2350;
  localparam longint HALF = PERIOD / 2;
  localparam longint FOREVER = 64'h7fff_ffff_ffff_ffff;

  // Reset and pipeline timing
  localparam int unsigned L_SLOTS = 6;
  localparam int unsigned M_SLOTS = 1;
  localparam int unsigned ISOLATED_AFTER = 4;
  localparam int unsigned LIFT_MIN = 5;
  localparam int unsigned LIFT_MAX = 6;
  localparam int unsigned INIT_LIMIT = CFG.voq_cells / 2;
  localparam int unsigned FIRST_READY_SLACK = 2;
  localparam int unsigned FENCE_SETTLE = 16;

  // Admission counts may trail the beat, as a closing beat reaches the cell buffer 4 cycles on
  localparam int unsigned COUNT_LAG = 8;

  logic clk = 1'b0;
  always #HALF clk = !clk;

  // Cycle k ends at the k-th rising edge, so at an edge this is the cycle just ended
  function automatic longint cyc();
    if ($time < HALF) return -1;
    return ($time - HALF) / PERIOD;
  endfunction

  logic rst_n;
  logic preset_n;
  logic [LBS_CELL_W-1:0] fab_tx_data;
  logic fab_tx_valid;
  logic fab_tx_sos;
  logic [LBS_CELL_W-1:0] fab_rx_data;
  logic fab_rx_valid;
  logic fab_rx_sos;
  logic irq;

  lbs_tb_axis_if #(LBS_TUSER_IN_W) ingress_if (.clk(clk));
  lbs_tb_axis_if #(LBS_TUSER_OUT_W) egress_if (.clk(clk));
  lbs_tb_apb_if apb_if (.clk(clk));

  lbs_top #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .preset_n(preset_n),
      .s_axis_tdata(ingress_if.tdata),
      .s_axis_tkeep(ingress_if.tkeep),
      .s_axis_tlast(ingress_if.tlast),
      .s_axis_tuser(ingress_if.tuser),
      .s_axis_tvalid(ingress_if.tvalid),
      .s_axis_tready(ingress_if.tready),
      .m_axis_tdata(egress_if.tdata),
      .m_axis_tkeep(egress_if.tkeep),
      .m_axis_tlast(egress_if.tlast),
      .m_axis_tuser(egress_if.tuser),
      .m_axis_tvalid(egress_if.tvalid),
      .m_axis_tready(egress_if.tready),
      .fab_tx_data(fab_tx_data),
      .fab_tx_valid(fab_tx_valid),
      .fab_tx_sos(fab_tx_sos),
      .fab_rx_data(fab_rx_data),
      .fab_rx_valid(fab_rx_valid),
      .fab_rx_sos(fab_rx_sos),
      .paddr(apb_if.paddr),
      .psel(apb_if.psel),
      .penable(apb_if.penable),
      .pwrite(apb_if.pwrite),
      .pwdata(apb_if.pwdata),
      .pstrb(apb_if.pstrb),
      .pprot(apb_if.pprot),
      .prdata(apb_if.prdata),
      .pready(apb_if.pready),
      .pslverr(apb_if.pslverr),
      .irq(irq)
  );

  // ---------------------------------------------------------------------------------------------
  // Settings and shared state
  // ---------------------------------------------------------------------------------------------

  string test_name;
  longint unsigned seed;
  lbs_tb_rand rng;
  lbs_tb_rand traffic_rng;
  lbs_tb_rand sink_rng;
  lbs_tb_apb_driver apb;
  bit objects_ready = 0;

  int unsigned node_id = 0;
  int unsigned fab_lambda = 1;
  int unsigned frame_len = 16;
  int unsigned cold_epoch = 0;
  int unsigned hold_min = 4;
  int unsigned hold_max = 60;
  bit first_access = 0;

  // Reset history, as first low and first high cycles
  longint dp_fall = -1;
  longint dp_rise = -1;
  longint reg_fall = -1;
  longint reg_rise = -1;
  longint dp_isolations[$];
  bit dp_init_open = 0;
  longint dp_init_seen = -1;
  longint dp_first_high[3];
  string dp_port_names[3] = '{"s_axis_tready", "m_axis_tvalid", "fab_tx_valid"};

  // Fabric transmit expectations
  longint quiet_from = ISOLATED_AFTER;
  longint quiet_to = FOREVER;
  longint sos_quiet_from = ISOLATED_AFTER;
  longint full_from = FOREVER;
  longint full_to = FOREVER;

  // In service the slot start is driven in every even cycle, whether or not a word goes out
  longint sos_from = FOREVER;
  longint sos_to = FOREVER;
  bit exp_reset_flag = 1;
  logic [31:0] exp_fence = '0;
  longint fence_settle = 0;
  longint sync_first = -1;
  longint service_first = -1;
  int unsigned exp_cold_len = 16;
  int unsigned exp_cold_epoch = 0;
  bit cold_check_pending = 0;

  // Interrupt line expectation
  int irq_expect = -1;
  longint irq_expect_from = 0;

  function automatic int era_of(longint c);
    int era;
    era = 0;
    foreach (dp_isolations[n]) if (dp_isolations[n] <= c) era++;
    return era;
  endfunction

  `include "tb_lbs_top_traffic.svh"
  `include "tb_lbs_top_monitors.svh"
  `include "tb_lbs_top_access.svh"
  `include "tb_lbs_top_bring_up.svh"
  `include "tb_lbs_top_reg_checks.svh"
  `include "tb_lbs_top_reg_tests.svh"
  `include "tb_lbs_top_straddle.svh"
  `include "tb_lbs_top_resets.svh"
  `include "tb_lbs_top_service.svh"
  `include "tb_lbs_top_switch.svh"
  `include "tb_lbs_top_flush.svh"
  `include "tb_lbs_top_reset_rules.svh"
  `include "tb_lbs_top_egress_fill.svh"
  `include "tb_lbs_top_reg_lift.svh"
  `include "tb_lbs_top_reg_edge.svh"
  `include "tb_lbs_top_reg_table_edge.svh"

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------

  longint unsigned watchdog_cycles = 200_000;
  initial begin
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, watchdog_cycles);
  end

  initial begin
    // Both resets from time 0
    rst_n = 1'b0;
    preset_n = 1'b0;
    dp_fall = 0;
    reg_fall = 0;
    dp_isolations.push_back(ISOLATED_AFTER);
    dp_init_open = 1;
    clear_first_high();
    apb_if.psel = 1'b0;
    apb_if.penable = 1'b0;
    apb_if.pwrite = 1'b0;
    apb_if.paddr = '0;
    apb_if.pwdata = '0;
    apb_if.pstrb = '0;
    apb_if.pprot = '0;
    ingress_if.tvalid = 1'b0;
    ingress_if.tdata = '0;
    ingress_if.tkeep = '0;
    ingress_if.tlast = 1'b0;
    ingress_if.tuser = '0;
    egress_if.tready = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "power_on";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    void'($value$plusargs("lambda=%d", fab_lambda));
    void'($value$plusargs("frame=%d", frame_len));
    void'($value$plusargs("hold_min=%d", hold_min));
    void'($value$plusargs("hold_max=%d", hold_max));
    void'($value$plusargs("first_access=%d", first_access));
    rng = new(seed);
    traffic_rng = new(seed * 7 + 1);
    sink_rng = new(seed * 13 + 2);
    apb = new(apb_if, "apb");
    node_id = rng.below(N);
    cold_epoch = rng.below(16);
    void'($value$plusargs("node=%d", node_id));
    for (int c = 0; c < 8; c++) thresholds[c] = rng.range(64, 1000);
    shadow_reset();
    $display("test %s: %0d nodes, %0d classes, node %0d, T = %0d, lambda %0d, seed %0d", test_name,
             N, C, node_id, frame_len, fab_lambda, seed);
    objects_ready = 1;
    fork
      ingress_run();
      traffic_run();
    join_none

    case (test_name)
      "power_on": test_power_on();
      "reg_map": test_reg_map();
      "reg_commands": test_reg_commands();
      "tables": test_tables();
      "bvn_regs": test_bvn_regs();
      "bvn_dp_reset": test_bvn_dp_reset();
      "straddle": test_straddle();
      "dp_alone": test_dp_alone();
      "reg_alone": test_reg_alone();
      "switch_skip": test_switch_skip();
      "own_fence": test_own_fence();
      "aborts": test_aborts();
      "enable_off": test_enable_off();
      "ready_clear": test_ready_clear();
      "switch_edge": test_switch_edge();
      "ready_edge": test_ready_edge();
      "flush_sweep": test_flush_sweep();
      "flush_split": test_flush_split();
      "flush_link_ded": test_flush_link_ded();
      "table_write_edge": test_table_write_edge();
      "strobes": test_strobes();
      "egress_overflow": test_egress_overflow();
      "switch_rewrite": test_switch_rewrite();
      "enable_syncing": test_enable_syncing();
      "sos_reset": test_sos_reset();
      "egress_fill": test_egress_fill();
      "preg_bvn": test_preg_bvn();
      "preg_thresh": test_preg_thresh();
      "preg_cioq": test_preg_cioq();
      "preg_write_edge": test_preg_write_edge();
      "preg_table_edge": test_preg_table_edge();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    wait_cycles(10);
    check_sequences();
    $display("ports: %0d status, %0d first-stage and %0d second-stage words sent", tx_status_count,
             tx_s1_count, tx_s2_count);
    lbs_tb_log::summary();
    if (lbs_tb_log::errors == 0) $display("TEST PASSED %s", test_name);
    else $error("TEST FAILED %s with %0d errors", test_name, lbs_tb_log::errors);
    $finish;
  end

endmodule
