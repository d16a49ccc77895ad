  // Port monitors: ingress packets, the egress scoreboard, fabric transmit and port gating

  function automatic void fail(string kind, string message);
    lbs_tb_log::fail(kind, $sformatf("cycle %0d: %s", cyc(), message));
  endfunction

  // Ingress packets as the node sees them
  longint ingress_beats = 0;

  function automatic void ingress_beat(longint c);
    logic [LBS_BEAT_W-1:0] data;
    int unsigned id;
    int unsigned beat;
    int era;
    ingress_beats++;
    data = ingress_if.tdata;
    id   = {data[31:24], data[23:16], data[15:8]};
    beat = data[39:32];
    if (data[7:0] != 8'hc3 || data[47:40] != (8'h3c ^ data[15:8]) || !offers.exists(id)) begin
      fail("tb", "ingress beat without a tag");
      return;
    end
    era = era_of(c);
    if (node_in_packet && npkts[node_current].era != era) node_in_packet = 0;
    if (!node_in_packet) begin
      npkt_t entry;
      entry.id = id;
      entry.first_beat = beat;
      entry.flow = effective_class(offers[id].cls);
      entry.era = era;
      entry.first_cycle = c;
      entry.last_cycle = -1;
      entry.complete = 0;
      entry.malformed = offers[id].dst >= N || offers[id].refused;
      entry.delivered = 0;
      entry.delivered_cycle = -1;
      npkts.push_back(entry);
      node_current = npkts.size() - 1;
      npkt_of[longint'(id)*256+beat] = node_current;
      node_in_packet = 1;
    end
    if (ingress_if.tlast === 1'b1) begin
      npkts[node_current].complete = 1;
      npkts[node_current].last_cycle = c;
      node_in_packet = 0;
    end
  endfunction

  // Egress scoreboard
  bit egress_open = 0;
  int egress_era = 0;
  byte unsigned egress_bytes[$];
  logic [8:0] egress_user;
  bit egress_error = 0;
  int unsigned egress_cut = 0;
  longint delivered_total = 0;
  longint last_order[int];
  bit egress_held = 0;
  logic [LBS_BEAT_W-1:0] held_data;
  logic [LBS_KEEP_W-1:0] held_keep;
  logic [8:0] held_user;
  logic held_last;

  // The tag at the start of a packet's bytes
  function automatic bit read_tag(const ref byte unsigned bytes[$], output int unsigned id,
                                  output int unsigned beat);
    if (bytes.size() < 6 || bytes[0] != 8'hc3 || bytes[5] != (8'h3c ^ bytes[1])) return 0;
    id   = {bytes[3], bytes[2], bytes[1]};
    beat = bytes[4];
    return 1;
  endfunction

  function automatic void finish_delivery(longint c);
    int unsigned id;
    int unsigned beat;
    longint key;
    int index;
    offer_t offer;
    int unsigned expected_length;
    if (!read_tag(egress_bytes, id, beat)) begin
      fail("egress_unknown", $sformatf(
           "delivered %0d bytes without a valid tag", egress_bytes.size()));
      return;
    end
    key = longint'(id) * 256 + beat;
    if (!npkt_of.exists(key)) begin
      fail("egress_unknown", $sformatf(
           "packet %0d from beat %0d was never taken on ingress", id, beat));
      return;
    end
    index = npkt_of[key];
    offer = offers[id];
    if (npkts[index].delivered) begin
      fail("egress_duplicate", $sformatf("packet %0d (beat %0d) delivered twice", id, beat));
      return;
    end
    if (!npkts[index].complete || npkts[index].malformed) begin
      fail("egress_unexpected", $sformatf("packet %0d was not taken whole or was malformed", id));
    end
    if (npkts[index].era != era_of(c)) begin
      fail("egress_after_reset", $sformatf(
           "packet %0d accepted in cycle %0d came out after a datapath reset",
           id,
           npkts[index].first_cycle
           ));
    end
    expected_length = offer.length - beat * BEAT;
    if (egress_bytes.size() != expected_length) begin
      fail("egress_length", $sformatf(
           "packet %0d: %0d bytes delivered, %0d expected", id, egress_bytes.size(), expected_length
           ));
    end else begin
      for (int b = 0; b < expected_length; b++) begin
        if (egress_bytes[b] != pkt_byte(id, beat * BEAT + b)) begin
          fail("egress_data", $sformatf(
               "packet %0d: byte %0d is %h, expected %h",
               id,
               b,
               egress_bytes[b],
               pkt_byte(
                   id, beat * BEAT + b
               )
               ));
          break;
        end
      end
    end
    if (egress_user[4:0] != 5'(offer.src) || egress_user[7:5] != 3'(effective_class(
            offer.cls
        )) || egress_user[8] || egress_error) begin
      fail("egress_user", $sformatf(
           "packet %0d: tuser %h, expected source %0d class %0d",
           id,
           egress_user,
           offer.src,
           effective_class(
               offer.cls
           )
           ));
    end
    if (last_order.exists(
            npkts[index].flow
        ) && npkts[index].first_cycle <= last_order[npkts[index].flow]) begin
      fail("egress_order", $sformatf(
           "packet %0d of class %0d overtook an earlier packet", id, npkts[index].flow));
    end
    last_order[npkts[index].flow] = npkts[index].first_cycle;
    npkts[index].delivered = 1;
    npkts[index].delivered_cycle = c;
    delivered_total++;
  endfunction

  function automatic void egress_sample(longint c);
    bit valid;
    bit ready;
    int unsigned count;
    bit contiguous;
    valid = egress_if.tvalid === 1'b1;
    ready = egress_if.tready === 1'b1;

    // A beat on offer stays until it is taken, unless a datapath reset intervened. Isolation may
    // start one cycle before the era boundary, which counts from its latest allowed cycle.
    if (egress_held && era_of(
            c + 1
        ) == era_of(
            c - 1
        ) && !(valid && egress_if.tdata === held_data && egress_if.tkeep === held_keep &&
               egress_if.tuser === held_user && egress_if.tlast === held_last)) begin
      fail("axis_hold", "m_axis beat changed or withdrawn before tready");
    end
    egress_held = valid && !ready;
    held_data   = egress_if.tdata;
    held_keep   = egress_if.tkeep;
    held_user   = egress_if.tuser;
    held_last   = egress_if.tlast;
    if (!(valid && ready)) return;

    if ($isunknown({egress_if.tdata, egress_if.tkeep, egress_if.tlast, egress_if.tuser})) begin
      fail("axis_x", "unknown bits in an m_axis beat");
      return;
    end
    if (egress_open && egress_era != era_of(c)) begin
      egress_cut++;
      egress_open = 0;
    end
    count = 0;
    contiguous = 1;
    for (int b = 0; b < BEAT; b++) begin
      if (egress_if.tkeep[b]) begin
        if (count != b) contiguous = 0;
        count++;
      end
    end
    if (!contiguous || count == 0 || (!egress_if.tlast && count != BEAT)) begin
      fail("axis_keep", $sformatf("m_axis tkeep %h with tlast %0b", egress_if.tkeep, egress_if.tlast
           ));
    end
    if (!egress_open) begin
      egress_open = 1;
      egress_era  = era_of(c);
      egress_bytes.delete();
      egress_user  = egress_if.tuser;
      egress_error = 0;
    end else if (egress_if.tuser[7:0] !== egress_user[7:0]) begin
      fail("axis_user", "m_axis tuser changed inside a packet");
    end
    if (egress_if.tuser[8]) egress_error = 1;
    for (int b = 0; b < count; b++) egress_bytes.push_back(egress_if.tdata[8*b+:8]);
    if (egress_if.tlast) begin
      finish_delivery(c);
      egress_open = 0;
    end
  endfunction

  // Fabric transmit checks
  longint tx_status_count = 0;
  longint tx_s1_count = 0;
  longint tx_s2_count = 0;
  longint tx_words_after = 0;
  longint tx_words_from = FOREVER;
  bit tl_valid = 0;
  longint tl_cycle;
  longint tl_slot;
  longint tl_epoch_slot;
  longint tl_len;
  int tl_epoch;
  longint tl_frame0;
  bit tl_prev_valid = 0;
  longint tl_prev_epoch_slot;
  longint tl_prev_len;
  int tl_prev_epoch;

  // First-stage cells by match slot
  typedef struct {
    int era;
    int period;
    int unsigned flow;
    longint t;
    int unsigned seq;
    int unsigned ends;
    int unsigned cell_ends;
  } launch_t;
  launch_t launches[$];
  lbs_tb_word_t launched_word[longint];
  int service_period = 0;
  int era_first_period[int];
  bit flow_flushed[int unsigned];

  // First-stage cells kept whole while a test asks for them
  typedef struct {
    longint t;
    lbs_tb_hdr_t hdr;
    lbs_tb_word_t word;
  } kept_cell_t;
  bit keep_cells = 0;
  kept_cell_t kept_cells[$];

  // Expected schedule tables, as loaded over APB
  int unsigned exp_table[2][1024];
  int exp_table_epoch[2] = '{0, 0};
  bit exp_table_ready[2] = '{0, 0};
  longint served[longint];

  function automatic longint slot_of(longint c);
    return tl_slot + ((c - c % 2) - tl_cycle) / 2;
  endfunction

  // A test that toggles ready bits in service checks the frames without a table on its own, as
  // the bits it writes reach the pick a few slots later
  bit ready_toggled = 0;

  // Set by a test that writes a table entry around its pick and judges the outcome itself
  bit entries_unchecked = 0;

  // BvN banks: whether the selector's pick at each frame position is served by this node
  bit bvn_mode[2] = '{0, 0};
  bit bvn_use[2][$];
  bit launched_t[longint];

  // With CIOQ_CTRL.EN set, status cells may carry request blocks; inside the window they must show
  // cioq_on as expected and data cells hold at most 229 bytes while it is 1
  bit cioq_blocks = 0;
  bit cioq_expect = 0;
  longint cioq_check_from = FOREVER;
  longint cioq_check_to = -1;
  longint long_cells = 0;

  // Status cells in service inside this window must carry this signature with bvn_valid set
  longint sig_check_from = FOREVER;
  longint sig_check_to = -1;
  logic [31:0] sig_expect;

  function automatic int table_for_epoch(int epoch);
    if ((exp_table_ready[0] || ready_toggled) && exp_table_epoch[0] == epoch) return 0;
    if ((exp_table_ready[1] || ready_toggled) && exp_table_epoch[1] == epoch) return 1;
    return -1;
  endfunction

  function automatic int unsigned offset_of(int unsigned k);
    int unsigned h;
    h = L_SLOTS + N - 1 + fab_lambda + M_SLOTS;
    return h + ((k + 64 * N - h) % N);
  endfunction

  function automatic bit self_position(int unsigned pos);
    return (pos + node_id) % N == 0;
  endfunction

  function automatic void status_word(longint c, lbs_tb_word_t word, lbs_tb_hdr_t hdr);
    lbs_tb_status_t st;
    longint even_cycle;
    st = lbs_tb_status(word);
    even_cycle = c - c % 2;
    tx_status_count++;
    if (hdr.valid_bytes != 0 || hdr.starts_pkt || hdr.aborted || hdr.seq != 0 || hdr.ends != 0 ||
        hdr.cls != 0 || hdr.end_off != '1 || !lbs_tb_status_tail_clear(
            word, !cioq_blocks
        )) begin
      fail("status_fields", $sformatf("status cell with data fields set: header %h", word[127:0]));
    end
    if (hdr.dst >= N) fail("status_fields", $sformatf("status cell to node %0d", hdr.dst));
    if (st.node_state == LBS_TB_SYNCING) begin
      if (sync_first < 0) sync_first = c;
      tl_valid = 0;
      if (hdr.epoch != 0 || st.slot != 0 || st.frame != 0 || st.pos != 0 || st.frame_len != 0 ||
          st.epoch != 0 || st.switch_armed || st.switch_frame != 0 || st.switch_epoch != 0 ||
          st.switch_len != 0 || st.prev_epoch != 0 || st.epoch_slot != 0 || st.rejoin_valid ||
          st.rejoin_frame != 0) begin
        fail("status_sync", "syncing status cell with timing fields set");
      end
      if (st.reset_flag != exp_reset_flag) begin
        fail("status_reset_flag", $sformatf(
             "syncing status cell with reset_flag %0b, expected %0b", st.reset_flag, exp_reset_flag
             ));
      end
      if (c >= fence_settle && st.fence_vec != exp_fence) begin
        fail("status_fence", $sformatf("fence_vec %h, expected %h", st.fence_vec, exp_fence));
      end
      return;
    end
    if (st.node_state != LBS_TB_IN_SERVICE) begin
      fail("status_state", $sformatf("status cell with node_state %0d", st.node_state));
      return;
    end
    if (service_first < 0) service_first = c;
    if (st.reset_flag) fail("status_reset_flag", "reset_flag set in service");

    // The slot count runs on without a jump while the node stays in service
    if (tl_valid && st.slot != slot_of(c)) begin
      fail("status_slot", $sformatf("slot %0d, expected %0d", st.slot, slot_of(c)));
    end
    if (cold_check_pending) begin
      cold_check_pending = 0;
      if (st.epoch_slot != 0 || st.frame_len != exp_cold_len || st.epoch != exp_cold_epoch ||
          st.frame != st.slot / exp_cold_len || st.slot >= 8 * N + 2 * fab_lambda) begin
        fail("cold_start", $sformatf(
             "first status cell in service: slot %0d, frame %0d, T %0d, epoch %0d from slot %0d",
             st.slot,
             st.frame,
             st.frame_len,
             st.epoch,
             st.epoch_slot
             ));
      end
    end
    if (tl_valid && st.epoch_slot != tl_epoch_slot) begin
      tl_prev_valid = 1;
      tl_prev_epoch_slot = tl_epoch_slot;
      tl_prev_len = tl_len;
      tl_prev_epoch = tl_epoch;
    end else if (tl_valid && st.frame_len != 0 &&
                 st.frame - (st.slot - st.epoch_slot) / st.frame_len != tl_frame0) begin
      fail("status_frame", $sformatf(
           "frame %0d at slot %0d breaks the frame count", st.frame, st.slot));
    end
    tl_valid = 1;
    tl_cycle = even_cycle;
    tl_slot = st.slot;
    tl_epoch_slot = st.epoch_slot;
    tl_len = st.frame_len;
    tl_epoch = st.epoch;
    if (st.frame_len != 0) tl_frame0 = st.frame - (st.slot - st.epoch_slot) / st.frame_len;

    if (c >= cioq_check_from && c <= cioq_check_to &&
        lbs_tb_status_cioq_on(word) !== cioq_expect) begin
      fail("status_cioq", $sformatf(
           "status cell of slot %0d with cioq_on %b, expected %0b",
           st.slot,
           lbs_tb_status_cioq_on(
               word
           ),
           cioq_expect
           ));
    end
    if (c >= sig_check_from && c <= sig_check_to && (st.bvn_valid !== 1'b1 ||
                                                     st.bvn_sig !== sig_expect)) begin
      fail("status_bvn", $sformatf(
           "status cell of slot %0d with bvn_valid %b signature %h, expected signature %h",
           st.slot,
           st.bvn_valid,
           st.bvn_sig,
           sig_expect
           ));
    end
    if (hdr.mslot != st.slot[11:0]) fail("status_stamp", "mslot differs from the status slot");
    if (hdr.dst != (node_id + st.slot) % N) begin
      fail("status_dst", $sformatf("status cell of slot %0d to node %0d", st.slot, hdr.dst));
    end
    if (hdr.epoch != st.epoch) fail("status_epoch", "header epoch differs from the payload");
    if (st.frame_len == 0 || st.frame_len % N != 0 || st.frame_len > CFG.max_frame) begin
      fail("status_frame_len", $sformatf("frame length %0d", st.frame_len));
    end else if (st.slot >= st.epoch_slot &&
                 st.pos != (st.slot - st.epoch_slot) % st.frame_len) begin
      fail("status_pos", $sformatf("position %0d at slot %0d", st.pos, st.slot));
    end
    if (c >= fence_settle) begin
      int unsigned pair;
      pair = (st.slot / N) % (N / 2);
      if (st.fence_vec != exp_fence || hdr.fence_peer != pair ||
          hdr.fence_bit != exp_fence[2*pair+:2]) begin
        fail("status_fence", $sformatf(
             "fence_vec %h, report pair %0d bits %b; expected %h, pair %0d",
             st.fence_vec,
             hdr.fence_peer,
             hdr.fence_bit,
             exp_fence,
             pair
             ));
      end
      if (exp_fence[hdr.dst])
        fail("tx_to_down", $sformatf("status cell to down peer %0d", hdr.dst));
    end
  endfunction

  function automatic void data_word(longint c, lbs_tb_hdr_t hdr, lbs_tb_word_t word);
    longint slot;
    longint t;
    longint distance;
    int unsigned last_end;
    if (hdr.dst != node_id) begin
      fail("tx_masked", $sformatf("data cell toward node %0d, which is not up", hdr.dst));
    end
    if (hdr.valid_bytes == 0 || hdr.valid_bytes > LBS_PAYLOAD_BYTES) begin
      fail("data_fields", $sformatf("valid_bytes %0d", hdr.valid_bytes));
    end
    last_end = 0;
    for (int n = 0; n < LBS_MAX_ENDS; n++) begin
      if (hdr.end_off[n] != 8'hff) begin
        if ((n > 0 && hdr.end_off[n-1] == 8'hff) || hdr.end_off[n] >= hdr.valid_bytes ||
            (n > 0 && hdr.end_off[n] <= hdr.end_off[n-1])) begin
          fail("data_fields", $sformatf(
               "end offsets %h with %0d valid bytes", hdr.end_off, hdr.valid_bytes));
        end
      end
    end
    if (c % 2 == 0 && hdr.valid_bytes > 229) begin
      long_cells++;
      if (cioq_expect && c >= cioq_check_from && c <= cioq_check_to) begin
        fail("data_cioq", $sformatf("data cell of %0d bytes with CIOQ_CTRL.EN in effect",
                                    hdr.valid_bytes));
      end
    end
    if (c % 2 == 0) tx_s1_count++;
    else tx_s2_count++;
    if (!tl_valid) begin
      fail("data_not_in_service", "data cell before any status cell in service");
      return;
    end
    slot = slot_of(c);
    if (c % 2 == 0 && c >= fence_settle) begin
      int unsigned pair;
      pair = (slot / N) % (N / 2);
      if (hdr.fence_peer != pair || hdr.fence_bit != exp_fence[2*pair+:2]) begin
        fail("data_fence", $sformatf(
             "data cell in slot %0d reports pair %0d bits %b, expected pair %0d",
             slot,
             hdr.fence_peer,
             hdr.fence_bit,
             pair
             ));
      end
    end
    if (c % 2 == 0) begin
      distance = (slot - hdr.mslot) & 12'hfff;
      t = slot - distance;
      if (distance < L_SLOTS || distance > L_SLOTS + N - 1 || (slot + t + node_id) % N != 0) begin
        fail("launch_slot", $sformatf("launch in slot %0d of match slot %0d", slot, t));
        return;
      end
      begin
        launch_t entry;
        int unsigned used;
        used = 0;
        for (int n = 0; n < LBS_MAX_ENDS; n++) if (hdr.end_off[n] != 8'hff) used++;
        entry.era = era_of(c);
        entry.period = service_period;
        entry.flow = effective_class(hdr.cls);
        entry.t = t;
        entry.seq = hdr.seq;
        entry.ends = hdr.ends;
        entry.cell_ends = used;
        launches.push_back(entry);
        launched_t[t] = 1;
        launched_word[t] = word;
        if (keep_cells) kept_cells.push_back('{t: t, hdr: hdr, word: word});
      end
      if (t >= tl_epoch_slot) begin
        check_entry(t, tl_epoch, (t - tl_epoch_slot) % tl_len, (t - tl_epoch_slot) / tl_len, hdr);
      end else if (tl_prev_valid && t >= tl_prev_epoch_slot) begin
        check_entry(t, tl_prev_epoch, (t - tl_prev_epoch_slot) % tl_prev_len,
                    (t - tl_prev_epoch_slot) / tl_prev_len, hdr);
      end
    end else begin
      distance = (slot - hdr.mslot) & 12'hfff;
      t = slot - distance;
      if (distance != offset_of(hdr.dst) || ((64 * N - t) % N) != node_id) begin
        fail("drain_slot", $sformatf(
             "second-stage cell in slot %0d of match slot %0d for %0d", slot, t, hdr.dst));
      end else if (!launched_word.exists(t)) begin
        fail("forward", $sformatf("second-stage cell of match slot %0d was never launched", t));
      end else begin
        if (launched_word[t] != word) begin
          fail("forward", $sformatf(
               "second-stage cell of match slot %0d differs from the one launched", t));
        end
        launched_word.delete(t);
      end
    end
  endfunction

  function automatic void check_entry(longint t, int epoch, longint pos, longint frame,
                                      lbs_tb_hdr_t hdr);
    int table_index;
    int unsigned entry;
    if (hdr.epoch != epoch) begin
      fail("data_epoch", $sformatf(
           "match slot %0d carries epoch %0d, expected %0d", t, hdr.epoch, epoch));
      return;
    end
    table_index = table_for_epoch(epoch);
    if (table_index < 0) begin
      fail("data_table", $sformatf(
           "match slot %0d served under epoch %0d with no ready table", t, epoch));
      return;
    end
    entry = exp_table[table_index][pos];
    if (bvn_mode[table_index]) begin
      if (pos >= bvn_use[table_index].size() || !bvn_use[table_index][pos]) begin
        fail("data_bvn", $sformatf(
             "match slot %0d (BvN table %0d position %0d) served %0d, which its pick does not name",
             t,
             table_index,
             pos,
             hdr.dst
             ));
      end
    end else if (!entries_unchecked && (!entry[LBS_TABLE_VALID_LSB] || entry[4:0] != hdr.dst)) begin
      fail("data_table", $sformatf(
           "match slot %0d (table %0d position %0d, entry %h) served %0d",
           t,
           table_index,
           pos,
           entry,
           hdr.dst
           ));
    end
    if (served.exists((longint'(epoch) << 40) | frame)) served[(longint'(epoch)<<40)|frame]++;
    else served[(longint'(epoch)<<40)|frame] = 1;
  endfunction

  function automatic void tx_sample(longint c);
    bit even;
    lbs_tb_word_t word;
    lbs_tb_hdr_t hdr;
    even = c % 2 == 0;
    if (c < ISOLATED_AFTER) return;
    if ($isunknown({fab_tx_valid, fab_tx_sos})) fail("tx_x", "fab_tx_valid or sos unknown");
    if (fab_tx_sos === 1'b1 && !even) fail("tx_sos", "fab_tx_sos high in an odd cycle");
    if (c >= quiet_from && c <= quiet_to && fab_tx_valid !== 1'b0) begin
      fail("tx_quiet", "fab_tx_valid high while the node must be silent");
    end
    if (c >= sos_quiet_from && c >= quiet_from && c <= quiet_to && fab_tx_sos !== 1'b0) begin
      fail("tx_quiet", "fab_tx_sos high while the node is unlocked");
    end
    if (c >= full_from && c <= full_to &&
        (fab_tx_valid !== 1'b1 || (even && fab_tx_sos !== 1'b1))) begin
      fail("tx_gap", $sformatf("fab_tx_valid %b fab_tx_sos %b in service", fab_tx_valid, fab_tx_sos
           ));
    end
    if (c >= sos_from && c <= sos_to && even && fab_tx_sos !== 1'b1) begin
      fail("tx_sos", "fab_tx_sos low in an even cycle in service");
    end
    if (dp_rise > dp_fall && c < dp_rise + LIFT_MIN + 2 * (2 * N + fab_lambda + 4) &&
        c >= dp_fall + ISOLATED_AFTER && fab_tx_valid === 1'b1) begin
      fail("tx_quiet_time", "transmit within the quiet time after a datapath reset");
    end
    if (fab_tx_valid !== 1'b1) return;
    if (c >= tx_words_from) tx_words_after++;
    word = fab_tx_data;
    if ($isunknown(word)) begin
      fail("tx_x", "unknown bits in a transmitted word");
      return;
    end
    if (word[127:96] != lbs_tb_crc::of_cell(word)) begin
      fail("tx_crc", "transmitted word with a bad CRC");
      return;
    end
    hdr = lbs_tb_header(word);
    if (hdr.src != node_id) fail("tx_src", $sformatf("word with source %0d", hdr.src));
    if (!hdr.is_data) status_word(c, word, hdr);
    else data_word(c, hdr, word);
  endfunction

  // Datapath and register ports gated by their resets
  function automatic void gating_sample(longint c);
    bit high[3];
    high[0] = ingress_if.tready !== 1'b0;
    high[1] = egress_if.tvalid !== 1'b0;
    high[2] = fab_tx_valid !== 1'b0;
    if (dp_fall >= 0 && c >= dp_fall + ISOLATED_AFTER) begin
      for (int k = 0; k < 3; k++) begin
        if (high[k] && dp_first_high[k] < 0) dp_first_high[k] = c;
        if (high[k] && (dp_rise < dp_fall || c <= dp_rise + LIFT_MIN - 1)) begin
          fail("dp_gating", $sformatf("%s high during the datapath reset", dp_port_names[k]));
        end
      end
    end
    if (reg_fall >= 0 && c >= reg_fall + ISOLATED_AFTER &&
        (reg_rise < reg_fall || c <= reg_rise + LIFT_MIN - 1) && apb_if.pready !== 1'b0) begin
      fail("reg_gating", "pready high during the register reset");
    end
    if (reg_rise > reg_fall && c > reg_rise + LIFT_MAX && $isunknown({apb_if.pready, irq})) begin
      fail("apb_x", "pready or irq unknown");
    end
    if (apb_if.psel === 1'b1 && apb_if.penable === 1'b1 && apb_if.pready === 1'b1 && $isunknown(
            {apb_if.prdata, apb_if.pslverr}
        )) begin
      fail("apb_x", "prdata or pslverr unknown in a completed transfer");
    end
    if (irq_expect >= 0 && c >= irq_expect_from && irq !== 1'(irq_expect)) begin
      fail("irq", $sformatf("irq %b, expected %0d", irq, irq_expect));
    end
  endfunction

  always @(posedge clk) begin
    if (objects_ready) begin
      longint c;
      c = cyc();
      gating_sample(c);
      if (c >= ISOLATED_AFTER) begin
        if (ingress_if.tvalid === 1'b1 && ingress_if.tready === 1'b1) ingress_beat(c);
        egress_sample(c);
        tx_sample(c);
      end
    end
  end
