  // Flush tests of the looped-back node: exact account, split packets, link errors met by a flush

  // ---------------------------------------------------------------------------------------------
  // Flow streams
  // ---------------------------------------------------------------------------------------------

  // The bytes of every class's flow in the order the node took them, with the packet starts and
  // ends, and the place of every first-stage cell in them. The cells are found by their payload,
  // so the sequence numbers and end counts can be checked against the bytes: every step in them
  // must be covered by bytes that were never sent.
  byte unsigned stream_bytes[8][$];
  bit stream_first[8][$];
  bit stream_last[8][$];
  int stream_ends_before[8][$];
  bit stream_covered[8][$];
  int stream_packets[8][$];
  longint stream_packet_start[8][$];
  longint stream_sent_end[8];
  bit stream_sent_any[8];
  int unsigned stream_seq[8];
  int unsigned stream_ends[8];
  int unsigned stream_cell_ends[8];
  int stream_ends_total[8];
  longint stream_queued[8];
  int stream_npkts_seen = 0;
  int stream_cells_seen = 0;

  // Sums of the steps in sequence numbers and end counts, and the cells located
  longint steps_cells = 0;
  longint steps_ends = 0;
  longint cells_located = 0;

  // Second-stage cells in the order they reach reassembly
  lbs_tb_hdr_t reasm_cells[$];
  lbs_tb_reasm_ref reasm_model;

  // Flush writes, by the cycle their access ended
  longint flush_done[$];

  function automatic void stream_add_packet(int index);
    int unsigned flow;
    int unsigned id;
    int unsigned length;
    int unsigned first;
    id = npkts[index].id;
    flow = npkts[index].flow;
    first = npkts[index].first_beat * BEAT;
    length = offers[id].length;
    stream_packets[flow].push_back(index);
    stream_packet_start[flow].push_back(stream_bytes[flow].size());
    for (int unsigned b = first; b < length; b++) begin
      stream_bytes[flow].push_back(pkt_byte(id, b));
      stream_first[flow].push_back(b == first);
      stream_last[flow].push_back(b == length - 1);
      stream_ends_before[flow].push_back(stream_ends_total[flow]);
      stream_covered[flow].push_back(1'b0);
      if (b == length - 1) stream_ends_total[flow]++;
    end
  endfunction

  function automatic int stream_ends_at(int unsigned flow, longint offset);
    if (offset >= stream_bytes[flow].size()) return stream_ends_total[flow];
    return stream_ends_before[flow][offset];
  endfunction

  // The payload, packet start and end offsets of a cell laid over the flow at offset
  function automatic bit cell_fits(int unsigned flow, longint offset, lbs_tb_hdr_t hdr,
                                   lbs_tb_word_t word);
    int unsigned count;
    count = 0;
    if (offset + hdr.valid_bytes > stream_bytes[flow].size()) return 0;
    for (int b = 0; b < int'(hdr.valid_bytes); b++) begin
      if (lbs_tb_payload_byte(word, b) != stream_bytes[flow][offset+b]) return 0;
    end
    if (hdr.starts_pkt != stream_first[flow][offset]) return 0;
    for (int b = 0; b < int'(hdr.valid_bytes); b++) begin
      if (stream_last[flow][offset+b]) begin
        if (count >= LBS_MAX_ENDS || hdr.end_off[count] != 8'(b)) return 0;
        count++;
      end
    end
    return count == LBS_MAX_ENDS || hdr.end_off[count] == 8'hff;
  endfunction

  // Fewest cells that the bytes [from, to) of a flow can fill
  function automatic longint fewest_cells(int unsigned flow, longint from, longint to);
    longint count;
    longint piece;
    longint ends;
    if (to <= from) return 0;
    ends = stream_ends_at(flow, to) - stream_ends_at(flow, from);
    if (CFG.packing) begin
      count = (to - from + LBS_PAYLOAD_BYTES - 1) / LBS_PAYLOAD_BYTES;
      if ((ends + LBS_MAX_ENDS - 1) / LBS_MAX_ENDS > count)
        count = (ends + LBS_MAX_ENDS - 1) / LBS_MAX_ENDS;
      return count;
    end
    count = 0;
    piece = 0;
    for (longint b = from; b < to; b++) begin
      if (b != from && stream_first[flow][b]) begin
        count += (piece + LBS_PAYLOAD_BYTES - 1) / LBS_PAYLOAD_BYTES;
        piece = 0;
      end
      piece++;
    end
    return count + (piece + LBS_PAYLOAD_BYTES - 1) / LBS_PAYLOAD_BYTES;
  endfunction

  // Places a launched cell in its flow, the first place at or after the previous cell where its
  // bytes and end count fit, and checks the steps in its sequence number and end count
  function automatic void locate_cell(lbs_tb_hdr_t hdr, lbs_tb_word_t word, longint t);
    int unsigned flow;
    longint found;
    longint fits;
    longint from;
    longint gap;
    int unsigned seq_step;
    int unsigned ends_step;
    int unsigned gap_ends;
    int unsigned used;
    flow  = effective_class(hdr.cls);
    from  = stream_sent_end[flow];
    found = -1;
    fits  = -1;
    for (
        longint offset = from;
        offset + hdr.valid_bytes <= stream_bytes[flow].size() && found < 0;
        offset++
    ) begin
      if (lbs_tb_payload_byte(word, 0) != stream_bytes[flow][offset]) continue;
      if (!cell_fits(flow, offset, hdr, word)) continue;
      if (fits < 0) fits = offset;
      if (6'(stream_ends_before[flow][offset]) == hdr.ends) found = offset;
    end
    if (found < 0 && fits >= 0) begin
      fail("flush_end_count", $sformatf(
           "class %0d: cell of match slot %0d (seq %0d) fits the flow at byte %0d, where %0d ends precede it, but carries end count %0d",
           flow,
           t,
           hdr.seq,
           fits,
           stream_ends_before[flow][fits],
           hdr.ends
           ));
      found = fits;
    end
    if (found < 0) begin
      fail("flush_cell_bytes", $sformatf(
           "class %0d: cell of match slot %0d (seq %0d, %0d bytes) matches no bytes of the flow after byte %0d",
           flow,
           t,
           hdr.seq,
           hdr.valid_bytes,
           from
           ));
      return;
    end

    // Steps over the bytes between the previous cell and this one
    gap = found - from;
    gap_ends = stream_ends_at(flow, found) - stream_ends_at(flow, from);
    if (stream_sent_any[flow]) begin
      seq_step  = (hdr.seq - stream_seq[flow] - 1) % 4096;
      ends_step = (hdr.ends - stream_ends[flow] - stream_cell_ends[flow]) % 64;
    end else begin
      seq_step  = hdr.seq;
      ends_step = hdr.ends;
    end
    if (ends_step != gap_ends % 64) begin
      fail("flush_end_step", $sformatf(
           "class %0d: end count steps by %0d before the cell of match slot %0d, over %0d bytes holding %0d ends",
           flow,
           ends_step,
           t,
           gap,
           gap_ends
           ));
    end
    if ((gap == 0 && seq_step != 0) || seq_step < fewest_cells(
            flow, from, found
        ) || seq_step > gap) begin
      fail("flush_false_gap", $sformatf(
           "class %0d: sequence number steps by %0d before the cell of match slot %0d, over %0d bytes that fill at least %0d cells",
           flow,
           seq_step,
           t,
           gap,
           fewest_cells(
               flow, from, found
           )
           ));
    end
    steps_cells += seq_step;
    steps_ends += gap_ends;
    cells_located++;

    used = 0;
    for (int n = 0; n < LBS_MAX_ENDS; n++) if (hdr.end_off[n] != 8'hff) used++;
    for (longint b = found; b < found + hdr.valid_bytes; b++) stream_covered[flow][b] = 1'b1;
    stream_sent_end[flow] = found + hdr.valid_bytes;
    stream_sent_any[flow] = 1;
    stream_seq[flow] = hdr.seq;
    stream_ends[flow] = hdr.ends;
    stream_cell_ends[flow] = used;
  endfunction

  // Only the flush tests follow the streams, because other tests keep cells too and change
  // tables and traffic in ways the stream model does not follow
  bit stream_on = 0;

  always @(posedge clk) begin
    if (objects_ready && stream_on) begin
      if (fab_rx_valid === 1'b1 && fab_rx_data[0] && cyc() % 2 == 1) begin
        reasm_cells.push_back(lbs_tb_header(fab_rx_data));
      end
      while (stream_npkts_seen < npkts.size()) begin
        if (npkts[stream_npkts_seen].era == era_of(cyc())) stream_add_packet(stream_npkts_seen);
        stream_npkts_seen++;
      end
      while (stream_cells_seen < kept_cells.size()) begin
        locate_cell(kept_cells[stream_cells_seen].hdr, kept_cells[stream_cells_seen].word,
                    kept_cells[stream_cells_seen].t);
        stream_cells_seen++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------------------------

  // Packets to the node itself with every class kept deep but below its threshold, so that no
  // packet is dropped at admission. A class's depth is at most the bytes queued for it past the
  // end of its latest launched cell; a flush lowers the real depth, and the bound follows at the
  // class's next launch.
  bit deep_on = 0;
  int unsigned deep_cells = 16;
  int unsigned deep_len_min = 200;
  int unsigned deep_len_max = 900;

  task automatic deep_traffic();
    forever begin
      @(posedge clk);
      if (deep_on && send_queue.size() < 2) begin
        int unsigned cls;
        int unsigned length;
        cls = traffic_rng.below(C);
        length = pick_length(deep_len_min, deep_len_max);
        if (stream_queued[cls] + length - stream_sent_end[cls] <= deep_cells * LBS_PAYLOAD_BYTES)
        begin
          stream_queued[cls] += length;
          send_queue.push_back(new_packet(node_id, cls, length));
        end
      end
    end
  endtask

  task automatic flush_write();
    reg_write(LBS_REG_VOQ_FLUSH, node_id);
    flush_done.push_back(apb_done_cycle);
  endtask

  // Latest effect of a flush after its write, with every destination pending
  function automatic int unsigned flush_latest();
    return N * (2 * C + 8) + 3;
  endfunction

  // Power-on and a cold start with a table of the node's own entries. Thresholds and the reserve
  // leave room for every class at the traffic's depth.
  task automatic flush_bring_up(bit one_entry);
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    for (int c = 0; c < 8; c++) thresholds[c] = 2 * deep_cells + 8;
    configure();
    reg_write(LBS_REG_RESERVE, (CFG.max_packet + LBS_PAYLOAD_BYTES - 1) / LBS_PAYLOAD_BYTES + 2);
    if (one_entry) self_only_table(0, frame_len, cold_epoch);
    else load_table(0, frame_len, cold_epoch, 1);
    cold_start(1);
    wait_input_enable();
    reasm_model = new(N);
    keep_cells  = 1;
    stream_on   = 1;
    for (int c = 0; c < 8; c++) flow_flushed[c] = 1;
    fork
      deep_traffic();
    join_none
  endtask

  // One packet per class after the last flush has taken effect, so that every flow shows its
  // last step, then everything drained
  task automatic flush_finish();
    deep_on = 0;
    while (send_queue.size() != 0 || ingress_busy) @(posedge clk);
    wait_cycles(flush_latest() + 16);
    for (int c = 0; c < C; c++) queue_packet(node_id, c, 300);
    drain(3000, 40000);
    read_counters(1);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Exact account
  // ---------------------------------------------------------------------------------------------

  // Packets taken whole, delivered, and lost: with the end removed by a flush, with bytes removed
  // ahead of a sent cell, both, and the case of a packet whose first bytes were removed by one
  // flush and its end by a later one with a cell sent between them
  longint packets_taken;
  longint packets_delivered;
  longint packets_lost;
  longint lost_end;
  longint lost_both;
  longint lost_split;

  // With final clear, only the bytes up to the latest launched cell of each flow are judged and
  // nothing is reported, so that a test can look at the outcome so far
  function automatic void classify_packets(bit final_pass = 1);
    packets_taken = 0;
    packets_delivered = 0;
    packets_lost = 0;
    lost_end = 0;
    lost_both = 0;
    lost_split = 0;
    for (int class_index = 0; class_index < int'(C); class_index++) begin
      if (final_pass && stream_sent_end[class_index] != stream_bytes[class_index].size()) begin
        fail("flush_tail", $sformatf(
             "class %0d: bytes %0d to %0d were never followed by a sent cell",
             class_index,
             stream_sent_end[class_index],
             stream_bytes[class_index].size()
             ));
      end
      for (int n = 0; n < stream_packets[class_index].size(); n++) begin
        int index;
        longint first;
        longint last;
        bit removed;
        bit purged;
        bit end_removed;
        index = stream_packets[class_index][n];
        first = stream_packet_start[class_index][n];
        last  = (n + 1 < stream_packets[class_index].size()) ? stream_packet_start[class_index][n+1] - 1 :
            stream_bytes[class_index].size() - 1;
        if (!final_pass && last >= stream_sent_end[class_index]) break;
        packets_taken++;
        removed = 0;
        purged  = 0;
        for (longint b = first; b <= last; b++) begin
          if (!stream_covered[class_index][b]) removed = 1;
          else if (removed) purged = 1;
        end
        end_removed = !stream_covered[class_index][last];
        if (!removed) begin
          if (npkts[index].delivered) packets_delivered++;
          else if (final_pass) begin
            fail("flush_lost", $sformatf(
                 "packet %0d of class %0d was sent whole and never delivered",
                 npkts[index].id,
                 class_index
                 ));
          end
          continue;
        end
        if (npkts[index].delivered && final_pass) begin
          fail("flush_delivered", $sformatf(
               "packet %0d of class %0d was delivered, though bytes of it were removed",
               npkts[index].id,
               class_index
               ));
          continue;
        end
        packets_lost++;
        if (end_removed) lost_end++;
        if (end_removed && purged) lost_both++;
        if (end_removed && purged && !stream_covered[class_index][first]) lost_split++;
      end
    end
  endfunction

  function automatic longint delta_of(int unsigned index);
    return longint'(counters[1][index]);
  endfunction

  task automatic check_counter(string name, int unsigned index, longint expected);
    if (delta_of(index) != expected) begin
      fail("flush_counter", $sformatf(
           "%s reads %0d, the model predicts %0d", name, delta_of(index), expected));
    end
  endtask

  // Every counter of the flush account against the model, from power-on
  task automatic flush_account_exact(string where);
    logic [31:0] free;
    classify_packets();
    foreach (reasm_cells[n]) reasm_model.accept(node_id, reasm_cells[n]);

    // The model's own parts must agree: reassembly purges exactly the packets whose end was sent
    // after bytes of them were removed, and the end-count steps cover exactly the removed ends
    if (reasm_model.purged[node_id] != packets_lost - lost_end) begin
      fail("flush_model", $sformatf(
           "reference reassembly purges %0d packets, %0d lost bytes but kept their end",
           reasm_model.purged[node_id],
           packets_lost - lost_end
           ));
    end
    if (steps_ends != lost_end) begin
      fail("flush_model", $sformatf(
           "%0d ends removed, %0d packets lost their end", steps_ends, lost_end));
    end
    if (cells_located != kept_cells.size()) begin
      fail("flush_model", $sformatf(
           "%0d of %0d launched cells placed in their flows", cells_located, kept_cells.size()));
    end

    check_counter("PKT_ACCEPTED", LBS_CNT_PKT_ACCEPTED, packets_taken);
    check_counter("DROP_THRESH", LBS_CNT_DROP_THRESH, 0);
    check_counter("DROP_RESERVE", LBS_CNT_DROP_RESERVE, 0);
    check_counter("MALFORMED", LBS_CNT_MALFORMED, 0);
    check_counter("PKT_SENT", LBS_CNT_PKT_SENT, packets_delivered);
    check_counter("PKT_DONE", LBS_CNT_PKT_DONE, reasm_model.done[node_id]);
    check_counter("ABORTED", LBS_CNT_ABORTED, 0);
    check_counter("OVERFLOW_DROP", LBS_CNT_OVERFLOW_DROP, 0);
    check_counter("EGRESS_LOST", LBS_CNT_EGRESS_LOST, 0);
    check_counter("FLUSHED", LBS_CNT_FLUSHED, steps_cells);
    check_counter("FLUSHED_PKTS", LBS_CNT_FLUSHED_PKTS, lost_end);
    check_counter("GAP", LBS_CNT_GAP, reasm_model.gaps[node_id]);
    check_counter("LOST_CELLS", LBS_CNT_LOST_CELLS, reasm_model.lost_cells[node_id]);
    check_counter("LOST_PKTS", LBS_CNT_LOST_PKTS, reasm_model.lost_packets[node_id]);
    check_counter("PURGED", LBS_CNT_PURGED, packets_lost - lost_end);

    // Conservation with the flushed packets counted at the input: every packet taken is
    // delivered or counted once
    if (packets_lost != delta_of(LBS_CNT_FLUSHED_PKTS) + delta_of(LBS_CNT_PURGED)) begin
      fail("flush_account", $sformatf(
           "%s: %0d packets lost, FLUSHED_PKTS %0d and PURGED %0d count %0d",
           where,
           packets_lost,
           delta_of(
               LBS_CNT_FLUSHED_PKTS
           ),
           delta_of(
               LBS_CNT_PURGED
           ),
           delta_of(
               LBS_CNT_FLUSHED_PKTS
           ) + delta_of(
               LBS_CNT_PURGED
           )
           ));
    end
    reg_read(LBS_REG_VOQ_FREE, free);
    if (free != CFG.voq_cells) fail("account_voq", $sformatf("%s: VOQ_FREE %0d", where, free));
    reg_read(LBS_REG_EGRESS_FREE, free);
    if (free != CFG.egress_chunks) begin
      fail("account_egress_free", $sformatf("%s: EGRESS_FREE %0d", where, free));
    end
    $display(
        "%s: %0d flush writes, %0d packets taken, %0d delivered, %0d lost (%0d lost their end, %0d kept it, %0d lost bytes ahead of a sent cell and then their end, %0d of them split by two flushes)",
        where, flush_done.size(), packets_taken, packets_delivered, packets_lost, lost_end,
        packets_lost - lost_end, lost_both, lost_split);
    $display(
        "%s: %0d cells placed, %0d removed; FLUSHED %0d, FLUSHED_PKTS %0d, PURGED %0d, LOST_PKTS %0d, GAP %0d",
        where, cells_located, steps_cells, delta_of(LBS_CNT_FLUSHED), delta_of(LBS_CNT_FLUSHED_PKTS
        ), delta_of(LBS_CNT_PURGED), delta_of(LBS_CNT_LOST_PKTS), delta_of(LBS_CNT_GAP));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------

  // VOQ_FLUSH of the node's own queues at random times, back to back now and then, with every
  // class kept deep in packets of several cells
  task automatic test_flush_sweep();
    int unsigned flushes;
    flushes = 40;
    void'($value$plusargs("flushes=%d", flushes));
    flush_bring_up(0);
    deep_on = 1;
    wait_cycles(400);
    for (int n = 0; n < int'(flushes); n++) begin
      if (!rng.percent(20)) wait_cycles(rng.below(80));
      flush_write();
    end
    flush_finish();
    if (delta_of(LBS_CNT_FLUSHED) == 0) fail("flush", "the flushes removed nothing");
    flush_account_exact("flush_sweep");
  endtask

  // Waits until the class has launched nothing for two frames and two flush timeouts, by which
  // time its queue is empty and its open cell closed, as the table serves it once a frame
  task automatic wait_quiet(int unsigned cls);
    int unsigned launched;
    do begin
      launched = kept_cells.size();
      wait_cycles(4 * frame_len + 2 * flush_timeout);
    end while (kept_cells.size() != launched || send_queue.size() != 0 || ingress_busy);
  endtask

  // A packet loses its first cells to one flush and its end to a later one, and a cell of its
  // middle is sent between them. The table serves the node once per frame, so the queue drains
  // slowly. The first flush comes a few beats into the packet, the second once a middle cell has
  // been launched after the first and the timeout has closed the packet's last cell.
  task automatic test_flush_split();
    int unsigned cls;
    int unsigned length;
    flush_bring_up(1);
    cls = C - 1;
    length = 1900;

    // A baseline at reassembly
    queue_packet(node_id, cls, 300);
    queue_packet(node_id, cls, 300);
    for (int attempt = 0; attempt < 4 && lost_split == 0; attempt++) begin
      int unsigned id;
      int index;
      int launched_before;
      longint last_offset;
      bit middle_seen;
      wait_quiet(cls);
      id = next_id;
      queue_packet(node_id, cls, length);
      while (!npkt_of.exists(longint'(id) * 256)) @(posedge clk);
      index = npkt_of[longint'(id)*256];
      wait_cycles(4);
      flush_write();

      // A middle cell launched after the first flush
      launched_before = kept_cells.size();
      middle_seen = 0;
      for (int waited = 0; waited < 16 * frame_len && !middle_seen; waited++) begin
        @(posedge clk);
        for (int n = launched_before; n < kept_cells.size(); n++) begin
          if (effective_class(
                  kept_cells[n].hdr.cls
              ) == cls && !kept_cells[n].hdr.starts_pkt &&
                  kept_cells[n].hdr.end_off[0] == 8'hff) begin
            middle_seen = 1;
          end
        end
      end
      while (!npkts[index].complete) @(posedge clk);
      wait_until(npkts[index].last_cycle + flush_timeout + 2 * N * C + 16);

      // The packet's end must still be queued
      last_offset = -1;
      for (int n = 0; n < stream_packets[cls].size(); n++) begin
        if (stream_packets[cls][n] == index) last_offset = stream_packet_start[cls][n] + length - 1;
      end
      if (!middle_seen || last_offset < 0 || stream_sent_end[cls] > last_offset) begin
        $display(
            "attempt %0d: no middle cell launched between the flushes, or the end already sent",
            attempt);
        continue;
      end
      flush_write();
      wait_cycles(flush_latest());
      queue_packet(node_id, cls, 300);
      wait_quiet(cls);
      classify_packets(0);
      $display("attempt %0d: %0d packets split by two flushes", attempt, lost_split);
    end
    flush_finish();
    flush_account_exact("flush_split");
    if (lost_split == 0) begin
      fail("flush_split", "no packet lost its first cells and its end to two flushes");
    end
  endtask

`ifdef LBS_TB_LINK_RAM
  // Storage of the link RAM, reached by its instance path
  typedef logic [511:0] link_word_t;

  function automatic int link_depth();
    return $size(dut.u_voq.u_link.u_ram.gen_flops.mem_q);
  endfunction

  function automatic link_word_t link_read(int index);
    return link_word_t'(dut.u_voq.u_link.u_ram.gen_flops.mem_q[index]);
  endfunction

  // Two bits of one word, which is a double error whatever the code's bit order
  function automatic void link_flip_two(int index);
    int width;
    width = $bits(dut.u_voq.u_link.u_ram.gen_flops.mem_q[0]);
    for (int n = 0; n < 2; n++) begin
      dut.u_voq.u_link.u_ram.gen_flops.mem_q[index][(index*7+3*n)%width] =
          !dut.u_voq.u_link.u_ram.gen_flops.mem_q[index][(index*7+3*n)%width];
    end
  endfunction

  // Packets of four cells, one at a time. The second link entry written while a packet comes in
  // gets a double error. A dequeue reads it to refill the queue, and a flush that comes first
  // reads it as it returns the cells, so the error is read once whatever the order, and
  // CNT_LINK_DED must step by exactly one per packet. The table serves the node once a frame, and
  // each packet starts just after one of its match slots has passed, so that the next one
  // dequeues the first cell. The flush is timed at every cycle from before to after that match
  // slot, so that in some packet it meets the refill's link read in flight.
  task automatic test_flush_link_ded();
    int unsigned cls;
    int offset_min;
    int offset_max;
    int position;
    longint unsigned ded_before;
    longint unsigned ded_after;
    longint unsigned leaked_before;
    longint unsigned leaked;
    logic [31:0] free;
    logic [31:0] irq_status;
    int trials;
    offset_min = -12;
    offset_max = 30;
    void'($value$plusargs("offset_min=%d", offset_min));
    void'($value$plusargs("offset_max=%d", offset_max));
    flush_bring_up(1);
    cls = C - 1;
    position = (N - node_id) % N;
    trials = 0;
    for (int offset = offset_min; offset <= offset_max; offset++) begin
      link_word_t copy[$];
      int writes;
      int corrupted;
      int launched;
      longint t;
      longint target;
      wait_quiet(cls);
      read_counter(LBS_CNT_LINK_DED, ded_before);
      read_counter(LBS_CNT_LEAKED, leaked_before);

      // The packet starts after the launch of the node's match slot that passes now
      t = slot_of(cyc());
      while ((t - tl_epoch_slot) % tl_len != position) t++;
      wait_until(tl_cycle + 2 * (t - tl_slot + L_SLOTS + N) + 4);
      t += tl_len;
      copy.delete();
      for (int n = 0; n < link_depth(); n++) copy.push_back(link_read(n));
      queue_packet(node_id, cls, 4 * LBS_PAYLOAD_BYTES);
      writes = 0;
      corrupted = -1;
      for (int cycle = 0; cycle < 24; cycle++) begin
        @(posedge clk);
        #1;
        for (int n = 0; n < link_depth(); n++) begin
          if (link_read(n) != copy[n]) begin
            writes++;
            if (writes == 2) begin
              link_flip_two(n);
              corrupted = n;
            end
            copy[n] = link_read(n);
          end
        end
      end

      target = tl_cycle + 2 * (t - tl_slot) + offset;
      wait_until(target - 5);
      launched = kept_cells.size();
      flush_write();
      wait_cycles(8 * frame_len + 64);
      read_counter(LBS_CNT_LINK_DED, ded_after);
      read_counter(LBS_CNT_LEAKED, leaked);
      trials++;
      $display(
          "flush access ends %0d cycles from match slot %0d: %0d link writes, entry %0d corrupted, %0d cells sent, LINK_DED +%0d, LEAKED +%0d",
          flush_done[flush_done.size()-1] - (tl_cycle + 2 * (t - tl_slot)), t, writes, corrupted,
          kept_cells.size() - launched, ded_after - ded_before, leaked - leaked_before);
      if (corrupted < 0) fail("link_ded", "fewer than two link writes while the packet came in");
      if (ded_after - ded_before != 1) begin
        fail("link_ded", $sformatf(
             "flush %0d cycles from match slot %0d: LINK_DED stepped by %0d for one corrupted chain",
             offset,
             t,
             ded_after - ded_before
             ));
      end
    end

    // The node still carries traffic, and the buffer's cells are all accounted for
    flush_finish();
    read_counter(LBS_CNT_LEAKED, leaked);
    reg_read(LBS_REG_VOQ_FREE, free);
    if (longint'(free) + longint'(leaked) != CFG.voq_cells) begin
      fail("link_leak", $sformatf(
           "VOQ_FREE %0d and LEAKED %0d do not add up to %0d", free, leaked, CFG.voq_cells));
    end
    if (delta_of(LBS_CNT_LINK_DED) != trials) begin
      fail("link_ded", $sformatf(
           "LINK_DED %0d after %0d packets", delta_of(LBS_CNT_LINK_DED), trials));
    end
    reg_read(LBS_REG_IRQ_STATUS, irq_status);
    if (!irq_status[LBS_IRQ_ECC_FATAL]) fail("irq_cause", "ECC_FATAL not pending");
    $display("flush_link_ded: %0d packets, LINK_DED %0d, LEAKED %0d, VOQ_FREE %0d", trials,
             delta_of(LBS_CNT_LINK_DED), leaked, free);
  endtask
`else
  task automatic test_flush_link_ded();
    $fatal(1, "flush_link_ded needs the link RAM's path, given by +define+LBS_TB_LINK_RAM");
  endtask
`endif
