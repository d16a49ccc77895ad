// Nodes joined by the behavioral cyclic fabric, checked against the shadow crossbar
`timescale 1ps / 1ps

`ifndef LBS_TB_CFG
`define LBS_TB_CFG LBS_CFG_N4
`endif

// The same testbench runs on behavioral nodes as tb_lbs_harness
`ifndef LBS_TB_MODULE
`define LBS_TB_MODULE tb_lbs_fabric
`endif

module `LBS_TB_MODULE;
  import lbs_pkg::*;
  import lbs_tb_pkg::*;

  localparam lbs_cfg_t CFG = lbs_pkg::`LBS_TB_CFG;
  localparam int unsigned N = CFG.nodes;

  // Nodes below REAL_NODES are lbs_top, the others behavioral stand-ins
`ifdef LBS_TB_IDEAL_NODES
  localparam int unsigned REAL_NODES = 0;
`elsif LBS_TB_MIXED
  localparam int unsigned REAL_NODES = 1;
`else
  localparam int unsigned REAL_NODES = N;
`endif

  logic clk = 1'b0;
  logic rst_n;
  logic preset_n;
  always #1175 clk = !clk;

  // Fabric side of every node
  logic [LBS_CELL_W-1:0] tx_data              [N];
  logic                  tx_valid             [N];
  logic                  tx_sos               [N];
  logic [LBS_CELL_W-1:0] rx_data              [N];
  logic                  rx_valid             [N];
  logic                  rx_sos               [N];
  logic                  node_rst_n           [N];
  bit                    preset_hold          [N];
  logic [          63:0] cycle_count;
  logic                  irq                  [N];
  logic                  flush_request = 1'b0;

  // Peers that the stand-ins hold down, taken up at each event
  bit                    stand_ins_down       [N];
  event                  stand_ins_masked;

  lbs_tb_clock_if clock_if (.clk(clk));
  assign clock_if.cycle = cycle_count;

  virtual lbs_tb_axis_if #(LBS_TUSER_IN_W) ingress_vif[N];
  virtual lbs_tb_axis_if #(LBS_TUSER_OUT_W) egress_vif[N];
  virtual lbs_tb_apb_if apb_vif[N];

  lbs_tb_fabric #(
      .NODES (N),
      .WORD_W(LBS_CELL_W)
  ) fabric (
      .clk(clk),
      .rst_n(rst_n),
      .tx_data(tx_data),
      .tx_valid(tx_valid),
      .tx_sos(tx_sos),
      .rx_data(rx_data),
      .rx_valid(rx_valid),
      .rx_sos(rx_sos),
      .node_rst_n(node_rst_n),
      .cycle_count(cycle_count)
  );

  for (genvar i = 0; i < N; i++) begin : gen_node
    lbs_tb_axis_if #(LBS_TUSER_IN_W) ingress_if (.clk(clk));
    lbs_tb_axis_if #(LBS_TUSER_OUT_W) egress_if (.clk(clk));
    lbs_tb_apb_if apb_if (.clk(clk));

    initial begin
      ingress_vif[i] = ingress_if;
      egress_vif[i] = egress_if;
      apb_vif[i] = apb_if;
    end

`ifndef LBS_TB_IDEAL_NODES
    if (i < REAL_NODES) begin : gen_real
      lbs_top #(
          .CFG(CFG)
      ) node (
          .clk(clk),
          .rst_n(node_rst_n[i]),
          .preset_n(preset_n && !preset_hold[i]),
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
          .fab_tx_data(tx_data[i]),
          .fab_tx_valid(tx_valid[i]),
          .fab_tx_sos(tx_sos[i]),
          .fab_rx_data(rx_data[i]),
          .fab_rx_valid(rx_valid[i]),
          .fab_rx_sos(rx_sos[i]),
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
          .irq(irq[i])
      );
    end else begin : gen_ideal
      `include "tb_lbs_fabric_ideal.svh"
    end
`else
    if (1) begin : gen_ideal
      `include "tb_lbs_fabric_ideal.svh"
    end
`endif
  end

  // Test settings
  string pattern = "uniform";
  int unsigned frame_len = 16;
  int unsigned traffic_cycles = 20_000;
  int unsigned ready_percent = 100;
  int unsigned stall_every = 0;
  int unsigned stall_length = 0;
  int unsigned pack_latency = 0;
  int unsigned boost = 100;
  bit [7:0] strict_classes = 8'h00;
  int unsigned quantum[8] = '{1, 1, 1, 1, 1, 1, 1, 1};
  string expected_kinds[$];
  int backlog_src = -1;
  int backlog_dst = -1;
  bit aligned = 0;
  bit all_classes = 0;
  int unsigned fault_corrupt = 0;
  int unsigned corrupt_min_ends = 0;
  bit corrupt_mid_packet = 0;
  int unsigned queue_threshold = 16'hffff;
  bit lossy = 0;
  int unsigned bringup_limit = 20_000;
  bit expect_cut_through = 0;
  longint traffic_stop_slot = 0;

  // Stand-ins take epochs and switches from the testbench's timebase, as in CIOQ tests
  bit stand_ins_timed = 0;

  // Counter totals over all nodes that a fault test expects, -1 for any amount, and exact
  // values of single nodes, keyed node * 1024 + counter
  longint expected_totals[int];
  longint expected_node_counts[int];
  int unsigned max_length = 1518;
  int unsigned min_length = 64;
  int unsigned initial_epoch = 0;

  // Nodes that take part in the account; a node that died is left out
  bit live[N];

  // Outputs whose gap and purge counters are held to the reference
  bit reasm_checked[N];

  // Good-cell counters are held to the fabric monitor's count unless a fault misroutes cells
  bit cell_counts_checked = 1;
  lbs_tb_reasm_ref reasm_ref;

  // Testbench objects
  string test_name;
  lbs_tb_timebase timebase;
  lbs_tb_schedule schedule;
  lbs_tb_model model;
  lbs_tb_cioq cioq;
  lbs_tb_fabric_monitor fabmon;
  lbs_tb_scoreboard scoreboard;
  lbs_tb_axis_monitor ingress_mon[N];
  lbs_tb_axis_monitor egress_mon[N];
  lbs_tb_axis_driver driver[N];
  lbs_tb_axis_sink sink[N];
  lbs_tb_traffic traffic[N];
  lbs_tb_apb_driver apb[N];
  bit objects_ready = 0;

