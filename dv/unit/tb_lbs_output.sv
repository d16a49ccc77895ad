// Output-side unit testbench: lbs_reasm feeding lbs_egress
`ifndef LBS_TB_CFG
`define LBS_TB_CFG LBS_CFG_N4
`endif

module tb_lbs_output;

  import lbs_pkg::*;

  localparam lbs_cfg_t CFG = `LBS_TB_CFG;
  localparam int Lanes = 6;
  localparam int Flows = CFG.nodes * CFG.classes;
  localparam int ClassShift = (CFG.classes > 1) ? 3 : 0;
  localparam int DataCodeW = CFG.secded ? 8 * (128 + secded_check_bits(128)) : LBS_BEAT_W;

  // Egress pointer RAM layout, for flipping bits in the arrays. Code words keep their data in
  // the low bits. A queue entry is {discard, ctx, nbytes, count, head} followed by the code of its
  // second copy of {discard, count}.
  localparam int EgBankDepth = CFG.egress_chunks / 6;
  localparam int EgIdxW = $clog2(EgBankDepth);
  localparam int EgPtrW = 3 + EgIdxW;
  localparam int EgCntW = $clog2((CFG.max_packet + 127) / 128 + 2);
  localparam int EgEntryW = EgPtrW + EgCntW + 8 + 8 + 1;
  localparam int EgEntryCodeW = EgEntryW + secded_check_bits(EgEntryW);
  localparam int EgQueueRows = 1 << $clog2((CFG.egress_chunks + 3) / 4);

  logic clk = 1'b0;
  logic rst_n;
  initial rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT
  logic                                 out_valid;
  lbs_out_cell_t                        out_cell;
  logic                                 purge_valid;
  lbs_purge_t                           purge;
  logic           [          Lanes-1:0] chunk_valid;
  lbs_chunk_t     [          Lanes-1:0] chunk;
  logic                                 src_purge_valid;
  logic           [     LBS_NODE_W-1:0] src_purge;
  lbs_reasm_ev_t                        reasm_ev;
  logic                                 init_done;
  logic           [     LBS_BEAT_W-1:0] m_axis_tdata;
  logic           [     LBS_KEEP_W-1:0] m_axis_tkeep;
  logic                                 m_axis_tlast;
  logic           [LBS_TUSER_OUT_W-1:0] m_axis_tuser;
  logic                                 m_axis_tvalid;
  logic                                 m_axis_tready;
  logic           [LBS_CHUNK_PTR_W-1:0] free_chunks;
  lbs_egress_ev_t                       egress_ev;

  lbs_reasm #(
      .CFG  (CFG),
      .LANES(Lanes)
  ) dut_reasm (
      .clk            (clk),
      .rst_n          (rst_n),
      .out_valid      (out_valid),
      .out_cell       (out_cell),
      .purge_valid    (purge_valid),
      .purge          (purge),
      .chunk_valid    (chunk_valid),
      .chunk          (chunk),
      .src_purge_valid(src_purge_valid),
      .src_purge      (src_purge),
      .ev             (reasm_ev)
  );

  lbs_egress #(
      .CFG  (CFG),
      .LANES(Lanes)
  ) dut_egress (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .chunk_valid    (chunk_valid),
      .chunk          (chunk),
      .src_purge_valid(src_purge_valid),
      .src_purge      (src_purge),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .free_chunks    (free_chunks),
      .ev             (egress_ev)
  );

  // ---------------------------------------------------------------------------------------------
  // Reference: packets, the packer model and the expected outcome of every packet
  // ---------------------------------------------------------------------------------------------

  class packet_c;
    int           flow;
    int           id;
    byte unsigned data                                                           [];
    bit           aborted;
    bit           lost;  // a cell holding one of its bytes never reached the DUT
    bit           cut;  // purge of its source before its end was sent
    bit           delivered;
    int           cells                                                          [$ ];
  endclass

  class cell_c;
    int flow;
    int seq;
    int ends;
    int nbytes;
    int end_off[4];
    int nends;
    bit starts;
    bit aborted;
    byte unsigned payload[240];
    int pkts[$];
    bit drop;
    bit purge_before;  // a purge of this cell's source is presented just before it
  endclass

  packet_c packets[$];
  cell_c cells[$];
  packet_c expect_q[Flows][$];

  // Per-flow packer state
  cell_c open_cell[Flows];
  int seq_next[Flows];
  int ends_next[Flows];
  bit at_packet_start[Flows];

  function automatic cell_c new_cell(int flow);
    cell_c c = new();
    c.flow = flow;
    c.seq = seq_next[flow];
    c.ends = ends_next[flow];
    c.nbytes = 0;
    c.nends = 0;
    c.starts = at_packet_start[flow];
    for (int k = 0; k < 4; k++) c.end_off[k] = 255;
    return c;
  endfunction

  function automatic void close_cell(int flow);
    cell_c c = open_cell[flow];
    if (c == null || c.nbytes == 0) return;
    cells.push_back(c);
    foreach (c.pkts[i]) packets[c.pkts[i]].cells.push_back(cells.size() - 1);
    seq_next[flow]  = (seq_next[flow] + 1) % 4096;
    ends_next[flow] = (ends_next[flow] + c.nends) % 64;
    open_cell[flow] = null;
  endfunction

  // Bytes past valid_bytes. With +junk they hold random nonzero values, and with +short cells
  // close at 229 bytes and bytes 229 to 239 look like a CIOQ request block. Reassembly must
  // ignore them, so packets stay byte-exact either way.
  bit junk;
  int cell_cap;
  longint junk_cells;

  function automatic byte unsigned junk_byte();
    return 8'($urandom_range(255, 1));
  endfunction

  // Byte-granular packing into 240-byte payloads (229 with +short), at most four ends per cell
  function automatic void pack(int flow, int len, bit aborted, real flush_prob);
    packet_c p = new();
    p.flow = flow;
    p.id = packets.size();
    p.aborted = aborted;
    p.data = new[len];
    foreach (p.data[i]) p.data[i] = 8'($urandom);
    packets.push_back(p);
    at_packet_start[flow] = 1'b1;
    if (!CFG.packing) close_cell(flow);
    for (int pos = 0; pos < len; pos++) begin
      if (open_cell[flow] != null && open_cell[flow].nends == 4 &&
          (len - pos) <= (cell_cap - open_cell[flow].nbytes)) begin
        close_cell(flow);
      end
      if (open_cell[flow] == null) open_cell[flow] = new_cell(flow);
      at_packet_start[flow] = 1'b0;
      if (open_cell[flow].pkts.size() == 0 || open_cell[flow].pkts[$] != p.id)
        open_cell[flow].pkts.push_back(p.id);
      open_cell[flow].payload[open_cell[flow].nbytes] = p.data[pos];
      open_cell[flow].nbytes++;
      if (pos == len - 1) begin
        open_cell[flow].end_off[open_cell[flow].nends] = open_cell[flow].nbytes - 1;
        open_cell[flow].nends++;
      end
      if (open_cell[flow].nbytes == cell_cap) close_cell(flow);
    end
    at_packet_start[flow] = 1'b1;
    if (!CFG.packing && !aborted) close_cell(flow);
    if (aborted && open_cell[flow] != null) begin
      open_cell[flow].aborted = 1'b1;
      close_cell(flow);
    end else if (aborted) begin
      // The end fell on the last byte of a full cell, which is already closed
      cells[$].aborted = 1'b1;
    end
    if ($urandom_range(999) < int'(flush_prob * 1000.0)) close_cell(flow);
  endfunction

  // A source reset: its open cells are lost at the source, and numbering restarts
  function automatic void source_reset(int src);
    for (int cls = 0; cls < CFG.classes; cls++) begin
      int flow = (src << ClassShift) | cls;
      if (open_cell[flow] != null) begin
        foreach (open_cell[flow].pkts[i]) packets[open_cell[flow].pkts[i]].cut = 1'b1;
      end
      open_cell[flow] = null;
      seq_next[flow] = 0;
      ends_next[flow] = 0;
      at_packet_start[flow] = 1'b1;
    end
  endfunction

  function automatic void flush_all();
    for (int f = 0; f < Flows; f++) close_cell(f);
  endfunction

  // Expected outcome, from the packets and the cells that were dropped
  int exp_gaps, exp_lost_cells, exp_lost_total, exp_aborted, exp_done;
  int exp_lost_end, exp_purged_end;
  bit split_check = 0;  // every lost packet is seen, so CNT_LOST_PKTS and CNT_PURGED are exact
  int exp_gap_cells[$];
  int exp_gap_pkts[$];

  // A loss before a flow's first cell or after its last one is never seen, so those two arrive
  function automatic void keep_end_cells();
    bit seen[Flows];
    foreach (seen[f]) seen[f] = 0;
    for (int i = cells.size() - 1; i >= 0; i--) begin
      if (!seen[cells[i].flow]) cells[i].drop = 0;
      seen[cells[i].flow] = 1;
    end
    foreach (seen[f]) seen[f] = 0;
    foreach (cells[i]) begin
      if (!seen[cells[i].flow]) cells[i].drop = 0;
      seen[cells[i].flow] = 1;
    end
  endfunction

  function automatic void compute_expected();
    int last_seq[Flows];
    bit seen[Flows];
    foreach (seen[f]) seen[f] = 0;
    exp_gaps = 0;
    exp_lost_cells = 0;
    exp_lost_total = 0;
    exp_lost_end = 0;
    exp_purged_end = 0;
    exp_aborted = 0;
    exp_done = 0;
    foreach (packets[i]) begin
      packet_c p = packets[i];
      p.lost = 0;
      foreach (p.cells[k]) if (cells[p.cells[k]].drop) p.lost = 1;
    end
    foreach (cells[i]) begin
      cell_c c = cells[i];
      if ($test$plusargs("debug") && c.drop) begin
        $display("drop cell %0d flow %0d seq %0d nends %0d starts %0d pkts %p", i, c.flow, c.seq,
                 c.nends, c.starts, c.pkts);
      end
      if (c.purge_before) begin
        for (int k = 0; k < CFG.classes; k++) seen[((c.flow>>ClassShift)<<ClassShift)|k] = 0;
      end
      if (c.drop) continue;
      if (seen[c.flow] && c.seq != (last_seq[c.flow] + 1) % 4096) begin
        // A lost packet counts at its end: the ends in the dropped cells, and the packet that
        // ends in this cell when the cell does not start one
        int lost_here = 0;
        for (int j = i - 1; j >= 0 && !(cells[j].flow == c.flow && !cells[j].drop); j--) begin
          if (cells[j].flow == c.flow) lost_here += cells[j].nends;
        end
        if (!c.starts && c.nends != 0) lost_here++;
        exp_gap_cells.push_back((c.seq - last_seq[c.flow] - 1 + 4096) % 4096);
        exp_gap_pkts.push_back(lost_here);
        if ($test$plusargs("debug")) begin
          int lostset[int];
          for (int j = 0; j < i; j++) begin
            if (cells[j].flow == c.flow && cells[j].drop &&
                (cells[j].seq - last_seq[c.flow] + 4096) % 4096 < (c.seq - last_seq[c.flow] + 4096) % 4096)
              foreach (cells[j].pkts[k]) lostset[cells[j].pkts[k]] = 1;
          end
          $display("expect gap flow %0d cell %0d seq %0d starts %0d lost %0d", c.flow, i, c.seq,
                   c.starts, lostset.num());
        end
        exp_gaps++;
        exp_lost_cells += (c.seq - last_seq[c.flow] - 1 + 4096) % 4096;
      end
      seen[c.flow] = 1;
      last_seq[c.flow] = c.seq;
    end
    foreach (packets[i]) begin
      packet_c p = packets[i];
      if (p.cut || p.cells.size() == 0) continue;
      if (p.lost) begin
        // Counted by where its end went
        exp_lost_total++;
        if (cells[p.cells[$]].drop) exp_lost_end++;
        else exp_purged_end++;
      end else if (p.aborted) exp_aborted++;
      else begin
        exp_done++;
        expect_q[p.flow].push_back(p);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------------------------

  string test;
  int idle_pct = 0;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic drive_purge(int src);
    @(negedge clk);
    purge_valid = 1'b1;
    purge.src   = LBS_NODE_W'(src);
    @(negedge clk);
    purge_valid = 1'b0;
  endtask

  // A purge goes with the cell before it, in the cycle after that cell, or on its own. A purge
  // raised in the cycle after a cell is lowered a cycle later only if no later purge took over.
  int purge_token = 0;

  task automatic drive_cells(int from, int to);
    bit purge_sent = 0;
    for (int i = from; i < to; i++) begin
      cell_c c = cells[i];
      int mode;
      bit next_purge;
      if (c.purge_before && !purge_sent) drive_purge(c.flow >> ClassShift);
      purge_sent = 0;
      if (c.drop) continue;
      while ($urandom_range(99) < idle_pct) repeat (2) @(negedge clk);
      @(negedge clk);
      out_valid = 1'b1;
      out_cell = '0;
      out_cell.src = LBS_NODE_W'(c.flow >> ClassShift);
      out_cell.cls = LBS_CLASS_W'(c.flow & ((1 << ClassShift) - 1));
      out_cell.seq = LBS_SEQ_W'(c.seq);
      out_cell.ends = LBS_ENDS_W'(c.ends);
      out_cell.desc.valid_bytes = 8'(c.nbytes);
      out_cell.desc.nends = 3'(c.nends);
      out_cell.desc.starts_pkt = c.starts;
      out_cell.desc.aborted = c.aborted;
      for (int k = 0; k < 4; k++) out_cell.desc.end_off[k] = 8'(c.end_off[k]);
      for (int b = 0; b < 240; b++) begin
        out_cell.payload[8*b+:8] = (junk && (b >= c.nbytes)) ? junk_byte() : c.payload[b];
      end
      if (junk && (c.nbytes < 240)) junk_cells++;
      next_purge = (i + 1 < to) && cells[i+1].purge_before;
      mode = next_purge ? $urandom_range(2) : 2;
      if (mode == 0) begin
        purge_valid = 1'b1;
        purge.src   = LBS_NODE_W'(cells[i+1].flow >> ClassShift);
        purge_token++;
      end
      @(negedge clk);
      out_valid   = 1'b0;
      purge_valid = 1'b0;
      if (mode == 1) begin
        // The purge's own cycle; the next cell may follow in the very next one
        purge_valid = 1'b1;
        purge.src   = LBS_NODE_W'(cells[i+1].flow >> ClassShift);
        purge_token++;
        fork
          automatic int token = purge_token;
          begin
            @(negedge clk);
            if (purge_token == token) purge_valid = 1'b0;
          end
        join_none
      end
      purge_sent = mode != 2;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Monitor and counters
  // ---------------------------------------------------------------------------------------------

  int ready_pct = 100;
  bit stall = 0;
  bit overload = 0;
  bit allow_err = 0;
  bit allow_cut = 0;  // a packet may end early at a broken link, marked in error
  bit allow_loss = 0;  // a packet may be missing at egress
  int lost_chunks = 0;  // chunks of the packets found missing
  int got_pkts = 0, got_err_pkts = 0, skipped = 0, errors = 0;
  longint sum_gap, sum_lost_cells, sum_lost_pkts, sum_purged, sum_aborted, sum_done;
  longint sum_ctx_sec, sum_ctx_ded, sum_ovf, sum_sent, sum_eg_sec, sum_eg_ded;
  longint sum_eg_ptr_ded, sum_eg_leaked, sum_eg_lost;
  int max_eg_sec = 0;
  int min_free;
  int first_drop_free = -1;  // free chunks when the first overflow drop is counted
  int leaked = 0;
  int stall_cells = 0;
  bit traffic_on = 0;

  always @(negedge clk) m_axis_tready <= !stall && ($urandom_range(99) < ready_pct);

  byte unsigned rx_bytes[$];
  bit rx_err_seen;
  bit rx_err_any;
  int rx_beats_err[$];

  always @(posedge clk) begin
    if (rst_n && stall && out_valid) stall_cells++;
    if (rst_n && reasm_ev.gap) begin
      if (exp_gap_cells.size() == 0) begin
        $error("unexpected gap: %0d cells", reasm_ev.lost_cells);
        errors++;
      end else begin
        automatic int want_cells = exp_gap_cells.pop_front();
        automatic int want_pkts = exp_gap_pkts.pop_front();
        if (want_cells != reasm_ev.lost_cells ||
            want_pkts != int'(reasm_ev.lost_pkts) + int'(reasm_ev.purged)) begin
          $error("gap of %0d cells and %0d + %0d packets, expected %0d cells and %0d packets",
                 reasm_ev.lost_cells, reasm_ev.lost_pkts, reasm_ev.purged, want_cells, want_pkts);
          errors++;
        end
      end
    end
    if (rst_n) begin
      if ((reasm_ev.gap || reasm_ev.purged) && $test$plusargs("debug"))
        $display(
            "%0d gap %0d lost %0d purged %0d cells %0d",
            cycle,
            reasm_ev.gap,
            reasm_ev.lost_pkts,
            reasm_ev.purged,
            reasm_ev.lost_cells
        );
      sum_gap += reasm_ev.gap;
      sum_lost_cells += reasm_ev.lost_cells;
      sum_lost_pkts += reasm_ev.lost_pkts;
      sum_purged += reasm_ev.purged;
      sum_aborted += reasm_ev.aborted;
      sum_done += reasm_ev.pkt_done;
      sum_ctx_sec += reasm_ev.ctx_sec;
      sum_ctx_ded += reasm_ev.ctx_ded;
      sum_ovf += egress_ev.overflow_drop;
      sum_sent += egress_ev.pkt_sent;
      sum_eg_sec += egress_ev.sec;
      sum_eg_ded += egress_ev.ded;
      sum_eg_ptr_ded += egress_ev.ptr_ded;
      sum_eg_leaked += egress_ev.leaked;
      sum_eg_lost += egress_ev.lost_pkts;
      if (int'(egress_ev.sec) > max_eg_sec) max_eg_sec = int'(egress_ev.sec);
      if (traffic_on && int'(free_chunks) < min_free) min_free = int'(free_chunks);
      if (egress_ev.overflow_drop != 0 && first_drop_free < 0) first_drop_free = int'(free_chunks);
    end
    if (!rst_n) begin
      rx_bytes.delete();
      rx_beats_err.delete();
      rx_err_seen = 0;
    end
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      automatic int n = 0;
      for (int b = 0; b < LBS_KEEP_W; b++) if (m_axis_tkeep[b]) n = b + 1;
      for (int b = 0; b < LBS_KEEP_W; b++) begin
        if (m_axis_tkeep[b] != (b < n)) begin
          $error("tkeep not contiguous: %h", m_axis_tkeep);
          errors++;
          break;
        end
      end
      if (!m_axis_tlast && n != 128) begin
        $error("short beat (%0d bytes) before the end of a packet", n);
        errors++;
      end
      if (rx_err_seen && !m_axis_tuser[8]) begin
        $error("error mark dropped within a packet");
        errors++;
      end
      if (m_axis_tuser[8]) rx_err_seen = 1;
      rx_beats_err.push_back(m_axis_tuser[8]);
      for (int b = 0; b < n; b++) rx_bytes.push_back(m_axis_tdata[8*b+:8]);
      if (m_axis_tlast) begin
        // tuser: source in [4:0], class in [7:5]
        check_packet((int'(m_axis_tuser[4:0]) << ClassShift) | int'(m_axis_tuser[7:5]),
                     rx_err_seen);
        rx_bytes.delete();
        rx_beats_err.delete();
        rx_err_seen = 0;
      end
    end
  end

  task automatic check_packet(int flow, bit err);
    packet_c p;
    bit match;
    got_pkts++;
    if (err) got_err_pkts++;
    if (err && !allow_err) begin
      $error("packet of flow %0d delivered with the error mark", flow);
      errors++;
    end
    forever begin
      if (expect_q[flow].size() == 0) begin
        $error("unexpected packet of flow %0d, %0d bytes", flow, rx_bytes.size());
        errors++;
        return;
      end
      p = expect_q[flow].pop_front();
      match = (p.data.size() == rx_bytes.size()) ||
          (allow_cut && err && rx_bytes.size() < p.data.size() && rx_bytes.size() % 128 == 0);
      if (match) begin
        for (int i = 0; i < rx_bytes.size(); i++) begin
          // Beats marked in error may carry damaged bytes
          if (err && rx_beats_err[i/128]) continue;
          if (p.data[i] != rx_bytes[i]) begin
            match = 0;
            break;
          end
        end
      end
      if (match) begin
        p.delivered = 1;
        // A packet cut at a broken link leaves its later chunks behind
        if (rx_bytes.size() < p.data.size()) begin
          leaked += (p.data.size() + 127) / 128 - rx_bytes.size() / 128;
        end
        return;
      end
      if (!overload && !allow_loss) begin
        $error("flow %0d packet %0d: got %0d bytes, expected %0d bytes or other data", flow, p.id,
               rx_bytes.size(), p.data.size());
        errors++;
        return;
      end
      skipped++;
      lost_chunks += (p.data.size() + 127) / 128;
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test bodies
  // ---------------------------------------------------------------------------------------------

  int seed;
  int reset_at;

  function automatic int rand_len(int lo, int hi);
    return $urandom_range(hi, lo);
  endfunction

  // Random interleaving of flows, with runs of one flow back to back
  function automatic void gen_traffic(int pkts, int lo, int hi, int nflows, int abort_pct,
                                      real flush_prob);
    int flow = 0;
    for (int i = 0; i < pkts; i++) begin
      if ($urandom_range(99) < 70) flow = $urandom_range(nflows - 1);
      pack(flow * (Flows / nflows), rand_len(lo, hi), $urandom_range(99) < abort_pct, flush_prob);
    end
    flush_all();
  endfunction

  // Shuffle cells between flows, keeping each flow's order
  function automatic void interleave();
    cell_c by_flow[Flows][$];
    int left;
    foreach (cells[i]) by_flow[cells[i].flow].push_back(cells[i]);
    left = cells.size();
    cells.delete();
    while (left > 0) begin
      int f = $urandom_range(Flows - 1);
      int run = $urandom_range(3, 1);
      for (int r = 0; r < run && by_flow[f].size() > 0; r++) begin
        cells.push_back(by_flow[f].pop_front());
        left--;
      end
    end
    // Cell numbers of the packets follow the new order
    foreach (packets[i]) packets[i].cells.delete();
    foreach (cells[i]) foreach (cells[i].pkts[k]) packets[cells[i].pkts[k]].cells.push_back(i);
  endfunction

  // Error masks for the forced RAM outputs, wider than any of them
  logic [4095:0] ctl_mask;
  logic [4095:0] part_mask;
  logic [4095:0] data_mask;
  logic [4095:0] meta_mask;

  task automatic inject_ctl(int flips, int target_flow);
    // Flip bits of the control word read for the next cell of target_flow
    ctl_mask = '0;
    ctl_mask[0] = 1'b1;
    if (flips > 1) ctl_mask[3] = 1'b1;
    forever begin
      @(negedge clk);
      // The cell must use the RAM word, not the last write forwarded
      if (dut_reasm.s1_valid && int'(dut_reasm.s1_meta.ctx) == target_flow &&
          !dut_reasm.stale_q[target_flow] &&
          int'(dut_reasm.s3_valid ? dut_reasm.s3_id.ctx : dut_reasm.ctl_last_ctx) != target_flow)
        break;
    end
    force dut_reasm.ctl_rcode = dut_reasm.ctl_rcode_ram ^ ctl_mask;
    @(negedge clk);
    release dut_reasm.ctl_rcode;
  endtask

  task automatic inject_partial();
    part_mask = '0;
    part_mask[1] = 1'b1;
    part_mask[2] = 1'b1;
    forever begin
      @(negedge clk);
      if (dut_reasm.partial_used && !dut_reasm.part_forwarded) break;
    end
    force dut_reasm.part_rcode = dut_reasm.part_rcode_ram ^ part_mask;
    @(negedge clk);
    release dut_reasm.part_rcode;
  endtask

  task automatic inject_egress(int flips);
    data_mask = '0;
    data_mask[5] = 1'b1;
    if (flips > 1) data_mask[9] = 1'b1;
    forever begin
      @(negedge clk);
      if (dut_egress.u_read.r2_out) break;
    end
    force dut_egress.u_read.data_code = dut_egress.u_read.r2_code ^ data_mask;
    @(negedge clk);
    release dut_egress.u_read.data_code;
  endtask

  task automatic check_reset();
    int want_purged = 0;
    bit seen[Flows];
    int missing = 0;
    foreach (seen[f]) seen[f] = 0;
    for (int i = reset_at; i < cells.size(); i++) begin
      if (!seen[cells[i].flow] && !cells[i].starts) want_purged++;
      seen[cells[i].flow] = 1;
    end
    foreach (packets[i]) begin
      if (packets[i].cells.size() != 0 && packets[i].cells[0] >= reset_at && !packets[i].aborted &&
          !packets[i].delivered)
        missing++;
    end
    if (missing != 0) begin
      $error("%0d packets sent wholly after the reset were not delivered", missing);
      errors++;
    end
    if (sum_gap != 0 || sum_lost_pkts != 0 || sum_purged != want_purged) begin
      $error("after the reset: %0d gaps, %0d lost, %0d purged, expected 0, 0 and %0d", sum_gap,
             sum_lost_pkts, sum_purged, want_purged);
      errors++;
    end
    if (int'(free_chunks) != CFG.egress_chunks) begin
      $error("free chunks %0d after the drain", free_chunks);
      errors++;
    end
  endtask

  // Flip bits of the link of a chunk that is not its packet's last
  task automatic inject_link(int flips);
    meta_mask = '0;
    meta_mask[2] = 1'b1;
    if (flips > 1) meta_mask[7] = 1'b1;
    forever begin
      @(negedge clk);
      if (dut_egress.u_read.r1_valid && dut_egress.u_read.r1_out && dut_egress.u_read.r1_need_link)
        break;
    end
    force dut_egress.u_read.meta_code = (dut_egress.u_read.word >> DataCodeW) ^ meta_mask;
    @(negedge clk);
    release dut_egress.u_read.meta_code;
  endtask

  // Bit flips in the egress pointer RAMs, made between clock edges as an upset would be. A bit
  // number below zero flips nothing.
  `define LBS_TB_FLIP(MEM, ENTRY, BIT_A, BIT_B) \
  begin \
    if ((BIT_A) >= 0) MEM[ENTRY][BIT_A] ^= 1'b1; \
    if ((BIT_B) >= 0) MEM[ENTRY][BIT_B] ^= 1'b1; \
  end

  task automatic flip_free(int bank, int entry, int bit_a, int bit_b);
    case (bank)
      0: `LBS_TB_FLIP(dut_egress.gen_free[0].u_free.u_ring.gen_flops.mem_q, entry, bit_a, bit_b)
      1: `LBS_TB_FLIP(dut_egress.gen_free[1].u_free.u_ring.gen_flops.mem_q, entry, bit_a, bit_b)
      2: `LBS_TB_FLIP(dut_egress.gen_free[2].u_free.u_ring.gen_flops.mem_q, entry, bit_a, bit_b)
      3: `LBS_TB_FLIP(dut_egress.gen_free[3].u_free.u_ring.gen_flops.mem_q, entry, bit_a, bit_b)
      4: `LBS_TB_FLIP(dut_egress.gen_free[4].u_free.u_ring.gen_flops.mem_q, entry, bit_a, bit_b)
      default:
      `LBS_TB_FLIP(dut_egress.gen_free[5].u_free.u_ring.gen_flops.mem_q, entry, bit_a, bit_b)
    endcase
  endtask

  function automatic int free_read_ptr(int bank);
    case (bank)
      0: return int'(dut_egress.gen_free[0].u_free.read_ptr_q);
      1: return int'(dut_egress.gen_free[1].u_free.read_ptr_q);
      2: return int'(dut_egress.gen_free[2].u_free.read_ptr_q);
      3: return int'(dut_egress.gen_free[3].u_free.read_ptr_q);
      4: return int'(dut_egress.gen_free[4].u_free.read_ptr_q);
      default: return int'(dut_egress.gen_free[5].u_free.read_ptr_q);
    endcase
  endfunction

  // Completion-queue entry at a queue position: lane pos % 4, row pos / 4
  function automatic logic [4095:0] queue_word(int pos);
    case (pos % 4)
      0: return 4096'(dut_egress.u_queue.gen_lane[0].u_ram.gen_flops.mem_q[pos/4]);
      1: return 4096'(dut_egress.u_queue.gen_lane[1].u_ram.gen_flops.mem_q[pos/4]);
      2: return 4096'(dut_egress.u_queue.gen_lane[2].u_ram.gen_flops.mem_q[pos/4]);
      default: return 4096'(dut_egress.u_queue.gen_lane[3].u_ram.gen_flops.mem_q[pos/4]);
    endcase
  endfunction

  task automatic flip_queue(int pos, int bit_a, int bit_b);
    case (pos % 4)
      0: `LBS_TB_FLIP(dut_egress.u_queue.gen_lane[0].u_ram.gen_flops.mem_q, pos / 4, bit_a, bit_b)
      1: `LBS_TB_FLIP(dut_egress.u_queue.gen_lane[1].u_ram.gen_flops.mem_q, pos / 4, bit_a, bit_b)
      2: `LBS_TB_FLIP(dut_egress.u_queue.gen_lane[2].u_ram.gen_flops.mem_q, pos / 4, bit_a, bit_b)
      default:
      `LBS_TB_FLIP(dut_egress.u_queue.gen_lane[3].u_ram.gen_flops.mem_q, pos / 4, bit_a, bit_b)
    endcase
  endtask

  // Link word of a stored chunk, above its data code
  task automatic flip_link(int ptr, int bit_a, int bit_b);
    int idx = ptr % (1 << EgIdxW);
    int a = DataCodeW + bit_a;
    int b = DataCodeW + bit_b;
    case (ptr >> EgIdxW)
      0: `LBS_TB_FLIP(dut_egress.u_banks.gen_bank[0].u_bank.gen_flops.mem_q, idx, a, b)
      1: `LBS_TB_FLIP(dut_egress.u_banks.gen_bank[1].u_bank.gen_flops.mem_q, idx, a, b)
      2: `LBS_TB_FLIP(dut_egress.u_banks.gen_bank[2].u_bank.gen_flops.mem_q, idx, a, b)
      3: `LBS_TB_FLIP(dut_egress.u_banks.gen_bank[3].u_bank.gen_flops.mem_q, idx, a, b)
      4: `LBS_TB_FLIP(dut_egress.u_banks.gen_bank[4].u_bank.gen_flops.mem_q, idx, a, b)
      default: `LBS_TB_FLIP(dut_egress.u_banks.gen_bank[5].u_bank.gen_flops.mem_q, idx, a, b)
    endcase
  endtask

  // Pointer RAM errors while egress is stalled: a broken link in packet A's first chunk, a double
  // error in packet B's queue entry, one in the second copy of entry C and a single error in
  // entry D. The expected losses come from the packets' own lengths.
  int exp_ptr_ded, exp_leaked, exp_lost_pkts, exp_cut;
  int exp_free_loss = 0;

  task automatic inject_pointers();
    int picked[$];
    int qpos;
    int total;
    logic [4095:0] word;
    while (int'(dut_egress.u_queue.count_q) < 24) @(negedge clk);
    total = 4 * EgQueueRows;
    qpos  = int'(dut_egress.u_queue.read_pos_q) + 8;
    // Packet entries with at least two chunks, past the prefetch
    for (int k = 0; k < 14 && picked.size() < 4; k++) begin
      word = queue_word((qpos + k) % total);
      if (!word[EgEntryW-1] && int'(word[EgPtrW+:EgCntW]) >= 2)
        picked.push_back((qpos + k) % total);
    end
    if (picked.size() < 4) $fatal(1, "not enough queued packets to inject into");
    // A: link of the head chunk, which is followed
    word = queue_word(picked[0]);
    flip_link(int'(word[EgPtrW-1:0]), 1, 4);
    exp_leaked += int'(word[EgPtrW+:EgCntW]) - 1;
    exp_cut++;
    // B: the entry itself
    word = queue_word(picked[1]);
    flip_queue(picked[1], 0, 3);
    exp_leaked += int'(word[EgPtrW+:EgCntW]);
    exp_lost_pkts++;
    // C: its second copy only
    flip_queue(picked[2], EgEntryCodeW + 1, EgEntryCodeW + 2);
    // D: one bit
    flip_queue(picked[3], 5, -1);
    exp_ptr_ded += 3;
  endtask

  // Empty banks: every free-list entry of the chosen banks gets a double error as soon as the
  // list is built, so each index is lost when the list reads it and the bank never offers a chunk.
  // The flips follow the initial fill entry by entry, before the first prefetch read.
  int drained = 1;
  bit drained_bank[6];

  task automatic drain_banks();
    int order[6];
    foreach (order[b]) order[b] = b;
    order.shuffle();
    foreach (drained_bank[b]) drained_bank[b] = 0;
    for (int k = 0; k < drained; k++) drained_bank[order[k]] = 1;
    do
      @(negedge clk);
    while (!(dut_egress.gen_free[0].u_free.init_q &&
             int'(dut_egress.gen_free[0].u_free.init_idx_q) == EgBankDepth - 1));
    for (int b = 0; b < 6; b++) begin
      if (!drained_bank[b]) continue;
      for (int e = 0; e < EgBankDepth - 1; e++) flip_free(b, e, 0, 3);
    end
    @(negedge clk);
    for (int b = 0; b < 6; b++) if (drained_bank[b]) flip_free(b, EgBankDepth - 1, 0, 3);
    exp_free_loss = drained * EgBankDepth;
  endtask

  // Drop model for three empty banks. Every cycle then has three banks to take chunks from, one
  // per lane, so a chunk in the third lane of its cycle (lane 2 or 5 of the group) that does not
  // end its packet finds no bank for its link and drops the packet. Packets are listed per flow in
  // the order their last chunk reaches egress.
  bit model_drop[Flows];
  bit model_verdict[Flows][$];
  bit model_on = 0;

  always @(posedge clk) begin
    if (rst_n && model_on) begin
      for (int l = 0; l < Lanes; l++) begin
        if (chunk_valid[l]) begin
          automatic
          int
          f = ((int'(chunk[l].ctx) >> 3) << ClassShift) |
                            ((ClassShift != 0) ? int'(chunk[l].ctx) & 7 : 0);
          if (chunk[l].purge) begin
            $error("purge token in the drop model's traffic");
            errors++;
            continue;
          end
          if (chunk[l].first) model_drop[f] = 0;
          if (l % 3 == 2 && !chunk[l].last) model_drop[f] = 1;
          if (chunk[l].last) begin
            model_verdict[f].push_back(model_drop[f]);
            model_drop[f] = 0;
          end
        end
      end
    end
  end

  // The model holds only while the empty banks stay empty and the others never run dry
  always @(posedge clk) begin
    if (rst_n && model_on && init_done) begin
      for (int b = 0; b < 6; b++) begin
        if (dut_egress.free_avail[b] == drained_bank[b]) begin
          $error("bank %0d %s a free chunk", b, drained_bank[b] ? "offers" : "has no");
          errors++;
        end
      end
    end
  end

  task automatic check_bank_drain(packet_c handed[Flows][$]);
    int want_drops = 0;
    int kept = 0;
    if (sum_eg_ptr_ded != exp_free_loss || sum_eg_leaked != exp_free_loss || sum_eg_sec != 0 ||
        sum_eg_ded != 0 || sum_eg_lost != 0) begin
      $error("free-list errors: %0d uncorrectable and %0d chunks lost, expected %0d of each",
             sum_eg_ptr_ded, sum_eg_leaked, exp_free_loss);
      errors++;
    end
    if (drained < 3) begin
      // One or two empty banks: nothing is dropped, even with the buffer close to full
      if (min_free > 64 || min_free > 3 * EgBankDepth + 4) begin
        $error("lowest free chunk count %0d, the traffic did not fill the buffer", min_free);
        errors++;
      end
      return;
    end
    for (int f = 0; f < Flows; f++) begin
      if (model_verdict[f].size() != handed[f].size()) begin
        $error("flow %0d: %0d packets reached egress, %0d expected", f, model_verdict[f].size(),
               handed[f].size());
        errors++;
        continue;
      end
      foreach (handed[f][k]) begin
        if (model_verdict[f][k]) want_drops++;
        else kept++;
        if (handed[f][k].delivered == model_verdict[f][k]) begin
          $error("flow %0d packet %0d (%0d bytes): %s, the model says %s", f, k,
                 handed[f][k].data.size(), handed[f][k].delivered ? "delivered" : "dropped",
                 model_verdict[f][k] ? "dropped" : "delivered");
          errors++;
        end
      end
    end
    if (want_drops != sum_ovf || want_drops == 0 || kept == 0) begin
      $error("%0d overflow drops counted, the model has %0d dropped and %0d kept", sum_ovf,
             want_drops, kept);
      errors++;
    end
  endtask

  task automatic drain(int limit);
    int quiet = 0;
    for (int i = 0; i < limit; i++) begin
      @(negedge clk);
      if (m_axis_tvalid || chunk_valid != 0 || out_valid) quiet = 0;
      else quiet++;
      if (quiet > 200) break;
    end
  endtask

  task automatic check_counts(bit exact_done);
    if (sum_gap != exp_gaps) begin
      $error("gaps %0d, expected %0d", sum_gap, exp_gaps);
      errors++;
    end
    if (sum_lost_cells != exp_lost_cells) begin
      $error("lost cells %0d, expected %0d", sum_lost_cells, exp_lost_cells);
      errors++;
    end
    if (sum_lost_pkts + sum_purged != exp_lost_total) begin
      $error("lost packets %0d + purged %0d, expected %0d in all", sum_lost_pkts, sum_purged,
             exp_lost_total);
      errors++;
    end
    if (split_check && (sum_lost_pkts != exp_lost_end || sum_purged != exp_purged_end)) begin
      $error("lost packets %0d and purged %0d, expected %0d with a lost end and %0d purged",
             sum_lost_pkts, sum_purged, exp_lost_end, exp_purged_end);
      errors++;
    end
    if (sum_aborted != exp_aborted) begin
      $error("aborted %0d, expected %0d", sum_aborted, exp_aborted);
      errors++;
    end
    if (exact_done && sum_done != exp_done) begin
      $error("packets handed to egress %0d, expected %0d", sum_done, exp_done);
      errors++;
    end
    if (sum_sent != got_pkts) begin
      $error("pkt_sent %0d, packets seen %0d", sum_sent, got_pkts);
      errors++;
    end
    if (!overload && got_pkts != exp_done) begin
      $error("delivered %0d packets, expected %0d", got_pkts, exp_done);
      errors++;
    end
    if (overload && (got_pkts + sum_ovf != exp_done || sum_done != exp_done)) begin
      $error("delivered %0d + dropped %0d, expected %0d (handed over %0d)", got_pkts, sum_ovf,
             exp_done, sum_done);
      errors++;
    end
    if (overload) for (int f = 0; f < Flows; f++) skipped += expect_q[f].size();
    if (overload && skipped != sum_ovf) begin
      $error("%0d packets missing at egress, %0d overflow drops counted", skipped, sum_ovf);
      errors++;
    end
    if (!overload && sum_ovf != 0) begin
      $error("%0d overflow drops", sum_ovf);
      errors++;
    end
    for (int f = 0; f < Flows; f++) begin
      if (!overload && expect_q[f].size() != 0) begin
        $error("flow %0d: %0d packets never delivered", f, expect_q[f].size());
        errors++;
      end
    end
    if (int'(free_chunks) != CFG.egress_chunks - exp_free_loss) begin
      $error("free chunks %0d after the drain, expected %0d", free_chunks,
             CFG.egress_chunks - exp_free_loss);
      errors++;
    end
  endtask

  initial begin
    int max_len;
    packet_c handed[Flows][$];
    if (!$value$plusargs("test=%s", test)) test = "inorder";
    junk = $test$plusargs("junk");
    cell_cap = $test$plusargs("short") ? LBS_CIOQ_PAYLOAD_BYTES : LBS_PAYLOAD_BYTES;
    junk_cells = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    max_len = CFG.max_packet;
    out_valid = 0;
    out_cell = '0;
    purge_valid = 0;
    purge = '0;
    min_free = CFG.egress_chunks;
    for (int f = 0; f < Flows; f++) begin
      open_cell[f] = null;
      seq_next[f] = 0;
      ends_next[f] = 0;
      at_packet_start[f] = 1;
    end
    {sum_gap, sum_lost_cells, sum_lost_pkts, sum_purged, sum_aborted, sum_done} = '0;
    {sum_ctx_sec, sum_ctx_ded, sum_ovf, sum_sent, sum_eg_sec, sum_eg_ded} = '0;
    {sum_eg_ptr_ded, sum_eg_leaked, sum_eg_lost} = '0;
    {exp_ptr_ded, exp_leaked, exp_lost_pkts, exp_cut} = '0;

    void'($value$plusargs("drained=%d", drained));
    if (test == "bank_drain" && (!CFG.secded || drained < 1 || drained > 3)) begin
      $fatal(1, "test bank_drain needs SECDED and one to three empty banks");
    end

    repeat (5) @(negedge clk);
    rst_n = 1;
    if (test == "bank_drain") drain_banks();
    wait (init_done);
    repeat (3) @(negedge clk);

    if ((test == "ctx_ecc" || test == "egress_ecc" || test == "link_ecc" || test == "free_ecc" ||
         test == "ptr_ecc") && !CFG.secded) begin
      $fatal(1, "test %s needs a configuration with SECDED", test);
    end

    case (test)
      "inorder": begin
        gen_traffic(600, 1, max_len, Flows, 0, 0.2);
        interleave();
        idle_pct  = 20;
        ready_pct = 100;
      end
      "b2b": begin
        // Long runs of one context, small and large packets, no idle slots
        gen_traffic(500, 1, 300, 2, 0, 0.1);
        idle_pct = 0;
      end
      "gaps": begin
        gen_traffic(800, 1, 700, Flows, 0, 0.2);
        interleave();
        foreach (cells[i]) if ($urandom_range(99) < 6) cells[i].drop = 1;
        idle_pct = 10;
        split_check = 1;
      end
      "gap_small": begin
        // Cells full of small packets, single and double cell losses
        gen_traffic(1200, 1, 70, 4, 0, 0.05);
        foreach (cells[i]) if ($urandom_range(99) < 8) cells[i].drop = 1;
        split_check = 1;
      end
      "aborts": begin
        gen_traffic(800, 1, 600, Flows, 15, 0.2);
        interleave();
        foreach (cells[i]) if ($urandom_range(99) < 3) cells[i].drop = 1;
        split_check = 1;
      end
      "two_gaps": begin
        // A long packet loses its head to one gap and its end to a later one, as after two
        // flushes of its queue, with one or more middle cells delivered in between
        for (int round = 0; round < 40; round++) begin
          int flow;
          int id;
          int ncells;
          bit kept;
          flow = $urandom_range(Flows - 1);
          for (int i = 0; i < 3; i++) pack(flow, rand_len(1, 300), 0, 0.0);
          id = packets.size();
          pack(flow, rand_len(500, 1400), $urandom_range(3) == 0, 0.0);
          for (int i = 0; i < 3; i++) pack(flow, rand_len(1, 300), 0, 0.0);
          close_cell(flow);
          ncells = packets[id].cells.size();
          cells[packets[id].cells[0]].drop = 1;
          cells[packets[id].cells[ncells-1]].drop = 1;
          kept = 0;
          for (int k = 1; k < ncells - 1; k++) begin
            if (k == ncells - 2 && !kept) break;
            cells[packets[id].cells[k]].drop = $urandom_range(2) == 0;
            if (!cells[packets[id].cells[k]].drop) kept = 1;
          end
        end
        interleave();
        idle_pct = 10;
        split_check = 1;
      end
      "purge": begin
        // Sources reset in mid-packet: their contexts are purged and numbering restarts
        for (int round = 0; round < 12; round++) begin
          int src;
          int first_new;
          src = $urandom_range(CFG.nodes - 1);
          for (int i = 0; i < 120; i++) pack($urandom_range(Flows - 1), rand_len(1, 500), 0, 0.2);
          for (int f = 0; f < Flows; f++) if ((f >> ClassShift) != src) close_cell(f);
          // One class of src sends its open cell last, right before the purge
          close_cell((src << ClassShift) | $urandom_range(CFG.classes - 1));
          source_reset(src);
          first_new = cells.size();
          for (int i = 0; i < 40; i++) begin
            pack((src << ClassShift) | $urandom_range(CFG.classes - 1), rand_len(1, 500), 0, 0.3);
          end
          flush_all();
          for (int i = first_new; i < cells.size(); i++) begin
            if ((cells[i].flow >> ClassShift) == src) begin
              cells[i].purge_before = 1;
              break;
            end
          end
        end
      end
      "purge_twice": begin
        // A source resets twice a few slots apart: chains of all its classes are open at the
        // first purge, and one of them opens again before the second
        for (int round = 0; round < 12; round++) begin
          int src;
          int again;
          int mark_at[2];
          src   = $urandom_range(CFG.nodes - 1);
          again = (src << ClassShift) | (CFG.classes - 1 - $urandom_range(CFG.classes > 1));
          for (int i = 0; i < 60; i++) pack($urandom_range(Flows - 1), rand_len(1, 900), 0, 0.0);
          for (int f = 0; f < Flows; f++) pack(f, rand_len(300, 900), 0, 0.0);
          source_reset(src);
          mark_at[0] = cells.size();
          pack(again, rand_len(300, 700), 0, 0.0);
          source_reset(src);
          mark_at[1] = cells.size();
          for (int i = 0; i < 30; i++) begin
            pack((src << ClassShift) | $urandom_range(CFG.classes - 1), rand_len(1, 500), 0, 0.3);
          end
          flush_all();
          foreach (mark_at[m]) begin
            for (int i = mark_at[m]; i < cells.size(); i++) begin
              if ((cells[i].flow >> ClassShift) == src) begin
                cells[i].purge_before = 1;
                break;
              end
            end
          end
        end
        idle_pct = 0;
      end
      "purge_gap": begin
        // A reset purge of a source, then a gap purge of one of its contexts a few slots later
        for (int round = 0; round < 12; round++) begin
          int src;
          int flow;
          int first_new;
          src  = $urandom_range(CFG.nodes - 1);
          flow = (src << ClassShift) | $urandom_range(CFG.classes - 1);
          for (int i = 0; i < 60; i++) pack($urandom_range(Flows - 1), rand_len(1, 900), 0, 0.0);
          for (int k = 0; k < CFG.classes; k++) pack((src << ClassShift) | k, 500, 0, 0.0);
          source_reset(src);
          first_new = cells.size();
          pack(flow, rand_len(600, 900), 0, 0.0);
          pack(flow, rand_len(1, 200), 0, 1.0);
          cells[first_new].purge_before = 1;
          cells[first_new+1].drop = 1;
          for (int i = 0; i < 20; i++) pack($urandom_range(Flows - 1), rand_len(1, 500), 0, 0.3);
          flush_all();
        end
        idle_pct = 0;
      end
      "free_ecc": begin
        gen_traffic(300, 100, 900, Flows, 0, 0.1);
        interleave();
        exp_free_loss = 1;
      end
      "ptr_ecc": begin
        allow_err  = 1;
        allow_cut  = 1;
        allow_loss = 1;
        gen_traffic(300, 300, 1500, 4, 0, 0.1);
      end
      "r10": begin
        // A lost cell holding the end of A and the whole of B, C and D, on two flows
        for (int f = 0; f < 2; f++) begin
          int flow;
          flow = f * (Flows / 2);
          pack(flow, 300, 0, 0.0);
          pack(flow, 20, 0, 0.0);
          pack(flow, 24, 0, 0.0);
          pack(flow, 28, 0, 0.0);
          pack(flow, 200 + 40 * f, 0, 0.0);
          for (int i = 0; i < 6; i++) pack(flow, 90, 0, 0.0);
          close_cell(flow);
        end
        foreach (cells[i]) begin
          if (cells[i].nends == 4 && cells[i].pkts.size() >= 4) begin
            cells[i].drop = 1;
            break;
          end
        end
        foreach (cells[i]) begin
          if (cells[i].flow != 0 && cells[i].nends == 4) begin
            cells[i].drop = 1;
            break;
          end
        end
      end
      "ctx_ecc": begin
        // Context resets lose packets the model does not follow, so only counts are checked
        allow_err = 1;
        overload  = 1;
        gen_traffic(400, 100, 600, 4, 0, 0.1);
        interleave();
        idle_pct = 50;
      end
      "ready": begin
        gen_traffic(800, 1, max_len, Flows, 0, 0.2);
        interleave();
        idle_pct  = 55;
        ready_pct = 60;
      end
      "stall": begin
        // Full guaranteed load: a full cell every slot, 64 to 1,518-byte packets
        gen_traffic(1100, 64, 1518, 8, 0, 0.0);
        interleave();
        idle_pct = 0;
      end
      "overload": begin
        overload = 1;
        gen_traffic(2500, 60, 64, Flows, 0, 0.0);
        interleave();
        idle_pct = 0;
      end
      "reset": begin
        // Datapath reset in mid-traffic: every context starts again without a baseline
        overload = 1;
        gen_traffic(700, 1, max_len, Flows, 0, 0.2);
        interleave();
        reset_at = cells.size() / 2;
        idle_pct = 10;
      end
      "link_ecc": begin
        allow_err = 1;
        allow_cut = 1;
        gen_traffic(200, 300, 1500, 4, 0, 0.1);
      end
      "egress_ecc": begin
        allow_err = 1;
        gen_traffic(200, 100, 900, 4, 0, 0.1);
      end
      "bank_drain": begin
        if (drained < 3) begin
          // Egress stalled until the buffer is within 40 chunks of the room the other banks have
          int room;
          int need;
          room = CFG.egress_chunks - drained * EgBankDepth - 40;
          need = 0;
          while (need < room) begin
            int len;
            len = rand_len(1, 1200);
            if (need + (len + 127) / 128 > room) len = 128 * (room - need);
            pack($urandom_range(3) * (Flows / 4), len, 0, 0.1);
            need += (len + 127) / 128;
          end
          flush_all();
          stall = 1;
        end else begin
          // Egress running, most of the buffer free, packets of one to eight chunks
          overload = 1;
          gen_traffic(500, 1, 1000, 4, 0, 0.1);
          idle_pct = 30;
          model_on = 1;
        end
        interleave();
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    keep_end_cells();
    compute_expected();
    foreach (expect_q[f]) handed[f] = expect_q[f];
    traffic_on = 1;

    fork
      if (test == "reset") begin
        drive_cells(0, reset_at);
        repeat ($urandom_range(30)) @(negedge clk);
        rst_n = 0;
        repeat (3) @(negedge clk);
        rst_n = 1;
        // The first cell goes in the first cycle the egress is ready
        while (!init_done) @(negedge clk);
        drive_cells(reset_at, cells.size());
      end else begin
        drive_cells(0, cells.size());
      end
      begin
        if (test == "stall") begin
          repeat (600) @(negedge clk);
          stall = 1;
          repeat (4096) @(negedge clk);
          stall = 0;
        end
      end
      begin
        if (test == "ctx_ecc") begin
          repeat (300) @(negedge clk);
          inject_ctl(1, 0);
          repeat (100) @(negedge clk);
          inject_ctl(2, 0);
          repeat (100) @(negedge clk);
          inject_ctl(2, Flows / 2);
          repeat (100) @(negedge clk);
          inject_partial();
        end
        if (test == "link_ecc") begin
          repeat (300) @(negedge clk);
          inject_link(1);
          repeat (300) @(negedge clk);
          inject_link(2);
        end
        if (test == "egress_ecc") begin
          repeat (300) @(negedge clk);
          inject_egress(1);
          repeat (300) @(negedge clk);
          inject_egress(2);
        end
        if (test == "free_ecc") begin
          // Before any chunk arrives: a double error in the next index of bank 0's free list and
          // single errors in those of the other banks, two of which are read in one cycle when
          // a chain takes chunks in two banks at once
          @(negedge clk);
          flip_free(0, free_read_ptr(0), 2, 5);
          for (int b = 1; b < 6; b++) flip_free(b, free_read_ptr(b), b, -1);
        end
        if (test == "ptr_ecc") begin
          repeat (200) @(negedge clk);
          stall = 1;
          inject_pointers();
          repeat (50) @(negedge clk);
          stall = 0;
        end
      end
    join
    if (test == "bank_drain") begin
      repeat (20) @(negedge clk);
      stall = 0;
    end
    drain(200000);

    if (test == "ctx_ecc") begin
      // Double-bit control errors reset the context: what the model cannot see is left out
      if (sum_ctx_sec < 1 || sum_ctx_ded != 3) begin
        $error("context errors: %0d corrected, %0d uncorrectable, expected 1 and 3", sum_ctx_sec,
               sum_ctx_ded);
        errors++;
      end
      if (got_err_pkts != 1) begin
        $error("%0d packets marked in error, expected 1", got_err_pkts);
        errors++;
      end
      if (int'(free_chunks) != CFG.egress_chunks) begin
        $error("free chunks %0d after the drain", free_chunks);
        errors++;
      end
    end else if (test == "reset") begin
      check_reset();
    end else if (test == "link_ecc") begin
      // One packet is cut at the broken link and marked; its later chunks stay lost
      if (sum_eg_sec != 1 || sum_eg_ptr_ded != 1 || sum_eg_ded != 0 || got_err_pkts != 1 ||
          leaked == 0 || sum_eg_leaked != leaked) begin
        $error({"link errors: %0d corrected, %0d uncorrectable, %0d in data, %0d packets marked, ",
                "%0d chunks lost, %0d counted"}, sum_eg_sec, sum_eg_ptr_ded, sum_eg_ded,
                 got_err_pkts, leaked, sum_eg_leaked);
        errors++;
      end
      if (got_pkts != exp_done) begin
        $error("delivered %0d packets, expected %0d", got_pkts, exp_done);
        errors++;
      end
      if (int'(free_chunks) != CFG.egress_chunks - leaked) begin
        $error("free chunks %0d, expected %0d less %0d lost", free_chunks, CFG.egress_chunks,
               leaked);
        errors++;
      end
    end else if (test == "free_ecc") begin
      // The lost index is one chunk gone from the buffer; every packet still arrives
      if (sum_eg_sec != 5 || max_eg_sec < 2 || sum_eg_ptr_ded != 1 || sum_eg_leaked != 1 ||
          sum_eg_lost != 0 || sum_eg_ded != 0) begin
        $error({"free-list errors: %0d corrected (at most %0d in a cycle), %0d uncorrectable, ",
                "%0d chunks and %0d packets lost, %0d in data"}, sum_eg_sec, max_eg_sec,
                 sum_eg_ptr_ded, sum_eg_leaked, sum_eg_lost, sum_eg_ded);
        errors++;
      end
      check_counts(1);
    end else if (test == "ptr_ecc") begin
      // Packet A ends at its first chunk, packet B is lost with its entry, C and D arrive whole
      if (sum_eg_ptr_ded != exp_ptr_ded || sum_eg_sec != 1 || sum_eg_ded != 0 ||
          sum_eg_lost != exp_lost_pkts || skipped != exp_lost_pkts || got_err_pkts != exp_cut) begin
        $error({"pointer errors: %0d uncorrectable (expected %0d), %0d corrected, %0d in data, ",
                "%0d packets lost (expected %0d, %0d missing), %0d marked"}, sum_eg_ptr_ded,
                 exp_ptr_ded, sum_eg_sec, sum_eg_ded, sum_eg_lost, exp_lost_pkts, skipped,
                 got_err_pkts);
        errors++;
      end
      if (sum_eg_leaked != exp_leaked || leaked + lost_chunks != exp_leaked ||
          int'(free_chunks) != CFG.egress_chunks - exp_leaked) begin
        $error("chunks lost: %0d counted, %0d expected, %0d seen at egress, %0d free of %0d",
               sum_eg_leaked, exp_leaked, leaked + lost_chunks, free_chunks, CFG.egress_chunks);
        errors++;
      end
      if (got_pkts + sum_eg_lost != exp_done || sum_done != exp_done) begin
        $error("delivered %0d + lost %0d, expected %0d (handed over %0d)", got_pkts, sum_eg_lost,
               exp_done, sum_done);
        errors++;
      end
    end else if (test == "bank_drain") begin
      check_counts(1);
      check_bank_drain(handed);
      $display("bank_drain: %0d empty banks, %0d delivered, %0d dropped, lowest free count %0d",
               drained, got_pkts, sum_ovf, min_free);
    end else if (test == "egress_ecc") begin
      if (sum_eg_sec != 1 || sum_eg_ded != 1 || got_err_pkts != 1) begin
        $error("egress errors: %0d corrected, %0d uncorrectable, %0d packets marked", sum_eg_sec,
               sum_eg_ded, got_err_pkts);
        errors++;
      end
      check_counts(1);
    end else begin
      check_counts(1);
    end
    // Memory errors are only ever counted where one was injected
    if (test != "ctx_ecc" && test != "link_ecc" && test != "egress_ecc" && test != "free_ecc" &&
        test != "ptr_ecc" && test != "bank_drain" && (sum_ctx_sec != 0 || sum_ctx_ded != 0 || sum_eg_sec != 0 ||
                              sum_eg_ded != 0 || sum_eg_ptr_ded != 0 || sum_eg_leaked != 0)) begin
      $error("memory errors counted with none injected: context %0d/%0d, egress %0d/%0d/%0d",
             sum_ctx_sec, sum_ctx_ded, sum_eg_sec, sum_eg_ded, sum_eg_ptr_ded);
      errors++;
    end
    if (test == "stall" && stall_cells < 2040) begin
      $error("only %0d cells arrived during the stall, not a full cell every slot", stall_cells);
      errors++;
    end
    if (test == "stall")
      $display(
          "stall: %0d cells during the stall, lowest free chunk count %0d of %0d",
          stall_cells,
          min_free,
          CFG.egress_chunks
      );
    if (test == "overload")
      $display(
          "overload: %0d delivered, %0d dropped, first drop counted with %0d chunks free",
          got_pkts,
          sum_ovf,
          first_drop_free
      );
    $display("%s: %0d cells, %0d packets, %0d delivered, gaps %0d, lost cells %0d, lost %0d + %0d",
             test, cells.size(), packets.size(), got_pkts, sum_gap, sum_lost_cells, sum_lost_pkts,
             sum_purged);
    if (junk) begin
      $display("%0d cells with nonzero bytes past valid_bytes, cells end at %0d bytes", junk_cells,
               cell_cap);
      if (junk_cells == 0) begin
        $error("no cell with bytes past valid_bytes");
        errors++;
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #(2 * 400000);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
