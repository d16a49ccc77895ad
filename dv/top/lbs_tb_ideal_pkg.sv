// Behavioral endpoint written from the timing rules, used only to check the testbench itself
`timescale 1ps / 1ps
package lbs_tb_ideal_pkg;
  import lbs_pkg::*;
  import lbs_tb_pkg::*;

  class lbs_tb_ideal_cell;
    byte unsigned data[$];
    int unsigned dst;
    int unsigned cls;
    bit starts;
    int unsigned ends[$];
    longint append_slot;
  endclass

  class lbs_tb_ideal_core;
    int unsigned node;
    int unsigned nodes;
    int unsigned classes;
    int unsigned frame_len;
    int unsigned lambda = 1;
    longint base;
    longint epoch_slot;
    int unsigned epoch = 0;
    int unsigned pack_latency = 0;
    bit packing = 1;
    bit [5:0] table_row[];

    // Signature sent in status cells while a BvN table is in force
    bit bvn_valid = 0;
    logic [31:0] bvn_sig = '0;

    // Peers held down, whose entries are masked as output and as intermediate
    bit down[int];

    // CIOQ mode: the stand-in acts on its own row of the shadow scheduler's copy for it, sends
    // request blocks from that copy and reports the blocks it receives. Epochs and switches come
    // from the testbench's timebase.
    lbs_tb_cioq cioq;
    lbs_tb_timebase timebase;
    bit cioq_on = 0;
    longint long_until = -1;
    longint matched_to = 0;
    bit match_started = 0;

    // Planted faults for the checker self-tests
    int unsigned late_every = 0;
    int unsigned skip_seq_every = 0;
    longint cells_sent = 0;

    // Input side, with every append for a stand-in of the enqueue handshake
    bit record_appends = 0;
    longint appends[$];
    int append_queues[$];
    lbs_tb_ideal_cell open[int];
    lbs_tb_ideal_cell voq[int][$];
    int unsigned seq[int];
    int unsigned end_count[int];
    lbs_tb_word_t launch[longint];
    bit [7:0] strict = '0;
    int unsigned quantum[8] = '{1, 1, 1, 1, 1, 1, 1, 1};
    int unsigned current[int];
    int unsigned remaining[int];

    // Intermediate and output sides
    lbs_tb_word_t mid[longint];
    byte unsigned partial[int][$];
    bit in_packet[int];
    int unsigned next_seq[int];
    bit hunting[int];
    bit reset_flag_seen[int];
    lbs_tb_packet egress[$];
    longint conflicts = 0;

    // Ingress packet being received
    int unsigned rx_dst;
    int unsigned rx_cls;
    bit rx_busy = 0;

    function new(int unsigned node, int unsigned nodes, int unsigned classes,
                 int unsigned frame_len, longint base);
      this.node = node;
      this.nodes = nodes;
      this.classes = classes;
      this.frame_len = frame_len;
      this.base = base;
      this.epoch_slot = base;
      table_row = new[frame_len];
    endfunction

    function longint slot_of(longint cycle);
      return cycle / 2 + base;
    endfunction

    function longint offset_h();
      return LBS_L_SLOTS + nodes - 1 + lambda + LBS_M_SLOTS;
    endfunction

    function longint offset_d(int unsigned k);
      return offset_h() + lbs_tb_mod(longint'(k) - offset_h(), nodes);
    endfunction

    function lbs_tb_ideal_cell open_cell(int q);
      if (!open.exists(q) || open[q] == null) begin
        open[q] = new();
        open[q].dst = q >> 3;
        open[q].cls = q & 7;
        open[q].starts = 0;
      end
      return open[q];
    endfunction

    // Closes every open cell at once, standing in for the flush timeout at the end of a test.
    // The model knows no append for such a cell, and in CIOQ mode the shadow scheduler requests
    // only cells whose append it knows, so we report it as the probe of an lbs_top would.
    function void flush(longint cycle);
      foreach (open[q]) begin
        if (open[q] != null && open[q].data.size() != 0) begin
          close_cell(q, cycle);
          if (cioq != null) cioq.model.observed_append(node, q >> 3, q & 7, cycle);
        end
      end
    endfunction

    function void close_cell(int q, longint append_cycle);
      if (record_appends) begin
        appends.push_back(append_cycle);
        append_queues.push_back(q);
      end
      open[q].append_slot = slot_of(append_cycle);
      voq[q].push_back(open[q]);
      open[q] = null;
    endfunction

    // One accepted ingress beat
    function void beat(longint cycle, logic [1023:0] data, logic [127:0] keep, logic last,
                       logic [7:0] user);
      int q;
      longint append;
      bit closed;
      if (!rx_busy) begin
        rx_dst = user[4:0];
        rx_cls = user[7:5];
      end
      q = int'(rx_dst * 8 + rx_cls);
      append = cycle + pack_latency;
      closed = 0;

      // An open cell past the CIOQ size is closed before the beat adds to it
      if (open.exists(q) && open[q] != null) begin
        if (open[q].data.size() >= lbs_tb_model::payload_limit) begin
          close_cell(q, append);
          closed = 1;
        end
      end
      for (int b = 0; b < LBS_BEAT_BYTES; b++) begin
        lbs_tb_ideal_cell cell_open;
        if (!keep[b]) continue;
        cell_open = open_cell(q);
        if (cell_open.data.size() == 0 && !rx_busy && b == 0) cell_open.starts = 1;
        cell_open.data.push_back(data[8*b+:8]);
        if (last && (b == LBS_BEAT_BYTES - 1 || !keep[b+1])) begin
          cell_open.ends.push_back(cell_open.data.size() - 1);
        end
        if (cell_open.data.size() == lbs_tb_model::payload_limit ||
            cell_open.ends.size() == LBS_MAX_ENDS ||
            (!packing && cell_open.ends.size() != 0)) begin
          close_cell(q, closed ? append + 1 : append);
          closed = 1;
        end
      end
      rx_busy = !last;
    endfunction

    function bit eligible(int q, longint t);
      return voq.exists(q) && voq[q].size() != 0 && voq[q][0].append_slot <= t - LBS_E_SLOTS;
    endfunction

    // Epochs and frames from the timebase once it knows them, else from the cold-start values
    function bit timed();
      return timebase != null && timebase.frame_known;
    endfunction

    function int unsigned epoch_of(longint slot);
      return timed() ? timebase.epoch_at(slot) : epoch;
    endfunction

    function bit cioq_slot(longint t);
      lbs_tb_schedule in_force;
      if (!timed()) return 0;
      in_force = timebase.schedule_at(t);
      return in_force != null && in_force.cioq;
    endfunction

    // Output of this node's entry for match slot t, -1 for none. In CIOQ frames that is the
    // node's own row of its copy of the scheduler, served only while the node votes.
    function int scheduled_output(longint t);
      lbs_tb_schedule in_force;
      int unsigned pos;
      if (!timed()) begin
        pos = lbs_tb_mod(t - epoch_slot, frame_len);
        return table_row[pos][5] ? int'(table_row[pos][4:0]) : -1;
      end
      in_force = timebase.schedule_at(t);
      if (in_force.cioq) return cioq.serves(node, t) ? cioq.grant_of(node, t) : -1;
      pos = timebase.pos_of(t);
      return in_force.valid(node, pos) ? int'(in_force.out(node, pos)) : -1;
    endfunction

    // Every match slot up to now, in order. The shadow scheduler may step slot t only in the
    // cycles of t, so we match CIOQ slots two slots late, which still leaves the launch in time.
    localparam int CIOQ_MATCH_LAG = 2;

    function void match_to(longint now);
      if (cioq == null) begin
        match(now);
        return;
      end
      if (!match_started) begin
        matched_to = now - 1;
        match_started = 1;
      end
      while (matched_to < now) begin
        longint t;
        t = matched_to + 1;
        if (cioq_slot(t) && t > now - CIOQ_MATCH_LAG) break;
        match(t);
        matched_to = t;
      end
    endfunction

    // Match slot t: the scheduled output, then a class, strict before weighted
    function void match(longint t);
      int unsigned k;
      int chosen;
      int scheduled;
      bit [7:0] weighted;
      scheduled = scheduled_output(t);
      if (scheduled < 0) return;
      k = scheduled;
      if (down.exists(k) || down.exists(int'(lbs_tb_mod(-t, nodes)))) return;
      if (!current.exists(k)) begin
        current[k]   = 0;
        remaining[k] = 0;
      end
      chosen   = -1;
      weighted = '0;
      for (int c = 0; c < int'(classes); c++) begin
        if (!eligible(int'(k * 8 + c), t)) continue;
        if (strict[c]) chosen = c;
        else if (quantum[c] != 0) weighted[c] = 1;
      end
      if (chosen < 0 && weighted != 0) begin
        if (weighted[current[k]] && remaining[k] > 0) begin
          remaining[k]--;
          chosen = current[k];
        end else begin
          for (int step = 1; step <= 8 && chosen < 0; step++) begin
            int c;
            c = (current[k] + step) % 8;
            if (weighted[c]) begin
              current[k] = c;
              remaining[k] = quantum[c] - 1;
              chosen = c;
            end
          end
        end
      end
      if (chosen >= 0) dequeue(t, k, chosen);
    endfunction

    function void dequeue(longint t, int unsigned k, int unsigned c);
      lbs_tb_ideal_cell cell_out;
      lbs_tb_hdr_t hdr;
      lbs_tb_word_t word;
      int q;
      int flow;
      longint s1;
      q = int'(k * 8 + c);
      flow = int'(k * 8 + c);
      cell_out = voq[q].pop_front();
      if (cioq != null && cell_out.data.size() > lbs_tb_cioq::BLOCK_AT) long_until = t;
      if (!seq.exists(flow)) begin
        seq[flow] = 0;
        end_count[flow] = 0;
      end
      if (skip_seq_every != 0 && cells_sent % skip_seq_every == skip_seq_every - 1) seq[flow]++;
      hdr = '0;
      hdr.is_data = 1;
      hdr.src = LBS_NODE_W'(node);
      hdr.dst = LBS_NODE_W'(k);
      hdr.cls = LBS_CLASS_W'(c);
      hdr.epoch = LBS_EPOCH_W'(epoch_of(t));
      hdr.mslot = LBS_MSLOT_W'(t);
      hdr.seq = LBS_SEQ_W'(seq[flow]);
      hdr.ends = LBS_ENDS_W'(end_count[flow]);
      hdr.valid_bytes = LBS_BYTE_IDX_W'(cell_out.data.size());
      hdr.starts_pkt = cell_out.starts;
      for (int e = 0; e < LBS_MAX_ENDS; e++) begin
        hdr.end_off[e] = e < cell_out.ends.size() ? LBS_BYTE_IDX_W'(cell_out.ends[e]) : LBS_NO_END;
      end
      seq[flow]++;
      end_count[flow] += cell_out.ends.size();
      word = '0;
      word[LBS_HDR_W-1:0] = hdr;
      foreach (cell_out.data[b]) word[LBS_HDR_W+8*b+:8] = cell_out.data[b];
      word = lbs_tb_crc::seal(word);
      s1   = t + LBS_L_SLOTS;
      while (lbs_tb_mod(s1 + t + node, nodes) != 0) s1++;
      hdr = lbs_tb_header(word);
      hdr.fence_peer = 4'(lbs_tb_mod(s1 / nodes, nodes / 2));
      word[127:0] = hdr;
      word = lbs_tb_crc::seal(word);
      launch[s1] = word;
      cells_sent++;
    endfunction

    function lbs_tb_word_t status_word(longint cycle);
      lbs_tb_hdr_t hdr;
      lbs_tb_status_t status;
      lbs_tb_word_t word;
      longint slot;
      slot = slot_of(cycle);
      hdr = '0;
      hdr.src = LBS_NODE_W'(node);
      hdr.dst = LBS_NODE_W'(lbs_tb_mod(node + slot, nodes));
      hdr.mslot = 12'(slot);
      hdr.fence_peer = 4'(lbs_tb_mod(slot / nodes, nodes / 2));
      hdr.end_off = '1;
      status = '0;
      status.node_state = LBS_TB_IN_SERVICE;
      status.slot = LBS_SLOT_W'(slot);
      status.frame = LBS_FRAME_W'((slot - epoch_slot) / frame_len);
      status.pos = LBS_POS_W'(lbs_tb_mod(slot - epoch_slot, frame_len));
      status.frame_len = LBS_FLEN_W'(frame_len);
      status.epoch = 4'(epoch);
      status.prev_epoch = 4'(epoch);
      status.epoch_slot = LBS_SLOT_W'(epoch_slot);
      status.bvn_valid = bvn_valid;
      status.bvn_sig = bvn_sig;
      if (timed()) timed_status(slot, status);
      hdr.epoch = LBS_EPOCH_W'(status.epoch);
      word = '0;
      word[LBS_HDR_W-1:0] = hdr;
      word[LBS_HDR_W+:LBS_TB_STATUS_BITS] = status;
      if (cioq != null) word = with_block(word, cycle, 0);
      return lbs_tb_crc::seal(word);
    endfunction

    // Epoch fields of a status cell over switches, and the switch still pending
    function void timed_status(longint slot, ref lbs_tb_status_t status);
      int n;
      n = timebase.epoch_index(slot);
      status.frame = LBS_FRAME_W'(timebase.frame_of(slot));
      status.pos = LBS_POS_W'(timebase.pos_of(slot));
      status.frame_len = LBS_FLEN_W'(timebase.frame_len_at(slot));
      status.epoch = 4'(timebase.epoch_at(slot));
      status.prev_epoch = n < 0 ? 4'(timebase.epoch) :
          n == 0 ? 4'(timebase.epoch) : 4'(timebase.switches[n-1].epoch);
      status.epoch_slot = LBS_SLOT_W'(n < 0 ? timebase.epoch_slot : timebase.switches[n].start_slot);
      if (n + 1 < timebase.switches.size()) begin
        status.switch_armed = 1;
        status.switch_frame = LBS_FRAME_W'(timebase.switches[n+1].first_frame);
        status.switch_epoch = 4'(timebase.switches[n+1].epoch);
        status.switch_len   = LBS_FLEN_W'(timebase.switches[n+1].frame_len);
      end
    endfunction

    // CIOQ_CTRL.EN takes effect once no cell over the block's offset is queued or open, and
    // 2N + 8 slots after the last such cell was matched
    function void update_cioq_on(longint slot);
      if (cioq_on || !cioq.en_written[node]) return;
      foreach (voq[q]) begin
        foreach (voq[q][n]) begin
          if (voq[q][n].data.size() > lbs_tb_cioq::BLOCK_AT) return;
        end
      end
      foreach (open[q]) begin
        if (open[q] != null && open[q].data.size() > lbs_tb_cioq::BLOCK_AT) return;
      end
      if (long_until >= 0 && slot < long_until + 2 * nodes + 8) return;
      cioq_on = 1;
    endfunction

    // The cioq_on bit, and in first-stage cells the request block of the node's copy. A data
    // cell is sealed again here, a status cell by its caller.
    function lbs_tb_word_t with_block(lbs_tb_word_t word, longint cycle, bit reseal);
      byte unsigned bytes[lbs_tb_cioq::BLOCK_BYTES];
      longint slot;
      lbs_tb_hdr_t hdr;
      slot = slot_of(cycle);
      hdr  = lbs_tb_header(word);
      update_cioq_on(slot);
      if (!cioq_on) return word;
      if (!hdr.is_data) word[LBS_HDR_W+LBS_TB_CIOQ_ON_BIT] = 1'b1;
      if (cycle % 2 != 0) return word;
      if (cioq.blocks_from[node] < 0) begin
        if (cioq.service_from[node] < 0) cioq.enter_service(node, slot);
        cioq.first_block(node, slot);
      end
      cioq.block_of(node, slot, bytes);
      cioq.received(node, node, slot);
      foreach (bytes[b]) word[LBS_HDR_W+8*(lbs_tb_cioq::BLOCK_AT+b)+:8] = bytes[b];
      return reseal ? lbs_tb_crc::seal(word) : word;
    endfunction

    // Word for the transmit port in the given cycle
    function lbs_tb_word_t tx_word(longint cycle);
      longint slot;
      slot = slot_of(cycle);
      if (cycle % 2 == 0) begin
        if (launch.exists(slot)) begin
          lbs_tb_word_t word;
          word = launch[slot];
          launch.delete(slot);
          if (cioq != null) word = with_block(word, cycle, 1);
          return word;
        end
      end else if (mid.exists(slot)) begin
        lbs_tb_word_t word;
        word = mid[slot];
        mid.delete(slot);
        return word;
      end
      return status_word(cycle);
    endfunction

    // A request block in a good first-stage cell of the sender that the slot connects, with at
    // most 229 valid bytes and its present bit set
    function void take_block(longint cycle, lbs_tb_hdr_t hdr, lbs_tb_word_t word, bit crc_good);
      longint rx_slot;
      rx_slot = slot_of(cycle) - lambda;
      if (!word[LBS_HDR_W+8*(lbs_tb_cioq::BLOCK_AT+8)+7]) return;
      if (hdr.src != lbs_tb_mod(longint'(node) - rx_slot, nodes)) return;
      if (hdr.is_data && hdr.valid_bytes > lbs_tb_cioq::BLOCK_AT) return;
      if (!hdr.is_data && lbs_tb_status(word).node_state != LBS_TB_IN_SERVICE) return;
      if (!crc_good && hdr.crc != lbs_tb_crc::of_cell(word)) return;
      cioq.received(node, hdr.src, rx_slot);
    endfunction

    // Word seen on the receive port in the given cycle
    function void rx_word(longint cycle, lbs_tb_word_t word);
      lbs_tb_hdr_t hdr;
      longint rx_slot;
      hdr = lbs_tb_header(word);
      if (!hdr.is_data) begin
        // Only a change of the reset flag matters, so most status cells skip the CRC
        lbs_tb_status_t status;
        status = lbs_tb_status(word);
        if (cioq != null && cycle % 2 == 0) take_block(cycle, hdr, word, 0);
        if ((status.reset_flag || (reset_flag_seen.exists(
                int'(hdr.src)
            ) && reset_flag_seen[hdr.src])) && hdr.crc == lbs_tb_crc::of_cell(
                word
            )) begin
          status_cell(hdr, word);
        end
        return;
      end
      if (hdr.crc != lbs_tb_crc::of_cell(word)) return;
      rx_slot = slot_of(cycle) - lambda;
      if (cioq != null && cycle % 2 == 0) take_block(cycle, hdr, word, 1);
      if (cycle % 2 == 0) begin
        longint t;
        longint s2;
        t  = lbs_tb_unwrap(hdr.mslot, LBS_MSLOT_W, rx_slot - LBS_L_SLOTS - (nodes - 1) / 2);
        s2 = t + offset_d(hdr.dst);
        if (late_every != 0 && cells_sent % late_every == late_every - 1) s2++;
        if (mid.exists(s2)) conflicts++;
        else mid[s2] = word;
      end else begin
        output_cell(hdr, word);
      end
    endfunction

    // A node that was reset restarts its flows, so its contexts start over here
    function void status_cell(lbs_tb_hdr_t hdr, lbs_tb_word_t word);
      lbs_tb_status_t status;
      int src;
      status = lbs_tb_status(word);
      src = int'(hdr.src);
      if (status.reset_flag && !(reset_flag_seen.exists(src) && reset_flag_seen[src])) begin
        for (int c = 0; c < 8; c++) begin
          partial.delete(src * 8 + c);
          next_seq.delete(src * 8 + c);
          hunting.delete(src * 8 + c);
        end
      end
      reset_flag_seen[src] = status.reset_flag;
    endfunction

    // Reassembly from the packet starts and ends in the header. After a gap the partial packet
    // is dropped and bytes are skipped up to the next packet start.
    function void output_cell(lbs_tb_hdr_t hdr, lbs_tb_word_t word);
      int context_id;
      int e;
      bit skip;
      context_id = int'(hdr.src * 8 + hdr.cls);
      if (!in_packet.exists(context_id)) in_packet[context_id] = 0;
      if (!next_seq.exists(context_id)) begin
        hunting[context_id] = !hdr.starts_pkt;
        partial[context_id].delete();
      end else if (next_seq[context_id] != hdr.seq) begin
        hunting[context_id] = !hdr.starts_pkt;
        partial[context_id].delete();
      end
      if (hdr.starts_pkt) begin
        hunting[context_id] = 0;
        partial[context_id].delete();
      end
      next_seq[context_id] = (int'(hdr.seq) + 1) % 4096;
      skip = hunting[context_id];
      e = 0;
      for (int b = 0; b < hdr.valid_bytes; b++) begin
        if (skip) begin
          if (e < LBS_MAX_ENDS && hdr.end_off[e] == b) begin
            e++;
            skip = 0;
            hunting[context_id] = 0;
          end
          continue;
        end
        partial[context_id].push_back(lbs_tb_payload_byte(word, b));
        if (e < LBS_MAX_ENDS && hdr.end_off[e] == b) begin
          lbs_tb_packet packet;
          packet = new();
          packet.src = hdr.src;
          packet.dst = node;
          packet.cls = hdr.cls;
          packet.data = partial[context_id];
          partial[context_id].delete();
          egress.push_back(packet);
          e++;
        end
      end
    endfunction
  endclass
endpackage
