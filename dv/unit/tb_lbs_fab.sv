// Fabric-side loop: slot timer, transmit and receive units of N nodes on a behavioral cyclic core
`ifndef LBS_TB_CFG
`define LBS_TB_CFG LBS_CFG_N4
`endif

module tb_lbs_fab;
  import lbs_pkg::*;

  localparam lbs_cfg_t CFG = `LBS_TB_CFG;
  localparam int N = CFG.nodes;
  localparam int NB = $clog2(N);
  localparam int CLASSES = CFG.classes;
  localparam int L = 6;
  localparam int M = 1;
  localparam int LAMBDA = 1;
  localparam int H = L + N - 1 + LAMBDA + M;
  localparam int FRAME = (N > 8) ? 2 * N : 16;
  localparam int QUIET = 2 * N + LAMBDA + 4;
  localparam int WATCHDOG = 400000;

  typedef logic [LBS_CELL_W-1:0] word_t;
  typedef longint unsigned u64;

  // -------------------------------------------------------------------------------------------
  // Reference rules, written from the specification
  // -------------------------------------------------------------------------------------------

  function automatic int mod_n(longint v);
    return int'(((v % N) + N) % N);
  endfunction

  function automatic int offset_of(int k);
    return H + mod_n(k - H);
  endfunction

  bit [31:0] crc_table[256];

  function automatic bit [31:0] ref_crc(word_t w);
    bit [31:0] c;
    w[127:96] = '0;
    c = 32'hffff_ffff;
    for (int b = LBS_CELL_BYTES - 1; b >= 0; b--) c = (c << 8) ^ crc_table[c[31:24]^w[8*b+:8]];
    return ~c;
  endfunction

  function automatic word_t with_crc(word_t w);
    w[127:96] = ref_crc(w);
    return w;
  endfunction

  function automatic logic [LBS_PAYLOAD_W-1:0] payload_of(int node, int ptr);
    logic [LBS_PAYLOAD_W-1:0] p;
    for (int k = 0; k < LBS_PAYLOAD_W / 32; k++) p[32*k+:32] = {16'(ptr), 8'(node), 8'(k)};
    return p;
  endfunction

  // CIOQ request block that node n offers for its first-stage cell of slot s. A few are marked
  // not present, which receivers must pass over.
  localparam int BLOCK_W = $bits(lbs_cioq_block_t);
  localparam int BLOCK_LSB = 8 * LBS_CIOQ_PAYLOAD_BYTES;  // in the payload

  function automatic lbs_cioq_block_t block_of(int n, longint s);
    bit [63:0] h;
    bit [63:0] g;
    lbs_cioq_block_t b;
    h = (u64'(s) * 64'h9e37_79b9_7f4a_7c15) ^ (u64'(n + 1) * 64'hc2b2_ae3d_27d4_eb4f);
    g = (h ^ (h >> 29)) * 64'hbf58_476d_1ce4_e5b9;
    b.count = h;
    b.sig = g[15:0];
    b.missed = g[21:16];
    b.voter = g[22];
    b.present = (s % 11) != 3;
    return b;
  endfunction

  // Full slot from 12 low bits, the latest not after the reference slot
  function automatic longint full_slot(longint ref_slot, logic [11:0] low);
    return ref_slot - longint'((ref_slot[11:0] - low) & 12'hfff);
  endfunction

  // -------------------------------------------------------------------------------------------
  // Clock, resets and controls
  // -------------------------------------------------------------------------------------------

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                                                  rst_n           [N];
  lbs_ctrl_t                                             ctrl            [N];
  string                                                 test;
  int                                                    cold_len;
  longint                                                gc;
  int                                                    errors;

  // -------------------------------------------------------------------------------------------
  // Nodes
  // -------------------------------------------------------------------------------------------

  lbs_time_t                                             tm_raw          [N];
  lbs_time_t                                             tm              [N];
  lbs_time_t                                             tm_slipped      [N];
  bit                                                    slip            [N];
  lbs_timer_ev_t                                         timer_ev        [N];
  lbs_tx_ev_t                                            tx_ev           [N];
  lbs_rx_ev_t                                            rx_ev           [N];
  logic                                                  launch_valid    [N];
  lbs_launch_t                                           launch          [N];
  logic                                                  cbuf_req_valid  [N];
  lbs_cbuf_req_t                                         cbuf_req        [N];
  logic                                                  cbuf_rsp_valid  [N];
  lbs_cbuf_rsp_t                                         cbuf_rsp        [N];
  logic                                                  mid_rd_valid    [N];
  lbs_mid_rd_t                                           mid_rd          [N];
  logic                                                  mid_wr_valid    [N];
  lbs_mid_wr_t                                           mid_wr          [N];
  logic                                                  out_valid       [N];
  lbs_out_cell_t                                         out_cell        [N];
  logic                                                  rx_good_valid   [N];
  lbs_rx_good_t                                          rx_good         [N];
  logic                                                  purge_valid     [N];
  lbs_purge_t                                            purge           [N];
  logic                                                  misalign        [N];
  lbs_peer_state_e                                       peer_state      [N] [LBS_MAX_NODES];
  logic            [  LBS_MAX_NODES-1:0]                 fence_view      [N] [LBS_MAX_NODES];
  logic            [  LBS_MAX_NODES-1:0]                 fence_vec       [N];
  word_t                                                 tx_data         [N];
  logic                                                  tx_valid        [N];
  logic                                                  tx_sos          [N];
  word_t                                                 rx_data         [N];
  logic                                                  rx_valid        [N];
  logic                                                  rx_sos          [N];
  logic                                                  init_done       [N];
  logic                                                  flush_skip_valid[N];
  logic            [     LBS_NODE_W-1:0]                 flush_skip_dst  [N];
  logic            [LBS_MAX_CLASSES-1:0][ LBS_SEQ_W-1:0] flush_skip_cells[N];
  logic            [LBS_MAX_CLASSES-1:0][LBS_ENDS_W-1:0] flush_skip_ends [N];
  logic                                                  trunc_skip_valid[N];
  logic            [    LBS_QUEUE_W-1:0]                 trunc_skip_queue[N];
  logic            [      LBS_SEQ_W-1:0]                 trunc_skip_cells[N];
  logic            [     LBS_ENDS_W-1:0]                 trunc_skip_ends [N];
  logic                                                  flush_skip_ready[N];
  logic                                                  trunc_skip_ready[N];
  bit                                                    hold_launch     [N];
  lbs_bvn_sig_t                                          bvn_sig         [N];
  logic                                                  sig_stop        [N];
  lbs_cioq_tx_t                                          cioq_block      [N];
  logic                                                  cioq_on         [N];
  logic                                                  cioq_rx_valid   [N];
  lbs_cioq_rx_t                                          cioq_rx         [N];

  // Signature of each node's BvN table for each epoch, as the schedule table would report it. It
  // is set in the negative-edge process from the node's epoch of that cycle.
  bit                                                    bvn_on          [N];
  logic            [               31:0]                 sig_table       [N] [           16];

  for (genvar n = 0; n < N; n++) begin : g_node
    lbs_slot_timer #(
        .CFG(CFG)
    ) u_timer (
        .clk          (clk),
        .rst_n        (rst_n[n]),
        .ctrl         (ctrl[n]),
        .init_done    (init_done[n]),
        .fab_rx_sos   (rx_sos[n]),
        .rx_good_valid(rx_good_valid[n]),
        .rx_good      (rx_good[n]),
        .misalign     (misalign[n]),
        .slot_time    (tm_raw[n]),
        .ev           (timer_ev[n])
    );

    // A slot slip is injected on the time seen by the datapath
    lbs_slot_timer_step #(
        .CFG(CFG)
    ) u_slip (
        .cur         (tm_raw[n]),
        .step        ((NB + 1)'(1)),
        .switch_allow(1'b1),
        .next        (tm_slipped[n]),
        .skipped     ()
    );
    always_comb begin
      tm[n] = tm_raw[n];
      if (slip[n]) begin
        tm[n].slot    = tm_slipped[n].slot;
        tm[n].rx_slot = tm_slipped[n].rx_slot;
        tm[n].pos     = tm_slipped[n].pos;
        tm[n].frame   = tm_slipped[n].frame;
      end
    end

    lbs_fab_tx #(
        .CFG(CFG)
    ) u_tx (
        .clk             (clk),
        .rst_n           (rst_n[n]),
        .ctrl            (ctrl[n]),
        .slot_time       (tm[n]),
        .peer_state      (peer_state[n]),
        .bvn_sig         (bvn_sig[n]),
        .cioq_block      (cioq_block[n]),
        .cioq_on         (cioq_on[n]),
        .launch_valid    (launch_valid[n]),
        .launch          (launch[n]),
        .cbuf_req_valid  (cbuf_req_valid[n]),
        .cbuf_req        (cbuf_req[n]),
        .cbuf_rsp_valid  (cbuf_rsp_valid[n]),
        .cbuf_rsp        (cbuf_rsp[n]),
        .mid_rd_valid    (mid_rd_valid[n]),
        .mid_rd          (mid_rd[n]),
        .flush_skip_valid(flush_skip_valid[n]),
        .flush_skip_dst  (flush_skip_dst[n]),
        .flush_skip_cells(flush_skip_cells[n]),
        .flush_skip_ends (flush_skip_ends[n]),
        .flush_skip_ready(flush_skip_ready[n]),
        .trunc_skip_valid(trunc_skip_valid[n]),
        .trunc_skip_queue(trunc_skip_queue[n]),
        .trunc_skip_cells(trunc_skip_cells[n]),
        .trunc_skip_ends (trunc_skip_ends[n]),
        .trunc_skip_ready(trunc_skip_ready[n]),
        .fab_tx_data     (tx_data[n]),
        .fab_tx_valid    (tx_valid[n]),
        .fab_tx_sos      (tx_sos[n]),
        .init_done       (init_done[n]),
        .ev              (tx_ev[n])
    );

    lbs_fab_rx #(
        .CFG(CFG)
    ) u_rx (
        .clk          (clk),
        .rst_n        (rst_n[n]),
        .ctrl         (ctrl[n]),
        .slot_time    (tm[n]),
        .bvn_sig      (bvn_sig[n]),
        .cioq_on      (cioq_on[n]),
        .fab_rx_data  (rx_data[n]),
        .fab_rx_valid (rx_valid[n]),
        .mid_wr_valid (mid_wr_valid[n]),
        .mid_wr       (mid_wr[n]),
        .out_valid    (out_valid[n]),
        .out_cell     (out_cell[n]),
        .rx_good_valid(rx_good_valid[n]),
        .rx_good      (rx_good[n]),
        .purge_valid  (purge_valid[n]),
        .purge        (purge[n]),
        .cioq_rx_valid(cioq_rx_valid[n]),
        .cioq_rx      (cioq_rx[n]),
        .misalign     (misalign[n]),
        .sig_stop     (sig_stop[n]),
        .peer_state   (peer_state[n]),
        .fence_view   (fence_view[n]),
        .fence_vec    (fence_vec[n]),
        .ev           (rx_ev[n])
    );
  end

  // Standalone timer for the timing-load test
  lbs_ctrl_t     learn_ctrl;
  logic          learn_rst_n;
  logic          learn_sos;
  logic          learn_good_valid;
  lbs_rx_good_t  learn_good;
  lbs_time_t     learn_time;
  lbs_timer_ev_t learn_ev;

  lbs_slot_timer #(
      .CFG(CFG)
  ) u_learn (
      .clk          (clk),
      .rst_n        (learn_rst_n),
      .ctrl         (learn_ctrl),
      .init_done    (1'b1),
      .fab_rx_sos   (learn_sos),
      .rx_good_valid(learn_good_valid),
      .rx_good      (learn_good),
      .misalign     (1'b0),
      .slot_time    (learn_time),
      .ev           (learn_ev)
  );

  // -------------------------------------------------------------------------------------------
  // Cyclic core: transmit leg, core, receive leg, each leg 0 to 2 cycles
  // -------------------------------------------------------------------------------------------

  int    tx_delay[N];
  int    rx_delay[N];
  bit    cut_tx  [N];
  bit    cut_link[N][N];
  word_t tx_hist_data [N][4];
  logic  tx_hist_valid[N][4];
  word_t core_data [N];
  logic  core_valid[N];
  logic  core_sos;
  word_t rx_hist_data [N][4];
  logic  rx_hist_valid[N][4];
  logic  rx_hist_sos  [N][4];

  // Fault injection on the core output toward one node
  typedef enum int {
    INJ_NONE,
    INJ_CRC_S1,
    INJ_CRC_S2,
    INJ_STAMP_S1,
    INJ_STAMP_STATUS,
    INJ_EPOCH_S1,
    INJ_DST_S2,
    INJ_CRC_STATUS
  } inj_e;
  inj_e  inj_kind;
  int    inj_node;
  bit    inj_fire;
  longint inj_fired_gc;
  word_t core_raw[N];
  logic  core_raw_valid[N];

  // Every cell of a marked sender arrives with its stamp one slot late, as with a wrong LAMBDA
  bit    stamp_bad_src[N];

  function automatic word_t stamp_late(word_t w);
    lbs_hdr_t h;
    h = w[LBS_HDR_W-1:0];
    h.mslot = h.mslot - 12'd1;
    w[LBS_HDR_W-1:0] = h;
    return with_crc(w);
  endfunction

  // With inj_with_block set, the CRC faults of the first stage only hit cells that carry a block
  bit inj_with_block = 1'b0;

  function automatic bit inj_match(inj_e kind, word_t w, bit odd);
    lbs_hdr_t h;
    lbs_status_t st;
    lbs_cioq_block_t blk;
    h   = w[LBS_HDR_W-1:0];
    st  = w[LBS_HDR_W+:$bits(lbs_status_t)];
    blk = w[LBS_HDR_W+BLOCK_LSB+:BLOCK_W];
    case (kind)
      INJ_CRC_S1: return h.is_data && !odd && (!inj_with_block || blk.present);
      INJ_STAMP_S1, INJ_EPOCH_S1: return h.is_data && !odd;
      INJ_CRC_S2, INJ_DST_S2: return h.is_data && odd;
      INJ_CRC_STATUS:
      return !h.is_data && !odd && (st.node_state == LBS_NODE_IN_SERVICE) &&
          (!inj_with_block || blk.present);
      INJ_STAMP_STATUS: return !h.is_data && (st.node_state == LBS_NODE_IN_SERVICE);
      default: return 1'b0;
    endcase
  endfunction

  function automatic word_t inj_apply(inj_e kind, word_t w);
    lbs_hdr_t h;
    h = w[LBS_HDR_W-1:0];
    case (kind)
      INJ_CRC_S1, INJ_CRC_S2, INJ_CRC_STATUS: w[1000] = ~w[1000];
      INJ_STAMP_S1, INJ_STAMP_STATUS: begin
        h.mslot = h.mslot + 12'd1;
        w[LBS_HDR_W-1:0] = h;
        w = with_crc(w);
      end
      INJ_EPOCH_S1: begin
        h.epoch = h.epoch + 4'd1;
        w[LBS_HDR_W-1:0] = h;
        w = with_crc(w);
      end
      INJ_DST_S2: begin
        h.dst = LBS_NODE_W'(mod_n(h.dst + 1));
        w[LBS_HDR_W-1:0] = h;
        w = with_crc(w);
      end
      default: ;
    endcase
    return w;
  endfunction

  word_t tx_now_data [N];
  logic  tx_now_valid[N];
  word_t rx_now_data [N];
  logic  rx_now_valid[N];
  logic  rx_now_sos  [N];

  always_comb begin
    longint g;
    core_sos = !gc[0];
    g = gc >>> 1;
    inj_fire = 1'b0;
    for (int n = 0; n < N; n++) begin
      tx_now_data[n]  = tx_data[n];
      tx_now_valid[n] = tx_valid[n] && !cut_tx[n];
    end
    for (int j = 0; j < N; j++) begin
      int i;
      i = mod_n(longint'(j) - g);
      core_raw[j] = (tx_delay[i] == 0) ? tx_now_data[i] : tx_hist_data[i][tx_delay[i]];
      core_raw_valid[j] = ((tx_delay[i] == 0) ? tx_now_valid[i] : tx_hist_valid[i][tx_delay[i]]) &&
          !cut_link[i][j];
      core_data[j] = core_raw[j];
      core_valid[j] = core_raw_valid[j];
      if (stamp_bad_src[i] && core_raw_valid[j]) core_data[j] = stamp_late(core_raw[j]);
      if ((inj_kind != INJ_NONE) && (j == inj_node) && core_raw_valid[j] && inj_match(
              inj_kind, core_raw[j], gc[0]
          )) begin
        inj_fire     = 1'b1;
        core_data[j] = inj_apply(inj_kind, core_raw[j]);
      end
      rx_now_data[j] = core_data[j];
      rx_now_valid[j] = core_valid[j];
      rx_now_sos[j] = core_sos;
      rx_data[j] = (rx_delay[j] == 0) ? rx_now_data[j] : rx_hist_data[j][rx_delay[j]];
      rx_valid[j] = (rx_delay[j] == 0) ? rx_now_valid[j] : rx_hist_valid[j][rx_delay[j]];
      rx_sos[j] = (rx_delay[j] == 0) ? rx_now_sos[j] : rx_hist_sos[j][rx_delay[j]];
    end
  end

  always @(posedge clk) begin
    gc <= gc + 1;
    for (int n = 0; n < N; n++) begin
      tx_hist_data[n][1]  <= tx_now_data[n];
      tx_hist_valid[n][1] <= tx_now_valid[n];
      rx_hist_data[n][1]  <= rx_now_data[n];
      rx_hist_valid[n][1] <= rx_now_valid[n];
      rx_hist_sos[n][1]   <= rx_now_sos[n];
      for (int k = 2; k < 4; k++) begin
        tx_hist_data[n][k]  <= tx_hist_data[n][k-1];
        tx_hist_valid[n][k] <= tx_hist_valid[n][k-1];
        rx_hist_data[n][k]  <= rx_hist_data[n][k-1];
        rx_hist_valid[n][k] <= rx_hist_valid[n][k-1];
        rx_hist_sos[n][k]   <= rx_hist_sos[n][k-1];
      end
    end
    if (inj_fire) begin
      inj_kind     <= INJ_NONE;
      inj_fired_gc <= gc;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Input-side stand-ins: launches, cell buffer, intermediate store
  // -------------------------------------------------------------------------------------------

  typedef struct {
    int        dst;
    int        cls;
    int        epoch;
    int        ptr;
    int        nends;
    int        seq;
    int        ends;
    lbs_desc_t desc;
    bit        sent;
    bit        delivered;
    bit        ded;
    longint    sent_slot;
  } cell_rec_t;

  cell_rec_t cells      [N] [longint];
  lbs_desc_t desc_of    [N] [int];
  longint    t_of_ptr   [N] [int];
  bit        ded_next   [N];
  int        seq_model  [N] [int];
  int        ends_model [N] [int];
  int        freed      [N] [int];
  int        next_ptr   [N];
  bit        traffic;
  int        load_pct;
  bit        launch_next[N];
  typedef struct {
    longint   at;
    int flow;
    int       cells;
    int       ends;
  } skip_t;
  skip_t       skips           [N] [$];
  int          skip_req        [N];
  int          skips_sent;
  lbs_launch_t launch_hold     [N];
  int          rsp_at_ptr      [N] [longint];
  bit          rsp_at_read     [N] [longint];
  word_t       mid_store       [N] [longint];
  int          launched_total;
  int          sent_total;
  int          delivered_total;
  bit          cover_launch    [N] [N];

  // Launch decision for match slot t at node n, by that node's own view of peers
  function automatic bit usable(int n, int t, int k);
    int j;
    j = mod_n(-t);
    return (peer_state[n][j] == LBS_PEER_UP) && (peer_state[n][k] == LBS_PEER_UP) &&
        !fence_view[n][j][k];
  endfunction

  task automatic drive_side(int n);
    // Cell buffer response for this cycle
    cbuf_rsp_valid[n] = 1'b0;
    cbuf_rsp[n] = '0;
    if (rsp_at_ptr[n].exists(gc)) begin
      int ptr;
      ptr = rsp_at_ptr[n][gc];
      rsp_at_ptr[n].delete(gc);
      cbuf_rsp_valid[n]   = 1'b1;
      cbuf_rsp[n].desc    = desc_of[n][ptr];
      cbuf_rsp[n].payload = payload_of(n, ptr);
      cbuf_rsp[n].ded     = 1'b0;
      if (ded_next[n]) begin
        // Uncorrectable cell: the transmitter drops it and sends a status cell instead
        cbuf_rsp[n].ded = 1'b1;
        cells[n][t_of_ptr[n][ptr]].ded = 1'b1;
        ded_next[n] = 1'b0;
      end
    end
    if (cbuf_req_valid[n]) begin
      if (!cbuf_req[n].free) begin
        $error("node %0d: cell buffer request without free", n);
        errors++;
      end
      if (cbuf_req[n].read) rsp_at_ptr[n][gc+LBS_CBUF_RD_LAT] = cbuf_req[n].ptr;
      if (freed[n].exists(cbuf_req[n].ptr)) begin
        $error("node %0d: pointer %0d freed twice", n, cbuf_req[n].ptr);
        errors++;
      end
      freed[n][cbuf_req[n].ptr] = cbuf_req[n].read ? 1 : 2;
    end

    // Intermediate store, with the cut-through of a cell due in its arrival slot
    if (mid_wr_valid[n]) begin
      longint drain;
      drain = longint'(mid_wr[n].mslot) + offset_of(mid_wr[n].dst);
      if (mid_store[n].exists(drain)) begin
        $error("node %0d: two cells for drain slot %0d", n, drain);
        errors++;
      end
      mid_store[n][drain] = mid_wr[n].word;
    end
    mid_rd_valid[n] = 1'b0;
    mid_rd[n] = '0;
    if (!tm[n].odd && mid_store[n].exists(longint'(tm[n].slot))) begin
      mid_rd_valid[n] = 1'b1;
      mid_rd[n].word  = mid_store[n][longint'(tm[n].slot)];
      mid_store[n].delete(longint'(tm[n].slot));
    end
    // Stale cells (node out of service) are dropped
    begin
      longint d;
      longint stale[$];
      if (mid_store[n].first(d))
        do begin
          if (d < longint'(tm[n].slot) - 4) stale.push_back(d);
        end while (mid_store[n].next(
            d
        ));
      foreach (stale[k]) mid_store[n].delete(stale[k]);
    end

    // Launches, in cycle 2t + 2 or 2t + 3; sequence numbers are the model's at the launch cycle
    launch_valid[n] = 1'b0;
    if (launch_next[n]) begin
      launch_valid[n] = 1'b1;
      launch[n] = launch_hold[n];
      launch_next[n] = 1'b0;
      assign_seq(n, longint'(launch[n].mslot));
    end else if (traffic && !hold_launch[n] && tm[n].input_enable && !tm[n].odd && init_done[n] &&
                 ($urandom_range(
            99
        ) < load_pct)) begin
      longint t;
      int k;
      t = longint'(tm[n].slot) - 1;
      // Match slot t is a permutation: input i to output i + shift(t)
      k = mod_n(longint'(n) + longint'((u64'(t) * 64'd2654435761) >> 11));
      if (usable(n, int'(t), k)) begin
        cell_rec_t   r;
        lbs_launch_t lr;
        r.dst = k;
        r.cls = $urandom_range(CLASSES - 1);
        r.epoch = (t >= longint'(tm[n].epoch_slot)) ? tm[n].epoch : tm[n].prev_epoch;
        r.ptr = next_ptr[n];
        next_ptr[n] = (next_ptr[n] + 1) % 65536;
        r.nends = $urandom_range(4);
        r.seq = -1;
        r.ends = -1;
        r.desc = '0;
        r.desc.nends = 3'(r.nends);
        r.desc.valid_bytes = 8'($urandom_range(1, cioq_short ? LBS_CIOQ_PAYLOAD_BYTES : 240));
        r.desc.starts_pkt = 1'($urandom_range(1));
        for (int e = 0; e < LBS_MAX_ENDS; e++)
        r.desc.end_off[e] = (e < r.nends) ? 8'(e * 50 + 10) : LBS_NO_END;
        r.sent = 1'b0;
        r.delivered = 1'b0;
        r.sent_slot = -1;
        r.ded = 1'b0;
        cells[n][t] = r;
        desc_of[n][r.ptr] = r.desc;
        t_of_ptr[n][r.ptr] = t;
        freed[n].delete(r.ptr);
        lr = '0;
        lr.mslot = LBS_SLOT_W'(t);
        lr.epoch = 4'(r.epoch);
        lr.dst = LBS_NODE_W'(k);
        lr.cls = LBS_CLASS_W'(r.cls);
        lr.ptr = LBS_PTR_W'(r.ptr);
        lr.nends = 3'(r.nends);
        launched_total++;
        if ($urandom_range(1)) begin
          launch_valid[n] = 1'b1;
          launch[n] = lr;
          assign_seq(n, t);
        end else begin
          launch_next[n] = 1'b1;
          launch_hold[n] = lr;
        end
      end
    end

    // Sequence skips: a flush counts from launches two cycles on, a truncation from the next. A
    // request waits until the transmitter is ready for its kind.
    flush_skip_valid[n] = 1'b0;
    trunc_skip_valid[n] = 1'b0;
    if (skip_req[n] != 0 && ((skip_req[n] == 1) ? flush_skip_ready[n] : trunc_skip_ready[n])) begin
      int d;
      int c;
      d = launch_valid[n] ? int'(launch[n].dst) : $urandom_range(N - 1);
      c = launch_valid[n] ? int'(launch[n].cls) : $urandom_range(CLASSES - 1);
      if (launch_next[n]) begin
        d = int'(launch_hold[n].dst);
        c = int'(launch_hold[n].cls);
      end
      if (skip_req[n] == 1) begin
        flush_skip_valid[n] = 1'b1;
        flush_skip_dst[n]   = LBS_NODE_W'(d);
        for (int k = 0; k < LBS_MAX_CLASSES; k++) begin
          skip_t sk;
          flush_skip_cells[n][k] = (k < CLASSES) ? LBS_SEQ_W'($urandom_range(1, 4095)) : '0;
          flush_skip_ends[n][k] = (k < CLASSES) ? LBS_ENDS_W'($urandom_range(63)) : '0;
          sk.at = gc + 2;
          sk.flow = d * 8 + k;
          sk.cells = flush_skip_cells[n][k];
          sk.ends = flush_skip_ends[n][k];
          if (k < CLASSES) skips[n].push_back(sk);
        end
      end else begin
        skip_t sk;
        trunc_skip_valid[n] = 1'b1;
        trunc_skip_queue[n] = LBS_QUEUE_W'(d * 8 + c);
        trunc_skip_cells[n] = LBS_SEQ_W'($urandom_range(1, 4095));
        trunc_skip_ends[n] = LBS_ENDS_W'($urandom_range(63));
        sk.at = gc + 1;
        sk.flow = d * 8 + c;
        sk.cells = trunc_skip_cells[n];
        sk.ends = trunc_skip_ends[n];
        skips[n].push_back(sk);
      end
      skip_req[n] = 0;
      skips_sent++;
    end
  endtask

  // Model sequence number and end count of a flow, skips taken in order of their start
  task automatic assign_seq(int n, longint t);
    int flow;
    flow = cells[n][t].dst * 8 + cells[n][t].cls;
    foreach (skips[n][k]) begin
      if ((skips[n][k].at <= gc) && (skips[n][k].flow >= 0)) begin
        int f;
        f = skips[n][k].flow;
        if (!seq_model[n].exists(f)) begin
          seq_model[n][f]  = 0;
          ends_model[n][f] = 0;
        end
        seq_model[n][f]  = (seq_model[n][f] + skips[n][k].cells) % 4096;
        ends_model[n][f] = (ends_model[n][f] + skips[n][k].ends) % 64;
        skips[n][k].flow = -1;
      end
    end
    if (!seq_model[n].exists(flow)) begin
      seq_model[n][flow]  = 0;
      ends_model[n][flow] = 0;
    end
    cells[n][t].seq = seq_model[n][flow];
    cells[n][t].ends = ends_model[n][flow];
    seq_model[n][flow] = (seq_model[n][flow] + 1) % 4096;
    ends_model[n][flow] = (ends_model[n][flow] + cells[n][t].nends) % 64;
  endtask

  // -------------------------------------------------------------------------------------------
  // CIOQ request blocks: the offer of each node per slot, the cells it must send, and the blocks
  // and CIOQ-bit differences its receiver must report
  // -------------------------------------------------------------------------------------------

  typedef struct {
    longint          due;
    int              src;
    longint          slot;
    lbs_cioq_block_t block;
  } blk_exp_t;

  bit       cioq_short;  // launched cells hold at most 229 bytes
  bit       blk_en                                               [N];
  bit       blk_slot_valid                                       [N];
  longint   blk_slot                                             [N];
  bit       blk_made_valid                                       [N];
  longint   blk_made_slot                                        [N];
  bit       blk_offered                                          [N] [longint];
  blk_exp_t blk_exp                                              [N] [$];
  longint   peer_exp                                             [N] [$];
  longint   cioq_on_changed                                      [N];
  int n_tx_data_blocks, n_tx_status_blocks, n_tx_plain, n_tx_odd;
  int n_rx_blocks, n_rx_absent, n_crc_blocked, n_peer_diff;
  int peer_diff_at[N];

  function automatic bit block_due(int n, longint s);
    return blk_offered[n].exists(s) && blk_offered[n][s];
  endfunction

  // Payload of a first-stage cell as node n sends it in slot s
  function automatic logic [LBS_PAYLOAD_W-1:0] sent_payload(int n, int ptr, longint s, int vb);
    logic [LBS_PAYLOAD_W-1:0] p;
    p = payload_of(n, ptr);
    if (block_due(n, s) && (vb <= LBS_CIOQ_PAYLOAD_BYTES)) p[BLOCK_LSB+:BLOCK_W] = block_of(n, s);
    return p;
  endfunction

  task automatic set_cioq_on(int n, bit on);
    if (cioq_on[n] != on) cioq_on_changed[n] = gc;
    cioq_on[n] = on;
  endtask

  task automatic cioq_side(int n);
    longint s;
    bit quiet;
    bit quiet_check;
    s = longint'(tm[n].slot);
    quiet = (gc - cioq_on_changed[n] > 8);
    quiet_check = (gc - cioq_on_changed[n] > 8 + LBS_RX_LAT);

    // Offer for slot s + 3, made in the even cycle of slot s from its time, whatever the node
    // state, and shown from the odd cycle to the end of the next even cycle
    if (!tm[n].odd) begin
      blk_made_valid[n] = blk_en[n] && tm[n].tx_enable;
      blk_made_slot[n]  = s + 3;
    end else begin
      blk_slot_valid[n] = blk_made_valid[n];
      blk_slot[n] = blk_made_slot[n];
      blk_offered[n][blk_slot[n]] = blk_slot_valid[n];
      if (blk_offered[n].exists(s - 64)) blk_offered[n].delete(s - 64);
    end
    cioq_block[n].valid = blk_slot_valid[n];
    cioq_block[n].slot  = LBS_SLOT_W'(blk_slot[n]);
    cioq_block[n].block = block_of(n, blk_slot[n]);

    // Transmit port: blocks of even-cycle status cells, none in odd cycles, and the CIOQ bit
    if (tx_valid[n]) begin
      lbs_hdr_t h;
      lbs_status_t st;
      logic [BLOCK_W-1:0] bits;
      logic [LBS_PAYLOAD_W-1:0] rest;
      h = tx_data[n][LBS_HDR_W-1:0];
      st = tx_data[n][LBS_HDR_W+:$bits(lbs_status_t)];
      bits = tx_data[n][LBS_HDR_W+BLOCK_LSB+:BLOCK_W];
      rest = tx_data[n][LBS_CELL_W-1:LBS_HDR_W];
      rest[BLOCK_LSB+:BLOCK_W] = '0;
      rest[$bits(lbs_status_t)-1:0] = '0;
      if (!h.is_data) begin
        logic [BLOCK_W-1:0] want;
        want = (!tm[n].odd && (st.node_state == LBS_NODE_IN_SERVICE) && block_due(n, s)) ?
            block_of(n, s) : '0;
        if ((bits != want) || (rest != '0)) begin
          $error("node %0d: status cell of slot %0d odd %0d carries block %h, expected %h", n, s,
                 tm[n].odd, bits, want);
          errors++;
        end
        if (tm[n].odd) n_tx_odd++;
        else if (want != '0) n_tx_status_blocks++;
        else n_tx_plain++;
        if (quiet && (st.cioq_on != ((st.node_state == LBS_NODE_IN_SERVICE) && cioq_on[n]))) begin
          $error("node %0d: status cell cioq_on %0b, node has %0b", n, st.cioq_on, cioq_on[n]);
          errors++;
        end
      end else if (!tm[n].odd) begin
        if (block_due(n, s) && (h.valid_bytes <= LBS_CIOQ_PAYLOAD_BYTES)) n_tx_data_blocks++;
        else n_tx_plain++;
      end else begin
        n_tx_odd++;
      end
    end

    // Blocks handed to the scheduler, exactly LBS_RX_LAT cycles after the port
    if (cioq_rx_valid[n]) begin
      if ((blk_exp[n].size() == 0) || (blk_exp[n][0].due != gc)) begin
        $error("node %0d: block handed over in cycle %0d without a good cell", n, gc);
        errors++;
      end else begin
        blk_exp_t e;
        e = blk_exp[n].pop_front();
        if ((int'(cioq_rx[n].src) != e.src) || (longint'(cioq_rx[n].slot) != e.slot) ||
            (cioq_rx[n].block != e.block)) begin
          $error("node %0d: block from %0d slot %0d %h, expected from %0d slot %0d %h", n,
                 cioq_rx[n].src, cioq_rx[n].slot, cioq_rx[n].block, e.src, e.slot, e.block);
          errors++;
        end
        n_rx_blocks++;
      end
    end
    while ((blk_exp[n].size() > 0) && (blk_exp[n][0].due <= gc)) begin
      $error("node %0d: block from %0d slot %0d not handed over", n, blk_exp[n][0].src,
             blk_exp[n][0].slot);
      errors++;
      void'(blk_exp[n].pop_front());
    end

    // Status cells whose CIOQ bit differs, from up peers, also LBS_RX_LAT cycles on
    peer_diff_at[n] += rx_ev[n].cioq_on_peer;
    if (quiet_check) begin
      if (rx_ev[n].cioq_on_peer) begin
        if ((peer_exp[n].size() == 0) || (peer_exp[n][0] != gc)) begin
          $error("node %0d: cioq_on_peer in cycle %0d without a differing status cell", n, gc);
          errors++;
        end else begin
          void'(peer_exp[n].pop_front());
          n_peer_diff++;
        end
      end
      while ((peer_exp[n].size() > 0) && (peer_exp[n][0] <= gc)) begin
        $error("node %0d: differing status cell not reported", n);
        errors++;
        void'(peer_exp[n].pop_front());
      end
    end else begin
      while ((peer_exp[n].size() > 0) && (peer_exp[n][0] <= gc)) void'(peer_exp[n].pop_front());
    end

    // Good cells on the receive port, judged by the receive checks
    if (rx_valid[n] && (tm[n].node_state == LBS_NODE_IN_SERVICE)) begin
      lbs_hdr_t rh;
      lbs_status_t rst;
      lbs_cioq_block_t rblk;
      longint r;
      int sender;
      bit crc_ok;
      bit good;
      rh = rx_data[n][LBS_HDR_W-1:0];
      rst = rx_data[n][LBS_HDR_W+:$bits(lbs_status_t)];
      rblk = rx_data[n][LBS_HDR_W+BLOCK_LSB+:BLOCK_W];
      r = longint'(tm[n].rx_slot);
      sender = mod_n(longint'(n) - r);
      crc_ok = rh.crc == ref_crc(rx_data[n]);
      good = crc_ok && (rh.src == sender);
      if (rh.is_data && tm[n].odd) good = 1'b0;
      else if (rh.is_data) good = good && (rh.dst < N);
      else
        good = good && (rh.dst == n) &&
            ((rst.node_state != LBS_NODE_IN_SERVICE) || (rh.mslot == r[11:0]));
      if (!tm[n].odd && good && rblk.present && (rh.valid_bytes <= LBS_CIOQ_PAYLOAD_BYTES)) begin
        blk_exp_t e;
        e.due   = gc + LBS_RX_LAT;
        e.src   = sender;
        e.slot  = r;
        e.block = rblk;
        blk_exp[n].push_back(e);
        if (block_due(sender, r) && (rblk != block_of(sender, r))) begin
          $error("node %0d: block from %0d slot %0d is not the one offered", n, sender, r);
          errors++;
        end
      end
      if (!tm[n].odd && good && !rblk.present) n_rx_absent++;
      if (!tm[n].odd && !crc_ok && rblk.present) n_crc_blocked++;
      // Counted only while the receiver's own bit is in effect, as every counter of the mode
      if (quiet && good && !rh.is_data && (rst.node_state == LBS_NODE_IN_SERVICE) &&
          (sender != n) && (peer_state[n][sender] == LBS_PEER_UP) && cioq_on[n] &&
          (rst.cioq_on != cioq_on[n]))
        peer_exp[n].push_back(gc + LBS_RX_LAT);
    end
  endtask

  // -------------------------------------------------------------------------------------------
  // Monitors
  // -------------------------------------------------------------------------------------------

  int cnt_crc_s1[N], cnt_crc_s2[N], cnt_stamp[N], cnt_epoch[N], cnt_dst[N], cnt_nis[N];
  int cnt_down[N], cnt_up[N], cnt_misalign[N], cnt_lock_lost[N], cnt_in_service[N];
  int cnt_fenced[N], cnt_ded[N], cnt_data_sent[N], cnt_status_sent[N], cnt_mid_sent[N];
  int                                  purges         [N] [            N];
  longint                              rejoin_of      [N];
  bit                                  rejoin_seen    [N];
  lbs_peer_state_e                     prev_state     [N] [LBS_MAX_NODES];
  logic            [LBS_MAX_NODES-1:0] fence_hist     [N] [            8];
  longint                              rejoin_want    [N];
  bit                                  rejoin_known   [N];
  longint                              entry_slot     [N];
  bit                                  first_status   [N];
  logic                                prev_tx_enable [N];
  longint                              last_alive     [N] [            N];
  longint                              first_sync_tx  [N];
  longint                              down_rx_slot   [N] [            N];
  longint                              up_frame       [N] [            N];
  longint                              up_pos         [N] [            N];
  bit                                  check_rejoin;
  longint                              last_tx        [N];
  longint                              max_tx_gap     [N];
  longint                              first_misalign [N];
  longint                              majority_cycle [N];
  longint                              mismatch_slots [N] [            $];
  bit                                  jumped         [N];
  logic            [   LBS_SLOT_W-1:0] prev_slot      [N];
  lbs_node_state_e                     prev_node_state[N];
  bit                                  debug;
  bit                                  time_wrong     [N];
  longint                              slip_changed   [N];
  longint                              epoch_changed  [N];
  longint                              bvn_changed    [N];
  bit                                  prev_bvn_on    [N];
  logic            [  LBS_EPOCH_W-1:0] prev_epoch_of  [N];

  // Signature reference: candidates from the receive port, judged two cycles later against the
  // receiver's epoch, own signature and peer states of that cycle
  typedef struct {
    bit        valid;
    int        src;
    int        epoch;
    bit [31:0] sig;
  } sig_cand_t;
  sig_cand_t                      sig_pipe      [N] [2];
  bit                             ref_differs   [N] [N];
  bit                             ref_stop      [N];
  longint                         ref_stop_at   [N];
  longint                         ref_clear_at  [N];
  int                             ref_sig_peer  [N];
  int                             ref_sig_pend  [N];
  int                             cnt_sig_peer  [N];
  bit                             stop_wrong    [N];
  logic         [LBS_EPOCH_W-1:0] ref_epoch     [N];
  logic         [ LBS_SLOT_W-1:0] ref_epoch_slot[N];
  lbs_bvn_sig_t                   ref_own_sig   [N];
  bit                             slip_prev     [N];

  task automatic sig_reference(int n);
    sig_cand_t cand;
    lbs_hdr_t rh;
    lbs_status_t rst;
    bit restart;
    bit good;
    int up;
    int differ;
    // A difference is counted in the cycle after the compare, as the event register does
    ref_sig_peer[n] += ref_sig_pend[n];
    ref_sig_pend[n] = 0;
    cand = sig_pipe[n][1];
    sig_pipe[n][1] = sig_pipe[n][0];
    sig_pipe[n][0].valid = 1'b0;

    // A good status cell of a node in service that names a signature
    if (rx_valid[n] && (tm[n].node_state == LBS_NODE_IN_SERVICE)) begin
      rh   = rx_data[n][LBS_HDR_W-1:0];
      rst  = rx_data[n][LBS_HDR_W+:$bits(lbs_status_t)];
      good = (rh.crc == ref_crc(rx_data[n])) && !rh.is_data && (rh.dst == n);
      good = good && (rh.src == mod_n(longint'(n) - longint'(tm[n].rx_slot)));
      good = good && (rst.node_state == LBS_NODE_IN_SERVICE) && (rh.mslot == tm[n].rx_slot[11:0]);
      if (good && rst.bvn_valid) begin
        sig_pipe[n][0].valid = 1'b1;
        sig_pipe[n][0].src   = int'(rh.src);
        sig_pipe[n][0].epoch = int'(rst.epoch);
        sig_pipe[n][0].sig   = rst.bvn_sig;
      end
    end

    // Flags start over at an epoch switch, a timing reload, out of service and a new signature
    restart = (tm[n].node_state != LBS_NODE_IN_SERVICE) || (tm[n].epoch != ref_epoch[n]) ||
        (tm[n].epoch_slot != ref_epoch_slot[n]) || (bvn_sig[n] != ref_own_sig[n]);
    ref_epoch[n] = tm[n].epoch;
    ref_epoch_slot[n] = tm[n].epoch_slot;
    ref_own_sig[n] = bvn_sig[n];
    if (restart) begin
      for (int q = 0; q < N; q++) ref_differs[n][q] = 1'b0;
      if (ref_stop[n]) ref_clear_at[n] = gc;
      ref_stop[n] = 1'b0;
      return;
    end
    if (cand.valid && bvn_on[n] && (cand.epoch == tm[n].epoch) && (cand.src != n) &&
        (peer_state[n][cand.src] == LBS_PEER_UP)) begin
      ref_differs[n][cand.src] = cand.sig != sig_table[n][tm[n].epoch];
      if (ref_differs[n][cand.src]) ref_sig_pend[n] = 1;
    end

    // Stop while the up peers that differ are more than half of the up peers
    up = 0;
    differ = 0;
    for (int q = 0; q < N; q++) begin
      if ((q == n) || (peer_state[n][q] != LBS_PEER_UP)) continue;
      up++;
      differ += ref_differs[n][q];
    end
    if ((2 * differ > up) && !ref_stop[n]) begin
      ref_stop[n]    = 1'b1;
      ref_stop_at[n] = gc;
    end
  endtask

  task automatic monitor(int n);
    lbs_hdr_t h;
    lbs_status_t st;
    longint s;
    int p;

    sig_reference(n);
    cnt_sig_peer[n] += rx_ev[n].sig_peer;
    // The stop follows the reference within a few cycles either way
    if ((sig_stop[n] && !ref_stop[n] && (gc - ref_clear_at[n] > 4)) ||
        (!sig_stop[n] && ref_stop[n] && (gc - ref_stop_at[n] > 4))) begin
      if (!stop_wrong[n]) begin
        $error("node %0d: signature stop %0b in cycle %0d, reference %0b", n, sig_stop[n], gc,
               ref_stop[n]);
        errors++;
      end
      stop_wrong[n] = 1'b1;
    end
    if (tm[n].epoch != prev_epoch_of[n]) epoch_changed[n] = gc;
    prev_epoch_of[n] = tm[n].epoch;
    if (bvn_on[n] != prev_bvn_on[n]) bvn_changed[n] = gc;
    prev_bvn_on[n] = bvn_on[n];

    // Event counts
    cnt_crc_s1[n] += rx_ev[n].crc_err_s1;
    cnt_crc_s2[n] += rx_ev[n].crc_err_s2;
    cnt_stamp[n] += rx_ev[n].stamp_err;
    cnt_epoch[n] += rx_ev[n].epoch_err;
    cnt_dst[n] += rx_ev[n].dst_err;
    cnt_nis[n] += rx_ev[n].not_in_service;
    cnt_down[n] += rx_ev[n].peer_down;
    cnt_up[n] += rx_ev[n].peer_up;
    cnt_misalign[n] += rx_ev[n].misalign;
    cnt_lock_lost[n] += timer_ev[n].lock_lost;
    cnt_in_service[n] += timer_ev[n].in_service;
    cnt_fenced[n] += tx_ev[n].fenced_drop;
    cnt_ded[n] += tx_ev[n].cbuf_ded_drop;
    cnt_data_sent[n] += tx_ev[n].data_sent;
    cnt_mid_sent[n] += tx_ev[n].mid_sent;
    cnt_status_sent[n] += tx_ev[n].status_sent;
    if (misalign[n] && (first_misalign[n] < 0)) first_misalign[n] = gc;
    if (purge_valid[n]) purges[n][purge[n].src]++;

    if (slip[n] != slip_prev[n]) slip_changed[n] = gc;
    slip_prev[n] = slip[n];

    // Slot numbering, from the first slot phase on: frames start at multiples of N, so a frame
    // position is congruent to its slot, and the receive count is lambda behind the transmit count
    if (tm_raw[n].locked && (tm_raw[n].node_state != LBS_NODE_UNLOCKED) && !time_wrong[n]) begin
      if ((mod_n(longint'(tm_raw[n].pos)) != mod_n(longint'(tm_raw[n].slot))) ||
          (LBS_SLOT_W'(tm_raw[n].slot - tm_raw[n].rx_slot) != LBS_SLOT_W'(ctrl[n].lambda))) begin
        $error("node %0d (%s) in cycle %0d: slot %0d, receive slot %0d, frame position %0d", n,
               tm_raw[n].node_state.name(), gc, tm_raw[n].slot, tm_raw[n].rx_slot, tm_raw[n].pos);
        errors++;
        time_wrong[n] = 1'b1;
      end
    end

    // Transmit port; a status cell built before a reload of the count is not checked
    jumped[n] = (tm[n].slot != prev_slot[n] + 1) && (tm[n].slot != prev_slot[n]);
    s = longint'(tm[n].slot);
    p = mod_n(longint'(n) + s);
    if (tx_valid[n]) begin
      h  = tx_data[n][LBS_HDR_W-1:0];
      st = tx_data[n][LBS_HDR_W+:$bits(lbs_status_t)];
      if (gc - last_tx[n] > max_tx_gap[n] && last_tx[n] >= 0) max_tx_gap[n] = gc - last_tx[n];
      if (debug && (gc - last_tx[n] > 1) && (last_tx[n] >= 0))
        $display("%0d: node %0d transmit gap %0d cycles", gc, n, gc - last_tx[n]);
      last_tx[n] = gc;
      if (h.crc != ref_crc(tx_data[n])) begin
        $error("node %0d: bad CRC on transmit at cycle %0d", n, gc);
        errors++;
      end
      if (prev_state[n][p] == LBS_PEER_DOWN) begin
        $error("node %0d: cell sent toward down peer %0d at cycle %0d", n, p, gc);
        errors++;
      end
      if (!prev_tx_enable[n]) begin
        $error("node %0d: cell sent with transmission off", n);
        errors++;
      end
      // The marker runs whenever transmission is on: syncing, in service, or a timing master
      // waiting for its first loopback cell (syncing in the specification)
      if (tx_sos[n] != (!tm[n].odd && prev_tx_enable[n])) begin
        $error("node %0d: marker on the wrong cycle", n);
        errors++;
      end
      if (!h.is_data && (st.node_state == LBS_NODE_SYNCING) && (first_sync_tx[n] < 0)) begin
        first_sync_tx[n] = gc;
      end
      if (!h.is_data && (tm[n].node_state != LBS_NODE_UNLOCKED) && !jumped[n]) begin
        if ((h.src != n) || (h.dst != p)) begin
          $error(
              "node %0d: status header src %0d dst %0d, expected dst %0d (slot %0d odd %0d mslot %0d state %0d)",
              n, h.src, h.dst, p, s, tm[n].odd, h.mslot, tm[n].node_state);
          errors++;
        end
        if (st.node_state == LBS_NODE_IN_SERVICE) begin
          if ((st.slot != tm[n].slot) || (h.mslot != tm[n].slot[11:0]) ||
              (st.frame != tm[n].frame) || (st.pos != tm[n].pos) || (st.epoch != tm[n].epoch) ||
              (st.frame_len != tm[n].frame_len)) begin
            $error("node %0d: status timing slot %0d frame %0d pos %0d, node at %0d/%0d/%0d", n,
                   st.slot, st.frame, st.pos, tm[n].slot, tm[n].frame, tm[n].pos);
            errors++;
          end
          // The signature of the table in force for the cell's own epoch, and none without one.
          // Cells built before a change of table may carry the old state.
          if (st.bvn_valid ? ((!bvn_on[n] && (gc - bvn_changed[n] > 8)) ||
                              (st.bvn_sig != sig_table[n][st.epoch])) :
                             (bvn_on[n] && (gc - epoch_changed[n] > 8) &&
                              (gc - bvn_changed[n] > 8))) begin
            $error("node %0d: status signature valid %0b %h in epoch %0d, table %0b %h", n,
                   st.bvn_valid, st.bvn_sig, st.epoch, bvn_on[n], sig_table[n][st.epoch]);
            errors++;
          end
          if (st.rejoin_valid) begin
            rejoin_of[n]   = st.rejoin_frame;
            rejoin_seen[n] = 1'b1;
            if (rejoin_known[n] && (longint'(st.rejoin_frame) != rejoin_want[n])) begin
              $error("node %0d: rejoin frame %0d, expected %0d from its entry to service", n,
                     st.rejoin_frame, rejoin_want[n]);
              errors++;
            end
          end

          // First in-service status cell after entry slot e: the even cycle of e + 3, or later
          // only when a peer is down
          if (first_status[n]) begin
            bit any_down;
            any_down = 1'b0;
            for (int q = 0; q < N; q++) if (prev_state[n][q] == LBS_PEER_DOWN) any_down = 1'b1;
            if ((s < entry_slot[n] + 3) || tm[n].odd ||
                ((s != entry_slot[n] + 3) && !any_down)) begin
              $error("node %0d: first in-service status cell in slot %0d odd %0d, entry slot %0d",
                     n, s, tm[n].odd, entry_slot[n]);
              errors++;
            end
            first_status[n] = 1'b0;
          end
        end else if (st.bvn_valid || (st.bvn_sig != '0)) begin
          $error("node %0d: signature in a status cell of state %0d", n, st.node_state);
          errors++;
        end
        if ((tm[n].node_state == LBS_NODE_IN_SERVICE) &&
            (h.fence_pair != 4'((s >> NB) % (N / 2)))) begin
          $error("node %0d: fence pair %0d in slot %0d", n, h.fence_pair, s);
          errors++;
        end
        // The whole fence vector, as the node held it in one of the last cycles because the
        // cell is built ahead; peers beyond N are never held down
        begin
          bit vec_seen = 1'b0;
          for (int k = 0; k < 8; k++) if (st.fence_vec == fence_hist[n][k]) vec_seen = 1'b1;
          if (!vec_seen) begin
            $error("node %0d: status fence vector %h, node holds %h", n, st.fence_vec,
                   fence_vec[n]);
            errors++;
          end
        end
      end else if (h.is_data && !tm[n].odd) begin
        longint t;
        t = full_slot(s, h.mslot);
        if (!cells[n].exists(t)) begin
          $error("node %0d: data cell for unknown match slot %0d in slot %0d", n, t, s);
          errors++;
        end else begin
          cell_rec_t r;
          r = cells[n][t];
          // A slot slip moves cells already in the pipeline, which is what the slip means
          if (((s - t < L) || (s - t > L + N - 1) || (mod_n(
                  s + t + n
              ) != 0)) && (gc - slip_changed[n] > 12)) begin
            $error("node %0d: match slot %0d launched in slot %0d", n, t, s);
            errors++;
          end
          if ((h.src != n) || (h.dst != r.dst) || (h.cls != r.cls) || (h.epoch != r.epoch) ||
              (h.seq != r.seq) || (h.ends != r.ends) || (h.valid_bytes != r.desc.valid_bytes) ||
              (h.starts_pkt != r.desc.starts_pkt) || (h.end_off != r.desc.end_off) ||
              (tx_data[n][LBS_CELL_W-1:LBS_HDR_W] != sent_payload(
                  n, r.ptr, s, r.desc.valid_bytes
              ))) begin
            $error("node %0d: header or payload of match slot %0d (seq %0d/%0d ends %0d/%0d)", n,
                   t, h.seq, r.seq, h.ends, r.ends);
            errors++;
          end
          if ((h.fence_pair != 4'((s >> NB) % (N / 2))) && (gc - slip_changed[n] > 12)) begin
            $error("node %0d: fence pair %0d in slot %0d", n, h.fence_pair, s);
            errors++;
          end
          if (r.sent) begin
            $error("node %0d: match slot %0d sent twice", n, t);
            errors++;
          end
          cells[n][t].sent = 1'b1;
          cells[n][t].sent_slot = s;
          cover_launch[n][mod_n(t)] = 1'b1;
          sent_total++;
        end
      end else if (h.is_data) begin
        longint t;
        t = full_slot(s, h.mslot);
        // As on the first stage, a slip moves the cells already in the pipeline
        if (((h.dst != p) || (s != t + offset_of(p))) && (gc - slip_changed[n] > 12)) begin
          $error(
              "node %0d: second-stage cell for %0d of match slot %0d in slot %0d, cycle %0d, slip changed in cycle %0d",
              n, h.dst, t, s, gc, slip_changed[n]);
          errors++;
        end
      end
    end

    // Delivered cells
    if (out_valid[n]) begin
      longint t;
      int src;
      t   = longint'(out_cell[n].mslot);
      src = out_cell[n].src;
      if (!cells[src].exists(t)) begin
        $error("node %0d: delivered unknown cell from %0d match slot %0d", n, src, t);
        errors++;
      end else begin
        cell_rec_t r;
        r = cells[src][t];
        if ((r.dst != n) || (out_cell[n].seq != r.seq) || (out_cell[n].ends != r.ends) ||
            (out_cell[n].cls != r.cls) || (out_cell[n].desc != r.desc) ||
            (out_cell[n].payload != sent_payload(
                src, r.ptr, r.sent_slot, r.desc.valid_bytes
            )) || r.delivered || !r.sent) begin
          $error("node %0d: delivered cell from %0d match slot %0d differs", n, src, t);
          errors++;
        end
        if ((longint'(tm[n].rx_slot) - 1 != t + offset_of(n)) && (gc - slip_changed[n] > 3)) begin
          $error("node %0d: cell of match slot %0d delivered in slot %0d, expected %0d", n, t,
                 longint'(tm[n].rx_slot) - 1, t + offset_of(n));
          errors++;
        end
        cells[src][t].delivered = 1'b1;
        delivered_total++;
      end
    end

    // Liveness reference: last receive slot with a good-CRC cell from each connected peer
    if (rx_valid[n] && tm[n].locked) begin
      lbs_hdr_t rh;
      rh = rx_data[n][LBS_HDR_W-1:0];
      if (rh.crc == ref_crc(rx_data[n]))
        last_alive[n][mod_n(longint'(n)-longint'(tm[n].rx_slot))] = longint'(tm[n].rx_slot);
    end

    // Majority reference for a slipped node: a good-CRC cell whose sender, the peer connected in
    // the node's true time, is not the peer its slipped count connects. The cell that brings the
    // mismatching slots among the last N to N/2 is recorded.
    if (slip[n] && (tm_raw[n].node_state == LBS_NODE_IN_SERVICE) && (majority_cycle[n] < 0) &&
        rx_valid[n]) begin
      lbs_hdr_t mh;
      longint rx_slot;
      bit good;
      bit crossed;
      bit new_slot;
      mh = rx_data[n][LBS_HDR_W-1:0];
      rx_slot = longint'(tm[n].rx_slot);
      good = mh.crc == ref_crc(rx_data[n]);
      crossed = mod_n(longint'(n) - rx_slot) != mod_n(longint'(n) - longint'(tm_raw[n].rx_slot));
      new_slot = (mismatch_slots[n].size() == 0) || (mismatch_slots[n][$] != rx_slot);
      if (good && crossed && new_slot) begin
        int recent;
        mismatch_slots[n].push_back(rx_slot);
        recent = 0;
        foreach (mismatch_slots[n][k]) if (mismatch_slots[n][k] > rx_slot - N) recent++;
        if (recent >= N / 2) majority_cycle[n] = gc;
      end
    end

    // Peer state changes
    for (int q = 0; q < N; q++) begin
      if ((peer_state[n][q] == LBS_PEER_DOWN) && (prev_state[n][q] != LBS_PEER_DOWN)) begin
        down_rx_slot[n][q] = longint'(tm[n].rx_slot);
        if (debug)
          $display(
              "%0d: node %0d holds %0d down in rx slot %0d, last good %0d",
              gc,
              n,
              q,
              tm[n].rx_slot,
              last_alive[n][q]
          );
      end
      if ((peer_state[n][q] == LBS_PEER_UP) && (prev_state[n][q] != LBS_PEER_UP)) begin
        up_frame[n][q] = longint'(tm[n].frame);
        up_pos[n][q]   = longint'(tm[n].pos);
        // A peer that announced a rejoin frame comes up exactly there, any other peer at a
        // frame start
        if (check_rejoin && ((rejoin_seen[q] && (tm[n].frame != rejoin_of[q])) ||
                             (tm[n].pos != 0))) begin
          $error("node %0d: peer %0d up at frame %0d position %0d, announced frame %0d", n, q,
                 tm[n].frame, tm[n].pos, rejoin_of[q]);
          errors++;
        end
      end
      prev_state[n][q] = peer_state[n][q];
    end
    prev_tx_enable[n] = tm[n].tx_enable;
    prev_slot[n] = tm[n].slot;
    for (int k = 7; k > 0; k--) fence_hist[n][k] = fence_hist[n][k-1];
    fence_hist[n][0] = fence_vec[n];
    if (debug && (tm[n].node_state != prev_node_state[n]))
      $display(
          "%0d: node %0d state %0d slot %0d frame %0d",
          gc,
          n,
          tm[n].node_state,
          tm[n].slot,
          tm[n].frame
      );
    // Rejoin frame from the entry slot, whose odd cycle is the first in service
    if ((tm[n].node_state == LBS_NODE_IN_SERVICE) && (prev_node_state[n] != LBS_NODE_IN_SERVICE))
    begin
      longint sw_frame;
      sw_frame = -1;
      // A switch is skipped when its frame starts fewer than H + N slots into the epoch
      if (tm[n].switch_armed && (longint'(tm[n].epoch_span) >= H + N))
        sw_frame = longint'(tm[n].switch_frame);
      if (!tm[n].odd) begin
        $error("node %0d: entered service in an even cycle, slot %0d", n, tm[n].slot);
        errors++;
      end
      rejoin_want[n] = rejoin_rule(
          longint'(tm[n].frame),
          longint'(tm[n].pos),
          longint'(tm[n].frame_len),
          sw_frame,
          longint'(tm[n].switch_len),
          longint'(ctrl[n].lambda)
      ) % (longint'(1) << LBS_FRAME_W);
      rejoin_known[n] = 1'b1;
      entry_slot[n] = longint'(tm[n].slot);
      first_status[n] = 1'b1;
    end
    prev_node_state[n] = tm[n].node_state;
  endtask

  // Node time base check against node 0 (all legs equal)
  task automatic check_same_time(int a, int b);
    if ((tm[a].slot != tm[b].slot) || (tm[a].frame != tm[b].frame) || (tm[a].pos != tm[b].pos) ||
        (tm[a].epoch != tm[b].epoch) || (tm[a].odd != tm[b].odd)) begin
      $error("node %0d time %0d/%0d/%0d differs from node %0d %0d/%0d/%0d", a, tm[a].slot,
             tm[a].frame, tm[a].pos, b, tm[b].slot, tm[b].frame, tm[b].pos);
      errors++;
    end
  endtask

  always @(negedge clk) begin
    for (int n = 0; n < N; n++) begin
      bvn_sig[n].valid = bvn_on[n];
      bvn_sig[n].epoch = tm[n].epoch;
      // Without a table in force the signature has no meaning. We drive its inverse, so any use
      // of it shows as a difference.
      bvn_sig[n].sig   = bvn_on[n] ? sig_table[n][tm[n].epoch] : ~sig_table[n][tm[n].epoch];
      if (rst_n[n]) begin
        monitor(n);
        cioq_side(n);
        drive_side(n);
      end else begin
        cioq_block[n] = '0;
        blk_slot_valid[n] = 1'b0;
        blk_made_valid[n] = 1'b0;
        blk_exp[n].delete();
        peer_exp[n].delete();
        launch_valid[n] = 1'b0;
        cbuf_rsp_valid[n] = 1'b0;
        mid_rd_valid[n] = 1'b0;
        launch_next[n] = 1'b0;
        mid_store[n].delete();
        rsp_at_ptr[n].delete();
        for (int q = 0; q < N; q++) prev_state[n][q] = LBS_PEER_JOINING;
      end
      // Register emulation: the master bit clears once the node is in service
      if (tm[n].node_state == LBS_NODE_IN_SERVICE) ctrl[n].master_start = 1'b0;
      if (slip[n] && (tm_raw[n].node_state != LBS_NODE_IN_SERVICE)) slip[n] = 1'b0;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Sequences
  // -------------------------------------------------------------------------------------------

  task automatic wait_cycles(int c);
    repeat (c) @(posedge clk);
  endtask

  task automatic pulse_ctrl(int n, bit set, int peer);
    @(negedge clk);
    if (set) ctrl[n].fence_set[peer] = 1'b1;
    else ctrl[n].fence_clear[peer] = 1'b1;
    @(negedge clk);
    ctrl[n].fence_set   = '0;
    ctrl[n].fence_clear = '0;
  endtask

  function automatic bit all_up();
    for (int o = 0; o < N; o++) begin
      if (tm[o].node_state != LBS_NODE_IN_SERVICE || !tm[o].input_enable) return 1'b0;
      for (int q = 0; q < N; q++) if (peer_state[o][q] != LBS_PEER_UP) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_out_of_service(int n, int limit);
    int c;
    c = 0;
    while (tm_raw[n].node_state == LBS_NODE_IN_SERVICE) begin
      @(posedge clk);
      c++;
      if (c > limit) begin
        $error("node %0d stayed in service for %0d cycles", n, limit);
        errors++;
        return;
      end
    end
  endtask

  task automatic wait_all_up(int limit);
    int c;
    c = 0;
    while (!all_up()) begin
      @(posedge clk);
      c++;
      if (c > limit) begin
        $error("fabric not up after %0d cycles", limit);
        errors++;
        return;
      end
    end
  endtask

  task automatic reset_all();
    for (int n = 0; n < N; n++) begin
      rst_n[n] = 1'b0;
      ctrl[n] = '0;
      ctrl[n].enable = 1'b1;
      ctrl[n].node_id = LBS_NODE_W'(n);
      ctrl[n].lambda = LBS_LAMBDA_W'(LAMBDA);
      ctrl[n].cold_frame_len = LBS_FLEN_W'(cold_len);
      ctrl[n].cold_epoch = 4'd1;
      ctrl[n].master_start = (n == 0);
      tx_delay[n] = 1;
      rx_delay[n] = 1;
      cut_tx[n] = 1'b0;
      stamp_bad_src[n] = 1'b0;
      for (int q = 0; q < N; q++) cut_link[n][q] = 1'b0;
      slip[n] = 1'b0;
      last_tx[n] = -1;
      max_tx_gap[n] = 0;
      first_misalign[n] = -1;
      first_sync_tx[n] = -1;
      majority_cycle[n] = -1;
      mismatch_slots[n].delete();
      next_ptr[n] = 0;
      rejoin_seen[n] = 1'b0;
      first_status[n] = 1'b0;
      epoch_changed[n] = 0;
      prev_epoch_of[n] = '0;
      bvn_changed[n] = -100;
      prev_bvn_on[n] = bvn_on[n];
      ref_stop[n] = 1'b0;
      ref_stop_at[n] = -100;
      ref_clear_at[n] = -100;
      ref_epoch[n] = '0;
      ref_epoch_slot[n] = '0;
      ref_own_sig[n] = '0;
      stop_wrong[n] = 1'b0;
      time_wrong[n] = 1'b0;
      sig_pipe[n][0].valid = 1'b0;
      sig_pipe[n][1].valid = 1'b0;
      for (int q = 0; q < N; q++) begin
        ref_differs[n][q] = 1'b0;
        last_alive[n][q] = -1;
        down_rx_slot[n][q] = -1;
        up_frame[n][q] = -1;
        purges[n][q] = 0;
      end
    end
    inj_kind = INJ_NONE;
    traffic  = 1'b0;
    wait_cycles(6);
    for (int n = 0; n < N; n++) rst_n[n] = 1'b1;
  endtask

  task automatic reset_counts();
    for (int n = 0; n < N; n++) begin
      cnt_crc_s1[n] = 0;
      cnt_crc_s2[n] = 0;
      cnt_stamp[n] = 0;
      cnt_epoch[n] = 0;
      cnt_dst[n] = 0;
      cnt_nis[n] = 0;
      cnt_down[n] = 0;
      cnt_up[n] = 0;
      cnt_misalign[n] = 0;
      cnt_lock_lost[n] = 0;
      cnt_fenced[n] = 0;
      cnt_ded[n] = 0;
      cnt_in_service[n] = 0;
      cnt_sig_peer[n] = 0;
      ref_sig_peer[n] = 0;
      max_tx_gap[n] = 0;
      first_misalign[n] = -1;
      first_sync_tx[n] = -1;
      majority_cycle[n] = -1;
      mismatch_slots[n].delete();
      for (int q = 0; q < N; q++) purges[n][q] = 0;
    end
  endtask

  // Rejoin lead in frames of N slots, the budget for every peer to hear the announcement
  function automatic longint rejoin_lead(longint lambda);
    return 3 + (lambda + 16 + N - 1) / N;
  endfunction

  // Rejoin frame of a node entering service at a position of a frame, with R = lead * N slots:
  // the next frame if it starts R slots or more later, else the one after if both frames are at
  // least R slots long, else the frame after a switch to frames of R slots or more that is due
  // within the lead, else the lead in frames. A skipped switch is given as none (sw_frame < 0).
  function automatic longint rejoin_rule(longint frame, longint pos, longint len, longint sw_frame,
                                         longint sw_len, longint lambda);
    longint budget;
    longint lead;
    longint next_len;
    lead = rejoin_lead(lambda);
    budget = lead * N;
    next_len = (sw_frame == frame + 1) ? sw_len : len;
    if (len - pos >= budget) return frame + 1;
    if ((len >= budget) && (next_len >= budget)) return frame + 2;
    if ((sw_frame > frame) && (sw_frame < frame + lead) && (sw_len >= budget)) return sw_frame + 1;
    return frame + lead;
  endfunction

  task automatic expect_eq(string what, longint got, longint want);
    if (got != want) begin
      $error("%s: %0d, expected %0d", what, got, want);
      errors++;
    end
  endtask

  task automatic expect_range(string what, longint got, longint lo, longint hi);
    if ((got < lo) || (got > hi)) begin
      $error("%s: %0d, expected %0d to %0d", what, got, lo, hi);
      errors++;
    end
  endtask

  // Every launched cell sent once or dropped with its pointer freed once; every sent cell whose
  // path stayed up delivered once
  task automatic check_conservation(bit expect_all_delivered, int skip = -1);
    int lost;
    lost = 0;
    for (int n = 0; n < N; n++) begin
      longint t;
      int drops;
      int deds;
      drops = 0;
      deds  = 0;
      if (cells[n].first(t))
        do begin
          cell_rec_t r;
          r = cells[n][t];
          if (!freed[n].exists(r.ptr)) begin
            $error("node %0d: pointer %0d of match slot %0d never freed", n, r.ptr, t);
            errors++;
          end else if (r.sent && (freed[n][r.ptr] != 1)) begin
            $error("node %0d: match slot %0d sent but never read", n, t);
            errors++;
          end else if (!r.sent) begin
            if (r.ded) deds++;
            else drops++;
          end
          if (r.sent && r.ded) begin
            $error("node %0d: match slot %0d sent after an uncorrectable read", n, t);
            errors++;
          end
          if (r.sent && !r.delivered) lost++;
        end while (cells[n].next(
            t
        ));
      if (n != skip) begin
        expect_eq($sformatf("node %0d fenced drops", n), cnt_fenced[n], drops);
        expect_eq($sformatf("node %0d uncorrectable drops", n), cnt_ded[n], deds);
      end
    end
    if (expect_all_delivered) expect_eq("sent cells not delivered", lost, 0);
  endtask

  // CIOQ request blocks. Every node offers a block for each slot, and node 0 alone has the CIOQ
  // bit in effect. A data cell and an even-cycle status cell toward node 2 then fail their CRC.
  // Last, every node has the bit and node 1 offers no blocks.
  task automatic wait_injected();
    int waited;
    waited = 0;
    while ((inj_kind != INJ_NONE) && (waited < 4000)) begin
      wait_cycles(1);
      waited++;
    end
    if (inj_kind != INJ_NONE) begin
      $error("fault never injected");
      errors++;
    end
  endtask

  task automatic test_cioq();
    int target;
    target = 2;
    cioq_short = 1'b1;
    start_fabric();
    for (int n = 0; n < N; n++) blk_en[n] = 1'b1;
    // The bit changes between clock edges, as a register does
    @(negedge clk);
    set_cioq_on(0, 1'b1);
    run_traffic(300, 70);
    if (n_peer_diff == 0) begin
      $error("no differing CIOQ bit reported");
      errors++;
    end

    load_pct = 70;
    traffic  = 1'b1;
    wait_cycles(100);
    inj_node = target;
    inj_with_block = 1'b1;
    inj_kind = INJ_CRC_S1;
    wait_injected();
    wait_cycles(60);
    inj_kind = INJ_CRC_STATUS;
    wait_injected();
    inj_with_block = 1'b0;
    traffic = 1'b0;
    wait_cycles(2 * (4 * N + L + 8));
    expect_eq("crc_err_s1", cnt_crc_s1[target], 2);

    @(negedge clk);
    for (int n = 0; n < N; n++) set_cioq_on(n, 1'b1);
    blk_en[1] = 1'b0;
    begin
      int diff_before;
      // Status cells built before the change still carry the old bit
      wait_cycles(4 * (LAMBDA + 4));
      diff_before = n_peer_diff;
      run_traffic(200, 70);
      expect_eq("differing CIOQ bits with every node alike", n_peer_diff, diff_before);
    end
    expect_no_errors_counted(target);
    check_conservation(1'b0);
    $display(
        "cioq: sent %0d data and %0d status cells with blocks, %0d without, %0d odd; received %0d blocks, %0d absent, %0d with a bad CRC; %0d differing bits",
        n_tx_data_blocks, n_tx_status_blocks, n_tx_plain, n_tx_odd, n_rx_blocks, n_rx_absent,
        n_crc_blocked, n_peer_diff);
    if ((n_tx_data_blocks == 0) || (n_tx_status_blocks == 0) || (n_tx_plain == 0) ||
        (n_tx_odd == 0) || (n_rx_blocks == 0) || (n_rx_absent == 0) || (n_crc_blocked < 2)) begin
      $error("CIOQ cases not all exercised");
      errors++;
    end
  endtask

  // Peers whose CIOQ bit is in effect, beside a node whose bit is clear. That node counts none
  // of their status cells, and each of them counts the node's.
  task automatic test_cioq_bit_off();
    int target;
    int counted[N];
    target = 2;
    start_fabric();
    @(negedge clk);
    for (int n = 0; n < N; n++) set_cioq_on(n, n != target);
    // Status cells built before the change still carry the old bit
    wait_cycles(4 * (LAMBDA + 4));
    for (int n = 0; n < N; n++) counted[n] = peer_diff_at[n];
    load_pct = 30;
    traffic  = 1'b1;
    wait_cycles(2 * 4 * N);
    traffic = 1'b0;
    wait_cycles(2 * 4 * N);
    expect_eq("differing CIOQ bits counted by the node whose bit is clear",
              peer_diff_at[target] - counted[target], 0);
    for (int n = 0; n < N; n++) begin
      if ((n != target) && (peer_diff_at[n] == counted[n])) begin
        $error("node %0d counted no status cell of node %0d with its bit clear", n, target);
        errors++;
      end
    end
    expect_no_errors_counted(-1);
    $display("cioq_bit_off: %0d differing bits counted in all", n_peer_diff);
  endtask

  // The receive path of one node gains a slot, marker and cells alike. The node declares its own
  // slip, takes the slot phase of the late cells, and syncs. The monitor holds its time base to
  // the slot numbering all along.
  task automatic test_slip_rx();
    int victim;
    longint t0;
    victim = 1;
    start_fabric();
    load_pct = 50;
    traffic  = 1'b1;
    wait_cycles(300);
    @(negedge clk);
    rx_delay[victim] = 3;
    t0 = gc;
    wait_out_of_service(victim, 4 * N + 20);
    wait_cycles(2 * (N + 1));
    traffic = 1'b0;
    $display("slip_rx: node %0d slipped in cycle %0d, misaligned in cycle %0d, slot %0d/%0d", victim,
             t0, first_misalign[victim], tm_raw[victim].slot, tm_raw[0].slot);
    expect_eq("misalign", cnt_misalign[victim], 1);
    expect_eq("slot count against the fabric, modulo N",
              mod_n(longint'(tm_raw[victim].slot) - longint'(tm_raw[0].slot)), N - 1);
  endtask

  // Uncorrectable cell-buffer reads are dropped, freed and counted
  task automatic test_ded();
    start_fabric();
    load_pct = 70;
    traffic  = 1'b1;
    for (int k = 0; k < 5; k++) begin
      wait_cycles(100);
      ded_next[k%N] = 1'b1;
    end
    wait_cycles(100);
    traffic = 1'b0;
    wait_cycles(2 * (4 * N + L + 8));
    expect_no_errors_counted(-1);
    check_conservation(1'b1);
    begin
      int total;
      total = 0;
      for (int n = 0; n < N; n++) total += cnt_ded[n];
      expect_eq("uncorrectable drops", total, 5);
    end
  endtask

  task automatic expect_no_errors_counted(int skip);
    for (int n = 0; n < N; n++) begin
      if (n == skip) continue;
      expect_eq($sformatf("node %0d crc errors", n), cnt_crc_s1[n] + cnt_crc_s2[n], 0);
      expect_eq($sformatf("node %0d stamp errors", n), cnt_stamp[n], 0);
      expect_eq($sformatf("node %0d epoch errors", n), cnt_epoch[n], 0);
      expect_eq($sformatf("node %0d dst errors", n), cnt_dst[n], 0);
      expect_eq($sformatf("node %0d misalign", n), cnt_misalign[n], 0);
      expect_eq($sformatf("node %0d lock lost", n), cnt_lock_lost[n], 0);
    end
  endtask

  task automatic run_traffic(int slots, int pct);
    load_pct = pct;
    traffic  = 1'b1;
    wait_cycles(2 * slots);
    traffic = 1'b0;
    wait_cycles(2 * (4 * N + L + 8));
  endtask

  // Cold start, and the rejoin frame of every node honoured by every node
  task automatic start_fabric();
    reset_all();
    check_rejoin = 1'b1;
    wait_all_up(4000);
    check_rejoin = 1'b0;
    for (int n = 1; n < N; n++) check_same_time(n, 0);
    reset_counts();
  endtask

  task automatic test_basic();
    start_fabric();
    run_traffic(600, 70);
    expect_no_errors_counted(-1);
    check_conservation(1'b1);
    for (int n = 0; n < N; n++)
      for (int k = 0; k < N; k++)
        if (!cover_launch[n][k]) begin
          $error("launch of node %0d for match slot %0d mod N never seen", n, k);
          errors++;
        end
    for (int n = 0; n < N; n++) expect_eq($sformatf("node %0d fenced drops", n), cnt_fenced[n], 0);
    $display("basic: launched %0d sent %0d delivered %0d", launched_total, sent_total,
             delivered_total);
  endtask

  // One injected fault toward node 2, with its counter and no other effect
  task automatic test_inject(inj_e kind);
    int target;
    target = 2;
    start_fabric();
    load_pct = 70;
    traffic  = 1'b1;
    wait_cycles(200);
    inj_node = target;
    inj_kind = kind;
    wait_cycles(200);
    traffic = 1'b0;
    wait_cycles(2 * (4 * N + L + 8));
    if (inj_kind != INJ_NONE) begin
      $error("fault never injected");
      errors++;
    end
    expect_eq("crc_err_s1", cnt_crc_s1[target], kind == INJ_CRC_S1);
    expect_eq("crc_err_s2", cnt_crc_s2[target], kind == INJ_CRC_S2);
    expect_eq("stamp_err", cnt_stamp[target], (kind == INJ_STAMP_S1) || (kind == INJ_STAMP_STATUS));
    expect_eq("epoch_err", cnt_epoch[target], kind == INJ_EPOCH_S1);
    expect_eq("dst_err", cnt_dst[target], kind == INJ_DST_S2);
    expect_no_errors_counted(target);
    expect_eq("misalign", cnt_misalign[target], 0);
    for (int n = 0; n < N; n++)
      for (int q = 0; q < N; q++)
        expect_eq($sformatf("node %0d peer %0d down", n, q), peer_state[n][q] != LBS_PEER_UP, 0);
    // A first-stage loss or a second-stage loss takes exactly one delivered cell away
    begin
      int lost;
      lost = 0;
      for (int n = 0; n < N; n++) begin
        longint t;
        if (cells[n].first(t))
          do begin
            if (cells[n][t].sent && !cells[n][t].delivered) lost++;
          end while (cells[n].next(
              t
          ));
      end
      expect_eq("cells lost", lost, (kind == INJ_STAMP_STATUS) ? 0 : 1);
    end
  endtask

  // A peer falls silent: down within 2N + 2 slots of its last good cell, nothing sent after
  task automatic test_dead();
    int dead;
    dead = 3;
    start_fabric();
    load_pct = 60;
    traffic  = 1'b1;
    wait_cycles(300);
    cut_tx[dead] = 1'b1;
    wait_cycles(2 * (4 * N + 10));
    traffic = 1'b0;
    wait_cycles(2 * (4 * N + L + 8));
    check_conservation(1'b0);
    for (int o = 0; o < N; o++) begin
      if (o == dead) continue;
      expect_eq($sformatf("node %0d sees %0d", o, dead), peer_state[o][dead], LBS_PEER_DOWN);
      expect_eq($sformatf("node %0d down slot after last good %0d", o, last_alive[o][dead]),
                down_rx_slot[o][dead] - last_alive[o][dead], 2 * N + 1);
      expect_eq($sformatf("node %0d fence_vec", o), fence_vec[o][dead], 1);
    end
    // Every node also hears the others report it
    for (int o = 0; o < N; o++)
      for (int j = 0; j < N; j++)
        if ((j != dead) && (o != dead))
          expect_eq($sformatf("node %0d view of %0d fencing %0d", o, j, dead),
                    fence_view[o][j][dead], 1);
  endtask

  // Every cell of one peer fails its stamp check: it is down within 2N + 2 slots of its last good
  // cell, exactly as a silent peer, and nobody takes it for its own misalignment
  task automatic test_bad_stamp();
    int victim;
    longint last_good[N];
    bit self_down;
    victim = 2;
    start_fabric();
    load_pct = 60;
    traffic  = 1'b1;
    wait_cycles(300);
    @(posedge clk);
    for (int o = 0; o < N; o++) last_good[o] = last_alive[o][victim];
    stamp_bad_src[victim] = 1'b1;

    // Its own loopback cells fail as well, and it must still never hold itself down
    self_down = 1'b0;
    repeat (2 * (4 * N + 10)) begin
      @(negedge clk);
      if ((peer_state[victim][victim] != LBS_PEER_UP) || fence_vec[victim][victim])
        self_down = 1'b1;
    end
    expect_eq("victim holds itself down", self_down, 0);

    for (int o = 0; o < N; o++) begin
      expect_eq($sformatf("node %0d misalign", o), cnt_misalign[o], 0);
      if (o == victim) continue;
      expect_eq($sformatf("node %0d sees %0d", o, victim), peer_state[o][victim], LBS_PEER_DOWN);
      // Its second-stage cells name the wrong intermediate, which reads as a connection failure
      // and holds the timeout for that half-slot, so the decision can fall one slot later
      expect_range($sformatf("node %0d down slot after last good %0d", o, last_good[o]),
                   down_rx_slot[o][victim] - last_good[o], 2 * N + 1, 2 * N + 2);
      expect_range($sformatf("node %0d stamp errors", o), cnt_stamp[o], 1, 4 * N);
    end
    traffic = 1'b0;
    wait_cycles(2 * (4 * N + L + 8));
    check_conservation(1'b0);
  endtask

  // One direction of one link fails: both ends fence each other, every node hears both reports
  // within N/2 rounds of the fence, and inputs stop using the broken paths
  task automatic test_oneway();
    int a;
    int b;
    longint t0;
    bit pending;
    a = 3;
    b = 1;
    start_fabric();
    load_pct = 70;
    traffic  = 1'b1;
    wait_cycles(200);
    cut_link[a][b] = 1'b1;
    while (peer_state[b][a] != LBS_PEER_DOWN) @(negedge clk);
    wait_cycles(2);
    expect_eq("down after last good", down_rx_slot[b][a] - last_alive[b][a], 2 * N + 1);
    while (peer_state[a][b] != LBS_PEER_DOWN) @(negedge clk);
    t0 = longint'(tm[0].slot);
    pending = 1'b1;
    while (pending) begin
      @(negedge clk);
      pending = 1'b0;
      for (int o = 0; o < N; o++)
      if ((o != a) && (o != b) && (!fence_view[o][b][a] || !fence_view[o][a][b])) pending = 1'b1;
      if (longint'(tm[0].slot) - t0 > (N / 2) * N + 5) begin
        $error("one-way fence not heard within N/2 rounds");
        errors++;
        pending = 1'b0;
      end
    end
    wait_cycles(2 * 4 * N);
    traffic = 1'b0;
    wait_cycles(2 * (4 * N + L + 8));
    // Every cell launched after the reports arrived was delivered
    begin
      int late_lost;
      longint t;
      late_lost = 0;
      for (int n = 0; n < N; n++)
      if (cells[n].first(t))
        do begin
          if (cells[n][t].sent && !cells[n][t].delivered && (t > t0 + 2 * N)) late_lost++;
        end while (cells[n].next(
            t
        ));
      expect_eq("cells lost after the reports", late_lost, 0);
    end
    check_conservation(1'b0);
  endtask

  // Software fence: the report reaches every peer within N/2 rounds, then clears the same way
  task automatic test_fence();
    int at;
    int peer;
    longint t0;
    bit pending;
    at   = 1;
    peer = 2;
    start_fabric();
    pulse_ctrl(at, 1'b1, peer);
    t0 = longint'(tm[0].slot);
    pending = 1'b1;
    while (pending) begin
      @(negedge clk);
      pending = 1'b0;
      for (int o = 0; o < N; o++) if (o != peer && !fence_view[o][at][peer]) pending = 1'b1;
      if (longint'(tm[0].slot) - t0 > (N / 2) * N + 5) begin
        $error("fence report not heard within N/2 rounds");
        errors++;
        pending = 1'b0;
      end
    end
    $display("fence report heard everywhere after %0d slots", longint'(tm[0].slot) - t0);
    // The fenced peer hears nothing from us, so it fences us in turn
    wait_cycles(2 * (2 * N + 4));
    expect_eq("fenced peer fences back", peer_state[peer][at], LBS_PEER_DOWN);
    pulse_ctrl(at, 1'b0, peer);
    pulse_ctrl(peer, 1'b0, at);
    t0 = longint'(tm[0].slot);
    pending = 1'b1;
    while (pending) begin
      @(negedge clk);
      pending = 1'b0;
      for (int o = 0; o < N; o++)
      if (fence_view[o][at][peer] || fence_view[o][peer][at]) pending = 1'b1;
      if (longint'(tm[0].slot) - t0 > (N / 2) * N + 5) begin
        $error("fence clear not heard within N/2 rounds");
        errors++;
        pending = 1'b0;
      end
    end
    wait_cycles(2 * 3 * FRAME);
    expect_eq("up again", peer_state[at][peer], LBS_PEER_UP);
    expect_eq("up again both ways", peer_state[peer][at], LBS_PEER_UP);
    run_traffic(200, 50);
    check_conservation(1'b1);
  endtask

  // A reset node numbers its flows from zero, and what it had staged is gone with its buffer
  task automatic forget_node(int n);
    longint t;
    longint unsent[$];
    seq_model[n].delete();
    ends_model[n].delete();
    skips[n].delete();
    if (cells[n].first(t))
      do begin
        if (!cells[n][t].sent) unsent.push_back(t);
      end while (cells[n].next(
          t
      ));
    foreach (unsent[k]) cells[n].delete(unsent[k]);
  endtask

  // Datapath reset of one node while the others run; software clears the fences
  task automatic test_reset(int victim, bit leave_master);
    start_fabric();
    load_pct = 60;
    traffic  = 1'b1;
    wait_cycles(300);
    reset_and_rejoin(victim, leave_master);
    for (int n = 0; n < N; n++) check_same_time(n, 0);
    traffic = 1'b0;
    wait_cycles(2 * (4 * N + L + 8));
    expect_no_errors_counted(victim);
    for (int o = 0; o < N; o++) begin
      if (o == victim) continue;
      expect_eq($sformatf("node %0d in service throughout", o), cnt_in_service[o], 0);
      expect_eq($sformatf("node %0d purges of %0d", o, victim), purges[o][victim], 1);
      for (int q = 0; q < N; q++)
      if (q != victim) expect_eq($sformatf("node %0d purges of %0d", o, q), purges[o][q], 0);
    end
    run_traffic(200, 50);
    check_conservation(1'b0, victim);
  endtask

  task automatic reset_and_rejoin(int victim, bit leave_master);
    longint t0;
    if (leave_master) ctrl[victim].master_start = 1'b1;
    rst_n[victim] = 1'b0;
    forget_node(victim);
    wait_cycles(7);
    rst_n[victim] = 1'b1;
    wait_cycles(2 * (2 * N + 4));
    for (int o = 0; o < N; o++)
      if (o != victim)
        expect_eq($sformatf("node %0d fenced the reset node", o), peer_state[o][victim],
                  LBS_PEER_DOWN);
    for (int q = 0; q < N; q++) rejoin_seen[q] = 1'b0;
    check_rejoin = 1'b1;
    for (int o = 0; o < N; o++) if (o != victim) pulse_ctrl(o, 1'b0, victim);
    t0 = gc;
    while (!all_up()) begin
      @(negedge clk);
      // The reset node fences its silent peers while they hold it down; clear those too
      for (int q = 0; q < N; q++)
      if (peer_state[victim][q] == LBS_PEER_DOWN) begin
        ctrl[victim].fence_clear[q] = 1'b1;
      end
      @(negedge clk);
      ctrl[victim].fence_clear = '0;
      if (gc - t0 > 6000) begin
        $error("reset node never rejoined");
        errors++;
        break;
      end
    end
    check_rejoin = 1'b0;
  endtask

  // Marker moves by one cycle at one node: relock with no software action, never fenced
  task automatic test_marker();
    int victim;
    longint t0;
    victim = 1;
    start_fabric();
    load_pct = 50;
    traffic  = 1'b1;
    wait_cycles(300);
    for (int q = 0; q < N; q++) rejoin_seen[q] = 1'b0;
    check_rejoin = 1'b1;
    @(posedge clk);
    t0 = gc;
    rx_delay[victim] = 2;
    tx_delay[victim] = 0;
    wait_out_of_service(victim, 20);
    wait_all_up(6000);
    check_rejoin = 1'b0;
    expect_eq("lock lost once", cnt_lock_lost[victim], 1);
    expect_range("transmit gap in cycles", max_tx_gap[victim], 1, 2 * 6);
    relock_account(victim);
  endtask

  // After a relock of one node: no peer went down, no other node misaligned, and clean traffic
  // closes the account
  task automatic relock_account(int victim);
    for (int o = 0; o < N; o++) begin
      expect_eq($sformatf("node %0d downs", o), cnt_down[o], 0);
      if (o != victim) expect_eq($sformatf("node %0d misalign", o), cnt_misalign[o], 0);
    end
    traffic = 1'b0;
    wait_cycles(2 * (4 * N + L + 8));
    run_traffic(200, 50);
    check_conservation(1'b0);
  endtask

  // Wait for a node state, failing after the limit in cycles. The state is read at the falling
  // edge, so that the caller's next change to the fabric lands between two rising edges.
  task automatic wait_node_state(int n, lbs_node_state_e state, int limit, output bit reached);
    int c;
    c = 0;
    reached = 1'b1;
    @(negedge clk);
    while (tm_raw[n].node_state != state) begin
      @(negedge clk);
      c++;
      if (c > limit) begin
        $error("node %0d not %s within %0d cycles", n, state.name(), limit);
        errors++;
        reached = 1'b0;
        return;
      end
    end
  endtask

  // The marker moves again while the node is syncing after its first loss: it drops back to
  // unlocked, relocks and rejoins without being declared down. A peer that the two outages skip
  // on consecutive visits goes 2N slots without a good cell and rightly declares the node down.
  // The second move therefore waits until the node has sent a syncing status cell toward every
  // peer, and the moves come with the traffic drained, because a data cell that arrives first
  // after a relock does not give the slot phase and can stretch the second outage to N slots.
  task automatic test_marker_twice();
    int victim;
    int c;
    bit reached;
    bit told[N];
    bit all_told;
    victim = 1;
    start_fabric();
    load_pct = 50;
    traffic  = 1'b1;
    wait_cycles(300);
    traffic = 1'b0;
    wait_cycles(2 * (4 * N + L + 8));
    @(negedge clk);
    rx_delay[victim] = 2;
    tx_delay[victim] = 0;
    wait_out_of_service(victim, 20);
    wait_node_state(victim, LBS_NODE_SYNCING, 2000, reached);
    if (!reached) return;

    // Syncing status cells toward every peer
    for (int q = 0; q < N; q++) told[q] = (q == victim);
    all_told = 1'b0;
    c = 0;
    while (!all_told) begin
      lbs_hdr_t h;
      lbs_status_t st;
      h  = tx_data[victim][LBS_HDR_W-1:0];
      st = tx_data[victim][LBS_HDR_W+:$bits(lbs_status_t)];
      if (tx_valid[victim] && !h.is_data && (st.node_state == LBS_NODE_SYNCING) && (h.dst < N))
        told[h.dst] = 1'b1;
      all_told = 1'b1;
      for (int q = 0; q < N; q++) if (!told[q]) all_told = 1'b0;
      if (!all_told) begin
        @(negedge clk);
        c++;
        if (c > 4 * N) begin
          $error("node %0d sent no syncing status cell to some peer in %0d cycles", victim, c);
          errors++;
          return;
        end
      end
    end
    @(negedge clk);
    expect_eq("still syncing", tm_raw[victim].node_state, LBS_NODE_SYNCING);

    // Both legs go back together, because the fabric keeps every word's delay at 2λ cycles
    rx_delay[victim] = 1;
    tx_delay[victim] = 1;
    wait_node_state(victim, LBS_NODE_UNLOCKED, 20, reached);
    if (!reached) return;

    wait_all_up(6000);
    expect_eq("lock lost twice", cnt_lock_lost[victim], 2);
    relock_account(victim);
  endtask

  // Slot count slips by one at one node: it judges itself misaligned and relocks
  task automatic test_slip();
    int victim;
    longint t0;
    victim = 1;
    start_fabric();
    load_pct = 50;
    traffic  = 1'b1;
    wait_cycles(300);
    for (int q = 0; q < N; q++) rejoin_seen[q] = 1'b0;
    check_rejoin = 1'b1;
    @(negedge clk);
    wait (!tm[victim].odd);
    slip[victim] = 1'b1;
    t0 = gc;
    first_sync_tx[victim] = -1;
    majority_cycle[victim] = -1;
    mismatch_slots[victim].delete();
    wait_out_of_service(victim, 4 * N + 20);
    wait_all_up(6000);
    check_rejoin = 1'b0;
    $display(
        "slip of node %0d from cycle %0d: majority in cycle %0d, own misalign in cycle %0d, first syncing status cell in cycle %0d",
        victim, t0, majority_cycle[victim], first_misalign[victim], first_sync_tx[victim]);
    // The declaration comes two cycles after the cell that completes the majority, and the first
    // syncing status cell leaves by the end of the slot after the declaration. A slot without a
    // good cell does not count, so the bound follows the cells the node received, not N/2.
    if (majority_cycle[victim] < 0) begin
      $error("no majority of mismatching slots seen at node %0d", victim);
      errors++;
    end
    expect_eq("own misalign cycle", first_misalign[victim], majority_cycle[victim] + 2);
    expect_range("slots to the first syncing status cell", (first_sync_tx[victim] - t0) / 2, 1,
                 (majority_cycle[victim] - t0) / 2 + 2);
    expect_range("transmit gap in cycles", max_tx_gap[victim], 1, 2 * 4);
    relock_account(victim);
  endtask

  // A peer that resyncs and dies while joining is still declared down
  task automatic test_dies_joining();
    int victim;
    bit joining;
    victim = 3;
    start_fabric();
    @(posedge clk);
    rx_delay[victim] = 2;
    tx_delay[victim] = 0;
    joining = 1'b0;
    while (!joining) begin
      @(negedge clk);
      joining = 1'b1;
      for (int o = 0; o < N; o++)
      if (o != victim && peer_state[o][victim] != LBS_PEER_JOINING) joining = 1'b0;
    end
    cut_tx[victim] = 1'b1;
    wait_cycles(2 * (2 * N + 6));
    for (int o = 0; o < N; o++) begin
      if (o == victim) continue;
      expect_eq($sformatf("node %0d sees %0d", o, victim), peer_state[o][victim], LBS_PEER_DOWN);
      expect_eq($sformatf("node %0d down slot after last good", o),
                down_rx_slot[o][victim] - last_alive[o][victim], 2 * N + 1);
    end
  endtask

  // Timing loaded from one status cell past slot 2^16, frame length 320, switch pending. With
  // +long the frame is 65,536 slots, the cell's position is far above 1,024, and the pending
  // switch goes to frames of 64 slots.
  task automatic test_learn();
    longint base;
    longint cell_slot;
    longint gc0;
    longint sw_frame;
    longint len0;
    longint len1;
    longint start0;
    longint aim;
    longint follow;
    bit long_frames;
    bit near_switch;
    lbs_status_t st;
    long_frames = $test$plusargs("long");
    near_switch = $test$plusargs("near_switch");
    len0 = long_frames ? 65_536 : 320;
    len1 = long_frames ? 64 : 640;
    start0 = long_frames ? 2 * 65_536 : 64_000;
    learn_rst_n = 1'b0;
    learn_ctrl = '0;
    learn_ctrl.enable = 1'b1;
    learn_ctrl.node_id = 5'd1;
    learn_ctrl.lambda = LBS_LAMBDA_W'(LAMBDA);
    learn_good_valid = 1'b0;
    learn_good = '0;
    wait_cycles(4);
    learn_rst_n = 1'b1;
    // Let it pass its quiet time and lock
    wait_cycles(2 * (QUIET + 4));
    // Phase from an even data cell of source 0
    @(negedge clk);
    wait (!learn_time.odd);
    learn_good_valid = 1'b1;
    learn_good.is_status = 1'b0;
    learn_good.src = 5'd0;
    @(negedge clk);
    learn_good_valid = 1'b0;
    expect_eq("syncing", learn_time.node_state, LBS_NODE_SYNCING);
    // Good cells from the connected peers keep it syncing
    for (int k = 0; k < N + 4; k++) begin
      @(negedge clk);
      wait (!learn_time.odd);
      learn_good_valid = 1'b1;
      learn_good.is_status = 1'b0;
      learn_good.src = LBS_NODE_W'(mod_n(1 - (longint'(learn_time.rx_slot) - 1)));
      @(negedge clk);
      learn_good_valid = 1'b0;
    end
    // Status cell from a node in service, frames of len0 since slot 0: slot 70,000 + x, or
    // position 40,000 + x of frame 3 with long frames
    @(negedge clk);
    wait (!learn_time.odd);
    cell_slot = longint'(learn_time.rx_slot) - 1;
    aim = long_frames ? 3 * 65_536 + 40_000 : 70_000;
    base = aim - (aim % N) + longint'(mod_n(cell_slot));
    // Near the end of the frame before the switch, so that the catch-up itself switches
    if (near_switch) begin
      aim  = (long_frames ? 4 * 65_536 : 219 * 320) - 1;
      base = aim - longint'(mod_n(aim - cell_slot));
    end
    st = '0;
    st.node_state = LBS_NODE_IN_SERVICE;
    st.slot = LBS_SLOT_W'(base);
    st.frame = LBS_FRAME_W'(base / len0);
    st.pos = LBS_POS_W'(base % len0);
    st.frame_len = LBS_FLEN_W'(len0);
    st.epoch = 4'd3;
    st.prev_epoch = 4'd2;
    st.epoch_slot = LBS_SLOT_W'(start0);
    sw_frame = base / len0 + ((near_switch || long_frames) ? 1 : 2);
    st.switch_armed = 1'b1;
    st.switch_frame = LBS_FRAME_W'(sw_frame);
    st.switch_epoch = 4'd4;
    st.switch_len = LBS_FLEN_W'(len1);
    learn_good_valid = 1'b1;
    learn_good.is_status = 1'b1;
    learn_good.src = LBS_NODE_W'(mod_n(1 - cell_slot));
    learn_good.status = st;
    gc0 = gc;
    @(negedge clk);
    learn_good_valid = 1'b0;
    // Follow the learned time across the switch and three frames after it
    wait_cycles(40);
    expect_eq("in service", learn_time.node_state, LBS_NODE_IN_SERVICE);
    follow = 2 * (sw_frame * len0 - base + 3 * len1);
    for (longint c = 0; c < follow; c++) begin
      longint tx;
      longint f;
      longint ps;
      longint len;
      longint start;
      int ep;
      @(negedge clk);
      // Transmit slot = receive slot of the cell + lambda, then one slot per two cycles
      tx = base + 1 + LAMBDA + (gc - gc0) / 2;
      if (tx < sw_frame * len0) begin
        f = tx / len0;
        ps = tx % len0;
        len = len0;
        ep = 3;
        start = start0;
      end else begin
        f = sw_frame + (tx - sw_frame * len0) / len1;
        ps = (tx - sw_frame * len0) % len1;
        len = len1;
        ep = 4;
        start = sw_frame * len0;
      end
      if ((longint'(learn_time.slot) != tx) || (longint'(learn_time.frame) != f) ||
          (longint'(learn_time.pos) != ps) || (longint'(learn_time.frame_len) != len) ||
          (learn_time.epoch != ep) || (learn_time.frame_start != (ps == 0))) begin
        $error("learned time %0d/%0d/%0d len %0d epoch %0d, expected %0d/%0d/%0d len %0d epoch %0d",
               learn_time.slot, learn_time.frame, learn_time.pos, learn_time.frame_len,
               learn_time.epoch, tx, f, ps, len, ep);
        errors++;
        break;
      end
      // First slot of the epoch, and its age and span as the switch logic keeps them
      if ((longint'(learn_time.epoch_slot) != start) ||
          (longint'(learn_time.epoch_age) != ((tx - start > 16_383) ? 16_383 : tx - start)) ||
          (longint'(learn_time.epoch_span) !=
           ((tx - ps + len - start > 4_095) ? 4_095 : tx - ps + len - start))) begin
        $error("learned epoch start %0d age %0d span %0d at slot %0d, expected start %0d",
               learn_time.epoch_slot, learn_time.epoch_age, learn_time.epoch_span, tx, start);
        errors++;
        break;
      end
    end
  endtask

  // Frames of 64, 65,536 and 64 slots through two switches, with the time base of every node
  // checked in every cycle against frames laid out from the switch plan
  task automatic test_long_switch();
    localparam int LONG = 65_536;
    longint seg_start[3];
    longint seg_frame[3];
    longint seg_len[3];
    int seg_epoch[3];
    longint epoch0_slot;
    bit rearmed;
    bit done;
    int bad;
    cold_len = 64;
    start_fabric();
    load_pct = 40;
    traffic  = 1'b1;
    wait_cycles(2 * 64);
    @(negedge clk);

    // The cold start put epoch 1 at slot 0, in frames of 64
    epoch0_slot  = 0;
    seg_len[0]   = 64;
    seg_epoch[0] = 1;
    seg_frame[0] = longint'(tm[0].frame);
    seg_start[0] = longint'(tm[0].slot) - longint'(tm[0].pos);
    seg_frame[1] = seg_frame[0] + 2;
    seg_start[1] = seg_start[0] + 2 * 64;
    seg_len[1]   = LONG;
    seg_epoch[1] = 2;
    seg_frame[2] = seg_frame[1] + 1;
    seg_start[2] = seg_start[1] + LONG;
    seg_len[2]   = 64;
    seg_epoch[2] = 3;
    for (int n = 0; n < N; n++) begin
      ctrl[n].switch_armed = 1'b1;
      ctrl[n].switch_frame = LBS_FRAME_W'(seg_frame[1]);
      ctrl[n].switch_epoch = 4'd2;
      ctrl[n].switch_len   = LBS_FLEN_W'(LONG);
    end

    rearmed = 1'b0;
    done = 1'b0;
    bad = 0;
    while (!done) begin
      @(negedge clk);
      // The switch back is armed once the long frame has begun
      if (!rearmed && (longint'(tm[0].frame) == seg_frame[1]) && (tm[0].pos == 16'd10)) begin
        for (int n = 0; n < N; n++) begin
          ctrl[n].switch_frame = LBS_FRAME_W'(seg_frame[2]);
          ctrl[n].switch_epoch = 4'd3;
          ctrl[n].switch_len   = LBS_FLEN_W'(64);
        end
        rearmed = 1'b1;
      end
      for (int n = 0; n < N; n++) begin
        longint slot;
        longint frame;
        longint pos;
        longint first;
        longint age;
        longint span;
        int k;
        slot = longint'(tm[n].slot);
        k = (slot >= seg_start[2]) ? 2 : (slot >= seg_start[1]) ? 1 : 0;
        frame = seg_frame[k] + (slot - seg_start[k]) / seg_len[k];
        pos = (slot - seg_start[k]) % seg_len[k];
        first = (k == 0) ? epoch0_slot : seg_start[k];
        age = slot - first;
        span = slot - pos + seg_len[k] - first;
        if ((longint'(tm[n].frame) != frame) || (longint'(tm[n].pos) != pos) ||
            (longint'(tm[n].frame_len) != seg_len[k]) || (tm[n].epoch != seg_epoch[k]) ||
            (longint'(tm[n].epoch_slot) != first) || (tm[n].frame_start != (pos == 0)) ||
            (longint'(tm[n].epoch_age) != ((age > 16_383) ? 16_383 : age)) ||
            (longint'(tm[n].epoch_span) != ((span > 4_095) ? 4_095 : span)) ||
            (tm[n].node_state != LBS_NODE_IN_SERVICE)) begin
          if (bad < 5)
            $error(
                "node %0d slot %0d: frame %0d pos %0d len %0d epoch %0d start %0d age %0d span %0d, expected %0d %0d %0d %0d %0d %0d %0d",
                n,
                slot,
                tm[n].frame,
                tm[n].pos,
                tm[n].frame_len,
                tm[n].epoch,
                tm[n].epoch_slot,
                tm[n].epoch_age,
                tm[n].epoch_span,
                frame,
                pos,
                seg_len[k],
                seg_epoch[k],
                first,
                (age > 16_383) ? 16_383 : age,
                (span > 4_095) ? 4_095 : span
            );
          bad++;
          errors++;
        end
      end
      done = longint'(tm[0].frame) >= seg_frame[2] + 3;
    end
    expect_eq("switch back armed", rearmed, 1);
    traffic = 1'b0;
    wait_cycles(2 * (4 * N + L + 8));
    expect_no_errors_counted(-1);
    for (int n = 0; n < N; n++) begin
      expect_eq($sformatf("node %0d peers down", n), cnt_down[n], 0);
      expect_eq($sformatf("node %0d previous epoch", n), tm[n].prev_epoch, 2);
    end
    check_conservation(1'b1);
  endtask

  // Frame layout of a rejoin test: frames of seg_len[k] slots from seg_start[k] on, numbered from
  // seg_frame[k]
  longint rj_start[3];
  longint rj_frame[3];
  longint rj_len  [3];
  int     rj_segs;

  function automatic int rj_seg_of_slot(longint slot);
    int k;
    k = 0;
    for (int i = 1; i < rj_segs; i++) if (slot >= rj_start[i]) k = i;
    return k;
  endfunction

  function automatic int rj_seg_of_frame(longint frame);
    int k;
    k = 0;
    for (int i = 1; i < rj_segs; i++) if (frame >= rj_frame[i]) k = i;
    return k;
  endfunction

  function automatic longint rj_frame_start(longint frame);
    int k;
    k = rj_seg_of_frame(frame);
    return rj_start[k] + (frame - rj_frame[k]) * rj_len[k];
  endfunction

  // One relearn. The node slips at a position of a frame and relearns its timing. Its rejoin
  // frame comes from the rule and the layout, and the test fails if the relearn did not land in
  // the case it aims at (1: next frame, 2: the one after, 3: after a switch to long frames, 0: the
  // lead in frames). Its input role
  // starts exactly at that frame, and every peer brings it up there.
  task automatic rejoin_once(int victim, longint slip_frame, longint slip_pos, int aim,
                             output longint delay);
    longint slip_slot;
    longint entry;
    longint frame;
    longint pos;
    longint len;
    longint sw_frame;
    longint sw_len;
    longint want;
    longint start;
    longint t0;
    int k;
    delay = 0;
    while (!((longint'(tm[0].frame) == slip_frame) && (longint'(tm[0].pos) == slip_pos)))
      @(negedge clk);
    for (int q = 0; q < N; q++) rejoin_seen[q] = 1'b0;
    for (int o = 0; o < N; o++) up_frame[o][victim] = -1;
    check_rejoin = 1'b1;
    wait (!tm[victim].odd);
    slip_slot = longint'(tm[0].slot);
    slip[victim] = 1'b1;
    wait_out_of_service(victim, 4 * N + 20);
    t0 = gc;
    while (tm_raw[victim].node_state != LBS_NODE_IN_SERVICE) begin
      @(negedge clk);
      if (gc - t0 > 4000) begin
        $error("slipped node never returned to service");
        errors++;
        return;
      end
    end

    // Entry slot placed in the layout
    entry = longint'(tm[victim].slot);
    delay = entry - slip_slot;
    k = rj_seg_of_slot(entry);
    len = rj_len[k];
    frame = rj_frame[k] + (entry - rj_start[k]) / len;
    pos = (entry - rj_start[k]) % len;
    sw_frame = (k + 1 < rj_segs) ? rj_frame[k+1] : -1;
    sw_len = (k + 1 < rj_segs) ? rj_len[k+1] : 0;
    expect_eq("entry frame", longint'(tm[victim].frame), frame);
    expect_eq("entry position", longint'(tm[victim].pos), pos);
    expect_eq("entry frame length", longint'(tm[victim].frame_len), len);
    want  = rejoin_rule(frame, pos, len, sw_frame, sw_len, LAMBDA);
    start = rj_frame_start(want);
    if (((aim == 1) && (want - frame != 1)) || ((aim == 2) && (want - frame != 2)) ||
        ((aim == 3) && (want != sw_frame + 1)) ||
        ((aim == 0) && (want - frame != rejoin_lead(
            LAMBDA
        )))) begin
      $error(
          "entry at position %0d of a %0d-slot frame gives a lead of %0d frames, the test aims at case %0d",
          pos, len, want - frame, aim);
      errors++;
    end

    while (!tm[victim].input_enable) begin
      @(negedge clk);
      if (longint'(tm[victim].slot) > start + 4) begin
        $error("input role not back by slot %0d", start);
        errors++;
        return;
      end
    end
    expect_eq("rejoin frame", longint'(tm[victim].frame), want);
    expect_eq("rejoin position", longint'(tm[victim].pos), 0);
    expect_eq("rejoin slot", longint'(tm[victim].slot), start);
    $display("rejoin: entry at position %0d of a %0d-slot frame, input role %0d slots later", pos,
             len, start - entry);
    wait_all_up(8 * N);
    for (int o = 0; o < N; o++)
      if (o != victim)
        expect_eq($sformatf("node %0d brings %0d up in frame", o, victim), up_frame[o][victim],
                  want);
    check_rejoin = 1'b0;
  endtask

  // A node relearns its timing in frames of 65,536 slots, first far from a frame boundary and then
  // within the rejoin budget of one. With +next_len a switch to frames of that length follows the
  // second relearn's frame. With +short the frames stay at FRAME slots, below the budget, and
  // +to_long adds a relearn a few frames before a switch to frames of 65,536 slots.
  task automatic test_long_rejoin();
    localparam int LONG = 65_536;
    int victim;
    int next_len;
    longint budget;
    longint delay;
    victim   = 1;
    budget   = rejoin_lead(LAMBDA) * N;
    next_len = 0;
    void'($value$plusargs("next_len=%d", next_len));

    if ($test$plusargs("short")) begin
      cold_len = FRAME;
      start_fabric();
      @(negedge clk);
      rj_segs = 1;
      rj_len[0] = FRAME;
      rj_frame[0] = longint'(tm[0].frame);
      rj_start[0] = longint'(tm[0].slot) - longint'(tm[0].pos);
      rejoin_once(victim, rj_frame[0] + 2, 1, 0, delay);

      // Then a switch to long frames a few short frames after the entry frame
      if ($test$plusargs("to_long")) begin
        wait_cycles(2 * 4 * FRAME);
        @(negedge clk);
        rj_frame[1] = longint'(tm[0].frame) + 6;
        rj_start[1] = rj_frame_start(rj_frame[1]);
        rj_len[1] = LONG;
        rj_segs = 2;
        for (int n = 0; n < N; n++) begin
          ctrl[n].switch_armed = 1'b1;
          ctrl[n].switch_frame = LBS_FRAME_W'(rj_frame[1]);
          ctrl[n].switch_epoch = 4'd2;
          ctrl[n].switch_len   = LBS_FLEN_W'(LONG);
        end
        rejoin_once(victim, rj_frame[1] - 4, 0, 3, delay);
      end
      relock_account(victim);
      return;
    end

    cold_len = 64;
    start_fabric();
    @(negedge clk);
    rj_segs = 2;
    rj_len[0] = 64;
    rj_frame[0] = longint'(tm[0].frame);
    rj_start[0] = longint'(tm[0].slot) - longint'(tm[0].pos);
    rj_len[1] = LONG;
    rj_frame[1] = rj_frame[0] + 2;
    rj_start[1] = rj_start[0] + 2 * 64;
    if (next_len != 0) begin
      rj_segs = 3;
      rj_len[2] = next_len;
      rj_frame[2] = rj_frame[1] + 2;
      rj_start[2] = rj_start[1] + 2 * LONG;
    end
    for (int n = 0; n < N; n++) begin
      ctrl[n].switch_armed = 1'b1;
      ctrl[n].switch_frame = LBS_FRAME_W'(rj_frame[1]);
      ctrl[n].switch_epoch = 4'd2;
      ctrl[n].switch_len   = LBS_FLEN_W'(LONG);
    end

    // The second switch is armed once the first has taken effect
    if (next_len != 0) begin
      while (!((longint'(tm[0].frame) == rj_frame[1]) && (tm[0].pos == 16'd10))) @(negedge clk);
      for (int n = 0; n < N; n++) begin
        ctrl[n].switch_frame = LBS_FRAME_W'(rj_frame[2]);
        ctrl[n].switch_epoch = 4'd3;
        ctrl[n].switch_len   = LBS_FLEN_W'(next_len);
      end
    end

    // Far from the boundary, then within the budget of the next one by the delay just seen
    rejoin_once(victim, rj_frame[1], 2_000, 1, delay);
    rejoin_once(victim, rj_frame[1] + 1, LONG - budget / 2 - delay,
                ((next_len != 0) && (next_len < budget)) ? 0 : 2, delay);
    relock_account(victim);
  endtask

  // A peer that relocks and enters service, announced to come up at its rejoin frame, falls
  // silent before that frame: every peer holds it down 2N + 1 receive slots after its last good
  // cell, sends it nothing after, and never brings it up at the announced frame
  task automatic test_joining_timeout();
    int victim;
    bit pending;
    longint announced;
    longint t0;
    int downs0[N];
    int ups0[N];
    victim = 1;
    start_fabric();
    load_pct = 50;
    traffic  = 1'b1;
    wait_cycles(200);
    for (int q = 0; q < N; q++) rejoin_seen[q] = 1'b0;
    @(negedge clk);
    wait (!tm[victim].odd);
    slip[victim] = 1'b1;
    wait_out_of_service(victim, 4 * N + 20);
    t0 = gc;

    // In service again, and every peer has heard its rejoin frame and holds it joining
    pending = 1'b1;
    while (pending) begin
      @(negedge clk);
      pending = !rejoin_seen[victim] || (tm_raw[victim].node_state != LBS_NODE_IN_SERVICE);
      for (int o = 0; o < N; o++)
      if ((o != victim) && (peer_state[o][victim] != LBS_PEER_JOINING)) pending = 1'b1;
      if (gc - t0 > 8000) begin
        $error("relocked node never announced its rejoin");
        errors++;
        return;
      end
    end
    // Two rounds, so every peer has had an in-service status cell with the rejoin frame
    wait_cycles(2 * 2 * N);
    announced = rejoin_of[victim];
    if (longint'(tm[0].frame) + 2 > announced) begin
      $error("rejoin frame %0d too close to frame %0d for the test", announced, tm[0].frame);
      errors++;
    end
    for (int o = 0; o < N; o++) begin
      downs0[o] = cnt_down[o];
      ups0[o]   = cnt_up[o];
    end
    cut_tx[victim] = 1'b1;

    // Past the announced frame
    while (longint'(tm[0].frame) <= announced + 1) @(negedge clk);
    traffic = 1'b0;
    wait_cycles(2 * (4 * N + L + 8));
    for (int o = 0; o < N; o++) begin
      if (o == victim) continue;
      expect_eq($sformatf("node %0d sees %0d", o, victim), peer_state[o][victim], LBS_PEER_DOWN);
      expect_eq($sformatf("node %0d down slot after last good", o),
                down_rx_slot[o][victim] - last_alive[o][victim], 2 * N + 1);
      expect_eq($sformatf("node %0d downs counted", o), cnt_down[o] - downs0[o], 1);
      expect_eq($sformatf("node %0d ups counted", o), cnt_up[o] - ups0[o], 0);
      expect_eq($sformatf("node %0d fence_vec", o), fence_vec[o][victim], 1);
    end
    check_conservation(1'b0);
  endtask

  // A joining peer that has sent no good cell is never timed out, however long it stays silent.
  // Its first good cell starts the timeout, which fires 2N + 1 receive slots after its last one.
  task automatic test_joining_silent();
    int at;
    int victim;
    longint first_good;
    at = 0;
    victim = 2;
    start_fabric();
    cut_tx[victim] = 1'b1;
    pulse_ctrl(at, 1'b1, victim);
    wait_cycles(2 * (2 * N + 4));
    pulse_ctrl(at, 1'b0, victim);
    reset_counts();
    expect_eq("joining after the fence clear", peer_state[at][victim], LBS_PEER_JOINING);
    for (int c = 0; c < 2 * 10 * 2 * N; c++) begin
      @(negedge clk);
      if (peer_state[at][victim] != LBS_PEER_JOINING) begin
        $error("silent joining peer left joining in cycle %0d", gc);
        errors++;
        break;
      end
    end
    expect_eq("downs of a silent joining peer", cnt_down[at], 0);

    // The peer talks to us again until its first good cell arrives, then falls silent
    pulse_ctrl(victim, 1'b0, at);
    first_good = last_alive[at][victim];
    cut_tx[victim] = 1'b0;
    while (last_alive[at][victim] == first_good) @(negedge clk);
    cut_tx[victim] = 1'b1;
    while (peer_state[at][victim] != LBS_PEER_DOWN) begin
      @(negedge clk);
      if (longint'(tm[at].rx_slot) - last_alive[at][victim] > 2 * N + 4) begin
        $error("joining peer not timed out after its good cell");
        errors++;
        return;
      end
    end
    wait_cycles(8);
    expect_eq("down slot after last good", down_rx_slot[at][victim] - last_alive[at][victim],
              2 * N + 1);
    expect_eq("downs counted", cnt_down[at], 1);
  endtask

  // Signatures of the BvN table in force: node 1 has its own (or with +split the upper three
  // nodes share one), so it differs from most peers and stops, while the others count the one
  // peer that differs. An epoch switch to matching signatures clears the stops.
  task automatic test_sig();
    int group;
    longint f;
    group = $test$plusargs("split") ? 3 : 1;
    for (int n = 0; n < N; n++) begin
      bvn_on[n] = 1'b1;
      sig_table[n][1] = 32'h5eed_0001;
      sig_table[n][2] = 32'h5eed_0002;
    end
    if (group == 1) sig_table[1][1] = 32'h5eed_0f01;
    else for (int n = N - group; n < N; n++) sig_table[n][1] = 32'h5eed_0f01;
    start_fabric();
    load_pct = 40;
    traffic  = 1'b1;
    wait_cycles(2 * 4 * N * 4);
    for (int n = 0; n < N; n++) begin
      bit odd_one;
      int expected_differ;
      odd_one = (group == 1) ? (n == 1) : (n >= N - group);
      expected_differ = odd_one ? (N - group) : group;
      expect_eq($sformatf("node %0d stops", n), sig_stop[n], ref_stop[n]);
      // The reference agrees with the plain majority of the whole fabric
      expect_eq($sformatf("node %0d majority", n), ref_stop[n], 2 * expected_differ > N - 1);
      expect_eq($sformatf("node %0d signature differences", n), cnt_sig_peer[n], ref_sig_peer[n]);
      $display("node %0d: %0d peers differ, %0d differences counted, stop %0b", n, expected_differ,
               cnt_sig_peer[n], sig_stop[n]);
      if (expected_differ != 0 && ref_sig_peer[n] == 0) begin
        $error("node %0d counted no difference", n);
        errors++;
      end
    end

    // Switch to epoch 2, where every node has the same table
    @(negedge clk);
    f = longint'(tm[0].frame) + 3;
    for (int n = 0; n < N; n++) begin
      ctrl[n].switch_armed = 1'b1;
      ctrl[n].switch_frame = LBS_FRAME_W'(f);
      ctrl[n].switch_epoch = 4'd2;
      ctrl[n].switch_len   = LBS_FLEN_W'(FRAME);
    end
    while (longint'(tm[0].frame) < f + 2) @(negedge clk);
    traffic = 1'b0;
    wait_cycles(2 * (4 * N + L + 8));
    for (int n = 0; n < N; n++) begin
      expect_eq($sformatf("node %0d stops in epoch 2", n), sig_stop[n], 0);
      expect_eq($sformatf("node %0d reference stops in epoch 2", n), ref_stop[n], 0);
      expect_eq($sformatf("node %0d signature differences", n), cnt_sig_peer[n], ref_sig_peer[n]);
    end
    expect_no_errors_counted(-1);
    for (int n = 0; n < N; n++) expect_eq($sformatf("node %0d downs", n), cnt_down[n], 0);
    check_conservation(1'b1);
  endtask

  // A node's own signature returns after a datapath reset while its peers' status cells arrive.
  // Every node holds the same table, so no node may count a difference or stop, whichever cycle
  // of the receive pipeline the own signature returns in. The sweep moves the return over the
  // cycles around the arrival of a peer's status cell.
  task automatic test_sig_reset();
    int victim;
    victim = 2;
    for (int n = 0; n < N; n++) begin
      bvn_on[n] = 1'b1;
      sig_table[n][1] = 32'h6932_55f3;
    end
    start_fabric();
    load_pct = 40;
    traffic  = 1'b1;
    wait_cycles(2 * 4 * N * 4);

    // The reset node has no table in force until its signature returns below
    bvn_on[victim] = 1'b0;
    reset_and_rejoin(victim, 1'b0);
    for (int offset = 0; offset < 6; offset++) begin
      if (offset != 0) begin
        @(posedge clk);
        bvn_on[victim] = 1'b0;
        wait_cycles(4 * N);
      end
      do @(posedge clk); while (!sig_pipe[victim][0].valid);
      repeat (offset) @(posedge clk);
      bvn_on[victim] = 1'b1;
      wait_cycles(4 * N);
    end
    traffic = 1'b0;
    wait_cycles(2 * (4 * N + L + 8));

    for (int n = 0; n < N; n++) begin
      expect_eq($sformatf("node %0d signature differences", n), cnt_sig_peer[n], 0);
      expect_eq($sformatf("node %0d reference differences", n), ref_sig_peer[n], 0);
      expect_eq($sformatf("node %0d stops", n), sig_stop[n], 0);
    end
    expect_no_errors_counted(victim);
    check_conservation(1'b0, victim);
  endtask

  // Sequence skips from a VOQ flush and a truncation, sent next to launches of the same flow
  task automatic test_skip();
    start_fabric();
    load_pct = 90;
    traffic = 1'b1;
    skips_sent = 0;
    for (int round = 0; round < 40; round++) begin
      wait_cycles(20 + $urandom_range(30));
      @(negedge clk);
      skip_req[$urandom_range(N-1)] = 1 + (round % 2);
    end
    wait_cycles(300);
    traffic = 1'b0;
    wait_cycles(2 * (4 * N + L + 8));
    expect_eq("skips sent", skips_sent, 40);
    expect_no_errors_counted(-1);
    check_conservation(1'b1);
  endtask

  // Epoch switch at a programmed frame on every node, then a switch that is skipped
  task automatic test_switch();
    longint f;
    longint sw_slot;
    start_fabric();
    load_pct = 70;
    traffic  = 1'b1;
    wait_cycles(100);
    @(negedge clk);
    f = longint'(tm[0].frame) + 3;
    for (int n = 0; n < N; n++) begin
      ctrl[n].switch_armed = 1'b1;
      ctrl[n].switch_frame = LBS_FRAME_W'(f);
      ctrl[n].switch_epoch = 4'd2;
      ctrl[n].switch_len   = LBS_FLEN_W'(2 * FRAME);
    end
    // Follow every node through the switch
    while (longint'(tm[0].frame) < f) @(negedge clk);
    sw_slot = longint'(tm[0].slot);
    for (int n = 0; n < N; n++) begin
      check_same_time(n, 0);
      expect_eq($sformatf("node %0d epoch", n), tm[n].epoch, 2);
      expect_eq($sformatf("node %0d previous epoch", n), tm[n].prev_epoch, 1);
      expect_eq($sformatf("node %0d frame length", n), tm[n].frame_len, 2 * FRAME);
      expect_eq($sformatf("node %0d epoch slot", n), tm[n].epoch_slot, sw_slot);
      expect_eq($sformatf("node %0d position", n), tm[n].pos, 0);
      expect_eq($sformatf("node %0d armed", n), tm[n].switch_armed, 0);
    end
    wait_cycles(2 * 3 * 2 * FRAME);
    // A switch for a frame already started is dropped
    @(negedge clk);
    for (int n = 0; n < N; n++) begin
      ctrl[n].switch_frame = tm[0].frame;
      ctrl[n].switch_epoch = 4'd3;
    end
    wait_cycles(4);
    for (int n = 0; n < N; n++) begin
      expect_eq($sformatf("node %0d late switch dropped", n), tm[n].switch_armed, 0);
      expect_eq($sformatf("node %0d epoch kept", n), tm[n].epoch, 2);
    end
    traffic = 1'b0;
    wait_cycles(2 * (4 * N + L + 8));
    expect_no_errors_counted(-1);
    check_conservation(1'b1);
  endtask

  initial begin
    for (int i = 0; i < 256; i++) begin
      bit [31:0] c;
      c = 32'(i) << 24;
      for (int k = 0; k < 8; k++) c = c[31] ? ((c << 1) ^ 32'h04C11DB7) : (c << 1);
      crc_table[i] = c;
    end
    errors = 0;
    gc = 0;
    cold_len = FRAME;
    launched_total = 0;
    sent_total = 0;
    delivered_total = 0;
    check_rejoin = 1'b0;
    learn_rst_n = 1'b0;
    learn_ctrl = '0;
    learn_good_valid = 1'b0;
    learn_good = '0;
    for (int n = 0; n < N; n++) begin
      rst_n[n] = 1'b0;
      launch_valid[n] = 1'b0;
      launch[n] = '0;
      cbuf_rsp_valid[n] = 1'b0;
      cbuf_rsp[n] = '0;
      mid_rd_valid[n] = 1'b0;
      mid_rd[n] = '0;
      launch_next[n] = 1'b0;
      skip_req[n] = 0;
      ded_next[n] = 1'b0;
      hold_launch[n] = 1'b0;
      flush_skip_valid[n] = 1'b0;
      flush_skip_dst[n] = '0;
      flush_skip_cells[n] = '0;
      flush_skip_ends[n] = '0;
      trunc_skip_valid[n] = 1'b0;
      trunc_skip_queue[n] = '0;
      trunc_skip_cells[n] = '0;
      trunc_skip_ends[n] = '0;
      tx_delay[n] = 1;
      rx_delay[n] = 1;
      cut_tx[n] = 1'b0;
      stamp_bad_src[n] = 1'b0;
      slip[n] = 1'b0;
      ctrl[n] = '0;
      bvn_on[n] = 1'b0;
      for (int e = 0; e < 16; e++) sig_table[n][e] = '0;
      bvn_sig[n] = '0;
      cioq_block[n] = '0;
      cioq_on[n] = 1'b0;
      cioq_on_changed[n] = 0;
      blk_en[n] = 1'b0;
      blk_slot_valid[n] = 1'b0;
      blk_made_valid[n] = 1'b0;
      blk_slot[n] = 0;
      blk_made_slot[n] = 0;
      for (int k = 1; k < 4; k++) begin
        tx_hist_data[n][k]  = '0;
        tx_hist_valid[n][k] = 1'b0;
        rx_hist_data[n][k]  = '0;
        rx_hist_valid[n][k] = 1'b0;
        rx_hist_sos[n][k]   = 1'b0;
      end
    end
    inj_kind = INJ_NONE;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    debug = $test$plusargs("debug");
    case (test)
      "basic": test_basic();
      "crc_s1": test_inject(INJ_CRC_S1);
      "crc_s2": test_inject(INJ_CRC_S2);
      "stamp_s1": test_inject(INJ_STAMP_S1);
      "stamp_status": test_inject(INJ_STAMP_STATUS);
      "epoch": test_inject(INJ_EPOCH_S1);
      "dst": test_inject(INJ_DST_S2);
      "dead": test_dead();
      "fence": test_fence();
      "reset": test_reset(2, 1'b0);
      "reset_master": test_reset(0, 1'b0);
      "marker": test_marker();
      "marker_twice": test_marker_twice();
      "slip": test_slip();
      "dies_joining": test_dies_joining();
      "learn": test_learn();
      "skip": test_skip();
      "switch": test_switch();
      "ded": test_ded();
      "oneway": test_oneway();
      "long_switch": test_long_switch();
      "long_rejoin": test_long_rejoin();
      "joining_timeout": test_joining_timeout();
      "joining_silent": test_joining_silent();
      "sig": test_sig();
      "sig_reset": test_sig_reset();
      "bad_stamp": test_bad_stamp();
      "cioq": test_cioq();
      "cioq_bit_off": test_cioq_bit_off();
      "slip_rx": test_slip_rx();
      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Learning-timer marker
  always_comb learn_sos = !gc[0];

  initial begin
    longint limit;
    limit = WATCHDOG;
    void'($value$plusargs("watchdog=%d", limit));
    #(2 * limit);
    $fatal(1, "watchdog: test %s did not finish", test);
  end

endmodule
