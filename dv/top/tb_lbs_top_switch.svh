  // Epoch switches and ready bits timed against frames and accesses

  // A switch whose frame starts fewer than H + N slots after the first slot of the epoch in force
  // is skipped at that frame, and the next arm works. The switch to frames of N slots puts the
  // second one skip_gap frames after the first.
  task automatic test_switch_skip();
    logic [31:0] value;
    logic [31:0] unused;
    logic slverr;
    int unsigned gap;
    int unsigned short_epoch;
    int unsigned refused;
    int unsigned switches;
    longint first_frame;
    longint first_slot;
    longint soon_frame;
    longint soon_slot;
    longint back_frame;
    bit expect_skip;
    gap = 2;
    void'($value$plusargs("skip_gap=%d", gap));
    bring_up(24);
    short_epoch = (cold_epoch + 5) % 16;
    load_table(1, N, short_epoch, 1);
    backlog(100, 900);
    wait_cycles(4 * frame_len);

    // First switch, to frames of N slots
    reg_read(LBS_REG_FRAME, value);
    first_frame = longint'(value) + 4;
    first_slot  = tl_epoch_slot + (first_frame - tl_frame0) * tl_len;
    reg_write(LBS_REG_SWITCH_FRAME, 32'(first_frame));
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(short_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | N);

    // An arm in the very next transfer finds the first one waiting
    apb_access(1, LBS_REG_SWITCH_CFG,
               32'h8000_0000 | (32'(cold_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | frame_len, 4'hf,
               unused, slverr);
    if (slverr !== 1'b1) fail("arm_pending", "arm right after an accepted arm was not refused");
    refused = 1;

    // Second arm in the first frame of the new epoch, skip_gap frames ahead
    soon_frame = first_frame + gap;
    soon_slot = first_slot + gap * N;
    expect_skip = gap * N < L_SLOTS + N - 1 + fab_lambda + M_SLOTS + N;
    reg_write(LBS_REG_SWITCH_FRAME, 32'(soon_frame));
    while (slot_of(cyc()) < first_slot + 1) @(posedge clk);
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(cold_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | frame_len);
    if (slot_of(cyc()) >= first_slot + N)
      fail("tb", "second arm landed after the first short frame");
    counter_check(LBS_CNT_EPOCH_SWITCH, 1, "first switch");
    while (slot_of(cyc()) < soon_slot + 2) @(posedge clk);
    $display("switch to epoch %0d at frame %0d (slot %0d), next armed for frame %0d (slot %0d): %s",
             short_epoch, first_frame, first_slot, soon_frame, soon_slot,
             expect_skip ? "skipped" : "taken");
    reg_check(LBS_REG_SWITCH_CFG, (32'(cold_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | frame_len);
    switches = expect_skip ? 1 : 2;
    counter_check(LBS_CNT_SWITCH_SKIPPED, expect_skip, "switch armed close to the last one");
    counter_check(LBS_CNT_EPOCH_SWITCH, switches, "switches taken");
    if (expect_skip) begin
      reg_check(LBS_REG_TABLE_STATUS,
                (32'(N) << LBS_TABLE_STATUS_FRAME_LEN_LSB) |
                (32'(short_epoch) << LBS_TABLE_STATUS_EPOCH_LSB) |
                (32'h1 << LBS_TABLE_STATUS_ACTIVE_VALID_LSB) | 32'h1);
      reg_check(LBS_REG_POS_EPOCH,
                (32'(short_epoch) << LBS_POS_EPOCH_EPOCH_LSB) |
                (32'(cold_epoch) << LBS_POS_EPOCH_PREV_EPOCH_LSB),
                32'hff << LBS_POS_EPOCH_EPOCH_LSB);

      // Back to the first table, far enough ahead
      reg_read(LBS_REG_FRAME, value);
      back_frame = longint'(value) + 8;
      reg_write(LBS_REG_SWITCH_FRAME, 32'(back_frame));
      reg_write(LBS_REG_SWITCH_CFG,
                32'h8000_0000 | (32'(cold_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | frame_len);
      do reg_read(LBS_REG_FRAME, value); while (longint'(value) < back_frame + 1);
      switches++;
      counter_check(LBS_CNT_EPOCH_SWITCH, switches, "switch after the skipped one");
      counter_check(LBS_CNT_SWITCH_SKIPPED, 1, "switch after the skipped one");
    end
    reg_check(LBS_REG_TABLE_STATUS,
              (32'(frame_len) << LBS_TABLE_STATUS_FRAME_LEN_LSB) |
              (32'(cold_epoch) << LBS_TABLE_STATUS_EPOCH_LSB) |
              (32'h1 << LBS_TABLE_STATUS_ACTIVE_VALID_LSB));
    reg_check(LBS_REG_POS_EPOCH,
              (32'(cold_epoch) << LBS_POS_EPOCH_EPOCH_LSB) |
              (32'(short_epoch) << LBS_POS_EPOCH_PREV_EPOCH_LSB),
              32'hff << LBS_POS_EPOCH_EPOCH_LSB);
    counter_check(LBS_CNT_WRITE_REFUSED, refused, "arm while one was waiting");

    // Traffic drains under the first table again
    wait_cycles(8 * frame_len);
    drain_and_account("switch_skip");
    if (counters[1][LBS_CNT_TABLE_MISS] != 0) fail("counter", "TABLE_MISS with a ready table");
  endtask

  // The ready bit of the active table cleared and set again in service, each write half a frame
  // away from the pick 3 slots before a frame start. Every frame picked in between matches
  // nothing and counts one table miss, the table's window takes writes while it is not active,
  // and service resumes from the first frame picked after the bit is set.
  task automatic test_ready_clear();
    int unsigned expected;
    int unsigned position;
    longint clear_slot;
    longint set_slot;
    longint misses;
    longint from;
    longint to;
    bring_up(1000);
    expected = self_entries(0, frame_len);
    traffic_gap_max = 8;
    traffic_len_max = 500;
    run_traffic(1000);
    drain(3000, 40000);

    // Ready cleared at mid-frame
    while ((slot_of(cyc()) - tl_epoch_slot) % tl_len != frame_len / 2) @(posedge clk);
    reg_write(LBS_REG_TABLE0_CFG, cold_epoch);
    clear_slot = slot_of(apb_done_cycle + 1);

    // Offered only once the last frame with the table has launched, since the launch check
    // reads the ready bits as they are now
    while (slot_of(cyc()) < clear_slot + frame_len + L_SLOTS + N) @(posedge clk);
    backlog(240, 1000);
    wait_cycles(2 * 6 * frame_len);
    reg_check(LBS_REG_TABLE_STATUS,
              (32'(frame_len) << LBS_TABLE_STATUS_FRAME_LEN_LSB) |
              (32'(cold_epoch) << LBS_TABLE_STATUS_EPOCH_LSB));
    position = (N - node_id) % N;
    reg_write(LBS_TABLE0_BASE + 16'(4 * position), exp_table[0][position]);

    // Ready again at mid-frame
    while ((slot_of(cyc()) - tl_epoch_slot) % tl_len != frame_len / 2) @(posedge clk);
    reg_write(LBS_REG_TABLE0_CFG, (32'h1 << LBS_TABLE0_CFG_READY_LSB) | cold_epoch);
    set_slot = slot_of(apb_done_cycle + 1);
    misses   = 0;
    for (longint start = tl_epoch_slot; start <= set_slot + 3; start += tl_len) begin
      if (start - 3 > clear_slot && start - 3 <= set_slot) misses++;
    end
    from = tl_epoch_slot + ((set_slot - tl_epoch_slot) / tl_len + 1) * tl_len;
    wait_cycles(2 * 12 * frame_len);
    to = slot_of(cyc()) - L_SLOTS - N - 1;
    traffic_on = 0;
    $display("ready cleared in slot %0d and set in slot %0d: %0d frames without a table",
             clear_slot, set_slot, misses);
    counter_check(LBS_CNT_TABLE_MISS, misses, "frames picked with no ready table");
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TABLE_MISS, 32'h1 << LBS_IRQ_TABLE_MISS);
    reg_check(LBS_REG_TABLE_STATUS,
              (32'(frame_len) << LBS_TABLE_STATUS_FRAME_LEN_LSB) |
              (32'(cold_epoch) << LBS_TABLE_STATUS_EPOCH_LSB) |
              (32'h1 << LBS_TABLE_STATUS_ACTIVE_VALID_LSB));
    check_service(cold_epoch, expected, from, to, frame_len, 0);
    drain_and_account("ready_clear");
  endtask

  // Switches between two epochs of N-slot frames, each arm timed so that its access ends in a
  // chosen cycle of a frame, every cycle of the frame in turn. The arm names the second frame after
  // the one of its wait cycle. Every switch must take effect at that frame with the new table, and
  // data cells of the frame's first slot carry the new epoch.
  task automatic test_switch_edge();
    int unsigned epochs[2];
    int unsigned next_table;
    int unsigned switches;
    int unsigned rounds;
    int unsigned length;
    int unsigned lengths[2];
    int unsigned ahead;
    int unsigned refused;
    bit refuse;
    longint refused_end;
    longint frame_slot;
    longint access_end;
    longint wait_frame;
    longint target;
    longint target_slot;
    rounds = 16;
    length = N;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("edge_len=%d", length));
    lengths[1] = length;
    lengths[0] = length;
    void'($value$plusargs("edge_len2=%d", lengths[0]));
    ahead = 2;
    void'($value$plusargs("arm_ahead=%d", ahead));
    refuse  = $test$plusargs("refuse");
    refused = 0;
    bring_up(24);
    epochs[0] = (cold_epoch + 9) % 16;
    epochs[1] = (cold_epoch + 5) % 16;
    load_table(1, length, epochs[1], 0);
    reg_write(LBS_TABLE1_BASE + 16'(4 * ((N - node_id) % N)), (1 << LBS_TABLE_VALID_LSB) | node_id);
    reg_write(LBS_REG_TABLE1_CFG, (32'h1 << LBS_TABLE0_CFG_READY_LSB) | epochs[1]);
    backlog(100, 900);

    // Into frames of N slots
    switch_and_wait(epochs[1], length);
    switches = 1;
    load_table(0, lengths[0], epochs[0], 0);
    reg_write(LBS_TABLE0_BASE + 16'(4 * ((N - node_id) % N)), (1 << LBS_TABLE_VALID_LSB) | node_id);
    reg_write(LBS_REG_TABLE0_CFG, (32'h1 << LBS_TABLE0_CFG_READY_LSB) | epochs[0]);
    next_table = 0;

    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned offset;
      offset = round % (2 * lengths[1-next_table]);

      // A frame at least three frames into the epoch and far enough ahead for two accesses
      frame_slot = tl_epoch_slot + 3 * tl_len;
      while (tl_cycle + 2 * (frame_slot - tl_slot) + offset < cyc() + 16 + (refuse ? 4 * tl_len : 0))
      frame_slot += tl_len;
      access_end = tl_cycle + 2 * (frame_slot - tl_slot) + offset;

      // With +refuse, an arm for the next frame at the same point two frames earlier
      if (refuse) begin
        refused_end = access_end - 4 * tl_len;
        reg_write(LBS_REG_SWITCH_FRAME, 32'(tl_frame0 + (slot_of(refused_end - 1
                  ) - tl_epoch_slot) / tl_len + 1));
        wait_until(refused_end - 3);
        reg_write(LBS_REG_SWITCH_CFG,
                  32'h8000_0000 | (32'(epochs[next_table]) << LBS_SWITCH_CFG_EPOCH_LSB) | lengths[next_table],
                  1);
        refused++;
        if (apb_done_cycle != refused_end) begin
          fail("tb", $sformatf("arm ended in cycle %0d, not %0d", apb_done_cycle, refused_end));
        end
      end
      wait_frame = tl_frame0 + (slot_of(access_end - 1) - tl_epoch_slot) / tl_len;
      target = wait_frame + ahead;
      target_slot = tl_epoch_slot + (target - tl_frame0) * tl_len;
      reg_write(LBS_REG_SWITCH_FRAME, 32'(target));
      wait_until(access_end - 3);
      reg_write(LBS_REG_SWITCH_CFG,
                32'h8000_0000 | (32'(epochs[next_table]) << LBS_SWITCH_CFG_EPOCH_LSB) | lengths[next_table]);
      if (apb_done_cycle != access_end) begin
        fail("tb", $sformatf("arm ended in cycle %0d, not %0d", apb_done_cycle, access_end));
      end
      while (slot_of(cyc()) < target_slot + 2) @(posedge clk);
      switches++;
      $display(
          "arm ending in cycle %0d of its frame (wait cycle in frame %0d), switch at frame %0d, slot %0d",
          offset, wait_frame, target, target_slot);
      counter_check(LBS_CNT_EPOCH_SWITCH, switches, "switch armed at a frame edge");
      reg_check(LBS_REG_TABLE_STATUS,
                (32'(lengths[next_table]) << LBS_TABLE_STATUS_FRAME_LEN_LSB) |
                (32'(epochs[next_table]) << LBS_TABLE_STATUS_EPOCH_LSB) |
                (32'h1 << LBS_TABLE_STATUS_ACTIVE_VALID_LSB) | next_table);
      if (tl_epoch_slot != target_slot) begin
        fail("switch_edge", $sformatf(
             "epoch %0d starts in slot %0d, expected %0d", tl_epoch, tl_epoch_slot, target_slot));
      end
      next_table = 1 - next_table;
    end
    counter_check(LBS_CNT_WRITE_REFUSED, refused, "arms for the next frame");
    counter_check(LBS_CNT_TABLE_MISS, 0, "every switch frame had its table");
    counter_check(LBS_CNT_SWITCH_SKIPPED, 0, "no switch too close to the last");
    drain_and_account("switch_edge");
  endtask

  // The ready bit of the active table cleared and set again in an epoch of N-slot frames, each
  // write timed so that its access ends in a chosen cycle of a frame, every cycle in turn. With a
  // backlog on the node's one entry per frame, each frame either serves that entry or counts one
  // table miss, and never both.
  task automatic test_ready_edge();
    int unsigned epoch;
    int unsigned rounds;
    longint epoch_slot;
    longint last_slot;
    longint frame_slot;
    longint access_end;
    longint unsigned misses;
    longint empty_frames;
    rounds = 16;
    void'($value$plusargs("rounds=%d", rounds));
    bring_up(24);
    epoch = (cold_epoch + 5) % 16;
    self_only_table(1, N, epoch);
    backlog(100, 900);
    ready_toggled = 1;

    // Into frames of N slots
    switch_and_wait(epoch, N);
    epoch_slot = tl_epoch_slot;

    for (int unsigned round = 0; round < 2 * rounds; round++) begin
      int unsigned offset;
      offset = (round / 2) % (2 * N);
      frame_slot = tl_epoch_slot + ((slot_of(cyc()) - tl_epoch_slot) / tl_len + 3) * tl_len;
      access_end = tl_cycle + 2 * (frame_slot - tl_slot) + offset;
      wait_until(access_end - 3);
      reg_write(LBS_REG_TABLE1_CFG, (32'(round % 2) << LBS_TABLE0_CFG_READY_LSB) | epoch);
      if (apb_done_cycle != access_end) begin
        fail("tb", $sformatf("write ended in cycle %0d, not %0d", apb_done_cycle, access_end));
      end
      wait_cycles(2 * 2 * N);
    end
    wait_cycles(2 * 4 * N);
    traffic_on = 0;
    read_counter(LBS_CNT_TABLE_MISS, misses);
    last_slot = slot_of(cyc()) - L_SLOTS - N - 1;

    // Frames of the short epoch that served nothing, up to the last whole one surely launched
    empty_frames = 0;
    for (longint frame = 0; epoch_slot + (frame + 1) * N <= last_slot - 2 * N; frame++) begin
      if (!served.exists((longint'(epoch) << 40) | frame)) empty_frames++;
      else if (served[(longint'(epoch)<<40)|frame] != 1) begin
        fail("ready_edge", $sformatf(
             "frame %0d of epoch %0d served %0d cells",
             frame,
             epoch,
             served[(longint'(epoch)<<40)|frame]
             ));
      end
    end
    $display("%0d frames of %0d slots without a cell, TABLE_MISS %0d", empty_frames, N, misses);
    if (misses != empty_frames) begin
      fail("ready_edge", $sformatf(
           "TABLE_MISS counts %0d frames, %0d frames served nothing", misses, empty_frames));
    end
    drain_and_account("ready_edge");
  endtask

  // A write to the table that a pending switch will pick, with its access ending at every cycle
  // from six before to six after the pick of the switch frame. It clears the table's one valid
  // entry. A write before the pick takes effect, so the switch frame serves nothing. A write
  // whose wait cycle comes after the pick is refused with PSLVERR, and one that the pick meets
  // in between completes but is not written, and both count in CNT_WRITE_REFUSED, so the switch
  // frame serves its entry.
  task automatic test_table_write_edge();
    int unsigned epochs[2];
    int unsigned next_table;
    int unsigned self_position;
    int unsigned rounds;
    int unsigned length;
    longint unsigned refused;
    longint unsigned now_refused;
    logic [31:0] value;
    logic [31:0] unused;
    logic slverr;
    longint target;
    longint target_slot;
    longint access_end;
    longint count;
    rounds = 13;
    length = N;
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("edge_len=%d", length));
    bring_up(24);
    self_position = (N - node_id) % N;
    epochs[0] = (cold_epoch + 9) % 16;
    epochs[1] = (cold_epoch + 5) % 16;
    self_only_table(1, length, epochs[1]);
    backlog(100, 900);
    entries_unchecked = 1;
    switch_and_wait(epochs[1], length);
    next_table = 0;
    refused = 0;

    for (int unsigned round = 0; round < rounds; round++) begin
      int offset;
      offset = int'(round % 13) - 6;

      // The next table, loaded with one valid entry while it is not active
      self_only_table(next_table, length, epochs[next_table]);

      // Switch four frames ahead, and the entry cleared around the pick of its first frame
      reg_read(LBS_REG_FRAME, value);
      target = longint'(value) + 4;
      target_slot = tl_epoch_slot + (target - tl_frame0) * tl_len;
      reg_write(LBS_REG_SWITCH_FRAME, 32'(target));
      reg_write(LBS_REG_SWITCH_CFG,
                32'h8000_0000 | (32'(epochs[next_table]) << LBS_SWITCH_CFG_EPOCH_LSB) | length);
      access_end = tl_cycle + 2 * (target_slot - 3 - tl_slot) + offset;
      wait_until(access_end - 3);
      apb_access(1, (next_table == 0 ? LBS_TABLE0_BASE : LBS_TABLE1_BASE) + 16'(4 * self_position),
                 32'h0, 4'hf, unused, slverr);
      if (apb_done_cycle != access_end) begin
        fail("tb", $sformatf("write ended in cycle %0d, not %0d", apb_done_cycle, access_end));
      end
      while (slot_of(cyc()) < target_slot + length + L_SLOTS + N) @(posedge clk);
      read_counter(LBS_CNT_WRITE_REFUSED, now_refused);
      count = served.exists((longint'(epochs[next_table]) << 40)) ?
          served[longint'(epochs[next_table])<<40] : 0;
      $display(
          "write ending %0d cycles from the first cycle of the pick slot: pslverr %b, refused %0d, first frame served %0d",
          offset, slverr, now_refused - refused, count);
      if (slverr === 1'b1 && now_refused != refused + 1) begin
        fail("table_write", "write refused with PSLVERR but not counted");
      end else if (slverr !== 1'b1 && now_refused == refused + 1 && count != 1) begin
        fail("table_write", "write counted as refused, yet the entry was cleared");
      end else if (slverr !== 1'b1 && now_refused == refused && count != 0) begin
        fail("table_write", "write taken, yet the switch frame served the cleared entry");
      end else if (now_refused > refused + 1) begin
        fail("table_write", "one write counted twice");
      end
      if (offset <= -4 && (slverr === 1'b1 || now_refused != refused)) begin
        fail("table_write", "write well before the pick was refused");
      end
      if (offset >= 4 && slverr !== 1'b1) fail("table_write", "write well after the pick taken");
      refused = now_refused;
      served.delete();
      next_table = 1 - next_table;
    end
    entries_unchecked = 0;
    drain_and_account("table_write_edge");
  endtask

  // SWITCH_FRAME and SWITCH_CFG rewritten without an arm while a switch is pending. The writes
  // only store their fields, and the switch keeps the frame, epoch and length of its arm.
  task automatic test_switch_rewrite();
    logic [31:0] value;
    int unsigned new_len;
    int unsigned new_epoch;
    int unsigned other_epoch;
    longint switch_frame;
    longint switch_slot;
    bring_up(24);
    new_len = 2 * frame_len <= CFG.max_frame ? 2 * frame_len : frame_len;
    new_epoch = (cold_epoch + 3) % 16;
    other_epoch = (cold_epoch + 11) % 16;
    load_table(1, new_len, new_epoch, 1);
    backlog(200, 900);
    wait_cycles(200);

    reg_read(LBS_REG_FRAME, value);
    switch_frame = longint'(value) + 6;
    switch_slot  = tl_epoch_slot + (switch_frame - tl_frame0) * tl_len;
    reg_write(LBS_REG_SWITCH_FRAME, 32'(switch_frame));
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len);
    reg_write(LBS_REG_SWITCH_FRAME, 32'(switch_frame + 3));
    reg_write(LBS_REG_SWITCH_CFG, (32'(other_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | N);
    reg_check(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(other_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | N);
    reg_check(LBS_REG_SWITCH_FRAME, 32'(switch_frame + 3));

    // The switch comes at the armed frame with the armed epoch and length
    do reg_read(LBS_REG_FRAME, value); while (longint'(value) < switch_frame);
    wait_cycles(8);
    reg_check(LBS_REG_TABLE_STATUS,
              (32'(new_len) << LBS_TABLE_STATUS_FRAME_LEN_LSB) |
              (32'(new_epoch) << LBS_TABLE_STATUS_EPOCH_LSB) |
              (32'h1 << LBS_TABLE_STATUS_ACTIVE_VALID_LSB) | 32'h1);
    reg_check(LBS_REG_SWITCH_CFG, (32'(other_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | N);
    if (tl_epoch_slot != switch_slot || tl_len != new_len) begin
      fail("switch_rewrite", $sformatf(
           "status cells give T = %0d from slot %0d, armed for slot %0d",
           tl_len,
           tl_epoch_slot,
           switch_slot
           ));
    end
    counter_check(LBS_CNT_EPOCH_SWITCH, 1, "one switch at the armed frame");
    wait_cycles(2 * 4 * new_len);
    counter_check(LBS_CNT_EPOCH_SWITCH, 1, "no second switch at the rewritten frame");
    drain_and_account("switch_rewrite");
  endtask
