  // Register access and resets

  longint apb_setup_cycle;
  longint apb_done_cycle;
  logic [31:0] shadow[int];
  longint unsigned counters[8][LBS_NUM_COUNTERS];

  // Called right after a rising edge, so the setup phase is the next cycle
  task automatic apb_access(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
                            output logic [31:0] rdata, output logic slverr);
    apb_setup_cycle = cyc() + 1;
    apb.transfer(write, addr, wdata, strb, rdata, slverr);
    apb_done_cycle = cyc();
  endtask

  function automatic int reg_index(logic [15:0] addr);
    for (int n = 0; n < LBS_NUM_REGS; n++) if (LBS_REG_ADDRS[n] == addr) return n;
    return -1;
  endfunction

  function automatic logic [31:0] build_value(logic [15:0] addr);
    case (addr)
      LBS_REG_BUILD:
      return (32'(N) << LBS_BUILD_NODES_LSB) | (32'(C) << LBS_BUILD_CLASSES_LSB) |
          (32'(CFG.secded) << LBS_BUILD_SECDED_LSB) | (32'(CFG.packing) << LBS_BUILD_PACKING_LSB) |
          (32'(CFG.bvn_entries) << LBS_BUILD_BVN_ENTRIES_LSB);
      LBS_REG_BUILD_VOQ: return 32'(CFG.voq_cells);
      LBS_REG_BUILD_FRAME: return 32'(CFG.max_frame);
      LBS_REG_BUILD_EGRESS: return 32'(CFG.egress_chunks);
      LBS_REG_MAX_PKT: return 32'(CFG.max_packet);
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] reset_of(int index);
    return LBS_REG_BUILD_DEP[index] ? build_value(LBS_REG_ADDRS[index]) : LBS_REG_RESETS[index];
  endfunction

  function automatic void shadow_reset();
    for (int n = 0; n < LBS_NUM_REGS; n++) if (LBS_REG_KINDS[n] == 1) shadow[n] = reset_of(n);
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data, input bit expect_error = 0);
    logic slverr;
    apb_access(0, addr, 32'h0, 4'h0, data, slverr);
    if (slverr !== expect_error) begin
      fail("apb_slverr", $sformatf(
           "read of %h gave pslverr %b, expected %b", addr, slverr, expect_error));
    end
    if (expect_error && data !== 32'h0) begin
      fail("apb_error_data", $sformatf("refused read of %h returned %h", addr, data));
    end
  endtask

  // A frame table's READY bit in TABLE_STATUS is its TABLEn_CFG.READY, which the callers leave out
  function automatic logic [31:0] with_frame_ready(logic [31:0] expected);
    for (int t = 0; t < 2; t++) begin
      logic [31:0] table_cfg;
      table_cfg = shadow[reg_index(t?LBS_REG_TABLE1_CFG : LBS_REG_TABLE0_CFG)];
      if (table_cfg[LBS_TABLE0_CFG_MODE_LSB+:LBS_TABLE0_CFG_MODE_W] == 0 &&
          table_cfg[LBS_TABLE0_CFG_READY_LSB]) begin
        expected[LBS_TABLE_STATUS_READY_LSB+t] = 1'b1;
      end
    end
    return expected;
  endfunction

  task automatic reg_check(logic [15:0] addr, logic [31:0] expected,
                           logic [31:0] mask = 32'hffff_ffff);
    logic [31:0] data;
    if (addr == LBS_REG_TABLE_STATUS) expected = with_frame_ready(expected);
    reg_read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      fail("reg_value", $sformatf("%h reads %h, expected %h (mask %h)", addr, data, expected, mask
           ));
    end
  endtask

  // Write, tracking RW registers and tables unless refused
  task automatic reg_write(logic [15:0] addr, logic [31:0] data, bit expect_error = 0,
                           logic [3:0] strb = 4'hf);
    logic [31:0] unused;
    logic slverr;
    int index;
    apb_access(1, addr, data, strb, unused, slverr);
    if (slverr !== expect_error) begin
      fail("apb_slverr", $sformatf(
           "write %h to %h gave pslverr %b, expected %b", data, addr, slverr, expect_error));
    end
    index = reg_index(addr);
    if (slverr !== 1'b0 || index < 0 || LBS_REG_KINDS[index] != 1 || addr == LBS_REG_SWITCH_CFG)
    begin
      @(posedge clk);
    end
    if (slverr !== 1'b0) return;
    if (index >= 0 && LBS_REG_KINDS[index] == 1) begin
      logic [31:0] keep;
      keep = strobe_mask(strb) & LBS_REG_MASKS[index];
      shadow[index] = (shadow[index] & ~keep) | (data & keep);
      if (addr == LBS_REG_SWITCH_CFG) shadow[index][LBS_SWITCH_CFG_ARMED_LSB] = 1'b0;
      if (addr == LBS_REG_TABLE0_CFG || addr == LBS_REG_TABLE1_CFG) begin
        int table_index;
        table_index = (addr == LBS_REG_TABLE0_CFG) ? 0 : 1;
        exp_table_epoch[table_index] = shadow[index][LBS_TABLE0_CFG_EPOCH_LSB+:4];
        exp_table_ready[table_index] = shadow[index][LBS_TABLE0_CFG_READY_LSB];
      end
    end
    if (addr >= LBS_TABLE0_BASE && addr < LBS_TABLE0_BASE + 16'(4 * CFG.max_frame)) begin
      exp_table[0][(addr-LBS_TABLE0_BASE)/4] = data & 32'h11f;
    end
    if (addr >= LBS_TABLE1_BASE && addr < LBS_TABLE1_BASE + 16'(4 * CFG.max_frame)) begin
      exp_table[1][(addr-LBS_TABLE1_BASE)/4] = data & 32'h11f;
    end
  endtask

  function automatic bit in_table_window(logic [15:0] addr);
    return (addr >= LBS_TABLE0_BASE && addr < LBS_TABLE0_BASE + 16'(4 * CFG.max_frame)) ||
        (addr >= LBS_TABLE1_BASE && addr < LBS_TABLE1_BASE + 16'(4 * CFG.max_frame));
  endfunction

  function automatic logic [15:0] counter_addr(int unsigned index);
    return LBS_CNT_BASE + 16'(4 * index);
  endfunction

  task automatic read_counters(int which);
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      logic [31:0] value;
      reg_read(counter_addr(n), value);
      counters[which][n] = value;
    end
  endtask

  task automatic read_counter(int unsigned index, output longint unsigned value);
    logic [31:0] data;
    reg_read(counter_addr(index), data);
    value = data;
  endtask

  task automatic counter_check(int unsigned index, longint unsigned expected, string why);
    longint unsigned value;
    read_counter(index, value);
    if (value != expected) begin
      fail("counter", $sformatf(
           "counter %0d reads %0d, expected %0d (%s)", index, value, expected, why));
    end
  endtask

  // NODE_STATUS read with the initialization checks
  task automatic read_node_status(output logic [31:0] value);
    longint setup;
    reg_read(LBS_REG_NODE_STATUS, value);
    setup = apb_setup_cycle;
    if (!value[LBS_NODE_STATUS_INIT_DONE_LSB]) begin
      if (dp_init_open) begin
        for (int k = 0; k < 3; k++) begin
          if (dp_first_high[k] >= 0 && dp_first_high[k] < setup) begin
            fail("dp_gating", $sformatf(
                 "%s high in cycle %0d, before INIT_DONE (0 in cycle %0d)",
                 dp_port_names[k],
                 dp_first_high[k],
                 setup
                 ));
          end
        end
      end
      if (dp_rise > dp_fall && setup >= dp_rise + LIFT_MAX + INIT_LIMIT + 1) begin
        fail("init_time", $sformatf(
             "INIT_DONE still 0 %0d cycles after the datapath reset", setup - dp_rise));
      end
    end else begin
      if (dp_fall >= 0 && setup >= dp_fall + ISOLATED_AFTER &&
          (dp_rise < dp_fall || setup < dp_rise + LIFT_MIN)) begin
        fail("init_done", "INIT_DONE reads 1 during the datapath reset");
      end else if (dp_init_open) begin
        dp_init_open = 0;
        dp_init_seen = setup;
      end
    end
  endtask

  task automatic wait_init_done(int unsigned limit);
    logic [31:0] status;
    longint start;
    start = cyc();
    do begin
      read_node_status(status);
      if (cyc() - start > limit) $fatal(1, "INIT_DONE not seen within %0d cycles", limit);
    end while (!status[LBS_NODE_STATUS_INIT_DONE_LSB]);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------------------------

  function automatic void clear_first_high();
    for (int k = 0; k < 3; k++) dp_first_high[k] = -1;
  endfunction

  // Each is called right after a rising edge and takes effect from the next cycle
  task automatic dp_reset_assert();
    rst_n <= 1'b0;
    dp_fall = cyc() + 1;
    dp_isolations.push_back(dp_fall + ISOLATED_AFTER);
    dp_init_open = 1;
    clear_first_high();
  endtask

  task automatic dp_reset_release();
    rst_n <= 1'b1;
    dp_rise = cyc() + 1;
  endtask

  task automatic reg_reset_assert();
    preset_n <= 1'b0;
    reg_fall = cyc() + 1;
  endtask

  task automatic reg_reset_release();
    preset_n <= 1'b1;
    reg_rise = cyc() + 1;
    shadow_reset();
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_until(longint c);
    while (cyc() < c) @(posedge clk);
  endtask
