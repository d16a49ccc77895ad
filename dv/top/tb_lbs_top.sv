// One lbs_top on a looped-back fabric: resets, port gating, registers and schedule tables
`timescale 1ps / 1ps

`ifndef LBS_TB_CFG
`define LBS_TB_CFG LBS_CFG_N4
`endif

module tb_lbs_top;
  import lbs_pkg::*;
  import lbs_reg_pkg::*;
  import lbs_tb_top_pkg::*;

  localparam lbs_cfg_t CFG = lbs_pkg::`LBS_TB_CFG;
  localparam int unsigned N = CFG.nodes;
  localparam int unsigned C = CFG.classes;
  localparam int unsigned BEAT = LBS_BEAT_BYTES;
  localparam longint PERIOD = 2350;
  localparam longint HALF = PERIOD / 2;
  localparam longint FOREVER = 64'h7fff_ffff_ffff_ffff;

  // Reset and pipeline timing
  localparam int unsigned L_SLOTS = 6;
  localparam int unsigned M_SLOTS = 1;
  localparam int unsigned ISOLATED_AFTER = 4;
  localparam int unsigned LIFT_MIN = 5;
  localparam int unsigned LIFT_MAX = 6;
  localparam int unsigned INIT_LIMIT = CFG.voq_cells / 2;
  localparam int unsigned FIRST_READY_SLACK = 2;
  localparam int unsigned FENCE_SETTLE = 16;

  // Admission counts may trail the beat, as a closing beat reaches the cell buffer 4 cycles on
  localparam int unsigned COUNT_LAG = 8;

  logic clk = 1'b0;
  always #HALF clk = !clk;

  // Cycle k ends at the k-th rising edge, so at an edge this is the cycle just ended
  function automatic longint cyc();
    if ($time < HALF) return -1;
    return ($time - HALF) / PERIOD;
  endfunction

  logic rst_n;
  logic preset_n;
  logic [LBS_CELL_W-1:0] fab_tx_data;
  logic fab_tx_valid;
  logic fab_tx_sos;
  logic [LBS_CELL_W-1:0] fab_rx_data;
  logic fab_rx_valid;
  logic fab_rx_sos;
  logic irq;

  lbs_tb_axis_if #(LBS_TUSER_IN_W) ingress_if (.clk(clk));
  lbs_tb_axis_if #(LBS_TUSER_OUT_W) egress_if (.clk(clk));
  lbs_tb_apb_if apb_if (.clk(clk));

  lbs_top #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .preset_n(preset_n),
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
      .fab_tx_data(fab_tx_data),
      .fab_tx_valid(fab_tx_valid),
      .fab_tx_sos(fab_tx_sos),
      .fab_rx_data(fab_rx_data),
      .fab_rx_valid(fab_rx_valid),
      .fab_rx_sos(fab_rx_sos),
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
      .irq(irq)
  );

  // ---------------------------------------------------------------------------------------------
  // Settings and shared state
  // ---------------------------------------------------------------------------------------------

  string test_name;
  longint unsigned seed;
  lbs_tb_rand rng;
  lbs_tb_rand traffic_rng;
  lbs_tb_rand sink_rng;
  lbs_tb_apb_driver apb;
  bit objects_ready = 0;

  int unsigned node_id = 0;
  int unsigned fab_lambda = 1;
  int unsigned frame_len = 16;
  int unsigned cold_epoch = 0;
  int unsigned hold_min = 4;
  int unsigned hold_max = 60;
  bit first_access = 0;

  // Reset history, as first low and first high cycles
  longint dp_fall = -1;
  longint dp_rise = -1;
  longint reg_fall = -1;
  longint reg_rise = -1;
  longint dp_isolations[$];
  bit dp_init_open = 0;
  longint dp_init_seen = -1;
  longint dp_first_high[3];
  string dp_port_names[3] = '{"s_axis_tready", "m_axis_tvalid", "fab_tx_valid"};

  // Fabric transmit expectations
  longint quiet_from = ISOLATED_AFTER;
  longint quiet_to = FOREVER;
  longint sos_quiet_from = ISOLATED_AFTER;
  longint full_from = FOREVER;
  longint full_to = FOREVER;

  // In service the slot start is driven in every even cycle, whether or not a word goes out
  longint sos_from = FOREVER;
  longint sos_to = FOREVER;
  bit exp_reset_flag = 1;
  logic [31:0] exp_fence = '0;
  longint fence_settle = 0;
  longint sync_first = -1;
  longint service_first = -1;
  int unsigned exp_cold_len = 16;
  int unsigned exp_cold_epoch = 0;
  bit cold_check_pending = 0;

  // Interrupt line expectation
  int irq_expect = -1;
  longint irq_expect_from = 0;

  function automatic int era_of(longint c);
    int era;
    era = 0;
    foreach (dp_isolations[n]) if (dp_isolations[n] <= c) era++;
    return era;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Fabric loopback, carrying only the slots that connect the node to itself
  // ---------------------------------------------------------------------------------------------

  localparam int unsigned LINE = 64;
  bit fab_loop = 0;
  bit fab_marker = 0;
  logic [LBS_CELL_W-1:0] line_data[LINE];
  bit line_valid[LINE];
  longint rx_s1_count = 0;
  longint rx_s2_count = 0;

  // Second-stage cells as they reach the node, for the reassembly baselines
  typedef struct {
    longint cycle;
    int unsigned flow;
    int unsigned seq;
    int unsigned ends;
  } arrival_t;
  arrival_t arrivals[$];

  initial begin
    foreach (line_valid[n]) line_valid[n] = 1'b0;
    fab_rx_data  = '0;
    fab_rx_valid = 1'b0;
    fab_rx_sos   = 1'b0;
  end

  always @(posedge clk) begin
    longint now;
    longint arrival;
    longint next;
    now = cyc();
    arrival = now + 2 * fab_lambda;
    next = now + 1;
    line_data[arrival%LINE] = fab_tx_data;
    line_valid[arrival%LINE] = fab_loop && fab_tx_valid === 1'b1 && (arrival / 2) % N == 0;
    if (fab_rx_valid === 1'b1 && fab_rx_data[0]) begin
      if (now % 2 == 0) rx_s1_count++;
      else begin
        lbs_tb_hdr_t hdr;
        arrival_t seen;
        hdr = lbs_tb_header(fab_rx_data);
        seen.cycle = now;
        seen.flow = effective_class(hdr.cls);
        seen.seq = hdr.seq;
        seen.ends = hdr.ends;
        arrivals.push_back(seen);
        rx_s2_count++;
      end
    end
    fab_rx_valid <= line_valid[next%LINE];
    fab_rx_data  <= line_valid[next%LINE] ? line_data[next%LINE] : '0;
    line_valid[next%LINE] = 1'b0;
    fab_rx_sos <= fab_marker && next % 2 == 0;
  end

  // ---------------------------------------------------------------------------------------------
  // Host packets
  // ---------------------------------------------------------------------------------------------

  // Every beat starts with a tag naming its packet and beat, so that a packet cut by a datapath
  // reset can still be recognized by its tail
  typedef struct {
    int unsigned cls;
    int unsigned dst;
    int unsigned length;
    int unsigned src;
    int broken_beat;
    bit refused;
  } offer_t;
  offer_t offers[int unsigned];
  int unsigned next_id = 1;

  typedef struct {
    int unsigned id;
    int unsigned first_beat;
    int unsigned flow;
    int era;
    longint first_cycle;
    longint last_cycle;
    bit complete;
    bit malformed;
    bit delivered;
    longint delivered_cycle;
  } npkt_t;
  npkt_t npkts[$];
  int npkt_of[longint];
  bit node_in_packet = 0;
  int node_current = -1;

  function automatic byte unsigned pkt_byte(int unsigned id, int unsigned index);
    int unsigned offset;
    offset = index % BEAT;
    case (offset)
      0: return 8'hc3;
      1: return id[7:0];
      2: return id[15:8];
      3: return id[23:16];
      4: return 8'(index / BEAT);
      5: return 8'h3c ^ id[7:0];
      default: return 8'((id * 167 + index * 31) ^ (index >> 3) ^ (id >> 5));
    endcase
  endfunction

  function automatic int unsigned effective_class(int unsigned cls);
    return (C > 1) ? cls : 0;
  endfunction

  // Lengths keep at least six bytes in the last beat for its tag
  function automatic int unsigned pick_length(int unsigned low, int unsigned high);
    int unsigned length;
    length = traffic_rng.range(low, high);
    if (length % BEAT != 0 && length % BEAT < 6) length += 6;
    return length;
  endfunction

  function automatic int unsigned new_packet(int unsigned dst, int unsigned cls,
                                             int unsigned length);
    offer_t offer;
    int unsigned id;
    id = next_id++;
    offer.cls = cls;
    offer.dst = dst;
    offer.length = length;
    offer.src = node_id;
    offer.broken_beat = -1;
    offer.refused = 0;
    offers[id] = offer;
    return id;
  endfunction

  // Ingress driver
  int unsigned send_queue[$];
  bit ingress_busy = 0;

  task automatic ingress_idle();
    ingress_if.tvalid <= 1'b0;
    ingress_if.tdata  <= '0;
    ingress_if.tkeep  <= '0;
    ingress_if.tlast  <= 1'b0;
    ingress_if.tuser  <= '0;
  endtask

  task automatic send_beats(int unsigned id);
    offer_t offer;
    int unsigned beats;
    offer = offers[id];
    beats = (offer.length + BEAT - 1) / BEAT;
    for (int beat = 0; beat < beats; beat++) begin
      logic [LBS_BEAT_W-1:0] data;
      logic [LBS_KEEP_W-1:0] keep;
      data = '0;
      keep = '0;
      for (int b = 0; b < BEAT; b++) begin
        int unsigned index;
        index = beat * BEAT + b;
        if (index < offer.length) begin
          data[8*b+:8] = pkt_byte(id, index);
          keep[b] = 1'b1;
        end
      end
      if (beat == offer.broken_beat) keep[LBS_KEEP_W-1:BEAT/2] = '0;
      ingress_if.tdata  <= data;
      ingress_if.tkeep  <= keep;
      ingress_if.tlast  <= (beat == beats - 1);
      ingress_if.tuser  <= {3'(offer.cls), 5'(offer.dst)};
      ingress_if.tvalid <= 1'b1;
      do @(posedge clk); while (ingress_if.tready !== 1'b1);
    end
    ingress_idle();
  endtask

  task automatic ingress_run();
    forever begin
      @(posedge clk);
      if (send_queue.size() != 0) begin
        int unsigned id;
        id = send_queue.pop_front();
        ingress_busy = 1;
        send_beats(id);
        ingress_busy = 0;
      end
    end
  endtask

  // Traffic toward this node itself, the only output that is up
  bit traffic_on = 0;
  int unsigned traffic_gap_max = 24;
  int unsigned traffic_len_min = 6;
  int unsigned traffic_len_max = 700;
  bit traffic_classes = 1;
  int unsigned traffic_fixed_class = 0;

  task automatic traffic_run();
    int unsigned gap;
    gap = 0;
    forever begin
      @(posedge clk);
      if (traffic_on && send_queue.size() < 2) begin
        if (gap != 0) gap--;
        else begin
          int unsigned cls;
          cls = traffic_classes ? traffic_rng.below(8) : traffic_fixed_class;
          send_queue.push_back(new_packet(
                               node_id, cls, pick_length(traffic_len_min, traffic_len_max)));
          gap = traffic_rng.below(traffic_gap_max + 1);
        end
      end
    end
  endtask

  task automatic queue_packet(int unsigned dst, int unsigned cls, int unsigned length);
    send_queue.push_back(new_packet(dst, cls, length));
  endtask

  // Egress sink
  int unsigned sink_ready = 90;
  longint sink_stall_until = -1;

  always @(posedge clk) begin
    if (objects_ready) begin
      egress_if.tready <= (cyc() + 1 <= sink_stall_until) ? 1'b0 : sink_rng.percent(sink_ready);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Port monitors
  // ---------------------------------------------------------------------------------------------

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
            word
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
    if (!entries_unchecked && (!entry[LBS_TABLE_VALID_LSB] || entry[4:0] != hdr.dst)) begin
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

  // ---------------------------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------------------------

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

  // ---------------------------------------------------------------------------------------------
  // Bring-up
  // ---------------------------------------------------------------------------------------------

  int unsigned thresholds[8];
  int unsigned flush_timeout = 64;
  logic [31:0] irq_enable = '0;

  task automatic configure();
    reg_write(LBS_REG_NODE_ID, node_id);
    reg_write(LBS_REG_LAMBDA, fab_lambda);
    reg_write(LBS_REG_COLD_FRAME, (cold_epoch << LBS_COLD_FRAME_EPOCH_LSB) | frame_len);
    for (int c = 0; c < 8; c++) reg_write(LBS_REG_THRESH0 + 16'(4 * c), thresholds[c]);
    reg_write(LBS_REG_FLUSH_TIMEOUT, flush_timeout);
    reg_write(LBS_REG_CLASS_STRICT, 8'(rng.below(256)));
    reg_write(LBS_REG_QUANTUM_LO, {
              8'(rng.range(1, 4)), 8'(rng.range(1, 4)), 8'(rng.range(1, 4)), 8'(rng.range(1, 4))});
    reg_write(LBS_REG_QUANTUM_HI, {
              8'(rng.range(1, 4)), 8'(rng.range(1, 4)), 8'(rng.range(1, 4)), 8'(rng.range(1, 4))});
    reg_write(LBS_REG_IRQ_ENABLE, irq_enable);
    exp_cold_len   = frame_len;
    exp_cold_epoch = cold_epoch;
  endtask

  // Random row, with entries this node serves as its own intermediate and entries that must stay
  // masked because their output or intermediate is not up
  task automatic load_table(int table_index, int unsigned length, int unsigned epoch,
                            bit mark_ready);
    int unsigned count;
    count = 0;
    for (int p = 0; p < length; p++) begin
      int unsigned entry;
      if (self_position(p) && (rng.percent(70) || (count == 0 && p + N >= length))) begin
        entry = (1 << LBS_TABLE_VALID_LSB) | node_id;
        count++;
      end else if (rng.percent(60)) begin
        entry = (1 << LBS_TABLE_VALID_LSB) | rng.below(N);
      end else begin
        entry = rng.below(N);
      end
      reg_write((table_index == 0 ? LBS_TABLE0_BASE : LBS_TABLE1_BASE) + 16'(4 * p), entry);
    end
    reg_write(table_index == 0 ? LBS_REG_TABLE0_CFG : LBS_REG_TABLE1_CFG,
              (32'(mark_ready) << LBS_TABLE0_CFG_READY_LSB) | epoch);
  endtask

  function automatic int unsigned self_entries(int table_index, int unsigned length);
    int unsigned count;
    count = 0;
    for (int p = 0; p < length; p++) begin
      if (self_position(
              p
          ) && exp_table[table_index][p][LBS_TABLE_VALID_LSB] &&
              exp_table[table_index][p][4:0] == node_id) begin
        count++;
      end
    end
    return count;
  endfunction

  // Cold start as timing master
  task automatic cold_start(bit reset_flag);
    logic [31:0] status;
    longint limit;
    longint base;
    exp_reset_flag = reset_flag;
    sync_first = -1;
    service_first = -1;
    tl_valid = 0;
    tl_prev_valid = 0;
    cold_check_pending = 1;
    served.delete();
    launched_word.delete();
    service_period++;
    if (!era_first_period.exists(era_of(cyc()))) era_first_period[era_of(cyc())] = service_period;
    fab_marker = 1;
    fab_loop   = 1;
    reg_write(LBS_REG_CTRL, (1 << LBS_CTRL_ENABLE_LSB) | (1 << LBS_CTRL_MASTER_LSB));
    quiet_to = apb_done_cycle;
    base = apb_done_cycle;
    if (dp_rise > dp_fall && dp_rise + LIFT_MAX + INIT_LIMIT + 2 * (2 * N + fab_lambda + 4) > base)
    begin
      base = dp_rise + LIFT_MAX + INIT_LIMIT + 2 * (2 * N + fab_lambda + 4);
    end
    // Generous, since the time to marker lock has no stated bound
    limit = base + 2 * (6 * N + 2 * fab_lambda + 32);
    while (service_first < 0) begin
      @(posedge clk);
      if (cyc() > limit) begin
        fail("cold_start", $sformatf(
             "not in service by cycle %0d (syncing from %0d)", limit, sync_first));
        report_status();
        $fatal(1, "bring-up failed");
      end
    end
    if (sync_first < 0 || service_first - sync_first < 2 * N) begin
      fail("cold_start", $sformatf(
           "syncing from cycle %0d, in service from %0d", sync_first, service_first));
    end
    wait_cycles(4);
    shadow[reg_index(LBS_REG_CTRL)] = 1 << LBS_CTRL_ENABLE_LSB;
    reg_check(LBS_REG_CTRL, 1 << LBS_CTRL_ENABLE_LSB);
    read_node_status(status);
    if (status[1:0] != 2 || !status[LBS_NODE_STATUS_INIT_DONE_LSB] ||
        !status[LBS_NODE_STATUS_TX_ENABLE_LSB]) begin
      fail("node_status", $sformatf("NODE_STATUS %h in service", status));
    end
    $display("cycle %0d: in service (syncing from %0d, in service from %0d)", cyc(), sync_first,
             service_first);
  endtask

  // The input role starts at a frame boundary after the entry to service
  task automatic wait_input_enable();
    logic [31:0] status;
    longint limit;
    limit = cyc() + 2 * frame_len * (8 + (fab_lambda + 16) / N);
    do begin
      read_node_status(status);
      if (cyc() > limit) begin
        fail("input_enable", $sformatf("NODE_STATUS %h: input role not on", status));
        return;
      end
    end while (!status[LBS_NODE_STATUS_INPUT_ENABLE_LSB]);
  endtask

  task automatic report_status();
    logic [31:0] value;
    reg_read(LBS_REG_NODE_STATUS, value);
    $display("NODE_STATUS %h", value);
    reg_read(LBS_REG_TABLE_STATUS, value);
    $display("TABLE_STATUS %h", value);
  endtask

  task automatic run_traffic(int unsigned cycles);
    traffic_on = 1;
    wait_cycles(cycles);
    traffic_on = 0;
  endtask

  // Packets of this era not yet delivered, of one class or of all (-1)
  function automatic int outstanding(int class_index = -1);
    int count;
    count = 0;
    foreach (npkts[n]) begin
      if ((class_index < 0 || npkts[n].flow == class_index) && npkts[n].era == era_of(
              cyc()
          ) && npkts[n].complete && !npkts[n].malformed && !npkts[n].delivered) begin
        count++;
      end
    end
    return count;
  endfunction

  // Stops the traffic and waits until nothing more comes out
  task automatic drain(int unsigned quiet_cycles, int unsigned limit);
    longint last;
    int unsigned idle;
    longint start;
    traffic_on = 0;
    start = cyc();
    while (send_queue.size() != 0 || ingress_busy) begin
      @(posedge clk);
      if (cyc() - start > limit) begin
        fail("ingress_stuck", "ingress did not drain");
        return;
      end
    end
    sink_ready = 100;
    sink_stall_until = -1;
    idle = 0;
    last = delivered_total;
    while (outstanding() != 0 && idle < quiet_cycles && cyc() - start < limit) begin
      @(posedge clk);
      if (delivered_total != last) begin
        last = delivered_total;
        idle = 0;
      end else idle++;
    end
    wait_cycles(2 * flush_timeout + 64);
  endtask

  // Packets lost in the cells before a flow's first one at reassembly are counted nowhere. A test
  // that loses such cells lists here every total that the timing rules allow, else it is 0.
  longint uncounted_choices[$];

  // Totals of packets counted nowhere that the baselines allow. A flow with no cell at reassembly
  // before the loss takes its baseline from its first cell after it, and the packets ended in
  // the cells before that one (the cell's end count) are not counted. Cells that arrive in
  // [edge_from, edge_to] may or may not find the node in service, so both outcomes are allowed.
  function automatic void baseline_losses(longint edge_from, longint edge_to,
                                          ref longint totals[$]);
    totals.delete();
    totals.push_back(0);
    for (int unsigned class_index = 0; class_index < C; class_index++) begin
      longint options[$];
      longint sums[$];
      int early;
      int near;
      int late;
      early = -1;
      near  = -1;
      late  = -1;
      foreach (arrivals[n]) begin
        if (arrivals[n].flow != class_index) continue;
        if (arrivals[n].cycle < edge_from) begin
          if (early < 0) early = n;
        end else if (arrivals[n].cycle <= edge_to) begin
          if (near < 0) near = n;
        end else if (late < 0) late = n;
      end
      if (early >= 0) options.push_back(arrivals[early].ends);
      else begin
        if (near >= 0) options.push_back(arrivals[near].ends);
        if (late >= 0) options.push_back(arrivals[late].ends);
        else options.push_back(outstanding(class_index));
      end
      foreach (totals[m]) begin
        foreach (options[o]) begin
          if (!(totals[m] + options[o] inside {sums})) sums.push_back(totals[m] + options[o]);
        end
      end
      totals = sums;
    end
  endfunction

  // Every packet taken from cycle from on must be delivered or counted as dropped or lost.
  // With flushed_at_input the packets of a flush are taken from CNT_FLUSHED_PKTS, not from
  // CNT_LOST_PKTS. The output counts a flush only for a flow whose context already has a baseline
  // and only modulo 64 ends, so a backlog flush can lose more packets there than it counts. The
  // test must then have no other source of gaps.
  task automatic account(int base, int final_index, longint from, string where, bit loss_only = 0,
                         bit flushed_at_input = 0);
    longint unsigned delta[LBS_NUM_COUNTERS];
    longint taken;
    longint missing;
    longint delivered;
    longint counted;
    logic [31:0] free;
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      delta[n] = counters[final_index][n];
      if (base >= 0) delta[n] -= counters[base][n];
    end
    taken = 0;
    missing = 0;
    delivered = 0;
    foreach (npkts[n]) begin
      if (npkts[n].era == era_of(cyc()) && npkts[n].complete && npkts[n].first_cycle >= from) begin
        taken++;
        if (!npkts[n].delivered) missing++;
        else delivered++;
      end
    end
    counted = delta[LBS_CNT_DROP_THRESH] + delta[LBS_CNT_DROP_RESERVE] + delta[LBS_CNT_MALFORMED] +
        delta[flushed_at_input ? LBS_CNT_FLUSHED_PKTS : LBS_CNT_LOST_PKTS] + delta[LBS_CNT_PURGED] +
        delta[LBS_CNT_ABORTED] + delta[LBS_CNT_OVERFLOW_DROP] + delta[LBS_CNT_EGRESS_LOST];
    if (!loss_only && taken != delta[LBS_CNT_PKT_ACCEPTED] + delta[LBS_CNT_DROP_THRESH] +
        delta[LBS_CNT_DROP_RESERVE] + delta[LBS_CNT_MALFORMED]) begin
      fail("account_ingress", $sformatf(
           "%s: %0d packets taken, counters account for %0d",
           where,
           taken,
           delta[LBS_CNT_PKT_ACCEPTED] +
                                        delta[LBS_CNT_DROP_THRESH] + delta[LBS_CNT_DROP_RESERVE] +
                                        delta[LBS_CNT_MALFORMED]
           ));
    end
    if (uncounted_choices.size() == 0) uncounted_choices.push_back(0);
    if (!(missing - counted inside {uncounted_choices})) begin
      fail("account_loss", $sformatf(
           "%s: %0d packets missing at egress, counters account for %0d, uncounted may be %p",
           where,
           missing,
           counted,
           uncounted_choices
           ));
    end
    if (!loss_only && delivered != delta[LBS_CNT_PKT_SENT]) begin
      fail("account_egress", $sformatf(
           "%s: %0d packets delivered, PKT_SENT counts %0d",
           where,
           delivered,
           delta[LBS_CNT_PKT_SENT]
           ));
    end
    reg_read(LBS_REG_VOQ_FREE, free);
    if (free != CFG.voq_cells) fail("account_voq", $sformatf("%s: VOQ_FREE %0d", where, free));
    reg_read(LBS_REG_EGRESS_FREE, free);
    if (free != CFG.egress_chunks) begin
      fail("account_egress_free", $sformatf("%s: EGRESS_FREE %0d", where, free));
    end
    $display("%s: %0d packets taken, %0d delivered, %0d dropped or lost and counted", where, taken,
             delivered, missing);
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      if (delta[n] != 0) $display("  counter %0d: %0d", n, delta[n]);
    end
  endtask

  // Every whole frame of match slots in [from, to] serves the table's own entries exactly once
  task automatic check_service(int epoch, int unsigned expected, longint from, longint to,
                               int unsigned length, longint epoch_slot);
    int frames;
    frames = 0;
    for (longint frame = 0; epoch_slot + (frame + 1) * length <= to; frame++) begin
      longint key;
      longint count;
      if (epoch_slot + frame * length < from) continue;
      key   = (longint'(epoch) << 40) | frame;
      count = served.exists(key) ? served[key] : 0;
      frames++;
      if (count != expected) begin
        fail("backlog_service", $sformatf(
             "epoch %0d frame %0d served %0d cells, the table has %0d entries for this node",
             epoch,
             frame,
             count,
             expected
             ));
      end
    end
    if (frames < 3) fail("backlog_service", $sformatf("only %0d whole frames checked", frames));
    $display("epoch %0d: %0d backlogged frames served %0d cells each", epoch, frames, expected);
  endtask

  // Per flow in match order, sequence numbers step by one and end counts by the cell's ends. Both
  // start at 0 after a datapath reset, and a flush or a stay out of service may skip ahead.
  task automatic check_sequences();
    launch_t by_flow[int unsigned][$];
    int checked;
    checked = 0;
    foreach (launches[n]) by_flow[launches[n].flow].push_back(launches[n]);
    foreach (by_flow[flow]) begin
      launch_t list[$];
      bit flushed;
      list = by_flow[flow];
      flushed = flow_flushed.exists(flow);
      list.sort() with (item.era * 64'h1_0000_0000_0000 + item.period * 64'h1_0000_0000 + item.t);
      for (int n = 0; n < list.size(); n++) begin
        bit first_of_era;
        bit first_of_period;
        int unsigned want_seq;
        int unsigned want_ends;
        first_of_era = n == 0 || list[n].era != list[n-1].era;
        first_of_period = !first_of_era && list[n].period != list[n-1].period;
        checked++;
        if (first_of_era) begin
          // Cells dropped from the launch table on leaving service use up numbers, and so do
          // cells flushed before the flow's first launch
          if ((list[n].seq != 0 || list[n].ends != 0) && !flushed &&
              list[n].period == era_first_period[list[n].era]) begin
            fail("seq_start", $sformatf(
                 "class %0d: first cell after reset has seq %0d ends %0d",
                 flow,
                 list[n].seq,
                 list[n].ends
                 ));
          end
          continue;
        end
        want_seq  = (list[n-1].seq + 1) % 4096;
        want_ends = (list[n-1].ends + list[n-1].cell_ends) % 64;
        if (list[n].seq == want_seq && list[n].ends == want_ends) continue;
        if ((first_of_period || flow_flushed.exists(
                flow
            )) && ((list[n].seq - want_seq) % 4096) < 2048)
          continue;
        fail("seq_order", $sformatf(
             "class %0d: match slot %0d has seq %0d ends %0d after seq %0d ends %0d (+%0d ends)",
             flow,
             list[n].t,
             list[n].seq,
             list[n].ends,
             list[n-1].seq,
             list[n-1].ends,
             list[n-1].cell_ends
             ));
      end
    end
    $display("sequence numbers: %0d launched cells checked", checked);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------------------------

  // Expected reads of a node that is initialized, unlocked and has never been in service
  function automatic bit idle_value(int index, logic [31:0] irq_status,
                                    output logic [31:0] expected, output logic [31:0] mask);
    logic [15:0] addr;
    logic [31:0] others;
    int unsigned programmed_id;
    addr = LBS_REG_ADDRS[index];
    programmed_id = shadow[reg_index(LBS_REG_NODE_ID)] % N;
    others = ((N == 32) ? 32'hffff_ffff : ((32'h1 << N) - 1)) & ~(32'h1 << programmed_id);
    mask = LBS_REG_MASKS[index];
    case (LBS_REG_KINDS[index])
      1: expected = shadow[index];
      2: expected = 32'h0;
      default: expected = reset_of(index);
    endcase
    case (addr)
      LBS_REG_NODE_STATUS: begin
        expected = 32'h1 << LBS_NODE_STATUS_INIT_DONE_LSB;
        mask = ~(32'h1 << LBS_NODE_STATUS_LOCKED_LSB);
      end
      LBS_REG_PEER_UP: mask = others;
      LBS_REG_SLOT_LO, LBS_REG_SLOT_HI, LBS_REG_FRAME, LBS_REG_POS_EPOCH: mask = 32'h0;
      LBS_REG_PEER_JOINING: begin
        expected = others;
        mask = others;
      end
      LBS_REG_VOQ_FREE: expected = CFG.voq_cells;
      LBS_REG_EGRESS_FREE: expected = CFG.egress_chunks;
      LBS_REG_IRQ_STATUS: expected = irq_status;
      default: ;
    endcase
    return 1;
  endfunction

  task automatic check_idle_map(string where, logic [31:0] irq_status = 32'h0);
    for (int n = 0; n < LBS_NUM_REGS; n++) begin
      logic [31:0] expected;
      logic [31:0] mask;
      logic [31:0] data;
      void'(idle_value(n, irq_status, expected, mask));
      reg_read(LBS_REG_ADDRS[n], data);
      if ((data & mask) !== (expected & mask)) begin
        fail("reg_reset", $sformatf(
             "%s: register %h reads %h, expected %h (mask %h)",
             where,
             LBS_REG_ADDRS[n],
             data,
             expected,
             mask
             ));
      end
      if ((data & ~LBS_REG_MASKS[n]) !== 32'h0) begin
        fail("reg_undefined", $sformatf(
             "%s: register %h reads %h outside its fields %h",
             where,
             LBS_REG_ADDRS[n],
             data,
             LBS_REG_MASKS[n]
             ));
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // BvN table checks through the registers
  // ---------------------------------------------------------------------------------------------

  // CRC-32/BZIP2 of a byte stream, written from the signature's definition
  function automatic logic [31:0] crc_bzip2(byte unsigned stream[$]);
    logic [31:0] crc;
    crc = 32'hffff_ffff;
    foreach (stream[n]) begin
      crc ^= {stream[n], 24'h0};
      for (int b = 0; b < 8; b++) crc = crc[31] ? ((crc << 1) ^ 32'h04c1_1db7) : (crc << 1);
    end
    return ~crc;
  endfunction

  function automatic void push_word(ref byte unsigned stream[$], input logic [31:0] word);
    for (int b = 0; b < 4; b++) stream.push_back(word[8*b+:8]);
  endfunction

  int unsigned bvn_refusals;

  // Load bank t with the given weights, check it, and compare the outcome with the cause and the
  // signature that the specification gives
  task automatic bvn_case(string what, int t, int unsigned weights[$], logic [31:0] excluded,
                          int unsigned frame, int entries, int unsigned expected_cause,
                          bit keep = 0);
    byte unsigned stream[$];
    logic [31:0] status;
    logic [31:0] causes;
    logic [31:0] expected_sig;
    logic [31:0] sig;
    logic [15:0] base;
    int unsigned polls;
    base = t ? LBS_TABLE1_BASE : LBS_TABLE0_BASE;
    foreach (weights[h]) begin
      logic [31:0] word;
      logic [ 9:0] id;
      id = 10'(rng.below(1024));
      word = (32'(id) << LBS_TABLE_BVN_ID_LSB) | (32'(rng.below(2)) << LBS_TABLE_BVN_VALID_LSB) |
          (32'(rng.below(N)) << LBS_TABLE_BVN_OUT_LSB) | 32'(weights[h] - 1);
      reg_write(base + 16'(4 * h), word);
      push_word(stream, {6'b0, id, 16'(weights[h] - 1)});
    end
    push_word(stream, excluded & ((N == 32) ? 32'hffff_ffff : ((32'h1 << N) - 1)));
    push_word(stream, frame);
    expected_sig = crc_bzip2(stream);

    reg_write(t ? LBS_REG_TABLE1_BVN : LBS_REG_TABLE0_BVN, frame);
    reg_write(t ? LBS_REG_TABLE1_EXCL : LBS_REG_TABLE0_EXCL, excluded);
    reg_write(t ? LBS_REG_TABLE1_CFG : LBS_REG_TABLE0_CFG,
              (32'(entries < 0 ? weights.size() : entries) << LBS_TABLE0_CFG_ENTRIES_LSB) |
              (32'h1 << LBS_TABLE0_CFG_MODE_LSB) | (32'h1 << LBS_TABLE0_CFG_READY_LSB) | 32'(t + 1));

    // The check shows as running from the cycle after the write, and ends within H + 70 cycles
    reg_read(LBS_REG_TABLE_STATUS, status);
    if (!status[LBS_TABLE_STATUS_CHECKING_LSB+t] || status[LBS_TABLE_STATUS_READY_LSB+t]) begin
      fail("bvn_check", $sformatf("%s: TABLE_STATUS %h right after READY was written", what, status
           ));
    end
    polls = 0;
    while (status[LBS_TABLE_STATUS_CHECKING_LSB+t] && polls < 2000) begin
      reg_read(LBS_REG_TABLE_STATUS, status);
      polls++;
    end
    reg_read(LBS_REG_TABLE_CAUSE, causes);
    reg_read(t ? LBS_REG_TABLE1_SIG : LBS_REG_TABLE0_SIG, sig);
    if (status[LBS_TABLE_STATUS_CHECKING_LSB+t] ||
        status[LBS_TABLE_STATUS_READY_LSB+t] != (expected_cause == 0) ||
        ((causes >> (t ? LBS_TABLE_CAUSE_CAUSE1_LSB : LBS_TABLE_CAUSE_CAUSE0_LSB)) & 7) !=
        expected_cause || sig != (expected_cause == 0 ? expected_sig : 32'h0)) begin
      fail("bvn_check", $sformatf(
           "%s: TABLE_STATUS %h TABLE_CAUSE %h signature %h, expected cause %0d signature %h",
           what,
           status,
           causes,
           sig,
           expected_cause,
           expected_cause == 0 ? expected_sig : 32'h0
           ));
    end
    if (expected_cause != 0) bvn_refusals++;
    counter_check(LBS_CNT_TABLE_REFUSED, bvn_refusals, what);

    // A window write clears an accepted table at once
    if (expected_cause == 0 && !keep) begin
      reg_write(base, 32'h0);
      reg_check(LBS_REG_TABLE_STATUS, 32'h0, 32'h1 << (LBS_TABLE_STATUS_READY_LSB + t));
      reg_check(t ? LBS_REG_TABLE1_SIG : LBS_REG_TABLE0_SIG, 32'h0);
    end
  endtask

  task automatic test_bvn_regs();
    int unsigned q;
    logic [31:0] signature;
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    irq_expect = 0;
    irq_expect_from = cyc();
    bvn_refusals = 0;
    q = N / 2;

    bvn_case("three strata", 0, '{3 * q, 2 * q, q}, 32'h0, 3 * N, -1, 0);
    bvn_case("one excluded", 1, '{N - 1, N - 1}, 32'h1 << (N - 1), 2 * N, -1, 0);
    bvn_case("one entry of 65,536", 0, '{65536}, 32'h0, 65536, -1, 0);
    bvn_case("excluded bits past N", 1, '{N, N}, ~((N == 32) ? 32'h0 : ((32'h1 << N) - 1)), 2 * N,
             -1, 0);
    bvn_case("rising stratum", 1, '{1, 2 * N - 1}, 32'h0, 2 * N, -1, 3);
    bvn_case("sum off", 0, '{N, N}, 32'h0, 3 * N, -1, 2);
    bvn_case("frame not a multiple of N", 1, '{N, N}, 32'h0, 2 * N + 1, -1, 2);
    bvn_case("every node excluded", 0, '{N, N}, 32'hffff_ffff, 2 * N, -1, 2);
    bvn_case("frame past 65,536", 1, '{N}, 32'h0, 65536 + N, -1, 2);
    bvn_case("frame 0", 0, '{N}, 32'h0, 0, -1, 2);
    bvn_case("no entries", 1, '{N}, 32'h0, N, 0, 1);
    bvn_case("too many entries", 0, '{N}, 32'h0, N, CFG.bvn_entries + 1, 1);
    bvn_case("count before order", 1, '{1, 2 * N - 1}, 32'h0, 0, 0, 1);
    bvn_case("length before order", 0, '{1, 2 * N - 1}, 32'h0, 3 * N, -1, 2);
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TABLE_REFUSED);

    // A datapath reset keeps the result and the signature of a checked table
    bvn_case("before a datapath reset", 0, '{3 * q, 2 * q, q}, 32'h0, 3 * N, -1, 0, 1);
    reg_read(LBS_REG_TABLE0_SIG, signature);
    dp_reset_assert();
    wait_cycles(40);
    dp_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    reg_check(LBS_REG_TABLE_STATUS, 32'h1 << LBS_TABLE_STATUS_READY_LSB,
              32'h3 << LBS_TABLE_STATUS_READY_LSB);
    reg_check(LBS_REG_TABLE_CAUSE, 32'h0, 32'h7 << LBS_TABLE_CAUSE_CAUSE0_LSB);
    reg_check(LBS_REG_TABLE0_SIG, signature);

    // A register reset clears the results and the configuration
    bvn_case("before a register reset", 1, '{3 * q, 2 * q, q}, 32'h0, 3 * N, -1, 0, 1);
    reg_check(LBS_REG_TABLE_STATUS, 32'h2 << LBS_TABLE_STATUS_READY_LSB,
              32'h2 << LBS_TABLE_STATUS_READY_LSB);
    reg_reset_assert();
    wait_cycles(12);
    reg_reset_release();
    wait_cycles(12);
    shadow_reset();
    check_idle_map("after a register reset");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------

  bit pending_done;
  bit release_done;

  // Power-on, with an access and a beat waiting through the reset
  task automatic test_power_on();
    int unsigned hold;
    int unsigned skew;
    bit regs_first;
    logic [31:0] data;
    logic slverr;
    logic [31:0] value;
    longint first_beat;
    int first_packet;

    hold = rng.range(16, 40);
    skew = rng.below(3);
    regs_first = rng.below(2);
    irq_expect = 0;
    irq_expect_from = ISOLATED_AFTER;
    wait_until(ISOLATED_AFTER);
    queue_packet(node_id, rng.below(8), pick_length(6, 600));
    first_packet = 0;
    pending_done = 0;
    fork
      begin
        apb_access(0, LBS_REG_ID, 32'h0, 4'h0, data, slverr);
        pending_done = 1;
      end
    join_none
    wait_until(hold - 1);
    if (skew == 0) begin
      dp_reset_release();
      reg_reset_release();
    end else begin
      if (regs_first) reg_reset_release();
      else dp_reset_release();
      wait_cycles(skew);
      if (regs_first) dp_reset_release();
      else reg_reset_release();
    end
    $display("resets released: registers in cycle %0d, datapath in cycle %0d", reg_rise, dp_rise);
    while (!pending_done) @(posedge clk);
    $display("first access completed in cycle %0d", apb_done_cycle);
    if (apb_done_cycle < reg_rise + LIFT_MIN ||
        apb_done_cycle > reg_rise + LIFT_MAX + FIRST_READY_SLACK) begin
      fail("first_access", $sformatf(
           "access waiting through the reset completed in cycle %0d", apb_done_cycle));
    end
    if (slverr !== 1'b0 || data !== LBS_RST_ID) begin
      fail("first_access", $sformatf("ID read %h with pslverr %b", data, slverr));
    end

    // Write and read back at once
    value = rng.next();
    reg_write(LBS_REG_THRESH5, value);
    reg_check(LBS_REG_THRESH5, value, LBS_REG_MASKS[reg_index(LBS_REG_THRESH5)]);

    wait_init_done(INIT_LIMIT + 200);
    wait_until(cyc() + 2);
    if (npkts.size() == 0) fail("first_beat", "the beat offered during the reset was never taken");
    else begin
      first_beat = npkts[first_packet].first_cycle;
      $display("first ingress beat taken in cycle %0d, INIT_DONE seen in cycle %0d", first_beat,
               dp_init_seen);
      if (first_beat != dp_first_high[0] || first_beat < dp_rise + LIFT_MIN) begin
        fail("first_beat", $sformatf(
             "beat held through the reset taken in cycle %0d, tready first high in %0d",
             first_beat,
             dp_first_high[0]
             ));
      end
    end

    // Reset values
    wait_cycles(2 * flush_timeout);
    for (int n = 0; n < LBS_NUM_REGS; n++) begin
      logic [31:0] expected;
      logic [31:0] mask;
      void'(idle_value(n, 32'h0, expected, mask));
      if (LBS_REG_ADDRS[n] == LBS_REG_VOQ_FREE) begin
        reg_read(LBS_REG_VOQ_FREE, data);
        if (data > CFG.voq_cells || data + 4 < CFG.voq_cells) begin
          fail("reg_reset", $sformatf("VOQ_FREE %0d with one packet queued", data));
        end
      end else begin
        reg_check(LBS_REG_ADDRS[n], expected, mask);
      end
    end
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      longint unsigned count;
      read_counter(n, count);
      if (n == LBS_CNT_PKT_ACCEPTED) begin
        if (count != 1) fail("counter", $sformatf("PKT_ACCEPTED %0d after one packet", count));
      end else if (n != LBS_CNT_CELL_CLOSED && n != LBS_CNT_CELL_FLUSHED && count != 0) begin
        fail("counter", $sformatf("counter %0d reads %0d after power-on", n, count));
      end
    end

    // Traffic
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    cold_start(1);
    run_traffic(3000);
    drain(3000, 40000);
    read_counters(1);
    account(-1, 1, 0, "power-on");
    if (!npkts[first_packet].delivered) fail("first_beat", "the held packet was not delivered");
    if (counters[1][LBS_CNT_IN_SERVICE] != 1) fail("counter", "IN_SERVICE is not 1");
  endtask

  // Register map of an idle node
  // A configuration write that starts the check of a table whose BvN frame is still 0 (its reset
  // value) is refused, with COUNT when the entry count is out of range and LENGTH otherwise
  int unsigned table_refusals;

  task automatic judge_check(int t);
    logic [31:0] table_cfg;
    logic [31:0] frame_word;
    logic [31:0] status;
    logic [31:0] causes;
    int unsigned entries;
    int unsigned expected_cause;
    table_cfg  = shadow[reg_index(t?LBS_REG_TABLE1_CFG : LBS_REG_TABLE0_CFG)];
    frame_word = shadow[reg_index(t?LBS_REG_TABLE1_BVN : LBS_REG_TABLE0_BVN)];
    if (!table_cfg[LBS_TABLE0_CFG_READY_LSB] ||
        table_cfg[LBS_TABLE0_CFG_MODE_LSB+:LBS_TABLE0_CFG_MODE_W] != 1)
      return;
    if (frame_word != 0) fail("reg_check_table", "BvN frame not at its reset value");
    entries = (table_cfg >> LBS_TABLE0_CFG_ENTRIES_LSB) & ((1 << LBS_TABLE0_CFG_ENTRIES_W) - 1);
    expected_cause = (entries == 0 || entries > CFG.bvn_entries) ? 1 : 2;
    for (int n = 0; n < 600; n++) begin
      reg_read(LBS_REG_TABLE_STATUS, status);
      if (!status[LBS_TABLE_STATUS_CHECKING_LSB+t]) break;
    end
    reg_check(LBS_REG_TABLE_STATUS, 32'h0, 32'h3 << LBS_TABLE_STATUS_READY_LSB);
    reg_read(LBS_REG_TABLE_CAUSE, causes);
    if (((causes >> (t ? LBS_TABLE_CAUSE_CAUSE1_LSB : LBS_TABLE_CAUSE_CAUSE0_LSB)) & 7) !=
        expected_cause) begin
      fail("reg_check_table", $sformatf(
           "table %0d with %0d entries and frame 0: TABLE_CAUSE %h, expected cause %0d",
           t,
           entries,
           causes,
           expected_cause
           ));
    end
    reg_check(t ? LBS_REG_TABLE1_SIG : LBS_REG_TABLE0_SIG, 32'h0);
    table_refusals++;

    // Cleared at once, so that the random enables of the interrupt register raise no irq
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TABLE_REFUSED, 32'h1 << LBS_IRQ_TABLE_REFUSED);
    reg_write(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TABLE_REFUSED);
  endtask

  task automatic test_reg_map();
    logic [31:0] data;
    logic [15:0] unmapped[$];
    table_refusals = 0;
    node_id = 0;
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    irq_expect = 0;
    irq_expect_from = cyc();
    check_idle_map("after power-on");

    // Table windows read 0
    for (int p = 0; p < CFG.max_frame; p += (p < 4 ? 1 : CFG.max_frame / 4)) begin
      reg_check(LBS_TABLE0_BASE + 16'(4 * p), 32'h0);
      reg_check(LBS_TABLE1_BASE + 16'(4 * p), 32'h0);
    end
    reg_check(LBS_TABLE0_BASE + 16'(4 * (CFG.max_frame - 1)), 32'h0);
    reg_check(LBS_TABLE1_BASE + 16'(4 * (CFG.max_frame - 1)), 32'h0);

    // The words that a check of a BvN table can read are written first, because a check of words
    // never written has no defined outcome
    for (int p = 0; p < CFG.bvn_entries; p++) begin
      reg_write(LBS_TABLE0_BASE + 16'(4 * p), 32'h0);
      reg_write(LBS_TABLE1_BASE + 16'(4 * p), 32'h0);
    end

    // RW fields and byte strobes
    for (int n = 0; n < LBS_NUM_REGS; n++) begin
      logic [15:0] addr;
      logic [31:0] value;
      addr = LBS_REG_ADDRS[n];
      if (LBS_REG_KINDS[n] != 1) continue;
      for (int round = 0; round < 4; round++) begin
        logic [3:0] strb;
        value = rng.next();
        strb  = (round < 2) ? 4'hf : 4'(rng.below(16));
        if (addr == LBS_REG_SWITCH_CFG) value[LBS_SWITCH_CFG_ARMED_LSB] = 1'b0;
        if (round == 0) value = 32'hffff_ffff & ~(addr == LBS_REG_SWITCH_CFG ? 32'h8000_0000 : 0);
        reg_write(addr, value, 0, strb);
        reg_check(addr, shadow[n]);
        if (addr == LBS_REG_TABLE0_CFG || addr == LBS_REG_TABLE1_CFG) begin
          judge_check(addr == LBS_REG_TABLE1_CFG);
        end
      end
      reg_write(addr, reset_of(n));
      reg_check(addr, reset_of(n));
    end

    // An arm while the node is not in service is refused and changes nothing
    reg_write(LBS_REG_SWITCH_CFG, (32'd3 << LBS_SWITCH_CFG_EPOCH_LSB) | 32'h10);
    reg_write(LBS_REG_SWITCH_CFG, 32'h8000_0000 | (32'd5 << LBS_SWITCH_CFG_EPOCH_LSB) | 32'h20, 1);
    reg_check(LBS_REG_SWITCH_CFG, (32'd3 << LBS_SWITCH_CFG_EPOCH_LSB) | 32'h10);
    counter_check(LBS_CNT_WRITE_REFUSED, 1, "refused arm");
    counter_check(LBS_CNT_TABLE_REFUSED, table_refusals, "checks of the configuration writes");
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_WRITE_REFUSED);
    reg_write(LBS_REG_SWITCH_CFG, 32'h0);

    // RO and WO registers
    for (int n = 0; n < LBS_NUM_REGS; n++) begin
      logic [15:0] addr;
      logic [31:0] expected;
      logic [31:0] mask;
      addr = LBS_REG_ADDRS[n];
      if (LBS_REG_KINDS[n] != 0) continue;
      reg_read(addr, expected);
      reg_write(addr, ~expected);
      mask = 32'hffff_ffff;
      if (addr == LBS_REG_NODE_STATUS) mask = ~(32'h1 << LBS_NODE_STATUS_LOCKED_LSB);
      if (addr == LBS_REG_SLOT_LO || addr == LBS_REG_SLOT_HI || addr == LBS_REG_FRAME ||
          addr == LBS_REG_POS_EPOCH) begin
        mask = 32'h0;
      end
      reg_check(addr, expected, mask);
    end
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      reg_write(counter_addr(n), 32'h1234_5678);
    end
    counter_check(LBS_CNT_PKT_ACCEPTED, 0, "write to a counter");
    counter_check(LBS_CNT_WRITE_REFUSED, 1, "write to a counter");
    reg_write(LBS_REG_VOQ_FLUSH, (node_id + 1) % N);
    reg_write(LBS_REG_FENCE_SET, 32'h0);
    reg_write(LBS_REG_FENCE_CLEAR, 32'h0);
    reg_write(LBS_REG_COUNTER_CLEAR, 32'h0);
    for (int n = 0; n < LBS_NUM_REGS; n++) begin
      if (LBS_REG_KINDS[n] == 2) reg_check(LBS_REG_ADDRS[n], 32'h0);
    end
    counter_check(LBS_CNT_FLUSHED, 0, "flush of an empty destination");
    counter_check(LBS_CNT_WRITE_REFUSED, 1, "COUNTER_CLEAR written with 0");

    // Unmapped addresses
    unmapped = '{
        16'h0014,
        16'h001c,
        16'h0048,
        16'h004c,
        16'h0088,
        16'h009c,
        16'h00b0,
        16'h00bc,
        16'h00c8,
        16'h00fc,
        16'h0134,
        16'h0200,
        16'h03fc,
        16'h0800,
        16'h1ffc,
        16'h2ffc,
        16'h3ffc,
        16'h4000,
        16'h8000,
        16'hfffc
    };
    unmapped.push_back(counter_addr(LBS_NUM_COUNTERS));
    unmapped.push_back(LBS_TABLE0_BASE + 16'(4 * CFG.max_frame));
    unmapped.push_back(LBS_TABLE1_BASE + 16'(4 * CFG.max_frame));
    // The table windows grow with the largest frame, and at 1,024 slots they take in the ends of
    // their 4 KiB blocks, which are then mapped
    foreach (unmapped[n]) begin
      if (in_table_window(unmapped[n])) continue;
      reg_read(unmapped[n], data, 1);
      reg_write(unmapped[n], 32'hffff_ffff, 1);
    end
    check_idle_map("after the writes", 32'h1 << LBS_IRQ_WRITE_REFUSED);

    // Interrupt causes and line
    queue_packet(N + rng.below(32 - N), 0, 100);
    wait_cycles(40);
    counter_check(LBS_CNT_MALFORMED, 1, "packet to a node past N");
    reg_check(LBS_REG_IRQ_STATUS, (32'h1 << LBS_IRQ_WRITE_REFUSED) | (32'h1 << LBS_IRQ_TAIL_DROP));
    reg_write(LBS_REG_IRQ_ENABLE, 32'h1 << LBS_IRQ_TAIL_DROP);
    irq_expect = 1;
    irq_expect_from = apb_done_cycle + 3;
    wait_cycles(4);
    reg_write(LBS_REG_IRQ_ENABLE, 32'h1 << LBS_IRQ_CONFLICT);
    irq_expect = 0;
    irq_expect_from = apb_done_cycle + 3;
    wait_cycles(4);
    reg_write(LBS_REG_IRQ_ENABLE, 32'hffff);
    irq_expect = 1;
    irq_expect_from = apb_done_cycle + 3;
    wait_cycles(4);
    reg_write(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_WRITE_REFUSED);
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TAIL_DROP);
    reg_write(LBS_REG_IRQ_STATUS, 32'h0);
    reg_write(LBS_REG_IRQ_STATUS, 32'hffff_0000 | ~(32'h1 << LBS_IRQ_TAIL_DROP));
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TAIL_DROP);
    irq_expect = -1;
    reg_write(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TAIL_DROP, 0, 4'h0);
    irq_expect = 0;
    irq_expect_from = apb_done_cycle + 3;
    reg_check(LBS_REG_IRQ_STATUS, 32'h0);
    wait_cycles(4);
    reg_check(LBS_REG_IRQ_STATUS, 32'h0);
    reg_check(LBS_REG_IRQ_ENABLE, 32'hffff);

    // Counter clear
    queue_packet(node_id, 0, 300);
    queue_packet(node_id, 1, 50);
    wait_cycles(40);
    counter_check(LBS_CNT_PKT_ACCEPTED, 2, "two packets");
    counter_check(LBS_CNT_MALFORMED, 1, "before the clear");
    reg_write(LBS_REG_COUNTER_CLEAR, 32'h1);
    wait_cycles(1);
    counter_check(LBS_CNT_PKT_ACCEPTED, 0, "right after the clear");
    wait_cycles(2 * 256 + 32);
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      if (n != LBS_CNT_CELL_FLUSHED && n != LBS_CNT_CELL_CLOSED) counter_check(n, 0, "after clear");
    end
    irq_expect = -1;
    queue_packet(N + rng.below(32 - N), 0, 20);
    wait_cycles(40);
    counter_check(LBS_CNT_MALFORMED, 1, "counting after the clear");
    irq_expect = 1;
    irq_expect_from = cyc();
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TAIL_DROP);
  endtask

  // Commands in service, with the counters against the ports
  task automatic test_reg_commands();
    logic [31:0] value;
    int unsigned peer;
    longint start;
    longint unseen_cells;
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    cold_start(1);
    full_from = cyc() + 2;
    run_traffic(2000);

    // Fence one peer, then clear it
    peer = (node_id + 1 + rng.below(N - 1)) % N;
    full_to = cyc();
    reg_write(LBS_REG_FENCE_SET, 32'h1 << peer);
    exp_fence = 32'h1 << peer;
    fence_settle = apb_done_cycle + FENCE_SETTLE;
    wait_cycles(8);
    reg_check(LBS_REG_PEER_DOWN, 32'h1 << peer, ~(32'h1 << node_id));
    reg_check(LBS_REG_FENCE_VEC, 32'h1 << peer);
    reg_check(LBS_REG_PEER_JOINING, 32'h0, 32'h1 << peer);
    run_traffic(1500);
    reg_write(LBS_REG_FENCE_CLEAR, 32'h1 << peer);
    exp_fence = 32'h0;
    fence_settle = apb_done_cycle + FENCE_SETTLE;
    wait_cycles(8);
    reg_check(LBS_REG_PEER_DOWN, 32'h0, ~(32'h1 << node_id));
    reg_check(LBS_REG_PEER_JOINING, 32'h1 << peer, 32'h1 << peer);
    reg_check(LBS_REG_FENCE_VEC, 32'h0);
    full_from = cyc() + 8;
    full_to   = FOREVER;
    run_traffic(1000);

    // Flush of a backlog, counted at the input and as gaps at the output
    traffic_gap_max = 0;
    traffic_len_min = 200;
    traffic_len_max = 900;
    run_traffic(1200);
    reg_write(LBS_REG_VOQ_FLUSH, node_id);
    for (int c = 0; c < 8; c++) flow_flushed[c] = 1;
    traffic_gap_max = 8;
    traffic_len_max = 400;
    run_traffic(600);
    for (int c = 0; c < C; c++) queue_packet(node_id, c, 60);
    drain(3000, 40000);
    read_counters(1);
    account(-1, 1, 0, "commands", 0, 1);
    $display("flush removed %0d cells holding %0d packet ends", counters[1][LBS_CNT_FLUSHED],
             counters[1][LBS_CNT_FLUSHED_PKTS]);
    if (counters[1][LBS_CNT_FLUSHED] == 0)
      fail("flush", "VOQ_FLUSH removed nothing from a backlog");

    // A flow flushed before any of its cells reached reassembly takes its baseline from its first
    // cell, whose sequence number is the count of cells lost unseen
    unseen_cells = 0;
    for (int unsigned class_index = 0; class_index < C; class_index++) begin
      foreach (arrivals[n]) begin
        if (arrivals[n].flow == class_index) begin
          unseen_cells += arrivals[n].seq;
          break;
        end
      end
    end
    if (counters[1][LBS_CNT_LOST_CELLS] + unseen_cells != counters[1][LBS_CNT_FLUSHED]) begin
      fail("flush", $sformatf(
           "%0d cells flushed, the output lost %0d and %0d before its baselines",
           counters[1][LBS_CNT_FLUSHED],
           counters[1][LBS_CNT_LOST_CELLS],
           unseen_cells
           ));
    end

    // Counters against the ports
    start = cyc();
    if (counters[1][LBS_CNT_DATA_SENT] != tx_s1_count) begin
      fail("counter", $sformatf(
           "DATA_SENT %0d, %0d first-stage cells seen", counters[1][LBS_CNT_DATA_SENT], tx_s1_count
           ));
    end
    if (counters[1][LBS_CNT_MID_SENT] != tx_s2_count) begin
      fail("counter", $sformatf(
           "MID_SENT %0d, %0d second-stage cells seen", counters[1][LBS_CNT_MID_SENT], tx_s2_count
           ));
    end
    if (counters[1][LBS_CNT_DATA_S1] != rx_s1_count || counters[1][LBS_CNT_DATA_S2] != rx_s2_count)
    begin
      fail("counter", $sformatf(
           "DATA_S1 %0d DATA_S2 %0d, %0d and %0d received",
           counters[1][LBS_CNT_DATA_S1],
           counters[1][LBS_CNT_DATA_S2],
           rx_s1_count,
           rx_s2_count
           ));
    end
    if (counters[1][LBS_CNT_PKT_DONE] != counters[1][LBS_CNT_PKT_SENT]) begin
      fail("counter", "PKT_DONE differs from PKT_SENT with no egress drop");
    end

    // Clear while status cells keep flowing
    reg_write(LBS_REG_COUNTER_CLEAR, 32'h1);
    read_counters(2);
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      if (n != LBS_CNT_STATUS_SENT && counters[2][n] != 0) begin
        fail("counter_clear", $sformatf("counter %0d reads %0d after the clear", n, counters[2][n]
             ));
      end
    end
    if (counters[2][LBS_CNT_STATUS_SENT] == 0 ||
        counters[2][LBS_CNT_STATUS_SENT] > 2 * (cyc() - start)) begin
      fail("counter_clear", $sformatf(
           "STATUS_SENT %0d after the clear", counters[2][LBS_CNT_STATUS_SENT]));
    end
    wait_cycles(50);
    read_counter(LBS_CNT_STATUS_SENT, counters[3][LBS_CNT_STATUS_SENT]);
    if (counters[3][LBS_CNT_STATUS_SENT] <= counters[2][LBS_CNT_STATUS_SENT]) begin
      fail("counter_clear", "STATUS_SENT stopped after the clear");
    end
    read_node_status(value);
  endtask

  // Table loading, refusal and the switch registers
  task automatic test_tables();
    logic [31:0] value;
    int unsigned position;
    int unsigned frame;
    int unsigned new_len;
    int unsigned new_epoch;
    longint unsigned refused;
    longint from;
    longint to;
    longint switch_slot;
    int unsigned expected_old;
    int unsigned expected_new;
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    for (int c = 0; c < 8; c++) thresholds[c] = 24;
    irq_enable = (1 << LBS_IRQ_WRITE_REFUSED) | (1 << LBS_IRQ_EPOCH_SWITCH);
    configure();

    // Table 0 is written freely until it is picked
    load_table(0, frame_len, cold_epoch, 1);
    reg_check(LBS_REG_TABLE_STATUS, 32'h0);
    cold_start(1);
    wait_input_enable();
    wait_cycles(4 * frame_len);
    reg_check(LBS_REG_TABLE_STATUS,
              (32'(frame_len) << LBS_TABLE_STATUS_FRAME_LEN_LSB) |
              (32'(cold_epoch) << LBS_TABLE_STATUS_EPOCH_LSB) |
              (32'h1 << LBS_TABLE_STATUS_ACTIVE_VALID_LSB));
    reg_check(LBS_REG_POS_EPOCH, 32'(cold_epoch) << LBS_POS_EPOCH_EPOCH_LSB,
              32'hf << LBS_POS_EPOCH_EPOCH_LSB);

    // Refused writes to the active table, flipping an entry so that a change would show
    position = (N - node_id) % N;
    value = exp_table[0][position] ^ (1 << LBS_TABLE_VALID_LSB);
    reg_write(LBS_TABLE0_BASE + 16'(4 * position), value, 1);
    reg_write(LBS_TABLE0_BASE + 16'(4 * (frame_len - 1)), 32'h0, 1);
    counter_check(LBS_CNT_WRITE_REFUSED, 2, "writes to the active table");
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_WRITE_REFUSED, 32'h1 << LBS_IRQ_WRITE_REFUSED);
    irq_expect = 1;
    irq_expect_from = cyc();

    // Table 1 loads while table 0 runs
    new_len = 2 * frame_len <= CFG.max_frame ? 2 * frame_len : frame_len;
    new_epoch = (cold_epoch + 3) % 16;
    load_table(1, new_len, new_epoch, 1);
    expected_old = self_entries(0, frame_len);
    expected_new = self_entries(1, new_len);
    traffic_gap_max = 0;
    traffic_len_min = 240;
    traffic_len_max = 1000;
    traffic_on = 1;
    wait_cycles(8 * frame_len);
    from = slot_of(cyc()) + 2;
    wait_cycles(16 * frame_len);
    to = slot_of(cyc()) - L_SLOTS - N - 1;

    // Refused arms
    reg_read(LBS_REG_FRAME, value);
    frame = value;
    reg_write(LBS_REG_SWITCH_CFG, (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len);
    refused = 2;
    reg_write(LBS_REG_SWITCH_FRAME, frame + 1);
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len, 1);
    reg_write(LBS_REG_SWITCH_FRAME, frame + 6);
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | (new_len + 2), 1);
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | (CFG.max_frame + N),
              1);
    reg_write(LBS_REG_SWITCH_CFG, 32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB), 1);
    refused += 4;
    reg_check(LBS_REG_SWITCH_CFG, (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len);
    counter_check(LBS_CNT_WRITE_REFUSED, refused, "refused arms");

    // Arm and switch
    reg_read(LBS_REG_FRAME, value);
    frame = value + 4;
    reg_write(LBS_REG_SWITCH_FRAME, frame);
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len);
    wait_cycles(8);
    reg_check(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len);
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len, 1);
    refused++;
    do reg_read(LBS_REG_FRAME, value); while (value < frame + 1);
    reg_check(LBS_REG_SWITCH_CFG, (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len);
    reg_check(LBS_REG_TABLE_STATUS,
              (32'(new_len) << LBS_TABLE_STATUS_FRAME_LEN_LSB) |
              (32'(new_epoch) << LBS_TABLE_STATUS_EPOCH_LSB) |
              (32'h1 << LBS_TABLE_STATUS_ACTIVE_VALID_LSB) | 32'h1);
    reg_check(LBS_REG_POS_EPOCH,
              (32'(new_epoch) << LBS_POS_EPOCH_EPOCH_LSB) |
              (32'(cold_epoch) << LBS_POS_EPOCH_PREV_EPOCH_LSB),
              32'hff << LBS_POS_EPOCH_EPOCH_LSB);
    counter_check(LBS_CNT_EPOCH_SWITCH, 1, "one switch");
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_EPOCH_SWITCH, 32'h1 << LBS_IRQ_EPOCH_SWITCH);
    switch_slot = tl_epoch_slot;

    // Table 1 now active
    reg_write(LBS_TABLE1_BASE, 32'h0, 1);
    refused++;
    reg_write(LBS_TABLE0_BASE, 32'h0);
    counter_check(LBS_CNT_WRITE_REFUSED, refused, "after the switch");

    // A frame longer than the largest frame table needs a checked BvN table of the switch epoch
    // and that length. Table 0 becomes a BvN table whose check refuses it for its entry count.
    reg_read(LBS_REG_FRAME, value);
    reg_write(LBS_REG_SWITCH_FRAME, value + 6);
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'((new_epoch + 5) % 16) << LBS_SWITCH_CFG_EPOCH_LSB) |
              32'(LBS_BVN_MAX_FRAME),
              1);
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'((new_epoch + 5) % 16) << LBS_SWITCH_CFG_EPOCH_LSB) |
              32'(LBS_BVN_MAX_FRAME + N),
              1);
    refused += 2;
    reg_write(LBS_REG_TABLE0_BVN, LBS_BVN_MAX_FRAME);
    reg_write(LBS_REG_TABLE0_EXCL, 32'h0);
    reg_write(LBS_REG_TABLE0_CFG,
              (32'h1 << LBS_TABLE0_CFG_READY_LSB) |
              (32'h1 << LBS_TABLE0_CFG_MODE_LSB) | ((new_epoch + 5) % 16));
    do reg_read(LBS_REG_TABLE_STATUS, value); while (value[LBS_TABLE_STATUS_CHECKING_LSB]);
    reg_check(LBS_REG_TABLE_STATUS, 32'h0, 32'h1 << LBS_TABLE_STATUS_READY_LSB);
    reg_check(LBS_REG_TABLE_CAUSE, 32'd1 << LBS_TABLE_CAUSE_CAUSE0_LSB,
              32'h7 << LBS_TABLE_CAUSE_CAUSE0_LSB);
    reg_check(LBS_REG_TABLE0_SIG, 32'h0);
    counter_check(LBS_CNT_TABLE_REFUSED, 1, "a BvN table without entries");
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_TABLE_REFUSED, 32'h1 << LBS_IRQ_TABLE_REFUSED);
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'((new_epoch + 5) % 16) << LBS_SWITCH_CFG_EPOCH_LSB) |
              32'(LBS_BVN_MAX_FRAME),
              1);
    refused++;
    reg_write(LBS_REG_SWITCH_CFG, (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len);
    reg_write(LBS_REG_TABLE0_CFG, 32'h0);
    reg_check(LBS_REG_TABLE_CAUSE, 32'h0);
    counter_check(LBS_CNT_WRITE_REFUSED, refused, "long frames without a checked BvN table");
    wait_cycles(20 * new_len);
    traffic_on = 0;
    check_service(cold_epoch, expected_old, from, to, frame_len, 0);
    check_service(new_epoch, expected_new, switch_slot, slot_of(cyc()) - L_SLOTS - N - 1, new_len,
                  switch_slot);
    traffic_gap_max = 24;
    traffic_len_min = 6;
    traffic_len_max = 700;
    drain(3000, 40000);
    read_counters(1);
    account(-1, 1, 0, "tables");
    if (counters[1][LBS_CNT_TABLE_MISS] != 0) fail("counter", "TABLE_MISS with a ready table");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Epoch switches with packets cut across them
  // ---------------------------------------------------------------------------------------------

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

  // Datapath reset alone, with ingress traffic offered
  task automatic test_dp_alone();
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] irq_status;
    int unsigned hold;
    longint unsigned refused;
    longint fall_at;
    longint from;
    longint snapshot;
    longint early;
    int unsigned errors_kept[$];
    int unsigned waiting_id;
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    irq_enable = (1 << LBS_IRQ_IN_SERVICE) | (1 << LBS_IRQ_TAIL_DROP);
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    load_table(1, frame_len, (cold_epoch + 1) % 16, 1);
    cold_start(1);
    full_from = cyc() + 2;
    queue_packet(N + rng.below(32 - N), 0, 64);
    run_traffic(1500);
    reg_check(LBS_REG_IRQ_STATUS, irq_enable, irq_enable);
    irq_expect = 1;
    irq_expect_from = cyc();
    traffic_on = 1;
    wait_cycles(rng.range(400, 900));
    reg_read(LBS_REG_IRQ_STATUS, irq_status);
    read_counters(0);
    for (int n = 0; n < LBS_NUM_REGS; n++) begin
      if (LBS_REG_KINDS[n] == 1) reg_check(LBS_REG_ADDRS[n], shadow[n]);
    end

    // The packet on the port stays on offer, and those not yet offered are given up. With
    // first_access the port is idle at the fall, so that the first beat after the reset is the
    // first beat of a packet.
    hold = rng.range(hold_min, hold_max);
    wait_cycles(rng.below(8));
    if (first_access) begin
      traffic_on = 0;
      while (send_queue.size() != 0 || ingress_busy) @(posedge clk);
    end
    dp_reset_assert();
    fall_at = dp_fall;
    traffic_on = 0;
    send_queue.delete();
    quiet_from = dp_fall + ISOLATED_AFTER;
    quiet_to = FOREVER;
    sos_quiet_from = FOREVER;
    full_to = dp_fall - 1;
    release_done = 0;
    $display("datapath reset from cycle %0d for %0d cycles", dp_fall, hold);
    fork
      begin
        wait_until(fall_at + hold - 1);
        dp_reset_release();
        sos_quiet_from = dp_rise + 3;
        release_done   = 1;
      end
    join_none

    // Register access during the reset
    wait_until(fall_at + ISOLATED_AFTER);
    waiting_id = next_id;
    if (first_access) queue_packet(node_id, rng.below(8), pick_length(64, 700));
    apb.timeout_cycles = 16;
    refused = counters[0][LBS_CNT_WRITE_REFUSED];
    read_node_status(status);
    if (hold >= 24) begin
      reg_write(LBS_REG_FENCE_SET, 32'h1 << ((node_id + 1) % N), 1);
      reg_write(LBS_REG_VOQ_FLUSH, node_id, 1);
      reg_write(LBS_REG_FENCE_CLEAR, 32'h1 << ((node_id + 2) % N), 1);
      refused += 3;
    end
    value = rng.next();
    reg_write(LBS_REG_THRESH6, value);
    reg_check(LBS_REG_THRESH6, value, 32'hffff);
    reg_check(LBS_REG_FENCE_VEC, 32'h0);
    while (!release_done) read_node_status(status);

    // First command after INIT_DONE. With first_access the commands go back to back from the
    // release on, and every one checked in a cycle at or after the first one with s_axis_tready
    // high must be taken.
    if (first_access) begin
      logic [31:0] unused;
      logic slverr;
      do begin
        apb_access(1, LBS_REG_VOQ_FLUSH, (node_id + 1) % N, 4'hf, unused, slverr);
        if (slverr === 1'b1) refused++;
        if (slverr !== 1'b0 && dp_first_high[0] >= 0 && apb_setup_cycle >= dp_first_high[0]) begin
          fail("first_command", $sformatf(
               "VOQ_FLUSH refused with its setup in cycle %0d, s_axis_tready high from %0d",
               apb_setup_cycle,
               dp_first_high[0]
               ));
        end
        if (cyc() > dp_rise + LIFT_MAX + INIT_LIMIT + 64) begin
          fail("first_command", "VOQ_FLUSH still refused after the initialization");
          break;
        end
      end while (slverr !== 1'b0);
      $display(
          "first flush command taken with its setup in cycle %0d, s_axis_tready first high in %0d",
          apb_setup_cycle, dp_first_high[0]);
    end
    wait_init_done(INIT_LIMIT + 200);
    if (!first_access) reg_write(LBS_REG_VOQ_FLUSH, (node_id + 1) % N);
    apb.timeout_cycles = 1000;
    $display("datapath released in cycle %0d, INIT_DONE seen in cycle %0d, tready first in %0d",
             dp_rise, dp_init_seen, dp_first_high[0]);
    while (ingress_busy) @(posedge clk);
    wait_cycles(2 * flush_timeout + 16);

    // Kept over the reset
    snapshot = cyc();
    read_counters(1);
    shadow[reg_index(LBS_REG_CTRL)] = 1 << LBS_CTRL_ENABLE_LSB;
    for (int n = 0; n < LBS_NUM_REGS; n++) begin
      if (LBS_REG_KINDS[n] == 1) reg_check(LBS_REG_ADDRS[n], shadow[n]);
    end
    reg_check(LBS_REG_IRQ_STATUS,
              irq_status | (refused != counters[0][LBS_CNT_WRITE_REFUSED] ?
                                                (32'h1 << LBS_IRQ_WRITE_REFUSED) : 32'h0),
              ~(32'h1 << LBS_IRQ_LOCK_LOST));
    read_node_status(status);
    if (status[1:0] != 0 || status[LBS_NODE_STATUS_TX_ENABLE_LSB] ||
        status[LBS_NODE_STATUS_INPUT_ENABLE_LSB] || !status[LBS_NODE_STATUS_INIT_DONE_LSB]) begin
      fail("node_status", $sformatf("NODE_STATUS %h after the datapath reset", status));
    end
    reg_check(LBS_REG_PEER_JOINING, ((32'h1 << N) - 1) & ~(32'h1 << node_id), ~(32'h1 << node_id));
    reg_check(LBS_REG_PEER_DOWN, 32'h0, ~(32'h1 << node_id));
    reg_check(LBS_REG_PEER_UP, 32'h0, ~(32'h1 << node_id));
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      if (counters[1][n] < counters[0][n]) begin
        fail("counter_kept", $sformatf(
             "counter %0d went from %0d to %0d over the datapath reset",
             n,
             counters[0][n],
             counters[1][n]
             ));
      end
    end
    if (counters[1][LBS_CNT_WRITE_REFUSED] != refused) begin
      fail("counter_kept", $sformatf(
           "WRITE_REFUSED %0d, expected %0d", counters[1][LBS_CNT_WRITE_REFUSED], refused));
    end
    wait_cycles(2 * (4 * N + fab_lambda + 8));
    read_counters(2);
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      if (counters[2][n] != counters[1][n]) begin
        fail("counter_frozen", $sformatf(
             "counter %0d moved from %0d to %0d on a silent node", n, counters[1][n], counters[2][n]
             ));
      end
    end

    // Table 0 served exactly after the return
    cold_start(1);
    full_from = cyc() + 2;
    full_to   = FOREVER;
    wait_input_enable();

    // Two frames for the backlog to build, and at least 2N slots, which frames of N slots need
    from = slot_of(cyc()) + 2 * frame_len + (frame_len < 2 * N ? 2 * N : 0);
    traffic_gap_max = 0;
    traffic_len_min = 240;
    traffic_len_max = 1000;
    run_traffic(80 * frame_len);
    check_service(cold_epoch, self_entries(0, frame_len), from, slot_of(cyc()) - L_SLOTS - N - 1,
                  frame_len, 0);
    traffic_gap_max = 24;
    traffic_len_min = 6;
    traffic_len_max = 700;
    run_traffic(1500);
    drain(3000, 40000);
    read_counters(3);

    // The packet offered through the reset is taken in the first cycle the port is ready
    if (first_access) begin
      longint key;
      key = longint'(waiting_id) * 256;
      if (!npkt_of.exists(key)) begin
        fail("first_beat", $sformatf(
             "packet %0d offered through the reset was never taken", waiting_id));
      end else if (npkts[npkt_of[key]].first_cycle != dp_first_high[0] ||
                   !npkts[npkt_of[key]].delivered) begin
        fail("first_beat", $sformatf(
             "packet %0d taken in cycle %0d with s_axis_tready first high in %0d, delivered %0b",
             waiting_id,
             npkts[npkt_of[key]].first_cycle,
             dp_first_high[0],
             npkts[npkt_of[key]].delivered
             ));
      end
    end

    // Packets taken between the reset and the first snapshot were all accepted
    early = 0;
    foreach (npkts[n]) begin
      if (npkts[n].era == era_of(cyc()) && npkts[n].first_cycle < snapshot) early++;
    end
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) counters[4][n] = counters[2][n];
    counters[4][LBS_CNT_PKT_ACCEPTED] -= early;
    account(4, 3, dp_rise, "after the datapath reset");
    if (counters[3][LBS_CNT_IN_SERVICE] != counters[2][LBS_CNT_IN_SERVICE] + 1) begin
      fail("counter", "IN_SERVICE did not count the return to service");
    end
    errors_kept = '{
        LBS_CNT_CRC_ERR_S1,
        LBS_CNT_CRC_ERR_S2,
        LBS_CNT_STAMP_ERR,
        LBS_CNT_EPOCH_ERR,
        LBS_CNT_DST_ERR,
        LBS_CNT_CONFLICT,
        LBS_CNT_GAP,
        LBS_CNT_LOST_CELLS,
        LBS_CNT_LOST_PKTS,
        LBS_CNT_PURGED,
        LBS_CNT_NOT_IN_SERVICE,
        LBS_CNT_MISALIGN,
        LBS_CNT_LEAKED,
        LBS_CNT_CBUF_DED,
        LBS_CNT_LINK_DED,
        LBS_CNT_FREE_DED,
        LBS_CNT_MID_DED,
        LBS_CNT_CTX_DED,
        LBS_CNT_EGRESS_DED
    };
    foreach (errors_kept[n]) begin
      if (counters[3][errors_kept[n]] != counters[2][errors_kept[n]]) begin
        fail("counter_after_reset", $sformatf(
             "error counter %0d went from %0d to %0d",
             errors_kept[n],
             counters[2][errors_kept[n]],
             counters[3][errors_kept[n]]
             ));
      end
    end
  endtask

  // Register reset alone in mid-traffic
  task automatic test_reg_alone();
    logic [31:0] value;
    logic [31:0] data;
    logic slverr;
    logic [31:0] status;
    int unsigned hold;
    longint fall_at;
    longint lift;
    longint beats_at_isolation;
    longint delivered_unlocked;
    longint counted;
    longint sent_early;
    longint sent_late;
    longint taken_early;
    longint taken_late;
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    for (int c = 0; c < 8; c++) thresholds[c] = 1000;
    irq_enable = (1 << LBS_IRQ_IN_SERVICE);
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    cold_start(1);
    full_from = cyc() + 2;
    irq_expect = 1;
    irq_expect_from = cyc();
    traffic_gap_max = 8;
    traffic_len_max = 500;
    run_traffic(1500);

    // Egress held back so that packets wait in its buffer over the reset
    traffic_on = 1;
    sink_stall_until = cyc() + 100_000;
    wait_cycles(rng.range(300, 500));
    read_counters(0);
    if (counters[0][LBS_CNT_DROP_THRESH] + counters[0][LBS_CNT_DROP_RESERVE] +
        counters[0][LBS_CNT_LOST_PKTS] + counters[0][LBS_CNT_PURGED] != 0) begin
      fail("tb", "packets lost before the register reset");
    end

    // The reset, with a read issued around the fall and a write waiting through it
    hold = rng.range(hold_min, hold_max);
    fall_at = cyc() + 8;
    release_done = 0;
    fork
      begin
        wait_until(fall_at - 1);
        reg_reset_assert();
        irq_expect = -1;
        wait_until(fall_at + ISOLATED_AFTER);
        beats_at_isolation = ingress_beats;
        wait_until(fall_at + hold - 1);
        reg_reset_release();
        full_to = reg_rise + LIFT_MIN - 1;
        sos_quiet_from = 0;
        quiet_from = reg_rise + LIFT_MAX + 4;
        quiet_to = FOREVER;
        tx_words_from = reg_rise + LIFT_MAX + 1;
        irq_expect = 0;
        irq_expect_from = reg_rise + 3;
        wait_until(reg_rise + LIFT_MIN - 1);
        if (hold > 16 && ingress_beats == beats_at_isolation) begin
          fail("ingress_stopped", "no ingress beat taken during the register reset");
        end
        release_done = 1;
      end
    join_none
    wait_until(fall_at - 3 + rng.below(7));
    apb_access(0, LBS_REG_ID, 32'h0, 4'h0, data, slverr);
    if (slverr !== 1'b0 || data !== LBS_RST_ID) fail("apb_across_reset", "ID read failed");
    if (apb_done_cycle >= fall_at + ISOLATED_AFTER &&
        (apb_done_cycle < reg_rise + LIFT_MIN ||
         apb_done_cycle > reg_rise + LIFT_MAX + FIRST_READY_SLACK)) begin
      fail("first_access", $sformatf(
           "read waiting through the reset completed in cycle %0d", apb_done_cycle));
    end
    if (apb_done_cycle < fall_at + ISOLATED_AFTER) wait_until(fall_at + ISOLATED_AFTER);
    value = 32'(rng.range(2000, 4000));
    reg_write(LBS_REG_THRESH3, value);
    while (!release_done) @(posedge clk);
    $display("register reset from cycle %0d to %0d; write waiting through it done in cycle %0d",
             reg_fall, reg_rise, apb_done_cycle);
    if (apb_done_cycle < reg_rise + LIFT_MIN ||
        apb_done_cycle > reg_rise + LIFT_MAX + FIRST_READY_SLACK + 4) begin
      fail("first_access", $sformatf("write completed in cycle %0d", apb_done_cycle));
    end
    lift = reg_rise + LIFT_MAX;
    sink_stall_until = lift + 40;
    reg_check(LBS_REG_THRESH3, value, 32'hffff);

    // Reset values, with the node unlocked and silent
    for (int n = 0; n < LBS_NUM_REGS; n++) begin
      if (LBS_REG_KINDS[n] == 1) reg_check(LBS_REG_ADDRS[n], shadow[n]);
    end
    wait_cycles(200);
    traffic_on = 0;
    while (send_queue.size() != 0 || ingress_busy) @(posedge clk);
    wait_cycles(2 * 256 + 64);
    read_node_status(status);
    if (status[1:0] != 0 || !status[LBS_NODE_STATUS_INIT_DONE_LSB]) begin
      fail("node_status", $sformatf("NODE_STATUS %h after the register reset", status));
    end
    read_counters(1);
    delivered_unlocked = 0;
    sent_early = 0;
    sent_late = 0;
    taken_early = 0;
    taken_late = 0;
    foreach (npkts[n]) begin
      if (npkts[n].delivered && npkts[n].delivered_cycle > lift + 8) delivered_unlocked++;
      if (npkts[n].delivered && npkts[n].delivered_cycle >= reg_rise + LIFT_MIN - 1) sent_early++;
      if (npkts[n].delivered && npkts[n].delivered_cycle > lift + 1) sent_late++;
      if (npkts[n].last_cycle >= reg_rise + LIFT_MIN - 1 - COUNT_LAG) taken_early++;
      if (npkts[n].first_cycle > lift + 1) taken_late++;
    end
    $display("%0d packets delivered while unlocked", delivered_unlocked);
    if (delivered_unlocked == 0) fail("egress_stopped", "egress did not drain after the reset");
    if (counters[1][LBS_CNT_PKT_SENT] < sent_late || counters[1][LBS_CNT_PKT_SENT] > sent_early)
    begin
      fail("counter", $sformatf(
           "PKT_SENT %0d, %0d to %0d packets delivered after the lift",
           counters[1][LBS_CNT_PKT_SENT],
           sent_late,
           sent_early
           ));
    end
    counted = counters[1][LBS_CNT_PKT_ACCEPTED] + counters[1][LBS_CNT_DROP_THRESH] +
        counters[1][LBS_CNT_DROP_RESERVE] + counters[1][LBS_CNT_MALFORMED];
    if (counted < taken_late || counted > taken_early) begin
      fail("counter", $sformatf(
           "%0d packets counted at ingress, %0d to %0d taken after the lift",
           counted,
           taken_late,
           taken_early
           ));
    end
    counted = counters[1][LBS_CNT_STATUS_SENT] + counters[1][LBS_CNT_DATA_SENT] +
        counters[1][LBS_CNT_MID_SENT];
    if (counted > tx_words_after + 4) begin
      fail("counter", $sformatf(
           "%0d words counted after the lift, %0d seen", counted, tx_words_after));
    end
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      if ((n == LBS_CNT_IN_SERVICE || n == LBS_CNT_EPOCH_SWITCH || n == LBS_CNT_PEER_UP ||
           n == LBS_CNT_PEER_DOWN || n == LBS_CNT_WRITE_REFUSED || n == LBS_CNT_CRC_ERR_S1 ||
           n == LBS_CNT_CRC_ERR_S2 || n == LBS_CNT_CONFLICT || n == LBS_CNT_TABLE_MISS ||
           n == LBS_CNT_SWITCH_SKIPPED || n == LBS_CNT_MISALIGN) && counters[1][n] != 0) begin
        fail("counter", $sformatf(
             "counter %0d reads %0d after the register reset", n, counters[1][n]));
      end
    end
    for (int n = 0; n < LBS_NUM_COUNTERS; n++) begin
      if (counters[1][n] != 0) $display("  after the lift, counter %0d: %0d", n, counters[1][n]);
    end
    if (counters[1][LBS_CNT_LOCK_LOST] != 1) begin
      fail("counter", $sformatf(
           "LOCK_LOST %0d: leaving service at the lift counts once", counters[1][LBS_CNT_LOCK_LOST]
           ));
    end
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_LOCK_LOST, 32'h1 << LBS_IRQ_LOCK_LOST);

    // Programmed again, it rejoins and the kept packets come out
    irq_expect = -1;
    for (int c = 0; c < 8; c++) thresholds[c] = 1000;
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    cold_start(0);
    run_traffic(1500);
    drain(4000, 60000);
    read_counters(2);
    baseline_losses(reg_rise + LIFT_MIN - 2, reg_rise + LIFT_MAX + 4 + 2 * fab_lambda,
                    uncounted_choices);
    $display("packets the baselines leave uncounted: %p", uncounted_choices);
    account(-1, 2, 0, "after the register reset", 1);
  endtask

  // Traffic to the node itself with no gap, so that its queues stay backlogged
  task automatic backlog(int unsigned length_min, int unsigned length_max);
    traffic_gap_max = 0;
    traffic_len_min = length_min;
    traffic_len_max = length_max;
    traffic_on = 1;
  endtask

  // A table whose one valid entry is the node's own first position, marked ready
  task automatic self_only_table(int table_index, int unsigned length, int unsigned epoch);
    for (int p = 0; p < length; p++) begin
      reg_write((table_index == 0 ? LBS_TABLE0_BASE : LBS_TABLE1_BASE) + 16'(4 * p),
                p == (N - node_id) % N ? (1 << LBS_TABLE_VALID_LSB) | node_id : 32'h0);
    end
    reg_write(table_index == 0 ? LBS_REG_TABLE0_CFG : LBS_REG_TABLE1_CFG,
              (32'h1 << LBS_TABLE0_CFG_READY_LSB) | epoch);
  endtask

  // A switch four frames ahead, waited for
  task automatic switch_and_wait(int unsigned epoch, int unsigned length);
    logic [31:0] value;
    longint frame;
    reg_read(LBS_REG_FRAME, value);
    frame = longint'(value) + 4;
    reg_write(LBS_REG_SWITCH_FRAME, 32'(frame));
    reg_write(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | length);
    do reg_read(LBS_REG_FRAME, value); while (longint'(value) < frame + 1);
  endtask

  // Power-on, programming and a cold start as master with the input role on
  task automatic bring_up(int unsigned threshold);
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    for (int c = 0; c < 8; c++) thresholds[c] = threshold;
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    cold_start(1);
    wait_input_enable();
  endtask

  // Default traffic settings again, everything drained and the account closed
  task automatic drain_and_account(string where);
    traffic_on = 0;
    traffic_gap_max = 24;
    traffic_len_min = 6;
    traffic_len_max = 700;
    drain(3000, 40000);
    read_counters(1);
    account(-1, 1, 0, where);
  endtask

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

  // FENCE_SET and FENCE_CLEAR with every bit set: the bit of the node itself is ignored, so it
  // stays up and keeps serving its own entries while every other peer is down
  task automatic test_own_fence();
    logic [31:0] others;
    int unsigned expected;
    longint from;
    longint to;
    bring_up(24);
    full_from = cyc() + 2;
    expected = self_entries(0, frame_len);
    others = ((N == 32) ? 32'hffff_ffff : ((32'h1 << N) - 1)) & ~(32'h1 << node_id);
    backlog(240, 1000);
    wait_cycles(4 * frame_len);

    // Every peer fenced, the node itself included in the write
    full_to  = cyc();
    sos_from = cyc();
    reg_write(LBS_REG_FENCE_SET, 32'hffff_ffff);
    exp_fence = others;
    fence_settle = apb_done_cycle + FENCE_SETTLE;
    wait_cycles(8);
    reg_check(LBS_REG_PEER_UP, 32'h1 << node_id);
    reg_check(LBS_REG_PEER_DOWN, others);
    reg_check(LBS_REG_PEER_JOINING, 32'h0);
    reg_check(LBS_REG_FENCE_VEC, others);
    from = slot_of(cyc()) + 2;
    wait_cycles(16 * frame_len);
    to = slot_of(cyc()) - L_SLOTS - N - 1;

    // Every fence cleared
    reg_write(LBS_REG_FENCE_CLEAR, 32'hffff_ffff);
    exp_fence = 32'h0;
    fence_settle = apb_done_cycle + FENCE_SETTLE;
    wait_cycles(8);
    reg_check(LBS_REG_PEER_UP, 32'h1 << node_id);
    reg_check(LBS_REG_PEER_DOWN, 32'h0);
    reg_check(LBS_REG_PEER_JOINING, others);
    reg_check(LBS_REG_FENCE_VEC, 32'h0);
    sos_to = cyc();
    full_from = cyc() + 8;
    full_to = FOREVER;
    wait_cycles(4 * frame_len);
    traffic_on = 0;
    check_service(cold_epoch, expected, from, to, frame_len, 0);
    drain_and_account("own_fence");
  endtask

  // Packets that break the ingress rules among good ones, with MAX_PKT set (0 for the build's
  // largest packet): longer than MAX_PKT or with a broken tkeep in a later beat, each aborted and
  // discarded at the output, or with a broken first beat, dropped whole. The good packets around
  // them are delivered whole and in order.
  task automatic test_aborts();
    int unsigned max_pkt;
    int unsigned limit;
    int unsigned count;
    int unsigned oversize;
    int unsigned broken_later;
    int unsigned broken_first;
    max_pkt = 400 + rng.below(1200);
    void'($value$plusargs("max_pkt=%d", max_pkt));
    limit = (max_pkt == 0 || max_pkt > CFG.max_packet) ? CFG.max_packet : max_pkt;
    count = 400;
    irq_enable = 1 << LBS_IRQ_TAIL_DROP;
    bring_up(1000);
    reg_write(LBS_REG_MAX_PKT, max_pkt);
    reg_check(LBS_REG_IRQ_STATUS, 32'h0, 32'h1 << LBS_IRQ_TAIL_DROP);

    oversize = 0;
    broken_later = 0;
    broken_first = 0;
    for (int n = 0; n < count; n++) begin
      int unsigned id;
      int unsigned kind;
      int unsigned length;
      int unsigned beats;
      kind = rng.below(100);
      if (kind < 15) begin
        length = limit + 1 + rng.below(400);
        if (rng.percent(30)) length = limit + 1;
      end else if (kind < 25 && limit > 3 * BEAT) begin
        length = 3 * BEAT + 1 + rng.below(limit - 3 * BEAT);
      end else if (kind < 30) begin
        length = BEAT + 1 + rng.below(3 * BEAT);
      end else begin
        length = rng.range(6, limit);
        if (rng.percent(10)) length = limit;
      end
      if (length % BEAT != 0 && length % BEAT < 6) length += 6 - length % BEAT;
      id = new_packet(node_id, rng.below(8), length);
      beats = (length + BEAT - 1) / BEAT;
      if (length > limit) begin
        offers[id].refused = 1;
        oversize++;
      end else if (kind >= 15 && kind < 25 && limit > 3 * BEAT) begin
        offers[id].broken_beat = 1 + rng.below(beats - 2);
        offers[id].refused = 1;
        broken_later++;
      end else if (kind >= 25 && kind < 30) begin
        offers[id].broken_beat = 0;
        offers[id].refused = 1;
        broken_first++;
      end
      send_queue.push_back(id);
      while (send_queue.size() > 1) @(posedge clk);

      // Paced to the node's own entries, so that no packet meets a full queue
      wait_cycles((length / LBS_PAYLOAD_BYTES + 2) * 2 * frame_len / self_entries(0, frame_len
                  ) + rng.below(16));
    end
    drain(3000, 40000);
    $display(
        "MAX_PKT %0d (limit %0d): %0d packets, %0d too long, %0d broken later, %0d broken first",
        max_pkt, limit, count, oversize, broken_later, broken_first);
    read_counters(1);
    if (counters[1][LBS_CNT_DROP_THRESH] + counters[1][LBS_CNT_DROP_RESERVE] != 0) begin
      fail("tb", "tail drops in a test that counts aborts exactly");
    end
    counter_check(LBS_CNT_OVERSIZE, oversize + broken_later, "packets aborted after acceptance");
    counter_check(LBS_CNT_ABORTED, oversize + broken_later, "aborted packets at the output");
    counter_check(LBS_CNT_MALFORMED, broken_first, "packets with a broken first beat");
    account(-1, 1, 0, "aborts");
    if (irq !== 1'(oversize + broken_later + broken_first != 0))
      fail("irq", "irq does not follow TAIL_DROP");
    reg_check(LBS_REG_IRQ_STATUS,
              32'(oversize + broken_later + broken_first != 0) << LBS_IRQ_TAIL_DROP,
              32'h1 << LBS_IRQ_TAIL_DROP);
  endtask

  // CTRL.ENABLE cleared in service: the node is unlocked and silent from the third cycle after
  // the access, counts one loss of lock, and its transmit counters then match every word seen on
  // the port. Enabled again as master, it comes back and what it held is delivered or counted.
  task automatic test_enable_off();
    logic [31:0] status;
    longint off_at;
    irq_enable = 1 << LBS_IRQ_LOCK_LOST;
    bring_up(1000);
    full_from = cyc() + 2;
    irq_expect = 0;
    irq_expect_from = cyc();
    traffic_gap_max = 8;
    traffic_len_max = 500;
    run_traffic(1500 + rng.below(500));

    // Disabled with traffic still offered
    traffic_on = 1;
    full_to = cyc();
    reg_write(LBS_REG_CTRL, 32'h0);
    off_at = apb_done_cycle;
    quiet_from = off_at + 3;
    $display("CTRL.ENABLE cleared by the access ending in cycle %0d, setup in cycle %0d", off_at,
             apb_setup_cycle);
    quiet_to = FOREVER;
    irq_expect = 1;
    irq_expect_from = off_at + 8;
    wait_cycles(200);
    traffic_on = 0;
    read_node_status(status);
    if (status[1:0] != 0)
      fail("node_status", $sformatf("NODE_STATUS %h with ENABLE clear", status));
    counter_check(LBS_CNT_LOCK_LOST, 1, "CTRL.ENABLE cleared in service");
    counter_check(LBS_CNT_IN_SERVICE, 1, "one entry into service");
    counter_check(LBS_CNT_STATUS_SENT, tx_status_count, "status cells on the port");
    counter_check(LBS_CNT_DATA_SENT, tx_s1_count, "first-stage cells on the port");
    counter_check(LBS_CNT_MID_SENT, tx_s2_count, "second-stage cells on the port");
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_LOCK_LOST, 32'h1 << LBS_IRQ_LOCK_LOST);
    reg_write(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_LOCK_LOST);
    irq_expect = 0;
    irq_expect_from = apb_done_cycle + 2;

    // Back as master
    cold_start(0);
    full_from = cyc() + 2;
    full_to   = FOREVER;
    run_traffic(1500);
    drain(4000, 60000);
    read_counters(1);
    account(-1, 1, 0, "enable_off");
    if (counters[1][LBS_CNT_IN_SERVICE] != 2)
      fail("counter", "IN_SERVICE is not 2 after the return");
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

  // Byte strobes on command registers: ignored on the write-only ones, so a command with its
  // byte disabled still acts, and honoured on SWITCH_CFG, where only a write with byte 3 enabled
  // and ARMED set is an arm. An arm of byte 3 alone uses the length and epoch stored before.
  task automatic test_strobes();
    logic [31:0] value;
    logic [31:0] unused;
    logic slverr;
    longint unsigned status_sent;
    longint unsigned flushed;
    int unsigned peer;
    int unsigned new_len;
    int unsigned new_epoch;
    longint switch_frame;
    bring_up(24);

    // COUNTER_CLEAR with no byte enabled, before any packet
    read_counter(LBS_CNT_STATUS_SENT, status_sent);
    apb_access(1, LBS_REG_COUNTER_CLEAR, 32'h1, 4'h0, unused, slverr);
    read_counter(LBS_CNT_STATUS_SENT, status_sent);
    if (slverr !== 1'b0 || status_sent > 16) begin
      fail("strobe", $sformatf("COUNTER_CLEAR without strobes: STATUS_SENT %0d", status_sent));
    end

    backlog(200, 900);
    wait_cycles(600);

    // FENCE_SET and FENCE_CLEAR with the peer's byte disabled
    peer = (node_id + 1) % N;
    full_to = cyc();
    apb_access(1, LBS_REG_FENCE_SET, 32'h1 << peer, 4'b1110, unused, slverr);
    exp_fence = 32'h1 << peer;
    fence_settle = apb_done_cycle + FENCE_SETTLE;
    wait_cycles(8);
    reg_check(LBS_REG_PEER_DOWN, 32'h1 << peer, ~(32'h1 << node_id));
    apb_access(1, LBS_REG_FENCE_CLEAR, 32'h1 << peer, 4'h0, unused, slverr);
    exp_fence = 32'h0;
    fence_settle = apb_done_cycle + FENCE_SETTLE;
    wait_cycles(8);
    reg_check(LBS_REG_PEER_DOWN, 32'h0, ~(32'h1 << node_id));
    reg_check(LBS_REG_PEER_JOINING, 32'h1 << peer, 32'h1 << peer);
    full_from = cyc() + 8;
    full_to   = FOREVER;

    // VOQ_FLUSH with no byte enabled, under a backlog
    for (int c = 0; c < 8; c++) flow_flushed[c] = 1;
    apb_access(1, LBS_REG_VOQ_FLUSH, node_id, 4'h0, unused, slverr);
    wait_cycles(200);
    read_counter(LBS_CNT_FLUSHED, flushed);
    if (slverr !== 1'b0 || flushed == 0) begin
      fail("strobe", $sformatf("VOQ_FLUSH without strobes removed %0d cells", flushed));
    end

    // SWITCH_CFG: ARMED set without byte 3 only stores, then byte 3 alone arms
    new_len   = 2 * frame_len <= CFG.max_frame ? 2 * frame_len : frame_len;
    new_epoch = (cold_epoch + 7) % 16;
    load_table(1, new_len, new_epoch, 1);
    reg_read(LBS_REG_FRAME, value);
    switch_frame = longint'(value) + 5;
    reg_write(LBS_REG_SWITCH_FRAME, 32'(switch_frame));
    apb_access(1, LBS_REG_SWITCH_CFG,
               32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len, 4'b0111,
               unused, slverr);
    if (slverr !== 1'b0) fail("strobe", "SWITCH_CFG write without byte 3 refused");
    reg_check(LBS_REG_SWITCH_CFG, (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len);
    apb_access(1, LBS_REG_SWITCH_CFG, 32'h8000_0000, 4'b1000, unused, slverr);
    if (slverr !== 1'b0) fail("strobe", "arm by byte 3 alone refused");
    wait_cycles(8);
    reg_check(LBS_REG_SWITCH_CFG,
              32'h8000_0000 | (32'(new_epoch) << LBS_SWITCH_CFG_EPOCH_LSB) | new_len);
    do reg_read(LBS_REG_FRAME, value); while (longint'(value) < switch_frame + 1);
    reg_check(LBS_REG_TABLE_STATUS,
              (32'(new_len) << LBS_TABLE_STATUS_FRAME_LEN_LSB) |
              (32'(new_epoch) << LBS_TABLE_STATUS_EPOCH_LSB) |
              (32'h1 << LBS_TABLE_STATUS_ACTIVE_VALID_LSB) | 32'h1);
    counter_check(LBS_CNT_EPOCH_SWITCH, 1, "arm by byte 3 alone");
    counter_check(LBS_CNT_WRITE_REFUSED, 0, "no write refused");
    wait_cycles(4 * new_len);

    traffic_on = 0;
    while (send_queue.size() != 0 || ingress_busy) @(posedge clk);
    wait_cycles(100);
    for (int c = 0; c < C; c++) queue_packet(node_id, c, 300);
    traffic_len_min = 6;
    traffic_len_max = 700;
    drain(3000, 40000);
    read_counters(1);
    uncounted_choices.delete();
    for (int n = 0; n <= C; n++) uncounted_choices.push_back(-n);
    account(-1, 1, 0, "strobes", 1, 1);
  endtask

  // Egress stalled long enough under a backlog that its buffer overflows. Packets that find no
  // room are dropped whole and counted once, every packet that leaves is whole, and the buffer
  // is free again once drained.
  task automatic test_egress_overflow();
    int unsigned stall;
    longint unsigned dropped;
    stall = 9000;
    void'($value$plusargs("stall=%d", stall));
    irq_enable = 1 << LBS_IRQ_EGRESS_OVERFLOW;
    bring_up(1000);
    backlog(100, 1500);
    sink_stall_until = cyc() + stall;
    wait_cycles(stall);
    read_counter(LBS_CNT_OVERFLOW_DROP, dropped);
    $display("%0d packets dropped at egress after a stall of %0d cycles", dropped, stall);
    if (dropped == 0) fail("overflow", "the stall filled no egress buffer");
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_EGRESS_OVERFLOW,
              32'h1 << LBS_IRQ_EGRESS_OVERFLOW);
    if (irq !== 1'b1) fail("irq", "irq low with EGRESS_OVERFLOW pending and enabled");
    traffic_on = 0;
    traffic_gap_max = 24;
    traffic_len_min = 6;
    traffic_len_max = 700;
    drain(3000, 60000);
    read_counters(1);
    account(-1, 1, 0, "egress_overflow");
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

  // CTRL.ENABLE cleared while the node is syncing as master: it is unlocked and silent like when
  // it leaves service, counts one loss of lock, and a second clear while unlocked counts nothing.
  // Enabled again it comes up as master with the reset flag still set.
  task automatic test_enable_syncing();
    logic [31:0] status;
    longint limit;
    longint off_at;
    wait_until(20);
    dp_reset_release();
    reg_reset_release();
    wait_init_done(INIT_LIMIT + 200);
    for (int c = 0; c < 8; c++) thresholds[c] = 1000;
    configure();
    load_table(0, frame_len, cold_epoch, 1);
    exp_reset_flag = 1;
    sync_first = -1;
    fab_marker = 1;
    fab_loop = 1;
    reg_write(LBS_REG_CTRL, (1 << LBS_CTRL_ENABLE_LSB) | (1 << LBS_CTRL_MASTER_LSB));
    quiet_to = apb_done_cycle;
    limit = cyc() + 2 * (6 * N + 2 * fab_lambda + 32) + INIT_LIMIT;
    while (sync_first < 0 && cyc() < limit) @(posedge clk);
    if (sync_first < 0) $fatal(1, "no syncing status cell by cycle %0d", limit);
    wait_cycles(2 * rng.below(N));
    read_node_status(status);
    if (status[1:0] != 1)
      fail("node_status", $sformatf("NODE_STATUS %h, expected syncing", status));

    // Cleared while syncing, then once more while unlocked
    reg_write(LBS_REG_CTRL, 32'h0);
    off_at = apb_done_cycle;
    quiet_from = off_at + 3;
    quiet_to = FOREVER;
    $display("CTRL.ENABLE cleared while syncing by the access ending in cycle %0d", off_at);
    wait_cycles(100);
    reg_write(LBS_REG_CTRL, 32'h0);
    wait_cycles(20);
    read_node_status(status);
    if (status[1:0] != 0)
      fail("node_status", $sformatf("NODE_STATUS %h with ENABLE clear", status));
    counter_check(LBS_CNT_LOCK_LOST, 1, "CTRL.ENABLE cleared while syncing, then while unlocked");
    counter_check(LBS_CNT_IN_SERVICE, 0, "never in service");

    // Back as master, the reset flag still set
    cold_start(1);
    wait_input_enable();
    full_from = cyc() + 2;
    traffic_gap_max = 8;
    traffic_len_max = 500;
    run_traffic(1500);
    drain_and_account("enable_syncing");
  endtask

  `include "tb_lbs_top_flush.svh"
  `include "tb_lbs_top_reset_rules.svh"
  `include "tb_lbs_top_egress_fill.svh"

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------

  longint unsigned watchdog_cycles = 200_000;
  initial begin
    void'($value$plusargs("watchdog=%d", watchdog_cycles));
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, watchdog_cycles);
  end

  initial begin
    // Both resets from time 0
    rst_n = 1'b0;
    preset_n = 1'b0;
    dp_fall = 0;
    reg_fall = 0;
    dp_isolations.push_back(ISOLATED_AFTER);
    dp_init_open = 1;
    clear_first_high();
    apb_if.psel = 1'b0;
    apb_if.penable = 1'b0;
    apb_if.pwrite = 1'b0;
    apb_if.paddr = '0;
    apb_if.pwdata = '0;
    apb_if.pstrb = '0;
    apb_if.pprot = '0;
    ingress_if.tvalid = 1'b0;
    ingress_if.tdata = '0;
    ingress_if.tkeep = '0;
    ingress_if.tlast = 1'b0;
    ingress_if.tuser = '0;
    egress_if.tready = 1'b0;

    if (!$value$plusargs("test=%s", test_name)) test_name = "power_on";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    void'($value$plusargs("lambda=%d", fab_lambda));
    void'($value$plusargs("frame=%d", frame_len));
    void'($value$plusargs("hold_min=%d", hold_min));
    void'($value$plusargs("hold_max=%d", hold_max));
    void'($value$plusargs("first_access=%d", first_access));
    rng = new(seed);
    traffic_rng = new(seed * 7 + 1);
    sink_rng = new(seed * 13 + 2);
    apb = new(apb_if, "apb");
    node_id = rng.below(N);
    cold_epoch = rng.below(16);
    void'($value$plusargs("node=%d", node_id));
    for (int c = 0; c < 8; c++) thresholds[c] = rng.range(64, 1000);
    shadow_reset();
    $display("test %s: %0d nodes, %0d classes, node %0d, T = %0d, lambda %0d, seed %0d", test_name,
             N, C, node_id, frame_len, fab_lambda, seed);
    objects_ready = 1;
    fork
      ingress_run();
      traffic_run();
    join_none

    case (test_name)
      "power_on": test_power_on();
      "reg_map": test_reg_map();
      "reg_commands": test_reg_commands();
      "tables": test_tables();
      "bvn_regs": test_bvn_regs();
      "straddle": test_straddle();
      "dp_alone": test_dp_alone();
      "reg_alone": test_reg_alone();
      "switch_skip": test_switch_skip();
      "own_fence": test_own_fence();
      "aborts": test_aborts();
      "enable_off": test_enable_off();
      "ready_clear": test_ready_clear();
      "switch_edge": test_switch_edge();
      "ready_edge": test_ready_edge();
      "flush_sweep": test_flush_sweep();
      "flush_split": test_flush_split();
      "flush_link_ded": test_flush_link_ded();
      "table_write_edge": test_table_write_edge();
      "strobes": test_strobes();
      "egress_overflow": test_egress_overflow();
      "switch_rewrite": test_switch_rewrite();
      "enable_syncing": test_enable_syncing();
      "sos_reset": test_sos_reset();
      "egress_fill": test_egress_fill();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    wait_cycles(10);
    check_sequences();
    $display("ports: %0d status, %0d first-stage and %0d second-stage words sent", tx_status_count,
             tx_s1_count, tx_s2_count);
    lbs_tb_log::summary();
    if (lbs_tb_log::errors == 0) $display("TEST PASSED %s", test_name);
    else $error("TEST FAILED %s with %0d errors", test_name, lbs_tb_log::errors);
    $finish;
  end

endmodule
