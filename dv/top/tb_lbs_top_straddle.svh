  // Epoch switches with packets cut across them

  // One epoch as software programmed it, with the table's own entries per frame
  typedef struct {
    longint slot;
    longint frame;
    int unsigned length;
    int unsigned epoch;
    int unsigned entries;
  } epoch_span_t;
  epoch_span_t spans[$];
  int unsigned straddle_cells = 0;
  int unsigned straddle_packets = 0;

  // Counters that switches between ready tables leave at zero
  int unsigned straddle_zero_counters[] = '{
      LBS_CNT_EPOCH_ERR,
      LBS_CNT_SWITCH_SKIPPED,
      LBS_CNT_TABLE_MISS,
      LBS_CNT_GAP,
      LBS_CNT_LOST_CELLS,
      LBS_CNT_LOST_PKTS,
      LBS_CNT_PURGED,
      LBS_CNT_ABORTED
  };

  function automatic int span_of(longint t);
    int found;
    found = -1;
    foreach (spans[n]) if (spans[n].slot <= t) found = n;
    return found;
  endfunction

  // A switch slot lies in (first, last]
  function automatic bit crossed(longint first, longint last);
    for (int n = 1; n < spans.size(); n++) begin
      if (first < spans[n].slot && spans[n].slot <= last) return 1;
    end
    return 0;
  endfunction

  // Every kept cell carries the epoch of its match slot's frame, and no frame holds two epochs
  function automatic void check_frame_epochs();
    int unsigned frame_epoch[longint];
    int unsigned per_span[$];
    foreach (spans[n]) per_span.push_back(0);
    foreach (kept_cells[n]) begin
      longint t;
      longint frame;
      int s;
      t = kept_cells[n].t;
      s = span_of(t);
      frame = spans[s].frame + (t - spans[s].slot) / spans[s].length;
      per_span[s]++;
      if (kept_cells[n].hdr.epoch != spans[s].epoch) begin
        fail("frame_epoch", $sformatf(
             "match slot %0d of frame %0d carries epoch %0d, the frame belongs to epoch %0d",
             t,
             frame,
             kept_cells[n].hdr.epoch,
             spans[s].epoch
             ));
      end
      if (frame_epoch.exists(frame) && frame_epoch[frame] != kept_cells[n].hdr.epoch) begin
        fail("frame_mixed", $sformatf(
             "frame %0d holds cells of epochs %0d and %0d",
             frame,
             frame_epoch[frame],
             kept_cells[n].hdr.epoch
             ));
      end
      frame_epoch[frame] = kept_cells[n].hdr.epoch;
    end
    foreach (per_span[n]) begin
      if (per_span[n] == 0) fail("frame_epoch", $sformatf("no cell matched in epoch %0d", n));
    end
    $display("epochs: %0d first-stage cells in %0d frames, each frame under one epoch",
             kept_cells.size(), frame_epoch.size());
  endfunction

  // A packet whose cells were matched on both sides of a switch slot must have come out whole
  // (its bytes are checked at egress) and in its place among the packets of its flow
  function automatic void finish_cut_packet(int unsigned flow, byte unsigned tag[$],
                                            longint first_t, longint last_t);
    int unsigned id;
    int unsigned beat;
    longint key;
    int index;
    if (!crossed(first_t, last_t)) return;
    straddle_packets++;
    if (!read_tag(tag, id, beat)) begin
      fail("straddle_tag", $sformatf(
           "class %0d: packet matched from slot %0d to %0d has no tag", flow, first_t, last_t));
      return;
    end
    key = longint'(id) * 256 + beat;
    if (!npkt_of.exists(key)) begin
      fail("straddle_tag", $sformatf("packet %0d was never taken on ingress", id));
      return;
    end
    index = npkt_of[key];
    if (!npkts[index].delivered) begin
      fail("straddle_lost", $sformatf(
           "packet %0d, matched from slot %0d to %0d across a switch, was not delivered",
           id,
           first_t,
           last_t
           ));
      return;
    end
    foreach (npkts[m]) begin
      if (m != index && npkts[m].flow == npkts[index].flow && npkts[m].delivered &&
          npkts[m].era == npkts[index].era &&
          (npkts[m].first_cycle < npkts[index].first_cycle) !=
          (npkts[m].delivered_cycle < npkts[index].delivered_cycle)) begin
        fail("straddle_order", $sformatf(
             "packet %0d, cut across a switch, left in cycle %0d out of order with packet %0d",
             id,
             npkts[index].delivered_cycle,
             npkts[m].id
             ));
      end
    end
    $display("packet %0d of class %0d, matched from slot %0d to %0d, delivered in cycle %0d", id,
             flow, first_t, last_t, npkts[index].delivered_cycle);
  endfunction

  // Cuts each flow's kept cells into packets at their end offsets, the way reassembly does, and
  // counts the cells that continue a packet across a switch slot
  function automatic void check_straddles();
    kept_cell_t by_flow[int unsigned][$];
    foreach (kept_cells[n]) begin
      by_flow[effective_class(kept_cells[n].hdr.cls)].push_back(kept_cells[n]);
    end
    foreach (by_flow[flow]) begin
      kept_cell_t cells[$];
      bit synced;
      bit started;
      byte unsigned tag[$];
      longint first_t;
      cells = by_flow[flow];
      cells.sort() with (item.t);
      synced  = 0;
      started = 0;
      first_t = 0;
      foreach (cells[n]) begin
        lbs_tb_hdr_t hdr;
        int unsigned position;
        hdr = cells[n].hdr;
        if (n > 0 && crossed(cells[n-1].t, cells[n].t) && !hdr.starts_pkt) begin
          straddle_cells++;
          if (cells[n].hdr.seq != (cells[n-1].hdr.seq + 1) % 4096) begin
            fail("straddle_seq", $sformatf(
                 "class %0d: seq %0d after seq %0d across a switch",
                 flow,
                 cells[n].hdr.seq,
                 cells[n-1].hdr.seq
                 ));
          end
        end
        if (hdr.starts_pkt) begin
          if (synced && started) begin
            fail("straddle_cells", $sformatf(
                 "class %0d: match slot %0d starts a packet while one is open", flow, cells[n].t));
          end
          synced  = 1;
          started = 0;
          tag.delete();
        end

        // Segments up to each used end, then the bytes that run on into the next cell
        position = 0;
        for (int e = 0; e <= LBS_MAX_ENDS; e++) begin
          bit closes;
          int unsigned last;
          closes = e < LBS_MAX_ENDS && hdr.end_off[e] != 8'hff;
          last   = closes ? int'(hdr.end_off[e]) : int'(hdr.valid_bytes) - 1;
          if (position > last) break;
          if (synced) begin
            if (!started) begin
              started = 1;
              first_t = cells[n].t;
            end
            for (int b = position; b <= last && tag.size() < 6; b++) begin
              tag.push_back(cells[n].word[128+8*b+:8]);
            end
          end
          position = last + 1;
          if (!closes) break;
          if (synced) finish_cut_packet(flow, tag, first_t, cells[n].t);
          synced  = 1;
          started = 0;
          tag.delete();
        end
      end
    end
    $display("switches: %0d cells continued a packet across a switch slot, %0d packets were cut",
             straddle_cells, straddle_packets);
  endfunction

  // Epoch switches while one class is backlogged with packets of several cells. Each switch
  // takes the table that is not in use, and the frame length alternates.
  task automatic test_straddle();
    logic [31:0] value;
    int unsigned switches;
    longint from;
    longint to;
    switches = 2;
    void'($value$plusargs("switches=%d", switches));

    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    for (int c = 0; c < 8; c++) thresholds[c] = 32;
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    cold_start(1);
    wait_input_enable();

    spans.delete();
    spans.push_back('{slot: 0, frame: 0, length: frame_len, epoch: cold_epoch,
                    entries: self_entries(0, frame_len)});

    traffic_classes = 0;
    traffic_fixed_class = rng.below(C);
    traffic_gap_max = 0;
    traffic_len_min = 1200;
    traffic_len_max = CFG.max_packet - 8;
    keep_cells = 1;
    traffic_on = 1;
    wait_cycles(8 * frame_len);
    from = slot_of(cyc()) + 2;

    for (int n = 1; n <= switches; n++) begin
      epoch_span_t next;
      int table_index;
      table_index = n % 2;
      next.length = (n % 2 == 1 && 2 * frame_len <= CFG.max_frame) ? 2 * frame_len : frame_len;
      next.epoch  = (cold_epoch + 5 * n) % 16;
      reg_write(table_index == 0 ? LBS_REG_TABLE0_CFG : LBS_REG_TABLE1_CFG, 32'h0);
      load_table(table_index, next.length, next.epoch, 1);
      next.entries = self_entries(table_index, next.length);

      // Cold start put frame 0 at slot 0, so each switch frame's first slot follows from the
      // frame lengths programmed so far
      reg_read(LBS_REG_FRAME, value);
      next.frame = longint'(value) + 6;
      next.slot  = spans[$].slot + (next.frame - spans[$].frame) * spans[$].length;
      reg_write(LBS_REG_SWITCH_FRAME, 32'(next.frame));
      reg_write(LBS_REG_SWITCH_CFG,
                (32'h1 << LBS_SWITCH_CFG_ARMED_LSB) |
                (32'(next.epoch) << LBS_SWITCH_CFG_EPOCH_LSB) |
                (32'(next.length) << LBS_SWITCH_CFG_LEN_LSB));
      spans.push_back(next);
      $display("switch to epoch %0d, T = %0d, at frame %0d (slot %0d)", next.epoch, next.length,
               next.frame, next.slot);
      while (slot_of(cyc()) < next.slot + 6 * next.length) @(posedge clk);
      if (tl_epoch_slot != next.slot) begin
        fail("switch_slot", $sformatf(
             "epoch %0d began in slot %0d, expected slot %0d", next.epoch, tl_epoch_slot, next.slot
             ));
      end
    end
    to = slot_of(cyc()) - L_SLOTS - N - 1;
    traffic_on = 0;
    foreach (spans[n]) begin
      check_service(spans[n].epoch, spans[n].entries, n == 0 ? from : spans[n].slot,
                    n + 1 < spans.size() ? spans[n+1].slot : to, spans[n].length, spans[n].slot);
    end

    drain(3000, 40000);
    keep_cells = 0;
    read_counters(1);
    account(-1, 1, 0, "straddle");
    if (counters[1][LBS_CNT_EPOCH_SWITCH] != switches) begin
      fail("counter", $sformatf(
           "EPOCH_SWITCH %0d after %0d switches", counters[1][LBS_CNT_EPOCH_SWITCH], switches));
    end
    foreach (straddle_zero_counters[n]) begin
      if (counters[1][straddle_zero_counters[n]] != 0) begin
        fail("counter", $sformatf(
             "counter %0d reads %0d across the switches",
             straddle_zero_counters[n],
             counters[1][straddle_zero_counters[n]]
             ));
      end
    end
    check_frame_epochs();
    check_straddles();
    if (straddle_cells == 0) fail("straddle", "no cell continued a packet across a switch slot");
  endtask