`ifndef LBS_TB_IDEAL_NODES
  // The append of a cell is its enqueue handshake into the cell buffer
  bind lbs_voq lbs_tb_append_probe append_probe (
      .clk(clk),
      .enq_valid(enq_valid),
      .enq_ready(enq_ready),
      .enq(enq)
  );

  // Request matrices and matchings that each node's CIOQ scheduler shows
  bind lbs_cioq_sched lbs_tb_cioq_probe cioq_probe (
      .clk(clk),
      .obs_valid(obs_valid),
      .obs_mslot(obs_mslot),
      .obs_req(obs_req),
      .obs_grant_valid(obs_grant_valid),
      .obs_grant_out(obs_grant_out)
  );

  // The probes read the cycle at the clock edge, so it is set half a cycle earlier
  always @(negedge clk) lbs_tb_append_log::cycle = longint'(cycle_count);
`endif

  // Port trace of one node over a window of cycles, for reading a failure
  int trace_node = -1;
  longint trace_from = 0;
  longint trace_to = 0;
  initial begin
    void'($value$plusargs("trace_node=%d", trace_node));
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
  end

  function automatic void trace_cycle(longint cycle);
    int n;
    n = trace_node;
    if (ingress_vif[n].tvalid && ingress_vif[n].tready) begin
      int unsigned count;
      count = $countones(ingress_vif[n].tkeep);
      $display("trace %0d: ingress beat, tuser %h, %0d bytes, last %0b", cycle,
               ingress_vif[n].tuser, count, ingress_vif[n].tlast);
    end else if (ingress_vif[n].tvalid) begin
      $display("trace %0d: ingress beat waiting, tready low", cycle);
    end
    if (tx_valid[n] !== 1'b1) $display("trace %0d: sends nothing", cycle);
    if (tx_valid[n] && !tx_data[n][0]) begin
      lbs_tb_status_t status;
      status = lbs_tb_status(tx_data[n]);
      $display("trace %0d: sends a status cell, state %0d, slot %0d", cycle, status.node_state,
               status.slot);
    end
    if (tx_valid[n] && tx_data[n][0]) begin
      lbs_tb_hdr_t hdr;
      hdr = lbs_tb_header(tx_data[n]);
      $display("trace %0d: sends %s data cell %0d->%0d class %0d seq %0d mslot %0d, %0d bytes",
               cycle, cycle % 2 ? "second-stage" : "first-stage", hdr.src, hdr.dst, hdr.cls,
               hdr.seq, hdr.mslot, hdr.valid_bytes);
    end
    if (rx_valid[n] && rx_data[n][0]) begin
      lbs_tb_hdr_t hdr;
      hdr = lbs_tb_header(rx_data[n]);
      $display("trace %0d: receives %s data cell %0d->%0d class %0d seq %0d mslot %0d", cycle,
               cycle % 2 ? "second-stage" : "first-stage", hdr.src, hdr.dst, hdr.cls, hdr.seq,
               hdr.mslot);
    end
  endfunction

  // Per-cycle sampling, in one place so that the order is fixed. Appends reported by the probes
  // in this cycle may be taken up in the next one; they carry their own cycle.
  always @(posedge clk) begin
    if (objects_ready && rst_n) begin
      longint cycle;
      cycle = longint'(cycle_count);
      for (int i = 0; i < N; i++) begin
        ingress_mon[i].sample(cycle, ingress_vif[i].tvalid, ingress_vif[i].tready,
                              ingress_vif[i].tdata, ingress_vif[i].tkeep, ingress_vif[i].tlast, {
                              1'b0, ingress_vif[i].tuser});
        while (ingress_mon[i].done.size() != 0)
        scoreboard.accepted(ingress_mon[i].done.pop_front());
        egress_mon[i].sample(cycle, egress_vif[i].tvalid, egress_vif[i].tready, egress_vif[i].tdata,
                             egress_vif[i].tkeep, egress_vif[i].tlast, egress_vif[i].tuser);
        while (egress_mon[i].done.size() != 0) scoreboard.delivered(egress_mon[i].done.pop_front());
      end
      if (trace_node >= 0 && cycle >= trace_from && cycle <= trace_to) trace_cycle(cycle);
      while (lbs_tb_append_log::pending.size() != 0) begin
        lbs_tb_append_log::append_t entry;
        entry = lbs_tb_append_log::pending.pop_front();
        if (entry.node == trace_node && entry.cycle >= trace_from && entry.cycle <= trace_to) begin
          $display("trace %0d: append to queue %0d->%0d class %0d", entry.cycle, entry.node,
                   entry.qid >> 3, entry.qid & 7);
        end
        model.observed_append(entry.node, entry.qid >> 3, entry.qid & 7, entry.cycle);
      end
      for (int i = 0; i < N; i++) fabmon.sample_tx(cycle, i, tx_valid[i], tx_sos[i], tx_data[i]);
      if (cioq != null) cioq_blocks(cycle);
      if (timebase.known) for (int k = 0; k < REAL_NODES; k++) feed_reassembly(cycle, k);
      if (timebase.known && fabmon.liveness_watch.size() != 0) begin
        for (int k = 0; k < N; k++) begin
          if (fabric.rx_delay[k] != 0) continue;
          fabmon.sample_rx(
              cycle, k, lbs_tb_mod(
              longint'(k) - longint'(fabric.slot_of_cycle(cycle - 2 * fabric.lambda)), N),
              timebase.slot_of_cycle(cycle) - timebase.lambda, rx_valid[k], rx_data[k]);
        end
      end
      if (timebase.known) begin
        longint slot;
        slot = timebase.slot_of_cycle(cycle);
        model.advance(slot);
        if (cycle % 2 == 1) begin
          fabmon.end_of_slot(slot);
          model.check_launch_deadlines(slot);
        end
      end
    end
  end

  // Request blocks: each real node's own on the transmit side, and those its receive checks pass
  function automatic void cioq_blocks(longint cycle);
    while (lbs_tb_cioq_log::pending.size() != 0) begin
      lbs_tb_cioq_log::obs_t seen;
      seen = lbs_tb_cioq_log::pending.pop_front();
      if (fabmon.node_state[seen.node] == LBS_TB_IN_SERVICE) cioq.observe(seen);
    end
    if (!timebase.known) return;

    // A node in reset or out of service waits, and its copy starts over. It entered service at
    // the latest three slots before its first in-service status cell.
    for (int n = 0; n < REAL_NODES; n++) begin
      if (node_rst_n[n] === 1'b1 && fabmon.node_state[n] == LBS_TB_IN_SERVICE &&
          cioq.service_from[n] < 0)
        cioq.enter_service(n, fabmon.service_entry_slot[n] - 3);
      if ((node_rst_n[n] !== 1'b1 || fabmon.node_state[n] != LBS_TB_IN_SERVICE) &&
          (cioq.on[n] || cioq.role[n] != lbs_tb_cioq::WAITING || cioq.service_from[n] >= 0)) begin
        cioq.leave(n, timebase.slot_of_cycle(cycle));
      end
    end
    if (cycle % 2 != 0) return;
    for (int n = 0; n < REAL_NODES; n++) begin
      lbs_tb_hdr_t hdr;
      if (tx_valid[n] !== 1'b1 || $isunknown(tx_data[n]) || node_rst_n[n] !== 1'b1) continue;
      hdr = lbs_tb_header(tx_data[n]);
      if (hdr.crc != lbs_tb_crc::of_cell(tx_data[n]) || fabmon.node_state[n] != LBS_TB_IN_SERVICE)
        continue;
      if (!hdr.is_data && lbs_tb_status(tx_data[n]).node_state != LBS_TB_IN_SERVICE) continue;
      cioq.check_block(n, timebase.slot_of_cycle(cycle), tx_data[n], hdr.is_data,
                       hdr.valid_bytes);
    end
    for (int k = 0; k < REAL_NODES; k++) begin
      lbs_tb_hdr_t hdr;
      longint receive_slot;
      int unsigned sender;
      int unsigned d;
      if (rx_valid[k] !== 1'b1 || fabric.rx_delay[k] != 0 || $isunknown(rx_data[k])) continue;
      if (fabmon.node_state[k] != LBS_TB_IN_SERVICE) continue;
      hdr = lbs_tb_header(rx_data[k]);
      if (hdr.crc != lbs_tb_crc::of_cell(rx_data[k])) continue;
      receive_slot = timebase.slot_of_cycle(cycle) - timebase.lambda;
      sender = lbs_tb_mod(longint'(k) - longint'(fabric.slot_of_cycle(cycle - 2 * fabric.lambda)),
                          N);
      if (hdr.src != sender) continue;
      d = lbs_tb_mod(receive_slot - longint'(hdr.mslot), 4096);
      if (hdr.is_data) begin
        if (d < LBS_L_SLOTS || d > LBS_L_SLOTS + N - 1 ||
            lbs_tb_mod(longint'(hdr.mslot) + k, N) != 0 || hdr.dst >= N ||
            hdr.valid_bytes > LBS_TB_BLOCK_BYTE)
          continue;
      end else begin
        lbs_tb_status_t status;
        status = lbs_tb_status(rx_data[k]);
        if (status.node_state != LBS_TB_IN_SERVICE || d != 0 || hdr.dst != k) continue;
      end
      if (!rx_data[k][LBS_HDR_W+8*(LBS_TB_BLOCK_BYTE+8)+7]) continue;
      cioq.received(k, sender, receive_slot);
    end
  endfunction

  // What reaches the reassembly of node k: a good second-stage cell that passes the receive
  // checks, and the reset flag of status cells. A receiver that is out of step is not followed.
  function automatic void feed_reassembly(longint cycle, int k);
    lbs_tb_hdr_t hdr;
    longint receive_slot;
    int unsigned sender;
    if (rx_valid[k] !== 1'b1 || fabric.rx_delay[k] != 0) return;
    hdr = lbs_tb_header(rx_data[k]);
    if (!hdr.is_data) begin
      lbs_tb_status_t status;
      status = lbs_tb_status(rx_data[k]);
      if ((status.reset_flag || (reasm_ref.reset_flag_seen.exists(
              int'(k * 32 + hdr.src)
          ) && reasm_ref.reset_flag_seen[k*32+hdr.src])) && hdr.crc == lbs_tb_crc::of_cell(
              rx_data[k]
          )) begin
        reasm_ref.status(k, hdr.src, status.reset_flag);
      end
      return;
    end
    if (cycle % 2 == 0 || fabmon.node_state[k] != LBS_TB_IN_SERVICE) return;
    if (hdr.crc != lbs_tb_crc::of_cell(rx_data[k])) return;
    receive_slot = timebase.slot_of_cycle(cycle) - timebase.lambda;
    sender = lbs_tb_mod(longint'(k) - longint'(fabric.slot_of_cycle(cycle - 2 * fabric.lambda)), N);
    if (lbs_tb_mod(-longint'(hdr.mslot), N) != sender) return;
    if (lbs_tb_mod(receive_slot - longint'(hdr.mslot), 4096) != timebase.offset_d(k)) return;
    if (hdr.dst != k) return;
    reasm_ref.accept(k, hdr);
  endfunction

  // Test files sit in dv/tests/cases of the repository; tests run a few folders below it
  function automatic string case_file(string name);
    string candidates[$];
    string dir;
    if ($value$plusargs("cases=%s", dir)) candidates.push_back({dir, "/"});
    dir = "";
    for (int up = 0; up < 6; up++) begin
      candidates.push_back({dir, "dv/tests/cases/"});
      dir = {dir, "../"};
    end
    foreach (candidates[n]) begin
      int fd;
      fd = $fopen({candidates[n], name}, "r");
      if (fd != 0) begin
        $fclose(fd);
        return {candidates[n], name};
      end
    end
    $fatal(1, "test file %s not found", name);
    return "";
  endfunction

  // A schedule file and its Psi, e.g. uniform at T = 16, or "uniform_x2" without node 2
  function automatic lbs_tb_schedule read_schedule(string pattern, int unsigned frame_len);
    // A fixed array, because the open simulator loads no dynamic array from a file
    localparam int unsigned MAX_FRAME = 4096;
    bit [5:0] rows[N*MAX_FRAME];
    bit [15:0] psi_words[N*N];
    string stem;
    lbs_tb_schedule loaded;
    stem = $sformatf("n%0d_t%0d_%s", N, frame_len, pattern);
    if (frame_len > MAX_FRAME) $fatal(1, "%s: frame of %0d slots", stem, frame_len);
    $readmemh(case_file({"sched_", stem, ".hex"}), rows, 0, N * frame_len - 1);
    $readmemh(case_file({"psi_", stem, ".hex"}), psi_words);
    loaded = new(N, frame_len);
    for (int i = 0; i < N; i++) begin
      for (int p = 0; p < frame_len; p++) loaded.entry[i][p] = rows[i*frame_len+p];
      for (int k = 0; k < N; k++) loaded.psi[i][k] = psi_words[i*N+k];
    end
    loaded.check_against_psi();
    return loaded;
  endfunction

  // With +bvn_sequence the pattern names a BvN table, whose selector sequence is the schedule.
  // The lbs_top nodes start on the table itself, and the stand-ins send its signature.
  lbs_tb_bvn_table bvn_cold;

  task automatic load_schedule(string pattern, int unsigned frame_len);
`ifndef LBS_TB_IDEAL_NODES
    if (pattern == "shift") begin
      schedule = shift_schedule(frame_len);
      return;
    end
`endif
    schedule = read_schedule(pattern, frame_len);
  endtask

`ifdef VERILATOR
  // The open simulator writes one class for the four lbs_top nodes and keeps the sampled values
  // of their assertions for the first node only, so the other nodes' properties read stale values
  // and fail at once, and a scoped $assertoff switches off every node. The assertions are
  // therefore off in that simulator, and the same tests run with all of them in the other one.
  initial $assertoff;
`endif

  // Watchdog
  // Bring-up, traffic and the drain limit, with room to spare
  longint unsigned watchdog_cycles;
  initial begin
    int unsigned planned;
    if (!$value$plusargs("cycles=%d", planned)) planned = 20_000;
    watchdog_cycles = planned + 100_000;
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, watchdog_cycles);
  end

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Input roles start at each node's rejoin frame, and peers come up there too
  task automatic wait_rejoined(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!fabmon.all_rejoined()) begin
      @(posedge clk);
      waited++;
      if (waited > limit) $fatal(1, "nodes not past their rejoin frames after %0d cycles", limit);
    end
    wait_cycles(2 * schedule.frame_len + 8);
  endtask

  task automatic wait_in_service(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!fabmon.all_in_service()) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        foreach (tx_valid[i]) begin
          $display("node %0d: state %0d in its last status cell, %0d valid words sent", i,
                   fabmon.node_state[i], fabmon.words_by[i]);
        end
        report_node_status();
        $fatal(1, "nodes not in service after %0d cycles", limit);
      end
    end
  endtask

`ifdef LBS_TB_IDEAL_NODES
  task automatic configure_nodes();
  endtask

  task automatic close_partial_cells();
    @(posedge clk);
    flush_request <= 1'b1;
    @(posedge clk);
    flush_request <= 1'b0;
  endtask

  task automatic conservation();
    $display("conservation: the stand-in nodes keep no counters");
  endtask

  task automatic report_node_status();
  endtask

  task automatic after_bringup();
  endtask

  task automatic run_scenario();
    traffic_for(traffic_cycles);
  endtask
`else
  `include "tb_lbs_fabric_regs.svh"
  `include "tb_lbs_fabric_faults.svh"
  `include "tb_lbs_fabric_targets.svh"
  `include "tb_lbs_fabric_recovery.svh"
  `include "tb_lbs_fabric_flush.svh"
  `include "tb_lbs_fabric_relock.svh"
  `include "tb_lbs_fabric_egress.svh"
  `include "tb_lbs_fabric_bvn.svh"
  `include "tb_lbs_fabric_bvn_faults.svh"
  `include "tb_lbs_fabric_cioq.svh"
  `include "tb_lbs_fabric_reg_reset.svh"
`endif
  `include "tb_lbs_fabric_bvn_tables.svh"

  // Traffic for a number of cycles, with the egress stalled now and then when the test asks
  task automatic traffic_for(int unsigned cycles);
    for (int unsigned elapsed = 0; elapsed < cycles; elapsed += 1000) begin
      wait_cycles(cycles - elapsed < 1000 ? cycles - elapsed : 1000);
      if (stall_every != 0 && elapsed % stall_every == 0) begin
        foreach (sink[i]) sink[i].stall(stall_length);
      end
    end
  endtask

  // Stops the traffic and waits until every accepted packet has left or the limit passes
  task automatic drain(int unsigned limit);
    int unsigned waited;
    foreach (traffic[i]) traffic[i].enabled = 0;
    wait_cycles(4);
    waited = 0;
    while (1) begin
      bit busy;
      busy = 0;
      foreach (driver[i]) if (driver[i].busy) busy = 1;
      if (!busy) break;
      @(posedge clk);
      waited++;
      if (waited == limit) begin
        foreach (driver[i]) begin
          if (driver[i].busy) begin
            lbs_tb_log::fail("ingress_stuck", $sformatf(
                             "node %0d: s_axis_tready held low for %0d cycles, last beat taken in cycle %0d",
                             i,
                             limit,
                             ingress_mon[i].last_beat_cycle
                             ));
          end
        end
        report_node_status();
        $fatal(1, "ingress never drained");
      end
    end
    wait_cycles(8);

    // Full cells first, so that the flushed cells do not disturb the model's predictions
    waited = 0;
    while (model.exact && model.cells_waiting() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (cioq != null) cioq.freeze();
    model.close_open_cells();
    close_partial_cells();
    while ((scoreboard.outstanding() != 0 || fabmon.flights.size() != 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(8 * N);
    if (scoreboard.outstanding() != 0 || model.cells_waiting() != 0) begin
      lbs_tb_log::fail("drain", $sformatf(
                       "%0d packets and %0d cells still outstanding %0d cycles after the traffic stopped%s",
                       scoreboard.outstanding(),
                       model.cells_waiting(),
                       waited,
                       scoreboard.outstanding_flows()
                       ));
    end
  endtask

  function automatic void split_kinds(string text);
    string word;
    word = "";
    for (int n = 0; n < text.len(); n++) begin
      if (text[n] == ",") begin
        if (word.len() != 0) expected_kinds.push_back(word);
        word = "";
      end else word = {word, text.substr(n, n)};
    end
    if (word.len() != 0) expected_kinds.push_back(word);
  endfunction

  // A planted fault passes when every listed check caught it; other checks it trips are listed
  function automatic void check_expected_kinds();
    foreach (expected_kinds[n]) begin
      if (lbs_tb_log::count(expected_kinds[n]) == 0) begin
        $error("planted fault not caught: no '%s' failure", expected_kinds[n]);
        lbs_tb_log::errors = -1;
        return;
      end
    end
    $display("every planted fault was caught: %p", expected_kinds);
    lbs_tb_log::errors = 0;
  endfunction

  initial begin
    longint unsigned seed;
    string kinds;

    rst_n = 1'b0;
    preset_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "uniform";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    void'($value$plusargs("pattern=%s", pattern));
    void'($value$plusargs("frame=%d", frame_len));
    void'($value$plusargs("cycles=%d", traffic_cycles));
    void'($value$plusargs("ready=%d", ready_percent));
    void'($value$plusargs("stall_every=%d", stall_every));
    void'($value$plusargs("stall_length=%d", stall_length));
    void'($value$plusargs("pack_lat=%d", pack_latency));
    void'($value$plusargs("corrupt=%d", fault_corrupt));
    void'($value$plusargs("boost=%d", boost));
    void'($value$plusargs("bringup=%d", bringup_limit));
    void'($value$plusargs("expect_cut_through=%d", expect_cut_through));
    void'($value$plusargs("strict=%h", strict_classes));
    if ($value$plusargs("quanta=%s", kinds)) begin
      // Eight decimal digits, one quantum per class
      for (int c = 0; c < 8 && c < kinds.len(); c++) quantum[c] = kinds[c] - "0";
    end
    if ($value$plusargs("expect=%s", kinds)) begin
      split_kinds(kinds);
      lbs_tb_log::expect_errors = 1;
    end
    case (test_name)
      "uniform", "diagonal": ;
      "classes": all_classes = 1;
      "flush_busy": all_classes = 1;
      "aligned": aligned = 1;
      "backlog": begin
        backlog_src = 0;
        backlog_dst = 1;
      end
      "crc_s2", "crc_small", "crc_mid": begin
        // One second-stage data cell of small packets is damaged on its way to output 2: any
        // cell, one that holds at least three packet ends, or one inside a long packet
        fault_corrupt = 1;
        max_length = test_name == "crc_mid" ? 1518 : test_name == "crc_small" ? 100 : 200;
        corrupt_min_ends = test_name == "crc_small" ? 3 : 0;
        corrupt_mid_packet = test_name == "crc_mid";
        lossy = 1;
`ifndef LBS_TB_IDEAL_NODES
        expected_totals[lbs_reg_pkg::LBS_CNT_CRC_ERR_S2] = 1;
        expected_totals[lbs_reg_pkg::LBS_CNT_GAP] = 1;
        expected_totals[lbs_reg_pkg::LBS_CNT_LOST_CELLS] = 1;
        expected_totals[lbs_reg_pkg::LBS_CNT_LOST_PKTS] = -1;
        expected_totals[lbs_reg_pkg::LBS_CNT_PURGED] = -1;
`endif
      end
      "peer_dies", "reset_alone", "reset_master", "rejoin_wrap", "dies_joining", "lock_short",
          "lock_long", "slot_slip", "receive_slip", "link_cut", "switch", "switch_missing",
          "switch_relock", "egress_stall", "wrong_stamp", "reset_twice", "flush_burst",
          "flush_fence", "ram_error", "reg_alone", "enable_off", "relock_count", "egress_bound",
          "table_reg_reset":
      ;
      "bvn_reg_reset": stand_ins_timed = 1;
      "efficiency", "silent_peer", "busy_peer", "settled_backlog": ;
      "bvn_exact", "bvn_modes", "bvn_rebank", "bvn_refused", "bvn_reset", "bvn_lock",
          "bvn_peer_dies":
      ;
      "bvn_joining", "bvn_sec", "bvn_ded", "bvn_swap", "bvn_bad_table", "bvn_arm", "bvn_odd_sig": ;
      "cioq_exact", "cioq_latency", "cioq_enable", "cioq_efficiency", "cioq_reset", "cioq_lock",
          "cioq_kill", "cioq_link_cut", "cioq_lost_block", "cioq_flush", "cioq_switches",
          "cioq_sig_gate", "cioq_slip":
      ;
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    void'($value$plusargs("epoch=%d", initial_epoch));
    void'($value$plusargs("min_length=%d", min_length));
    void'($value$plusargs("max_length=%d", max_length));
    $display("test %s: %0d nodes, %s schedule, T = %0d, seed %0d", test_name, N, pattern,
             frame_len, seed);

    // Objects
    if ($test$plusargs("bvn_sequence")) begin
      load_bvn_sequence(pattern, frame_len);
      bvn_cold = read_bvn(pattern, frame_len);
    end else load_schedule(pattern, frame_len);
    timebase = new(N);
    timebase.schedule = schedule;
    reasm_ref = new(N);
    foreach (live[i]) begin
      live[i] = 1;
      reasm_checked[i] = i < REAL_NODES;
    end
    model = new(N, CFG.classes, timebase, schedule);
    model.packing = CFG.packing;
    model.pack_latency = pack_latency;
`ifndef LBS_TB_IDEAL_NODES
    model.observe_appends = 1;
`endif
    model.observe_node = new[N];
    foreach (model.observe_node[i]) model.observe_node[i] = i < REAL_NODES;
    model.strict_classes = strict_classes;
    model.trace_node = trace_node;
    model.quantum = quantum;
    void'($value$plusargs("model_pack_lat=%d", model.pack_latency));
    if (test_name.substr(0, 3) == "cioq") begin
      cioq = new(N, timebase, model);
      model.cioq = cioq;
    end
    fabmon = new(N, timebase, schedule, model);
    fabmon.record_launches = test_name inside {"flush_burst", "flush_fence", "flush_busy"};
    // With one lbs_top among stand-ins, the cells through it are reported on their own
    if (REAL_NODES != 0 && REAL_NODES < N) for (int i = 0; i < REAL_NODES; i++) fabmon.focus[i] = 1;
    foreach (fabmon.keeps_peers[i]) fabmon.keeps_peers[i] = i < REAL_NODES;
    // The bound holds for arrivals within Psi over every window, and per output pair, so tests
    // with aligned frames or several classes report the delay without holding it to the target
    fabmon.target_cycles = (aligned || all_classes) ? 0 : 2 * (frame_len + 2 * N - 1) + 32;
    fabmon.delay_note = aligned ? "aligned-frame arrivals" : "several classes";
    void'($value$plusargs("target=%d", fabmon.target_cycles));
    void'($value$plusargs("pipeline=%d", fabmon.pipeline_cycles));
    scoreboard = new();
    scoreboard.allow_loss = lossy;
    wait_cycles(1);
    for (int i = 0; i < N; i++) begin
      ingress_mon[i] = new($sformatf("ingress %0d", i), i, 0);
      ingress_mon[i].model = model;
      egress_mon[i] = new($sformatf("egress %0d", i), i, 1);
      driver[i] = new(ingress_vif[i], clock_if, seed * 97 + i);
      sink[i] = new(egress_vif[i], seed * 89 + i);
      sink[i].ready_percent = ready_percent;
      apb[i] = new(apb_vif[i], $sformatf("apb %0d", i));
      traffic[i] = new(i, N, driver[i], clock_if, timebase, schedule, seed * 101 + i);
      traffic[i].packing = CFG.packing;
      traffic[i].pack_latency = pack_latency;
      traffic[i].aligned = aligned;
      traffic[i].boost_percent = boost;
      traffic[i].max_length = max_length;
      traffic[i].min_length = min_length;
      traffic[i].model = model;
      if (all_classes) begin
        traffic[i].class_set.delete();
        for (int c = 0; c < CFG.classes; c++) traffic[i].class_set.push_back(c);
      end
      driver[i].idle();
      apb[i].idle();
    end
    // The backlogged pair takes the ingress port first and keeps a frame's cells and 16 more
    // waiting, so that a run of its entries never empties the queue between two packets
    if (backlog_src >= 0) begin
      traffic[backlog_src].backlogged[backlog_dst] = 1;
      traffic[backlog_src].backlog_first = 1;
      traffic[backlog_src].backlog_limit = schedule.psi[backlog_src][backlog_dst] + 16;
      model.backlogged_pair[backlog_src*32+backlog_dst] = 1;
    end
    objects_ready = 1;

    // Reset, then bring the fabric up
    wait_cycles(10);
    preset_n = 1'b1;
    rst_n = 1'b1;
    $display("resets released at %0t", $realtime);
    for (int i = 0; i < N; i++) begin
      automatic int node = i;
      fork
        sink[node].run();
        traffic[node].run();
      join_none
    end
    configure_nodes();
    wait_in_service(bringup_limit);
    wait_rejoined(bringup_limit);
    fabmon.links_full = 1;
    after_bringup();
    $display("all nodes in service at cycle %0d, slot %0d", cycle_count, timebase.slot_of_cycle(
             cycle_count));

    // Traffic, with the egress stalled now and then when the test asks for it
    if (fault_corrupt != 0) begin
      fork
        begin
          wait_cycles(traffic_cycles / 2);
          #1 fabric.corrupt_next(1, 2, 1, 128 + 8 * 100 + 3, 1);
          fabric.corrupt_filter(corrupt_min_ends, corrupt_mid_packet);
        end
      join_none
    end
    // The backlog starts with a frame, so that its queue is full before the next one
    if (backlog_src >= 0) begin
      while (timebase.pos_of(timebase.slot_of_cycle(longint'(cycle_count))) != 0) @(posedge clk);
    end
    $display("traffic starts at cycle %0d", cycle_count);
    foreach (traffic[i]) traffic[i].enabled = 1;
    run_scenario();
    $display("traffic stops at cycle %0d", cycle_count);
    traffic_stop_slot = timebase.slot_of_cycle(cycle_count);
    drain(40_000);
    $display("drained at cycle %0d", cycle_count);
    conservation();

    // Results
    fabmon.report();
    scoreboard.report();
    $display("model: %0d cells formed, %0d matched, %0d launched, %0d arrivals over Psi",
             model.cells_formed, model.cells_matched, model.cells_launched, model.nonconforming);
    if (model.observe_appends) begin
      $display("appends: at most %0d cycles after the closing beat, %0d later than %0d cycles",
               model.append_lag_max, model.appends_late, model.append_lag_limit);
      foreach (model.lag_histogram[lag]) begin
        $display("appends: %0d cells %0d cycles after their closing beat",
                 model.lag_histogram[lag], lag);
      end
    end
    foreach (traffic[i]) begin
      $display("input %0d: %0d packets, %0d bytes, %0d cells", i, traffic[i].packets_sent,
               traffic[i].bytes_sent, traffic[i].cells_sent);
    end
    if (backlog_src >= 0) check_backlogged_pair();
    if (scoreboard.delivered_packets == 0) lbs_tb_log::fail("no_traffic", "nothing was delivered");
    if (expect_cut_through && fabmon.cut_through == 0) begin
      lbs_tb_log::fail("cut_through", "no cell took the cut-through path");
    end
    lbs_tb_log::summary();
    if (expected_kinds.size() != 0) check_expected_kinds();
    if (lbs_tb_log::errors == 0) $display("TEST PASSED %s", test_name);
    else $error("TEST FAILED %s with %0d errors", test_name, lbs_tb_log::errors);
    $finish;
  end

  // Every whole frame after the first of the traffic serves the backlogged pair exactly Psi times.
  // The model must have held an eligible cell of the pair at each of its match slots, or the
  // frame was not a backlogged one and the stimulus is at fault.
  task automatic check_backlogged_pair();
    longint first;
    longint last;
    int unsigned limit;
    longint frames;
    int fewest;
    limit  = schedule.psi[backlog_src][backlog_dst];
    fewest = -1;
    first  = -1;
    last   = -1;
    foreach (fabmon.served[key]) begin
      if ((key >> 32) == backlog_src * 32 + backlog_dst) begin
        longint frame;
        frame = key & 64'hffff_ffff;
        if (first < 0 || frame < first) first = frame;
        if (frame > last) last = frame;
      end
    end
    // Frames wholly before the traffic stopped; after that the queue drains
    last   = timebase.frame_of(traffic_stop_slot) - 1;
    frames = 0;
    for (longint frame = first + 1; frame <= last; frame++) begin
      int depth;
      frames++;
      depth = model.fewest_waiting(backlog_src, backlog_dst, frame);
      if (fewest < 0 || depth < fewest) fewest = depth;
      if (depth <= 0) begin
        lbs_tb_log::fail("backlog_stimulus", $sformatf(
                         "frame %0d: the model's queue %0d->%0d held no eligible cell at one of its match slots",
                         frame,
                         backlog_src,
                         backlog_dst
                         ));
      end
      if (fabmon.served_in_frame(backlog_src, backlog_dst, frame) != limit) begin
        lbs_tb_log::fail("backlog_service", $sformatf(
                         "frame %0d served %0d->%0d %0d times, Psi is %0d",
                         frame,
                         backlog_src,
                         backlog_dst,
                         fabmon.served_in_frame(
                             backlog_src, backlog_dst, frame
                         ),
                         limit
                         ));
      end
    end
    if (frames < 10) lbs_tb_log::fail("backlog_service", $sformatf("only %0d frames", frames));
    $display(
        "backlogged pair %0d->%0d: %0d whole frames checked at Psi = %0d, at least %0d eligible cells at each match slot",
        backlog_src, backlog_dst, frames, limit, fewest);
  endtask

endmodule
