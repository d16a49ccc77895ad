// Checks of the testbench parts on their own: fabric routing and fault hooks, the APB tasks
// against a small register slave, and the AXI4-Stream driver, sink, monitors and scoreboard
// through a loopback
`timescale 1ps / 1ps

module tb_lbs_fabric_hooks;
  import lbs_pkg::*;
  import lbs_tb_pkg::*;

  localparam int unsigned N = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1175 clk = !clk;

  string                            test_name;
  longint unsigned                  seed;
  int unsigned                      lambda = 1;

  // Fabric with stub transmitters
  logic            [LBS_CELL_W-1:0] tx_data     [N];
  logic                             tx_valid    [N];
  logic                             tx_sos      [N];
  logic            [LBS_CELL_W-1:0] rx_data     [N];
  logic                             rx_valid    [N];
  logic                             rx_sos      [N];
  logic                             node_rst_n  [N];
  logic            [          63:0] cycle_count;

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

  // A stub word names its source and cycle; every seventh word of a node is not valid
  function automatic logic [LBS_CELL_W-1:0] stub_word(int unsigned node, longint cycle);
    logic [LBS_CELL_W-1:0] word;
    word = '0;
    word[63:0] = cycle;
    word[71:64] = node;
    word[2047:1984] = ~cycle;
    return word;
  endfunction

  function automatic bit stub_valid(int unsigned node, longint cycle);
    return (cycle + node) % 7 != 3;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    for (int i = 0; i < N; i++) begin
      longint next;
      next = rst_n ? longint'(cycle_count) + 1 : 0;
      tx_data[i]  <= stub_word(i, next);
      tx_valid[i] <= rst_n && stub_valid(i, next);
      tx_sos[i]   <= next % 2 == 0;
    end
  end

  // Receive checks, with the faults that the test has applied
  // Hooks are set in the middle of a cycle, so they act on the words sent in that cycle
  int unsigned cut_src = 1;
  int unsigned cut_dst = 2;
  longint cut_from = -1;
  longint cut_to = -1;
  longint cut_words = 0;
  longint flipped_words = 0;
  int flipped_bit = -1;
  int unsigned shifted_node = 99;
  longint shifted_markers = 0;
  int unsigned dropped_node = 99;
  longint dropped_markers = 0;
  longint rx_words = 0;

  always @(posedge clk) begin
    if (rst_n && cycle_count >= 64'(2 * lambda + 2)) begin
      longint cycle;
      longint sent;
      cycle = longint'(cycle_count);
      sent  = cycle - 2 * lambda;
      for (int k = 0; k < N; k++) begin
        int unsigned src;
        bit expect_valid;
        bit expect_sos;
        src = (k + N * 64 - (sent / 2) % N) % N;
        expect_valid = stub_valid(src, sent);
        if (src == cut_src && k == cut_dst && sent >= cut_from && sent < cut_to) begin
          if (expect_valid && !rx_valid[k]) cut_words++;
          expect_valid = 0;
        end
        if (rx_valid[k] !== expect_valid) begin
          lbs_tb_log::fail(
              "fabric_valid", $sformatf(
              "cycle %0d node %0d: rx_valid %b, expected %b", cycle, k, rx_valid[k], expect_valid));
        end else if (expect_valid) begin
          logic [LBS_CELL_W-1:0] difference;
          rx_words++;
          difference = rx_data[k] ^ stub_word(src, sent);
          if (difference != '0) begin
            if ($countones(difference) == 1 && difference[flipped_bit]) flipped_words++;
            else
              lbs_tb_log::fail(
                  "fabric_data", $sformatf(
                  "cycle %0d node %0d: word from %0d of cycle %0d changed", cycle, k, src, sent));
          end
        end
        expect_sos = cycle % 2 == 0;
        if (rx_sos[k] !== expect_sos) begin
          if (k == shifted_node && rx_sos[k] == (cycle % 2 == 1)) shifted_markers++;
          else if (k == dropped_node && !rx_sos[k]) dropped_markers++;
          else
            lbs_tb_log::fail("fabric_marker", $sformatf(
                             "cycle %0d node %0d: rx_sos %b", cycle, k, rx_sos[k]));
        end
      end
    end
  end

  task automatic fabric_test();
    wait_cycles(200);
    @(negedge clk);
    fabric.cut_link(cut_src, cut_dst, 1);
    cut_from = longint'(cycle_count);
    cut_to   = cut_from + 1_000_000;
    wait_cycles(100);
    @(negedge clk);
    fabric.cut_link(cut_src, cut_dst, 0);
    cut_to = longint'(cycle_count);
    wait_cycles(4 * lambda + 4);
    flipped_bit = 777;
    fabric.corrupt_next(0, 3, 1, flipped_bit, 0);
    wait_cycles(100);
    fabric.shift_marker(2, 1);
    shifted_node = 2;
    wait_cycles(20);
    fabric.shift_marker(2, 0);
    wait_cycles(4);
    shifted_node = 99;
    fabric.drop_marker(3, 3);
    dropped_node = 3;
    wait_cycles(40);
    fabric.hold_node_reset(1, 1);
    wait_cycles(2);
    if (node_rst_n[1] !== 1'b0 || node_rst_n[0] !== 1'b1) begin
      lbs_tb_log::fail("fabric_reset", "holding node 1 in reset did not act on node 1 alone");
    end
    fabric.hold_node_reset(1, 0);
    wait_cycles(2);
    if (node_rst_n[1] !== 1'b1) lbs_tb_log::fail("fabric_reset", "node 1 still held in reset");

    $display(
        "fabric: %0d words checked, %0d cut, %0d with the planted bit, %0d shifted and %0d dropped markers",
        rx_words, cut_words, flipped_words, shifted_markers, dropped_markers);
    if (cut_words == 0) lbs_tb_log::fail("fabric_cut", "no word was cut");
    if (flipped_words != 1)
      lbs_tb_log::fail("fabric_corrupt", $sformatf(
                       "%0d words carried the flipped bit", flipped_words));
    if (shifted_markers < 18 || shifted_markers > 22) begin
      lbs_tb_log::fail("fabric_marker", $sformatf(
                       "%0d cycles with a shifted marker, expected 20", shifted_markers));
    end
    if (dropped_markers != 3)
      lbs_tb_log::fail("fabric_marker", $sformatf("%0d dropped markers, expected 3", dropped_markers
                       ));
  endtask

  // APB slave with sixteen registers, random wait states and an error outside them
  lbs_tb_apb_if apb_if (.clk(clk));
  logic [31:0] regs[16];
  int unsigned wait_left = 0;
  lbs_tb_rand slave_rng = new(7);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_if.pready  <= 1'b0;
      apb_if.pslverr <= 1'b0;
      apb_if.prdata  <= '0;
      foreach (regs[n]) regs[n] <= 32'h1000 + n;
      wait_left = 0;
    end else begin
      apb_if.pready  <= 1'b0;
      apb_if.pslverr <= 1'b0;
      if (apb_if.psel && apb_if.penable && !apb_if.pready) begin
        if (wait_left == 0) wait_left = slave_rng.range(1, 4);
        wait_left--;
        if (wait_left == 0) begin
          bit mapped;
          mapped = apb_if.paddr < 16'h40 && apb_if.paddr[1:0] == 2'b00;
          apb_if.pready  <= 1'b1;
          apb_if.pslverr <= !mapped;
          apb_if.prdata  <= mapped && !apb_if.pwrite ? regs[apb_if.paddr[5:2]] : 32'h0;
          if (mapped && apb_if.pwrite) begin
            for (int b = 0; b < 4; b++) begin
              if (apb_if.pstrb[b]) regs[apb_if.paddr[5:2]][8*b+:8] <= apb_if.pwdata[8*b+:8];
            end
          end
        end
      end
    end
  end

  task automatic apb_test();
    lbs_tb_apb_driver apb;
    logic [31:0] value;
    longint unsigned wide;
    apb = new(apb_if, "apb");
    apb.idle();
    wait_cycles(4);
    apb.read_check(16'h0008, 32'h1002);
    apb.write(16'h0008, 32'hcafe_0001);
    apb.read_check(16'h0008, 32'hcafe_0001);
    apb.write(16'h0100, 32'h1, 1);
    apb.read(16'h0200, value, 1);
    apb.read64(16'h0010, wide);
    if (wide != 64'h0000_1005_0000_1004) begin
      lbs_tb_log::fail("apb_data", $sformatf("read64 gave %h", wide));
    end
    if (apb.transfers != 7)
      lbs_tb_log::fail("apb_count", $sformatf("%0d transfers", apb.transfers));
  endtask

  // AXI4-Stream loopback: what the driver sends to node 0 comes back as from node 0
  lbs_tb_clock_if clock_if (.clk(clk));
  lbs_tb_axis_if #(LBS_TUSER_IN_W) in_if (.clk(clk));
  lbs_tb_axis_if #(LBS_TUSER_OUT_W) out_if (.clk(clk));
  int flip_beat = -1;
  longint beats_seen = 0;
  assign clock_if.cycle = cycle_count;
  assign out_if.tvalid  = in_if.tvalid;
  assign out_if.tdata   = (beats_seen == flip_beat) ? in_if.tdata ^ 1024'h100 : in_if.tdata;
  assign out_if.tkeep   = in_if.tkeep;
  assign out_if.tlast   = in_if.tlast;
  assign out_if.tuser   = {1'b0, in_if.tuser[7:5], 5'd0};
  assign in_if.tready   = out_if.tready;

  task automatic axis_test();
    lbs_tb_axis_driver driver;
    lbs_tb_axis_sink sink;
    lbs_tb_axis_monitor ingress;
    lbs_tb_axis_monitor egress;
    lbs_tb_scoreboard scoreboard;
    lbs_tb_rand rng;
    rng = new(seed);
    driver = new(in_if, clock_if, seed);
    driver.gap_percent = 30;
    sink = new(out_if, seed + 1);
    sink.ready_percent = 60;
    ingress = new("loop in", 0, 0);
    egress = new("loop out", 0, 1);
    scoreboard = new();
    fork
      driver.run();
      sink.run();
      forever begin
        @(posedge clk);
        ingress.sample(longint'(cycle_count), in_if.tvalid, in_if.tready, in_if.tdata, in_if.tkeep,
                       in_if.tlast, {1'b0, in_if.tuser});
        egress.sample(longint'(cycle_count), out_if.tvalid, out_if.tready, out_if.tdata,
                      out_if.tkeep, out_if.tlast, out_if.tuser);
        if (in_if.tvalid && in_if.tready) beats_seen++;
        while (ingress.done.size() != 0) scoreboard.accepted(ingress.done.pop_front());
        while (egress.done.size() != 0) scoreboard.delivered(egress.done.pop_front());
      end
    join_none
    for (int n = 0; n < 300; n++) begin
      lbs_tb_packet packet;
      packet = new();
      packet.src = 0;
      packet.dst = 0;
      packet.cls = rng.below(8);
      packet.fill_random(rng, rng.range(1, 1000));
      driver.pending.push_back(packet);
    end
    sink.stall(50);
    while (!driver.idle_now()) @(posedge clk);
    wait_cycles(20);
    scoreboard.report();
    if (scoreboard.delivered_packets != 300 && flip_beat < 0) begin
      lbs_tb_log::fail("axis_loop", $sformatf(
                       "%0d of 300 packets came back", scoreboard.delivered_packets));
    end
  endtask

  // Two RAMs per node of different shapes, reached through the probe bound into each
  for (genvar i = 0; i < N; i++) begin : gen_node
    lbs_tb_ram_stub #(
        .DEPTH(128),
        .WIDTH(39)
    ) u_table ();
    lbs_tb_ram_stub #(
        .DEPTH(64),
        .WIDTH(39)
    ) u_other ();
  end

  bind lbs_tb_ram_stub lbs_tb_ram_probe ram_probe ();

  task automatic ram_probe_test();
    lbs_tb_ram_pkg::lbs_tb_ram_handle found[$];
    logic [38:0] stored;
    wait_cycles(2);
    gen_node[2].u_table.gen_flops.mem_q[77] = 39'h12_3456_789a;
    for (int i = 0; i < N; i++) begin
      lbs_tb_ram_pkg::lbs_tb_ram_registry::find(i, 128, 39, found);
      if (found.size() != 1) begin
        lbs_tb_log::fail("ram_probe", $sformatf(
                         "node %0d: %0d RAMs of 128 words of 39 bits", i, found.size()));
      end
    end
    lbs_tb_ram_pkg::lbs_tb_ram_registry::find(2, 128, 39, found);
    if (found.size() == 1) begin
      stored = found[0].peek(77);
      found[0].flip(77, 5);
      found[0].flip(77, 38);
      if (stored != 39'h12_3456_789a || gen_node[2].u_table.gen_flops.mem_q[77] !=
          (39'h12_3456_789a ^ 39'h40_0000_0020) || gen_node[2].u_other.gen_flops.mem_q[77 % 64] !==
          'x) begin
        lbs_tb_log::fail(
            "ram_probe", $sformatf(
            "read %h and left %h after two flips", stored, gen_node[2].u_table.gen_flops.mem_q[77]
            ));
      end
    end
    $display("ram probe: %0d RAMs registered", lbs_tb_ram_pkg::lbs_tb_ram_registry::rams.size());
    if (lbs_tb_ram_pkg::lbs_tb_ram_registry::rams.size() != 2 * N) begin
      lbs_tb_log::fail("ram_probe", "not every RAM registered");
    end
  endtask

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  initial begin
    repeat (200_000) @(posedge clk);
    $fatal(1, "watchdog: test %s still running", test_name);
  end

  initial begin
    string expected;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fabric";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    void'($value$plusargs("lambda=%d", lambda));
    void'($value$plusargs("flip_beat=%d", flip_beat));
    if ($value$plusargs("expect=%s", expected)) lbs_tb_log::expect_errors = 1;
    fabric.lambda = lambda;
    apb_if.psel = 1'b0;
    apb_if.penable = 1'b0;
    in_if.tvalid = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    case (test_name)
      "fabric": fabric_test();
      "apb": apb_test();
      "axis": axis_test();
      "ram_probe": ram_probe_test();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    lbs_tb_log::summary();
    if (lbs_tb_log::expect_errors) begin
      if (lbs_tb_log::count(expected) == 0) $error("planted fault not caught: no '%s'", expected);
      else $display("TEST PASSED %s, planted fault caught by '%s'", test_name, expected);
    end else if (lbs_tb_log::errors == 0) begin
      $display("TEST PASSED %s", test_name);
    end else begin
      $error("TEST FAILED %s with %0d errors", test_name, lbs_tb_log::errors);
    end
    $finish;
  end

endmodule
