  // Commands written as a register reset begins: an access that ends before the isolation has
  // completed and acts on the datapath as it would without the reset

  string edge_case = "";
  logic [31:0] edge_down = '0;

  // Node 0 is left out, because NODE_ID reads 0 from the lift until the node is programmed again
  function automatic int unsigned edge_peer();
    int unsigned peer;
    do peer = 1 + rng.below(N - 1); while (peer == node_id || edge_down[peer]);
    return peer;
  endfunction

  task automatic edge_expect(string what, logic [15:0] addr, string name, logic [31:0] expected,
                             logic [31:0] mask);
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      fail({"edge_", edge_case}, $sformatf(
           "%s: %s reads %h, expected %h (mask %h)", what, name, data, expected, mask));
    end
  endtask

  // Every other node is joining or fenced, since only the loopback slot brings cells. Under the
  // reset value of NODE_ID the node is node 0, and once it has been so, the state shown for
  // whichever of node 0 and its programmed id it is not is left unchecked.
  bit edge_renumbered = 0;

  task automatic edge_peers(string what, int unsigned own);
    logic [31:0] others;
    logic [31:0] mask;
    mask = node_mask();
    if (edge_renumbered) mask &= ~(((32'h1 << node_id) | 32'h1) & ~(32'h1 << own));
    others = mask & ~(32'h1 << own);
    edge_expect(what, LBS_REG_PEER_UP, "PEER_UP", 32'h1 << own, mask);
    edge_expect(what, LBS_REG_PEER_JOINING, "PEER_JOINING", others & ~edge_down, mask);
    edge_expect(what, LBS_REG_PEER_DOWN, "PEER_DOWN", edge_down, mask);
    edge_expect(what, LBS_REG_FENCE_VEC, "FENCE_VEC", edge_down, mask);
  endtask

  task automatic edge_voq_free(string what, int unsigned expected, longint deadline);
    logic [31:0] free;
    do begin
      reg_read(LBS_REG_VOQ_FREE, free);
      if (free == expected) return;
    end while (cyc() < deadline);
    fail({"edge_", edge_case}, $sformatf(
         "%s: VOQ_FREE %0d at cycle %0d, expected %0d", what, free, deadline, expected));
  endtask

  // One write of the case with its access ending in cycle c + end_offset, where c is the first
  // cycle with preset_n low, then the checks after the lift and a return to service
  task automatic edge_round(int unsigned end_offset);
    int unsigned hold;
    int unsigned peer;
    int unsigned cells;
    longint fall;
    longint setup;
    longint access_end;
    longint rise;
    logic [15:0] addr;
    logic [31:0] data;
    logic [31:0] unused;
    logic slverr;
    logic [31:0] status;
    longint unsigned flushed;
    longint unsigned flushed_ends;
    string what;

    hold  = rng.range(hold_min, hold_max);
    peer  = edge_peer();
    cells = 0;

    // Starting state
    case (edge_case)
      "fence_set": begin
        what = $sformatf("FENCE_SET of peer %0d", peer);
        edge_peers({what, ", before"}, node_id);
        addr = LBS_REG_FENCE_SET;
        data = 32'h1 << peer;
      end
      "fence_clear": begin
        what = $sformatf("FENCE_CLEAR of peer %0d", peer);
        full_to = cyc();
        reg_write(LBS_REG_FENCE_SET, 32'h1 << peer);
        edge_down |= 32'h1 << peer;
        exp_fence = edge_down;
        fence_settle = apb_done_cycle + FENCE_SETTLE;
        wait_cycles(2 * N);
        edge_peers({what, ", before"}, node_id);
        addr = LBS_REG_FENCE_CLEAR;
        data = 32'h1 << peer;
      end
      "flush": begin
        // One 240-byte packet fills one cell in both builds, and no cell for a joining peer leaves
        cells = rng.range(2, 6);
        what  = $sformatf("VOQ_FLUSH of destination %0d holding %0d cells", peer, cells);
        for (int n = 0; n < cells; n++) queue_packet(peer, rng.below(C), LBS_PAYLOAD_BYTES);
        edge_voq_free({what, ", before"}, CFG.voq_cells - cells, cyc() + 400);
        addr = LBS_REG_VOQ_FLUSH;
        data = peer;
      end
      default: begin
        what = "CTRL.ENABLE cleared";
        addr = LBS_REG_CTRL;
        data = 32'h0;
      end
    endcase

    what = $sformatf("%s, access ending in cycle c + %0d", what, end_offset);
    fall = cyc() + 6 + rng.below(4);
    setup = fall + end_offset - 2;
    access_end = fall + end_offset;
    rise = fall + hold;
    $display("%s: preset_n low in cycles %0d to %0d, access from cycle %0d", what, fall, rise - 1,
             setup);

    // Port expectations. The datapath keeps the old configuration until the lift, where the reset
    // value of CTRL.ENABLE unlocks the node.
    quiet_from = rise + LIFT_MAX + 4;
    quiet_to = FOREVER;
    sos_quiet_from = 0;
    case (edge_case)
      "fence_set": begin
        full_to = access_end + 1;
        exp_fence = edge_down | (32'h1 << peer);
        fence_settle = access_end + FENCE_SETTLE;
      end
      "fence_clear": begin
        exp_fence = edge_down & ~(32'h1 << peer);
        fence_settle = access_end + FENCE_SETTLE;
        if (exp_fence == 0) begin
          full_from = access_end + FENCE_SETTLE;
          full_to   = rise + LIFT_MIN - 1;
        end
      end
      "flush": full_to = rise + LIFT_MIN - 1;
      default: begin
        full_to = access_end + 2;
        quiet_from = access_end + 3;
      end
    endcase

    fork
      begin
        wait_until(fall - 1);
        reg_reset_assert();
        irq_expect = -1;
        wait_until(rise - 1);
        reg_reset_release();
      end
    join_none
    wait_until(setup - 1);
    apb_access(1, addr, data, 4'hf, unused, slverr);
    if (apb_setup_cycle != setup || apb_done_cycle != access_end || slverr !== 1'b0) begin
      fail("edge_access", $sformatf(
           "%s: setup in cycle %0d, end in cycle %0d with pslverr %b",
           what,
           apb_setup_cycle,
           apb_done_cycle,
           slverr
           ));
    end
    case (edge_case)
      "fence_set": edge_down |= 32'h1 << peer;
      "fence_clear": edge_down &= ~(32'h1 << peer);
      default: ;
    endcase

    // After the lift
    wait_until(rise + LIFT_MAX + 1);
    edge_renumbered = 1;
    irq_expect = 0;
    irq_expect_from = cyc();
    case (edge_case)
      "fence_set", "fence_clear": edge_peers({what, ", after the lift"}, 0);
      "flush": begin
        edge_voq_free({what, ", after the lift"}, CFG.voq_cells,
                      access_end + N * (2 * C + 8) + 2 + 4 * cells + 100);
        // The queues are emptied over a few cycles after the flush takes effect, and those
        // emptied after the lift are counted
        read_counter(LBS_CNT_FLUSHED, flushed);
        read_counter(LBS_CNT_FLUSHED_PKTS, flushed_ends);
        $display("%s: %0d cells counted as flushed after the lift", what, flushed);
        if (flushed > cells || flushed_ends != flushed) begin
          fail({"edge_", edge_case}, $sformatf(
               "%s: FLUSHED %0d and FLUSHED_PKTS %0d after the lift, of %0d cells of one packet each",
               what,
               flushed,
               flushed_ends,
               cells
               ));
        end
      end
      default: ;
    endcase
    read_node_status(status);
    if (status[1:0] != 0) begin
      fail({"edge_", edge_case}, $sformatf("%s: NODE_STATUS %h after the lift", what, status));
    end

    // Leaving service counts at the lift unless a cleared enable did it while the register block
    // was isolated
    wait_cycles(16);
    counter_check(LBS_CNT_LOCK_LOST, edge_case == "enable" ? 0 : 1, {what, ", after the lift"});

    // Back in service, where a fence set at the edge still holds
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    cold_start(0);
    full_from = (edge_down == 0) ? cyc() + 2 : FOREVER;
    full_to   = FOREVER;
    wait_cycles(8 * N);
    if (edge_case == "fence_set" || edge_case == "fence_clear") begin
      edge_peers({what, ", back in service"}, node_id);
    end
  endtask

  task automatic test_preg_write_edge();
    int unsigned control;
    if (!$value$plusargs("edge_case=%s", edge_case)) begin
      string choices[4] = '{"fence_set", "fence_clear", "flush", "enable"};
      edge_case = choices[rng.below(4)];
    end
    case (edge_case)
      "fence_set", "fence_clear", "flush", "enable": ;
      default: $fatal(1, "unknown edge case %s", edge_case);
    endcase
    control = rng.below(2);
    void'($value$plusargs("edge_control=%d", control));
    if (control > 1) $fatal(1, "edge_control must end the access in cycle c or c + 1");
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    cold_start(1);
    full_from = cyc() + 2;
    irq_expect = 0;
    irq_expect_from = cyc();
    wait_cycles(4 * frame_len);

    // The control first, then the access that ends in the last cycle before the isolation
    edge_round(control);
    edge_round(2);
  endtask
