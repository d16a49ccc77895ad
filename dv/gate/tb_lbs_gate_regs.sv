// Gate-level register test of lbs_top: reset values, write and read back, a refused write with its
// counter and interrupt, marker faults, a counter clear and an unmapped address
`timescale 1ps / 1ps

`ifndef LBS_TB_CFG
`define LBS_TB_CFG LBS_CFG_PNR
`endif

module tb_lbs_gate_regs;
  import lbs_pkg::*;
  import lbs_reg_pkg::*;
  import lbs_tb_top_pkg::*;

  localparam lbs_cfg_t CFG = lbs_pkg::`LBS_TB_CFG;
  localparam longint PERIOD = 2350;
  localparam longint HALF = PERIOD / 2;
  localparam int unsigned INIT_LIMIT = CFG.voq_cells / 2 + 200;
  localparam logic [15:0] UNMAPPED = 16'h0200;

  // Registers written and read back, none of which starts the node
  localparam int unsigned NUM_RW = 8;
  localparam logic [15:0] RW_ADDRS[NUM_RW] = '{
      LBS_REG_NODE_ID,
      LBS_REG_LAMBDA,
      LBS_REG_COLD_FRAME,
      LBS_REG_THRESH0,
      LBS_REG_THRESH5,
      LBS_REG_RESERVE,
      LBS_REG_FLUSH_TIMEOUT,
      LBS_REG_IRQ_ENABLE
  };
  localparam logic [31:0] PATTERNS[3] = '{32'hffff_ffff, 32'h5a5a_5a5a, 32'ha5a5_a5a5};

  logic clk = 1'b0;
  always #HALF clk = !clk;

  logic rst_n;
  logic preset_n;
  logic [LBS_CELL_W-1:0] fab_tx_data;
  logic fab_tx_valid;
  logic fab_tx_sos;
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
      .fab_rx_data('0),
      .fab_rx_valid(1'b0),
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

  lbs_tb_apb_driver apb;

  // Fabric marker in every even cycle, with whole slots left out on request
  bit marker_on = 1'b0;
  bit odd = 1'b0;
  int unsigned skip_slots = 0;

  always @(posedge clk) begin
    odd <= !odd;
    fab_rx_sos <= marker_on && odd && (skip_slots == 0);
    if (odd && skip_slots != 0) skip_slots <= skip_slots - 1;
  end

  // Control outputs known from the release of both resets on
  bit released = 1'b0;
  longint unsigned checked = 0;

  always @(posedge clk) begin
    if (released) begin
      checked <= checked + 1;
      if ($isunknown(
              {ingress_if.tready, egress_if.tvalid, fab_tx_valid, fab_tx_sos, apb_if.pready, irq}
          )) begin
        lbs_tb_log::fail("control_x", $sformatf(
                         "tready %b tvalid %b fab_tx_valid %b sos %b pready %b irq %b",
                         ingress_if.tready,
                         egress_if.tvalid,
                         fab_tx_valid,
                         fab_tx_sos,
                         apb_if.pready,
                         irq
                         ));
      end
      if (fab_tx_valid !== 1'b0 || fab_tx_sos !== 1'b0) begin
        lbs_tb_log::fail("tx_quiet", "the fabric port transmits with CTRL.ENABLE clear");
      end
    end
  end

  function automatic int reg_index(logic [15:0] addr);
    for (int n = 0; n < LBS_NUM_REGS; n++) if (LBS_REG_ADDRS[n] == addr) return n;
    $fatal(1, "address %h is not in the register table", addr);
    return -1;
  endfunction

  function automatic logic [15:0] counter_addr(int unsigned index);
    return LBS_CNT_BASE + 16'(4 * index);
  endfunction

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic check_irq(logic expected, string what);
    wait_cycles(3);
    if (irq !== expected) lbs_tb_log::fail("irq", $sformatf("irq %b %s", irq, what));
  endtask

  task automatic check_counter(int unsigned index, logic [31:0] expected);
    apb.read_check(counter_addr(index), expected);
  endtask

  initial begin
    logic [31:0] data;
    int unsigned polls;

    rst_n = 1'b0;
    preset_n = 1'b0;
    ingress_if.tvalid = 1'b0;
    ingress_if.tdata = '0;
    ingress_if.tkeep = '0;
    ingress_if.tlast = 1'b0;
    ingress_if.tuser = '0;
    egress_if.tready = 1'b1;
    apb = new(apb_if, "apb");
    apb.idle();
    marker_on = 1'b1;

    // Power-on
    wait_cycles(20);
    rst_n <= 1'b1;
    preset_n <= 1'b1;
    released <= 1'b1;
    polls = 0;
    do begin
      apb.timeout_cycles = 16;
      apb.read(LBS_REG_NODE_STATUS, data);
      polls++;
      if (polls * 3 > INIT_LIMIT) $fatal(1, "NODE_STATUS.INIT_DONE not set after %0d reads", polls);
    end while (data[LBS_NODE_STATUS_INIT_DONE_LSB] !== 1'b1);
    $display("initialized after %0d reads of NODE_STATUS", polls);

    // Reset values, then each pattern read back through the field mask
    apb.read_check(LBS_REG_ID, LBS_RST_ID);
    apb.read_check(LBS_REG_IRQ_STATUS, 32'h0);
    check_irq(1'b0, "after power-on");
    foreach (RW_ADDRS[k]) begin
      int n;
      n = reg_index(RW_ADDRS[k]);
      apb.read_check(RW_ADDRS[k], LBS_REG_RESETS[n]);
      foreach (PATTERNS[p]) begin
        apb.write(RW_ADDRS[k], PATTERNS[p]);
        apb.read_check(RW_ADDRS[k], PATTERNS[p] & LBS_REG_MASKS[n]);
      end
      apb.write(RW_ADDRS[k], LBS_REG_RESETS[n]);
      apb.read_check(RW_ADDRS[k], LBS_REG_RESETS[n]);
    end

    // The marker locks the phase with the node still disabled
    apb.read_check(LBS_REG_NODE_STATUS, 32'h1 << LBS_NODE_STATUS_LOCKED_LSB,
                   32'h1 << LBS_NODE_STATUS_LOCKED_LSB);
    apb.read_check(LBS_REG_NODE_STATUS, 32'h0, 32'h3);
    check_counter(LBS_CNT_DRIFT, 0);
    check_counter(LBS_CNT_RELOCKED, 0);

    // An arm while not in service is refused, counted and raises its cause
    apb.write(LBS_REG_SWITCH_CFG, 32'h8000_0010, 1);
    check_counter(LBS_CNT_WRITE_REFUSED, 1);
    apb.read_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_WRITE_REFUSED);
    check_irq(1'b0, "with the cause pending and IRQ_ENABLE clear");
    apb.write(LBS_REG_IRQ_ENABLE, 32'h1 << LBS_IRQ_WRITE_REFUSED);
    check_irq(1'b1, "with the cause pending and enabled");
    apb.write(LBS_REG_IRQ_STATUS, ~(32'h1 << LBS_IRQ_WRITE_REFUSED));
    apb.read_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_WRITE_REFUSED);
    check_irq(1'b1, "after writing 0 to the pending cause");
    apb.write(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_WRITE_REFUSED);
    apb.read_check(LBS_REG_IRQ_STATUS, 32'h0);
    check_irq(1'b0, "after the cause was cleared");

    // Two slots without a marker lose the lock, and the next marker regains it
    skip_slots <= 2;
    wait_cycles(20);
    check_counter(LBS_CNT_DRIFT, 2);
    check_counter(LBS_CNT_RELOCKED, 1);
    check_counter(LBS_CNT_LOCK_LOST, 0);
    apb.read_check(LBS_REG_NODE_STATUS, 32'h1 << LBS_NODE_STATUS_LOCKED_LSB,
                   32'h1 << LBS_NODE_STATUS_LOCKED_LSB);
    apb.read_check(LBS_REG_IRQ_STATUS, 32'h0);

    // Counter clear
    apb.write(LBS_REG_COUNTER_CLEAR, 32'h1);
    check_counter(LBS_CNT_WRITE_REFUSED, 0);
    check_counter(LBS_CNT_DRIFT, 0);
    check_counter(LBS_CNT_RELOCKED, 0);
    check_counter(LBS_CNT_PKT_ACCEPTED, 0);

    // An unmapped address gets PSLVERR and reads 0, and is not a refused write
    apb.read(UNMAPPED, data, 1);
    if (data !== 32'h0) lbs_tb_log::fail("unmapped", $sformatf("unmapped read gave %h", data));
    apb.write(UNMAPPED, 32'h1234_5678, 1);
    check_counter(LBS_CNT_WRITE_REFUSED, 0);
    apb.write(LBS_REG_IRQ_ENABLE, 32'h0);
    check_irq(1'b0, "at the end");

    wait_cycles(10);
    lbs_tb_log::summary();
    $display("gate-level check: %0d cycles out of reset, %0d register transfers", checked,
             apb.transfers);
    if (checked == 0 || apb.transfers == 0) lbs_tb_log::fail("ran", "nothing was checked");
    if (lbs_tb_log::errors == 0) $display("TEST PASSED regs");
    else $error("TEST FAILED regs with %0d errors", lbs_tb_log::errors);
    $finish;
  end

  initial begin
    wait_cycles(20_000);
    $fatal(1, "watchdog: register test still running after 20,000 cycles");
  end

endmodule
