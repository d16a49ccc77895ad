// Testbench of the schedule table and the slot selector, with a behavioral VOQ

`ifndef LBS_TB_CFG
`define LBS_TB_CFG LBS_CFG_N4
`endif

module tb_lbs_sched;
  import lbs_pkg::*;

  localparam lbs_cfg_t CFG = lbs_pkg::`LBS_TB_CFG;
  localparam int N = CFG.nodes;
  localparam int C = CFG.classes;
  localparam int QUEUES = N * C;
  localparam int DEPTH = CFG.max_frame;
  localparam int DEQ_LAT = 2;
  localparam int WATCHDOG_CYCLES = 400000;

  // A switch must start at least H + N slots after the previous one (L = 6, M = 1, lambda = 1)
  localparam int SWITCH_MIN_SLOTS = (6 + N - 1 + 1 + 1) + N;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic por_n = 1'b1;
  logic preset_n = 1'b1;  // low at power-on and in the register-reset test alone

  always #5 clk = ~clk;

  // DUT ports
  lbs_time_t                            slot_time;
  lbs_ctrl_t                            ctrl;
  lbs_tbl_cfg_t    [               1:0] tbl_cfg_next;
  lbs_peer_state_e                      peer_state     [LBS_MAX_NODES];
  logic            [ LBS_MAX_NODES-1:0] fence_view     [LBS_MAX_NODES];
  logic                                 tbl_wr_valid;
  lbs_tbl_wr_t                          tbl_wr;
  logic                                 match_valid;
  lbs_match_t                           match;
  logic                                 active_table;
  logic                                 active_valid;
  lbs_sched_ev_t                        ev;
  logic            [        QUEUES-1:0] queue_nonempty;
  logic                                 deq_valid;
  lbs_deq_req_t                         deq;
  logic                                 deq_rsp_valid;
  lbs_deq_rsp_t                         deq_rsp;
  logic                                 launch_valid;
  lbs_launch_t                          launch;

  // Selector side of the table unit
  logic            [               1:0] bank_clear;
  logic            [               1:0] bank_ready;
  logic            [               1:0] bank_checking;
  lbs_bvn_cause_e                       bank_cause     [            2];
  lbs_bvn_plan_t                        plan           [            2];
  lbs_bvn_ev_t                          bvn_ev;
  lbs_bvn_ev_t                          check_ev;
  logic                                 step_valid;
  lbs_bvn_step_t                        bvn_step;
  logic                                 pick_in_valid;
  lbs_bvn_pick_t                        pick_in;
  logic                                 tbl_rd_req;
  logic            [  LBS_TBL_ADDR_W:0] tbl_rd_addr;
  logic                                 tbl_rd_gnt;
  logic                                 tbl_rd_valid;
  logic            [LBS_TBL_WORD_W-1:0] tbl_rd_data;
  logic                                 tbl_rd_sec;
  logic                                 tbl_rd_ded;
  logic                                 sig_stop;
  lbs_bvn_sig_t                         bvn_sig;
  logic                                 cioq_on;
  logic                                 cioq_step_valid;
  lbs_cioq_step_t                       cioq_step;
  logic                                 cioq_pick_valid;
  lbs_cioq_pick_t                       cioq_pick;
  logic                                 cioq_empty;

  lbs_sched_tbl #(
      .CFG(CFG)
  ) u_tbl (
      .clk          (clk),
      .rst_n        (rst_n),
      .por_n        (por_n),
      .slot_time    (slot_time),
      .ctrl         (ctrl),
      .tbl_cfg_next (tbl_cfg_next),
      .peer_state   (peer_state),
      .fence_view   (fence_view),
      .tbl_wr_valid (tbl_wr_valid),
      .tbl_wr       (tbl_wr),
      .tbl_clear    (tbl_clear),
      .bank_clear   (bank_clear),
      .bank_ready   (bank_ready),
      .plan         (plan),
      .bvn_ev       (bvn_ev),
      .step_valid   (step_valid),
      .step         (bvn_step),
      .pick_valid   (pick_in_valid),
      .pick         (pick_in),
      .tbl_rd_req   (tbl_rd_req),
      .tbl_rd_addr  (tbl_rd_addr),
      .tbl_rd_gnt   (tbl_rd_gnt),
      .tbl_rd_valid (tbl_rd_valid),
      .tbl_rd_data  (tbl_rd_data),
      .tbl_rd_sec   (tbl_rd_sec),
      .tbl_rd_ded   (tbl_rd_ded),
      .sig_stop       (sig_stop),
      .cioq_on        (cioq_on),
      .cioq_step_valid(cioq_step_valid),
      .cioq_step      (cioq_step),
      .cioq_pick_valid(cioq_pick_valid),
      .cioq_pick      (cioq_pick),
      .match_valid  (match_valid),
      .match        (match),
      .active_table (active_table),
      .active_valid (active_valid),
      .bvn_sig      (bvn_sig),
      .ev           (ev)
  );

`ifdef LBS_TB_REAL_SEL
  lbs_tbl_cfg_t tbl_cfg[2];

  assign tbl_cfg[0] = ctrl.tbl[0];
  assign tbl_cfg[1] = ctrl.tbl[1];

  lbs_bvn_sel #(
      .CFG(CFG)
  ) u_bvn_sel (
      .clk          (clk),
      .rst_n        (rst_n),
      .por_n        (por_n),
      .preset_n     (preset_n),
      .iso          (!preset_n),
      .tbl_cfg      (tbl_cfg),
      .check_start  (ctrl.tbl_check),
      .bank_clear   (bank_clear),
      .bank_ready   (bank_ready),
      .bank_checking(bank_checking),
      .cause        (bank_cause),
      .plan         (plan),
      .step_valid   (step_valid),
      .step         (bvn_step),
      .pick_valid   (pick_in_valid),
      .pick         (pick_in),
      .tbl_rd_req   (tbl_rd_req),
      .tbl_rd_addr  (tbl_rd_addr),
      .tbl_rd_gnt   (tbl_rd_gnt),
      .tbl_rd_valid (tbl_rd_valid),
      .tbl_rd_data  (tbl_rd_data),
      .tbl_rd_sec   (tbl_rd_sec),
      .tbl_rd_ded   (tbl_rd_ded),
      .ev           (bvn_ev),
      .check_ev     (check_ev)
  );
`endif

  lbs_slot_sel #(
      .CFG(CFG)
  ) u_sel (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl          (ctrl),
      .match_valid   (match_valid),
      .match         (match),
      .queue_nonempty(queue_nonempty),
      .deq_valid     (deq_valid),
      .deq           (deq),
      .deq_rsp_valid (deq_rsp_valid),
      .deq_rsp       (deq_rsp),
      .launch_valid  (launch_valid),
      .launch        (launch),
      .cioq_empty    (cioq_empty)
  );

  // ---------------------------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    lbs_peer_state_e peer[N];
    logic [N-1:0]    fence[N];
  } masks_t;

  typedef struct {
    bit     valid;
    longint mslot;
    int     epoch;
    int     out;
    int     cls;
    longint ptr;
    int     nends;
  } serve_t;

  int errors = 0;
  int empty_responses = 0;
  longint reset_done = -1;
  bit reset_request = 1'b1;  // applied at the start of the next cycle
  bit preg_request = 1'b0;  // register reset alone, likewise
  int preg_cycles = 0;
  int preg_reads = 0;
  string test_name;
  int node;
  longint cycle;

  // Timeline, the time of every slot, with jumps where the node relearns its timing
  lbs_time_t timeline[longint];
  lbs_time_t jump_to[longint];  // by target slot
  longint jump_origin[longint];  // by target slot: the last slot before the jump

  // Per-slot records of what the DUT saw
  masks_t masks_at[longint];  // by cycle
  masks_t masks_now;
  lbs_ctrl_t ctrl_next;

  // Each step drives ctrl from ctrl_next as the tests left it, so this is the next cycle's ctrl
  assign tbl_cfg_next = ctrl_next.tbl;

  bit wr_pending;
  int wr_table;
  int wr_addr;
  int wr_out;
  logic [LBS_TBL_WORD_W-1:0] wr_word;

  // Marker lock as the selector saw it in the last three cycles, and a pending relock. A relock
  // in an odd cycle repeats that cycle, as the slot timer does when the marker disagrees with its
  // free-running phase.
  logic [2:0] locked_hist;
  bit relock_request;
  bit relock_odd;

  // Table images and the model's table choice
  int table_image[2][DEPTH];  // output, or -1 for no entry
  bit pick_valid[longint];  // by first slot of a frame
  int pick_table[longint];
  bit pick_bvn[longint];
  bit pick_cioq[longint];
  bit sel_valid;
  int sel_table;
  bit sel_bvn;
  bit sel_cioq;

  // Table words as written, for the selector's reads, and the errors put into the RAM (1 for a
  // single flipped bit, 2 for two)
  logic [LBS_TBL_WORD_W-1:0] word_image[2][DEPTH];
  bit word_written[2][DEPTH];
  int word_error[2][DEPTH];
  longint unsigned noise_state = 64'h243f6a8885a308d3;
  int noise_seed;
  int flips[$][4];  // bank, address, first bit and bit count of a flip to come

  // BvN banks as the selector stand-in holds them, and the use sequence of the selector's rule
  bit bvn_ready[2];
  int bvn_entries[2];
  int bvn_len[2];
  bit [N-1:0] bvn_excl[2];
  logic [LBS_BVN_SIG_W-1:0] bvn_signature[2];
  int bvn_weight[2][DEPTH];
  int bvn_id[2][DEPTH];
  int bvn_out[2][DEPTH];  // output, or -1 for none
  int bvn_seq[2][LBS_BVN_MAX_FRAME];  // entry used at each position, or -1 when excluded
  // The first use of a visit that the selector fetches from the RAM rather than takes from the
  // plan, where an uncorrectable word shows
  bit bvn_fetched[2][LBS_BVN_MAX_FRAME];
  bit [1:0] eff_ready_prev;

  // Selector stand-in: picks two cycles after each step, and random reads of the table
  typedef struct {
    bit            valid;
    lbs_bvn_pick_t pick;
  } pick_slot_t;
  typedef struct {
    bit                        valid;
    logic [LBS_TBL_WORD_W-1:0] word;
    int                        error;
  } read_slot_t;
  pick_slot_t pick_pipe[2];
  read_slot_t read_pipe[2];
  logic [LBS_TBL_WORD_W-1:0] read_word_before[2][DEPTH];
  int read_error_before[2][DEPTH];
  bit restart_seen;
  bit err_latched;
  int err_at_pos = -1;  // error on the pick of this position in the next BvN frame
  int bad_pos = -1;  // position of an uncorrectable fetched entry in every frame from bad_from
  longint bad_from;
  int read_rate = 30;  // percent of cycles with a selector read
  bit sig_stop_request;
  logic [1:0] tbl_clear;  // with every window write and configuration write
  logic [1:0] config_clear;  // a configuration write, with a check start for READY in BvN mode
  logic [1:0] config_check;
  logic [1:0] refused_now;
  bit exp_frame_read;
  bit exp_step;

  // CIOQ scheduler stand-in: a grant or none for every step, given two cycles later, and the
  // mode in effect as the schedule table sees it
  typedef struct {
    bit             valid;
    lbs_cioq_pick_t pick;
  } cioq_slot_t;
  cioq_slot_t cioq_pipe[2];
  int cioq_grant[longint];  // by match slot: output granted, or -1
  bit cioq_on_next;
  bit exp_cioq_active;
  logic [N-1:0] exp_cioq_excl;
  bit want_empty[longint];  // by cycle
  int cioq_grant_rate = 70;
  int cioq_steps_active, cioq_matches, cioq_empties;
  lbs_time_t ahead_now;

  // Input-stage stops of the model: first slot of the stopped epoch, and first stopped slot
  longint stop_epoch_slot[$];
  longint stop_from[$];

  // Queue model
  longint enq_count[QUEUES];
  longint enq_pipe[3][QUEUES];
  bit backlogged[QUEUES];
  longint next_ptr;
  serve_t rsp_pipe[DEQ_LAT];
  bit rsp_ok_pipe[DEQ_LAT];

  // Selector model
  int cur_class[N];
  int credit[N];
  int strict_picks = 0;
  int credit_picks = 0;
  int reload_picks = 0;
  serve_t want_deq[longint];  // by cycle
  serve_t want_launch[longint];  // by cycle

  // Counts
  int want_miss, got_miss;
  int want_switch, got_switch;
  int want_refused, got_refused;
  int want_sec, got_sec;
  int sec_due[4];  // error counts of reads in flight, due when their event is
  int ded_due[4];
  int want_ded, got_ded;
  int want_sig_stop, got_sig_stop;
  int want_tbl_refused, got_tbl_refused;
  int steps_seen, reads_checked, bvn_matches, sig_checked, picks_checked;
  int served_frame  [longint][N];  // by match-slot frame and output
  int matches_valid;
  int matches_epoch [16];
  int dequeues;

  function automatic void fail(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  function automatic int mod(longint a, int b);
    return int'(((a % b) + b) % b);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Time model, from the specification's rules
  // ---------------------------------------------------------------------------------------------

  function automatic lbs_time_t next_slot_time(lbs_time_t cur);
    lbs_time_t nxt = cur;
    nxt.slot = cur.slot + 1;
    nxt.rx_slot = cur.rx_slot + 1;
    if (32'(cur.pos) + 1 == 32'(cur.frame_len)) begin
      nxt.pos   = '0;
      nxt.frame = cur.frame + 1;
      if (cur.switch_armed && nxt.frame == cur.switch_frame &&
          nxt.slot - cur.epoch_slot < SWITCH_MIN_SLOTS) begin
        nxt.switch_armed = 1'b0;
      end else if (cur.switch_armed && nxt.frame == cur.switch_frame) begin
        nxt.prev_epoch = cur.epoch;
        nxt.epoch = cur.switch_epoch;
        nxt.frame_len = cur.switch_len;
        nxt.epoch_slot = nxt.slot;
        nxt.switch_armed = 1'b0;
      end
      if (cur.rejoin_valid && nxt.frame == cur.rejoin_frame) begin
        nxt.input_enable = 1'b1;
        nxt.rejoin_valid = 1'b0;
      end
    end else begin
      nxt.pos = cur.pos + 1;
    end
    nxt.frame_start = nxt.pos == 0;
    return nxt;
  endfunction

  // Age and span of the epoch, saturated, which the timer keeps beside the epoch's first slot
  function automatic lbs_time_t with_epoch_span(lbs_time_t t);
    longint unsigned age;
    longint unsigned span;
    age = longint'(t.slot - t.epoch_slot);
    span = age + longint'(t.frame_len) - longint'(t.pos);
    t.epoch_age = (age >> LBS_AGE_W) != 0 ? '1 : LBS_AGE_W'(age);
    t.epoch_span = (span >> LBS_SPAN_W) != 0 ? '1 : LBS_SPAN_W'(span);
    return t;
  endfunction

  function automatic lbs_time_t time_of(longint slot);
    if (!timeline.exists(slot)) begin
      if (jump_to.exists(slot)) timeline[slot] = jump_to[slot];
      else timeline[slot] = next_slot_time(time_of(slot - 1));
    end
    return timeline[slot];
  endfunction

  function automatic longint frame_first_slot(longint slot);
    return slot - longint'(time_of(slot).pos);
  endfunction

  function automatic bit in_service(longint slot);
    return time_of(slot).node_state == LBS_NODE_IN_SERVICE;
  endfunction

  function automatic bit is_origin(longint slot);
    foreach (jump_origin[x]) if (jump_origin[x] == slot) return 1;
    return 0;
  endfunction

  function automatic longint jump_target(longint slot);
    foreach (jump_origin[x]) if (jump_origin[x] == slot) return x;
    return slot + 1;
  endfunction

  // The match shown in slot x was looked up in slot x-2 for slot x+1; it is only checked in full
  // when those slots follow each other in time.
  function automatic bit near_jump(longint slot);
    return is_origin(slot) || jump_to.exists(slot) || jump_to.exists(slot - 1);
  endfunction

  function automatic bit frame_is_cioq(longint t);
    longint first = frame_first_slot(t);
    return pick_valid.exists(first) && pick_valid[first] && pick_cioq[first];
  endfunction

  function automatic void drop_after(longint slot);
    longint keys[$];
    foreach (timeline[x]) if (x > slot) keys.push_back(x);
    foreach (keys[i]) timeline.delete(keys[i]);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Match model
  // ---------------------------------------------------------------------------------------------

  // Table picked for a frame: the ready table whose epoch is in force, table 0 first. The pick
  // is made in the odd cycle three slots before the frame's first slot.
  // A BvN bank is ready once the selector has accepted it, and is used only in frames of its own
  // length.
  function automatic bit bank_is_bvn(int b);
    return ctrl.tbl[b].mode == LBS_TBL_BVN;
  endfunction

  function automatic bit bank_is_cioq(int b);
    return ctrl.tbl[b].mode == LBS_TBL_CIOQ;
  endfunction

  // A CIOQ bank is ready while the mode is in effect and its frame is 64 N to 65,536 slots in
  // steps of N. A bank of mode 3 never is.
  function automatic bit eff_ready(int b);
    int len = int'(ctrl.tbl[b].bvn_len);
    case (ctrl.tbl[b].mode)
      LBS_TBL_FRAME: return ctrl.tbl[b].ready;
      LBS_TBL_BVN: return ctrl.tbl[b].ready && bvn_ready[b];
      LBS_TBL_CIOQ:
      return ctrl.tbl[b].ready && cioq_on && len % N == 0 && len >= 64 * N && len <= 65536;
      default: return 0;
    endcase
  endfunction

  function automatic void pick_for(longint first, int epoch, int frame_len);
    bit hit0 = eff_ready(0) && (ctrl.tbl[0].epoch == epoch);
    bit hit1 = eff_ready(1) && (ctrl.tbl[1].epoch == epoch);
    pick_valid[first] = hit0 || hit1;
    pick_table[first] = hit0 ? 0 : 1;
    pick_bvn[first]   = bank_is_bvn(pick_table[first]);
    pick_cioq[first]  = bank_is_cioq(pick_table[first]);
    if (pick_bvn[first] && bvn_len[pick_table[first]] != frame_len) pick_valid[first] = 0;
    if (pick_cioq[first] && int'(ctrl.tbl[pick_table[first]].bvn_len) != frame_len)
      pick_valid[first] = 0;
  endfunction

  function automatic bit stopped_at(longint t);
    longint epoch_slot = longint'(time_of(t).epoch_slot);
    foreach (stop_from[i]) if (stop_epoch_slot[i] == epoch_slot && t >= stop_from[i]) return 1;
    return 0;
  endfunction

  // The input role is on from the first slot of the rejoin frame. Whether the node stays in
  // service through slot t cannot be known when t is matched, so slot t-1 decides.
  function automatic bit input_role(longint t);
    lbs_time_t prior = time_of(t - 1);
    lbs_time_t here = next_slot_time(prior);
    return prior.input_enable || (prior.rejoin_valid && here.frame == prior.rejoin_frame);
  endfunction

  function automatic bit up_at(int k, masks_t m);
    return (k == node) || (m.peer[k] == LBS_PEER_UP);
  endfunction

  function automatic serve_t expected_match(longint t);
    serve_t    r;
    lbs_time_t tt = time_of(t);
    longint    first = frame_first_slot(t);
    masks_t    m = masks_at[2*(t-2)+1];
    int        j = mod(-t, N);
    int        k;
    r.valid = 0;
    r.mslot = t;
    r.epoch = tt.epoch;
    r.out   = -1;
    if (!pick_valid.exists(first)) return r;
    if (!pick_valid[first]) return r;
    if (!(input_role(t) && in_service(t - 1) && in_service(t - 3))) return r;
    if (stopped_at(t)) return r;
    if (pick_bvn[first]) begin
      int h = bvn_seq[pick_table[first]][tt.pos];
      if (h < 0) return r;
      k = bvn_out[pick_table[first]][h];
    end else if (pick_cioq[first]) begin
      k = cioq_grant.exists(t) ? cioq_grant[t] : -1;
    end else begin
      if (tt.pos >= DEPTH) return r;
      if (word_error[pick_table[first]][tt.pos] == 2) return r;
      k = table_image[pick_table[first]][tt.pos];
    end
    r.out = k;
    if (k < 0) return r;
    if (!up_at(k, m) || !up_at(j, m) || m.fence[j][k]) return r;
    r.valid = 1;
    return r;
  endfunction

  // Strict priority over deficit round robin, as the specification states it
  function automatic serve_t choose_class(serve_t m, logic [QUEUES-1:0] ne, lbs_ctrl_t cc);
    serve_t r = m;
    int k = m.out;
    int strict_best = -1;
    bit any_weighted = 0;
    r.valid = 0;
    if (!m.valid) return r;
    for (int c = 0; c < C; c++) begin
      if (ne[k*C+c] && (C == 1 || cc.class_strict[c])) strict_best = c;
    end
    if (C == 1) begin
      if (ne[k*C]) begin
        r.valid = 1;
        r.cls   = 0;
      end
      return r;
    end
    if (strict_best >= 0) begin
      r.valid = 1;
      r.cls   = strict_best;
      strict_picks++;
      return r;
    end
    for (int c = 0; c < C; c++) begin
      if (ne[k*C+c] && !cc.class_strict[c] && cc.class_quantum[c] != 0) any_weighted = 1;
    end
    if (!any_weighted) return r;
    r.valid = 1;
    if (ne[k*C+cur_class[k]] && !cc.class_strict[cur_class[k]] &&
        cc.class_quantum[cur_class[k]] != 0 && credit[k] > 0) begin
      r.cls = cur_class[k];
      credit[k]--;
      credit_picks++;
      return r;
    end
    for (int step = 1; step <= C; step++) begin
      int c = (cur_class[k] + step) % C;
      if (ne[k*C+c] && !cc.class_strict[c] && cc.class_quantum[c] != 0) begin
        cur_class[k] = c;
        credit[k] = cc.class_quantum[c] - 1;
        r.cls = c;
        reload_picks++;
        return r;
      end
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Queue model
  // ---------------------------------------------------------------------------------------------

  function automatic void enqueue(int q, int count);
    enq_pipe[0][q] += count;
  endfunction

  function automatic logic [QUEUES-1:0] nonempty_now();
    logic [QUEUES-1:0] v;
    for (int q = 0; q < QUEUES; q++) v[q] = backlogged[q] || (enq_count[q] > 0);
    return v;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // BvN selector stand-in and the selector's rule
  // ---------------------------------------------------------------------------------------------

  function automatic int stratum(int weight);
    int s = 0;
    while (s < LBS_BVN_STRATA - 1 && (2 << s) <= weight) s++;
    return s;
  endfunction

  // Entry of every position of a BvN frame by the selector's rule: credits per stratum, the
  // largest credit wins with ties to the larger stratum, and round robin inside the stratum with a
  // second use of an entry in some rounds
  function automatic void bvn_sequence(int b);
    int     first    [LBS_BVN_STRATA];
    int     count    [LBS_BVN_STRATA];
    longint uses     [LBS_BVN_STRATA];
    longint credit   [LBS_BVN_STRATA];
    int     ptr      [LBS_BVN_STRATA];
    longint round    [LBS_BVN_STRATA];
    bit     second   [LBS_BVN_STRATA];
    int     visits   [LBS_BVN_STRATA];
    int     used     [         DEPTH];
    longint wsum = 0;
    int     d = 0;
    for (int s = 0; s < LBS_BVN_STRATA; s++) begin
      first[s]  = 0;
      count[s]  = 0;
      uses[s]   = 0;
      credit[s] = 0;
      ptr[s]    = 0;
      round[s]  = 0;
      second[s] = 0;
      visits[s] = 0;
    end
    for (int h = 0; h < bvn_entries[b]; h++) begin
      int s = stratum(bvn_weight[b][h]);
      if (count[s] == 0) first[s] = h;
      count[s]++;
      uses[s] += bvn_weight[b][h];
      wsum += bvn_weight[b][h];
      used[h] = 0;
    end
    for (int j = 0; j < N; j++) d += bvn_excl[b][j];
    bvn_len[b] = int'(wsum * N / (N - d));

    for (int p = 0; p < bvn_len[b]; p++) begin
      int best = 0;
      int h;
      longint e;
      bit advance;
      if (bvn_excl[b][mod(-p, N)]) begin
        bvn_seq[b][p] = -1;
        continue;
      end
      for (int s = 0; s < LBS_BVN_STRATA; s++) credit[s] += uses[s];
      for (int s = 1; s < LBS_BVN_STRATA; s++) if (credit[s] >= credit[best]) best = s;
      credit[best] -= wsum;
      h = first[best] + ptr[best];
      bvn_seq[b][p] = h;
      used[h]++;
      bvn_fetched[b][p] = !second[best] && visits[best] >= LBS_BVN_PRIME;
      if (!second[best]) visits[best]++;

      e = longint'(bvn_weight[b][h]) - (longint'(1) << best);
      if (second[best]) begin
        second[best] = 0;
        advance = 1;
      end else if (((round[best] * e) % (longint'(1) << best)) + e >= (longint'(1) << best)) begin
        second[best] = 1;
        advance = 0;
      end else begin
        advance = 1;
      end
      if (advance) begin
        ptr[best]++;
        if (ptr[best] == count[best]) begin
          ptr[best]   = 0;
          round[best] = (round[best] + 1) % (longint'(1) << best);
        end
      end
    end

    // Every entry used exactly its weight, every credit back at zero
    for (int h = 0; h < bvn_entries[b]; h++) begin
      if (used[h] != bvn_weight[b][h])
        fail($sformatf("model: entry %0d used %0d times, weight %0d", h, used[h], bvn_weight[b][h]
             ));
    end
    for (int s = 0; s < LBS_BVN_STRATA; s++) begin
      if (credit[s] != 0) fail($sformatf("model: stratum %0d ends the frame at %0d", s, credit[s]));
    end
  endfunction

  // Stops of the input stage, once per cause and epoch
  longint ded_stopped[$];
  longint sig_stopped[$];

  function automatic void note_stop(ref longint stopped[$], input longint epoch_slot,
                                    input longint from, ref int want);
    foreach (stopped[i]) if (stopped[i] == epoch_slot) return;
    stopped.push_back(epoch_slot);
    stop_epoch_slot.push_back(epoch_slot);
    stop_from.push_back(from);
    want++;
  endfunction

  // Selector inputs of this cycle. A signature stop reaches the lookups of later cycles.
  task automatic drive_selector(longint slot, lbs_time_t tt);
    sig_stop = sig_stop_request;
    if (sig_stop_request) begin
      note_stop(sig_stopped, longint'(tt.epoch_slot), (cycle + 5) / 2 + 1, want_sig_stop);
    end
    sig_stop_request = 0;
`ifdef LBS_TB_REAL_SEL
    for (int b = 0; b < 2; b++) begin
      bvn_ready[b] = bank_ready[b];
      bvn_signature[b] = plan[b].sig;
    end
`else
    bank_ready = {bvn_ready[1], bvn_ready[0]};
    for (int b = 0; b < 2; b++) begin
      plan[b]          = '0;
      plan[b].ok       = bvn_ready[b];
      plan[b].tb       = LBS_FLEN_W'(bvn_len[b]);
      plan[b].excluded = LBS_MAX_NODES'(bvn_excl[b]);
      plan[b].sig      = bvn_signature[b];
    end
    bvn_ev = '0;
    pick_in_valid = pick_pipe[1].valid;
    pick_in = pick_pipe[1].pick;

    // A read of a written word now and then, never in reset
    tbl_rd_req = 1'b0;
    tbl_rd_addr = '0;
    if (rst_n && (noise() % 100) < read_rate) begin
      int b = int'(noise() % 2);
      int a = int'(noise() % DEPTH);
      if (word_written[b][a]) begin
        tbl_rd_req  = 1'b1;
        tbl_rd_addr = {b[0], LBS_TBL_ADDR_W'(a)};
      end
    end
`endif
    cioq_on = cioq_on_next;
    cioq_pick_valid = cioq_pipe[1].valid;
    cioq_pick = cioq_pipe[1].pick;
    // The word a read of this cycle returns, before this cycle's write
    read_word_before  = word_image;
    read_error_before = word_error;
  endtask

  task automatic check_selector(longint slot, lbs_time_t tt);
    // Read port: the frame lookup first, the selector's word two cycles after its grant
    if (rst_n && tbl_rd_gnt !== !exp_frame_read)
      fail($sformatf("slot %0d: grant %0b with frame lookup %0b", slot, tbl_rd_gnt, exp_frame_read
           ));
    if (tbl_rd_valid !== read_pipe[1].valid) begin
      fail($sformatf(
           "slot %0d: table read data %0b, expected %0b", slot, tbl_rd_valid, read_pipe[1].valid));
    end else if (read_pipe[1].valid) begin
      reads_checked++;
      if (!preset_n) preg_reads++;
      if (read_pipe[1].error == 2) begin
        if (!tbl_rd_ded || tbl_rd_sec) fail("double error not flagged on a selector read");
      end else if (tbl_rd_data !== read_pipe[1].word || tbl_rd_ded ||
                   tbl_rd_sec !== (read_pipe[1].error == 1)) begin
        fail($sformatf(
             "selector read %h sec %0b ded %0b, expected %h error %0d",
             tbl_rd_data,
             tbl_rd_sec,
             tbl_rd_ded,
             read_pipe[1].word,
             read_pipe[1].error
             ));
      end
    end
    read_pipe[1] = read_pipe[0];
    read_pipe[0] = '{default: 0};
    if (tbl_rd_req && tbl_rd_gnt) begin
      int b = int'(tbl_rd_addr[LBS_TBL_ADDR_W]);
      int a = int'(tbl_rd_addr[LBS_TBL_ADDR_W-1:0]);
      read_pipe[0].valid = 1;
      read_pipe[0].word  = read_word_before[b][a];
      read_pipe[0].error = read_error_before[b][a];
      if (read_error_before[b][a] == 1) sec_due[3]++;
    end

    // Bank clears: a refused write leaves its bank alone. A cleared bank loses its check.
    if (bank_clear !== (tbl_clear & ~refused_now))
      fail($sformatf(
           "slot %0d: bank clear %b, expected %b", slot, bank_clear, tbl_clear & ~refused_now));
    for (int b = 0; b < 2; b++) begin
      if (bank_clear[b] && bvn_ready[b]) begin
        bvn_ready[b] = 0;
        restart_seen = 0;
      end
    end

    // Steps, answered two cycles later from the model's sequence of the bank named
    if (step_valid !== exp_step)
      fail($sformatf("slot %0d: step %0b, expected %0b", slot, step_valid, exp_step));
    if (pick_in_valid !== pick_pipe[1].valid) begin
      fail($sformatf("slot %0d: pick %0b, expected %0b", slot, pick_in_valid, pick_pipe[1].valid));
    end else if (pick_in_valid && (pick_in.used !== pick_pipe[1].pick.used ||
                                   pick_in.err !== pick_pipe[1].pick.err)) begin
      fail($sformatf(
           "slot %0d: pick used %0b err %0b, expected %0b %0b",
           slot,
           pick_in.used,
           pick_in.err,
           pick_pipe[1].pick.used,
           pick_pipe[1].pick.err
           ));
    end else if (pick_in_valid && pick_in.used && !pick_in.err &&
                 (pick_in.entry !== pick_pipe[1].pick.entry ||
                  pick_in.valid !== pick_pipe[1].pick.valid ||
                  (pick_in.valid && pick_in.out !== pick_pipe[1].pick.out))) begin
      fail($sformatf(
           "slot %0d: pick entry %0d valid %0b out %0d, expected %0d %0b %0d",
           slot,
           pick_in.entry,
           pick_in.valid,
           pick_in.out,
           pick_pipe[1].pick.entry,
           pick_pipe[1].pick.valid,
           pick_pipe[1].pick.out
           ));
    end
    if (pick_in_valid && pick_in.used && !pick_in.err) picks_checked++;
    pick_pipe[1] = pick_pipe[0];
    pick_pipe[0] = '{default: 0};

    // CIOQ steps at every lookup, each answered with a grant or none, in frames of every mode
    if (rst_n && cioq_step_valid !== (slot_time.odd && slot_time.locked))
      fail($sformatf("slot %0d: CIOQ step %0b", slot, cioq_step_valid));
    cioq_pipe[1] = cioq_pipe[0];
    cioq_pipe[0] = '{default: 0};
    if (rst_n && cioq_step_valid) begin
      lbs_cioq_pick_t p = '0;
      if (cioq_step.mslot !== ahead_now.slot || cioq_step.frame_start !== ahead_now.frame_start ||
          cioq_step.frame_end !== (32'(ahead_now.pos) + 1 == 32'(ahead_now.frame_len)) ||
          cioq_step.active !== exp_cioq_active ||
          cioq_step.excluded !== LBS_MAX_NODES'(exp_cioq_excl))
        fail($sformatf(
             "slot %0d: CIOQ step slot %0d start %0b end %0b active %0b excluded %b wrong",
             ahead_now.slot,
             cioq_step.mslot,
             cioq_step.frame_start,
             cioq_step.frame_end,
             cioq_step.active,
             cioq_step.excluded
             ));
      if (cioq_step.active) cioq_steps_active++;
      p.mslot = cioq_step.mslot;
      p.valid = int'(noise() % 100) < cioq_grant_rate;
      p.out = LBS_NODE_W'(noise() % N);
      cioq_grant[longint'(cioq_step.mslot)] = p.valid ? int'(p.out) : -1;
      cioq_pipe[0] = '{1, p};
    end
    if (step_valid) begin
      lbs_bvn_pick_t p = '0;
      int b = int'(bvn_step.bank);
      int pos = int'(bvn_step.pos);
      int h;
      steps_seen++;
      if (pos != int'(ahead_now.pos) || bvn_step.restart !== ahead_now.frame_start ||
          b != sel_table || bvn_step.excluded !== bvn_excl[b][mod(
              -longint'(ahead_now.slot), N
          )])
        fail($sformatf(
             "slot %0d: step bank %0d pos %0d restart %0b excluded %0b wrong",
             ahead_now.slot,
             b,
             pos,
             bvn_step.restart,
             bvn_step.excluded
             ));
      if (bvn_step.restart) begin
        restart_seen = 1;
        err_latched  = 0;
      end
      if (bad_pos >= 0 && longint'(ahead_now.slot) >= bad_from && pos == bad_pos) err_latched = 1;
      if (restart_seen && err_at_pos >= 0 && pos == err_at_pos) begin
        err_latched = 1;
        err_at_pos  = -1;
        note_stop(ded_stopped, longint'(ahead_now.epoch_slot), longint'(ahead_now.slot), want_ded);
      end
      h = (pos < bvn_len[b]) ? bvn_seq[b][pos] : -1;
      if ((h < 0) != bvn_step.excluded) fail($sformatf("position %0d: exclusion differs", pos));
      p.used = !bvn_step.excluded;
      p.err  = !restart_seen || err_latched;
      // An excluded slot's pick carries noise beside used = 0
      if (h >= 0) begin
        p.entry = LBS_TBL_ADDR_W'(h);
        p.valid = bvn_out[b][h] >= 0;
        p.out   = p.valid ? LBS_NODE_W'(bvn_out[b][h]) : LBS_NODE_W'(noise() % N);
      end else begin
        p.valid = noise() % 2 == 0;
        p.out   = LBS_NODE_W'(noise() % N);
      end
      pick_pipe[0].valid = 1;
      pick_pipe[0].pick  = p;
    end

    // The datapath's view of the banks. The registers take the check's results straight from it.
    if (u_tbl.tbl_ready !== {eff_ready(1), eff_ready(0)}) fail("effective table ready wrong");
    for (int b = 0; b < 2; b++) begin
      if (bank_ready[b] && (plan[b].tb !== LBS_FLEN_W'(bvn_len[b]) ||
                            plan[b].excluded[N-1:0] !== bvn_excl[b]))
        fail($sformatf(
             "table %0d ready with a plan of T_b %0d excluded %b, expected %0d %b",
             b,
             plan[b].tb,
             plan[b].excluded[N-1:0],
             bvn_len[b],
             bvn_excl[b]
             ));
    end

    // Signature of the current slot's frame, from the second slot of the frame on
    if (rst_n && reset_done >= 0 && tt.pos >= 1 && !near_jump(
            slot
        ) && pick_valid.exists(
            frame_first_slot(slot)
        )) begin
      longint first = frame_first_slot(slot);
      int b = pick_table[first];
      bit want_valid = pick_valid[first] && pick_bvn[first] && eff_ready_prev[b];
      sig_checked++;
      if (bvn_sig.valid !== want_valid) begin
        fail($sformatf(
             "slot %0d: signature valid %0b, expected %0b", slot, bvn_sig.valid, want_valid));
      end else if (want_valid && (bvn_sig.sig !== bvn_signature[b] ||
                                  bvn_sig.epoch !== tt.epoch)) begin
        fail($sformatf("slot %0d: signature %h epoch %0d wrong", slot, bvn_sig.sig, bvn_sig.epoch));
      end
    end
    for (int b = 0; b < 2; b++) eff_ready_prev[b] = eff_ready(b) && bank_is_bvn(b);
  endtask

  // A BvN table of a few entries, heaviest first, with padding of weight one and no output to
  // reach a multiple of N - d, and at most one excluded intermediate. The selector stand-in
  // accepts it some cycles after READY is written.
  task automatic load_bvn(int b, int epoch);
    prepare_bvn(b, epoch);
`ifdef LBS_TB_REAL_SEL
    await_check(b);
    if (!bank_ready[b] || bank_cause[b] != LBS_BVN_OK)
      fail($sformatf("BvN table %0d: ready %0b cause %0d", b, bank_ready[b], bank_cause[b]));
`else
    repeat (bvn_entries[b] + 16) step();
    bvn_ready[b] = 1;
`endif
  endtask

  // The words and configuration of a BvN table, with its check started in the next cycle
  task automatic prepare_bvn(int b, int epoch);
    int weights[$];
    int real_entries;
    int d;
    longint wsum = 0;
`ifndef LBS_TB_REAL_SEL
    bvn_ready[b] = 0;
`endif
    restart_seen = 0;
    ctrl_next.tbl[b].ready = 1'b0;
    config_clear[b] = 1'b1;
    bvn_excl[b] = '0;
    if (noise() % 2 == 0) bvn_excl[b][noise()%N] = 1'b1;
    d = $countones(bvn_excl[b]);
    for (int h = 0; h < 3 + int'(noise() % 5); h++) weights.push_back(1 + int'(noise() % 40));
    weights.rsort();
    real_entries = weights.size();
    foreach (weights[h]) wsum += weights[h];
    while (wsum % (N - d) != 0) begin
      weights.push_back(1);
      wsum++;
    end
    bvn_entries[b] = weights.size();
    foreach (weights[h]) begin
      lbs_bvn_entry_t entry;
      bit padding = h >= real_entries;
      bvn_weight[b][h] = weights[h];
      bvn_out[b][h] = (padding || noise() % 5 == 0) ? -1 : int'(noise() % N);
      entry.id = LBS_BVN_ID_W'(noise());
      bvn_id[b][h] = int'(entry.id);
      entry.valid = bvn_out[b][h] >= 0;
      entry.out = entry.valid ? LBS_NODE_W'(bvn_out[b][h]) : LBS_NODE_W'(noise());
      entry.wcode = LBS_BVN_WCODE_W'(weights[h] - 1);
      table_write_word(b, h, LBS_TBL_WORD_W'(entry));
      step();
    end
    bvn_signature[b] = noise();
    bvn_sequence(b);
    ctrl_next.tbl[b].mode = LBS_TBL_BVN;
    ctrl_next.tbl[b].epoch = LBS_EPOCH_W'(epoch);
    ctrl_next.tbl[b].entries = LBS_BVN_CNT_W'(bvn_entries[b]);
    ctrl_next.tbl[b].bvn_len = LBS_FLEN_W'(bvn_len[b]);
    ctrl_next.tbl[b].excluded = LBS_MAX_NODES'(bvn_excl[b]);
    ctrl_next.tbl[b].ready = 1'b1;
    config_clear[b] = 1'b1;
    config_check[b] = 1'b1;
  endtask

  // The check reads every entry once and may lose every other cycle to frame lookups
  task automatic await_check(int b);
    repeat (2) step();
    if (!bank_checking[b]) fail($sformatf("BvN table %0d: check not running", b));
    for (int c = 0; bank_checking[b]; c++) begin
      if (c > 2 * (bvn_entries[b] + 70)) $fatal(1, "BvN table %0d: check did not end", b);
      step();
    end
  endtask

  // Flip one or two data bits of a stored word that has no error yet
  task automatic flip_word(int b, int bits);
    int position = int'(noise() % (LBS_TBL_WORD_W - 1));
    int a = int'(noise() % (2 * N));
    while (word_error[b][a] != 0) a = (a + 1) % (2 * N);
    flips.push_back('{b, a, position, bits});
  endtask

  // Flips land at the start of the next cycle, before its reads
  task automatic apply_flips();
`ifdef LBS_RAM_MACROS
    if (flips.size() != 0) $fatal(1, "bit flips need the flop build of the table RAM");
`else
    foreach (flips[f]) begin
      int row = flips[f][0] * DEPTH + flips[f][1];
      for (int i = 0; i < flips[f][3]; i++) begin
        u_tbl.u_ram.u_table_ram.gen_flops.mem_q[row][flips[f][2]+i] =
            !u_tbl.u_ram.u_table_ram.gen_flops.mem_q[row][flips[f][2]+i];
      end
      word_error[flips[f][0]][flips[f][1]] = flips[f][3];
    end
    flips.delete();
`endif
  endtask

  // ---------------------------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------------------------

  // Noise for the bits that a check must ignore, from a generator of its own so the tests' other
  // random choices stay as they were
  function automatic logic [31:0] noise();
    noise_state = noise_state * 64'd6364136223846793005 + 64'd1442695040888963407;
    return noise_state[63:32];
  endfunction

  // Frame word: OUT and VALID, with noise in the other bits and in OUT of an empty entry
  function automatic logic [LBS_TBL_WORD_W-1:0] frame_word(int out);
    logic [LBS_TBL_WORD_W-1:0] w = noise();
    w[8] = out >= 0;
    if (out >= 0) w[LBS_NODE_W-1:0] = LBS_NODE_W'(out);
    return w;
  endfunction

  task automatic table_write_word(int tbl, int addr, logic [LBS_TBL_WORD_W-1:0] word);
    wr_pending = 1;
    wr_table = tbl;
    wr_addr = addr;
    wr_word = word;
    wr_out = word[8] ? int'(word[LBS_NODE_W-1:0]) : -1;
  endtask

  task automatic table_write(int tbl, int addr, int out);
    table_write_word(tbl, addr, frame_word(out));
  endtask

  task automatic step();
    longint                 slot;
    bit                     odd;
    lbs_time_t              tt;
    serve_t                 m;
    logic      [QUEUES-1:0] ne;
    bit                     pick_now;
    @(negedge clk);
    slot  = cycle >> 1;
    odd   = cycle[0];
    tt    = time_of(slot);

    // Inputs of this cycle
    rst_n = !reset_request;
    if (!reset_request) begin
      preset_n = 1'b1;
      por_n = 1'b1;
    end
    if (preg_request) preset_n = 1'b0;
    if (preg_request) preg_cycles++;
    slot_time     = with_epoch_span(tt);
    slot_time.odd = odd;
    ctrl          = ctrl_next;
    tbl_clear     = config_clear;
    if (wr_pending) tbl_clear[wr_table] = 1'b1;
    ctrl.tbl_clear = tbl_clear;
    ctrl.tbl_check = config_check;
    config_clear   = '0;
    config_check   = '0;
    refused_now    = '0;
    tbl_wr_valid   = wr_pending;
    tbl_wr         = '0;
    if (wr_pending) begin
      tbl_wr.table_sel = wr_table[0];
      tbl_wr.addr      = LBS_TBL_ADDR_W'(wr_addr);
      tbl_wr.word      = wr_word;
    end
    masks_at[cycle] = masks_now;
    apply_flips();
    drive_selector(slot, tt);

    // A switch seen in the timeline counts if the node was in service when it was looked up
    if (!odd && rst_n && !jump_to.exists(
            slot
        ) && timeline.exists(
            slot - 1
        ) && time_of(
            slot - 1
        ).epoch_slot != tt.epoch_slot && in_service(
            slot - 3
        ))
      want_switch++;
    for (int k = 0; k < LBS_MAX_NODES; k++) begin
      peer_state[k] = (k < N) ? masks_now.peer[k] : LBS_PEER_DOWN;
      fence_view[k] = '0;
      if (k < N) fence_view[k][N-1:0] = masks_now.fence[k];
    end

    // Queue state: enqueues of two cycles ago, dequeues of earlier cycles
    for (int q = 0; q < QUEUES; q++) begin
      enq_count[q] += enq_pipe[2][q];
      enq_pipe[2][q] = enq_pipe[1][q];
      enq_pipe[1][q] = enq_pipe[0][q];
      enq_pipe[0][q] = 0;
    end
    ne = nonempty_now();
    queue_nonempty = ne;

    // Dequeue response
    deq_rsp_valid = rsp_pipe[DEQ_LAT-1].valid;
    deq_rsp = '0;
    if (rsp_pipe[DEQ_LAT-1].valid) begin
      deq_rsp.ok = rsp_ok_pipe[DEQ_LAT-1];
      deq_rsp.ptr = LBS_PTR_W'(rsp_pipe[DEQ_LAT-1].ptr);
      deq_rsp.nends = 3'(rsp_pipe[DEQ_LAT-1].nends);
      if (rsp_ok_pipe[DEQ_LAT-1]) want_launch[cycle+1] = rsp_pipe[DEQ_LAT-1];
    end

    // Model: the table pick three slots ahead of a frame start, a table write against the table
    // in use, and the class choice in cycle 2t-1
    pick_now = 0;
    exp_frame_read = 0;
    exp_step = 0;
    exp_cioq_active = 0;
    exp_cioq_excl = '0;
    if (odd && rst_n && tt.locked) begin
      lbs_time_t ahead = next_slot_time(next_slot_time(next_slot_time(tt)));
      bit use_valid = sel_valid;
      int use_table = sel_table;
      bit use_bvn = sel_bvn;
      bit use_cioq = sel_cioq;
      ahead_now = ahead;
      if (ahead.frame_start) begin
        pick_now = 1;
        pick_for(ahead.slot, ahead.epoch, int'(ahead.frame_len));
        use_valid = pick_valid[ahead.slot];
        use_table = pick_table[ahead.slot];
        use_bvn   = pick_bvn[ahead.slot];
        use_cioq  = pick_cioq[ahead.slot];
        if ($test$plusargs("debug"))
          $display(
              "pick slot %0d epoch %0d ready %b ep %h -> %0d %0d",
              ahead.slot,
              ahead.epoch,
              {
                eff_ready(1), eff_ready(0)
              },
              {
                ctrl.tbl[1].epoch, ctrl.tbl[0].epoch
              },
              pick_valid[ahead.slot],
              pick_table[ahead.slot]
          );
        if (in_service(slot)) begin
          if (!pick_valid[ahead.slot]) want_miss++;
        end
      end
      exp_frame_read = use_valid && !use_bvn && !use_cioq && (ahead.pos < DEPTH);
      exp_step = use_valid && use_bvn;
      exp_cioq_active = use_valid && use_cioq;
      if (exp_cioq_active) exp_cioq_excl = ctrl.tbl[use_table].excluded[N-1:0];
      if (exp_frame_read) begin
        if (word_error[use_table][ahead.pos] == 1) sec_due[3]++;
        if (word_error[use_table][ahead.pos] == 2) ded_due[3]++;
      end
    end
    if (wr_pending) begin
      bit refused = (sel_valid && sel_table == wr_table) || (pick_now && pick_valid[ahead_slot(
          tt
      )] && pick_table[ahead_slot(
          tt
      )] == wr_table);
      if (refused) begin
        want_refused++;
        refused_now[wr_table] = 1'b1;
      end else if (wr_addr < DEPTH) begin
        table_image[wr_table][wr_addr]  = wr_out;
        word_image[wr_table][wr_addr]   = wr_word;
        word_written[wr_table][wr_addr] = 1;
        word_error[wr_table][wr_addr]   = 0;
      end
      if ($test$plusargs("debug"))
        $display(
            "slot %0d odd %0d write t%0d a%0d o%0d refused %0d",
            slot,
            odd,
            wr_table,
            wr_addr,
            wr_out,
            refused
        );
      wr_pending = 0;
    end
    if (pick_now) begin
      sel_valid = pick_valid[ahead_slot(tt)];
      if (sel_valid) begin
        sel_table = pick_table[ahead_slot(tt)];
        sel_bvn   = pick_bvn[ahead_slot(tt)];
        sel_cioq  = pick_cioq[ahead_slot(tt)];
      end
    end
    if (odd && rst_n && !near_jump(slot)) begin
      m = expected_match(slot + 1);
      want_deq[cycle+1] = choose_class(m, ne, ctrl);
      if (m.valid && frame_is_cioq(slot + 1) && !want_deq[cycle+1].valid) begin
        want_empty[cycle+1] = 1;
      end
    end

    #1;
    check_outputs(slot, odd);
    check_selector(slot, tt);

    // Responses of this cycle's dequeue
    for (int i = DEQ_LAT - 1; i > 0; i--) begin
      rsp_pipe[i] = rsp_pipe[i-1];
      rsp_ok_pipe[i] = rsp_ok_pipe[i-1];
    end
    rsp_pipe[0].valid = 1'b0;
    rsp_ok_pipe[0] = 1'b0;
    if (deq_valid) begin
      int q = int'(deq.qid[LBS_CLASS_W+:LBS_NODE_W]) * C + int'(deq.qid[LBS_CLASS_W-1:0]);
      rsp_pipe[0] = want_deq.exists(cycle) ? want_deq[cycle] : '{default: 0};
      rsp_pipe[0].valid = 1'b1;
      rsp_pipe[0].ptr = next_ptr;
      next_ptr++;
      rsp_pipe[0].nends = $urandom_range(4);
      rsp_ok_pipe[0] = backlogged[q] || enq_count[q] > 0;
      if (!rsp_ok_pipe[0]) empty_responses++;
      if (!backlogged[q] && enq_count[q] > 0) enq_count[q]--;
    end
    want_deq.delete(cycle);

    got_miss += ev.table_miss;
    got_switch += ev.epoch_switch;
    got_refused += ev.write_refused;
    got_sec += ev.bvn_sec;
    got_ded += ev.bvn_ded;
    got_sig_stop += ev.sig_stop;
`ifdef LBS_TB_REAL_SEL
    got_tbl_refused += check_ev.refused;
`endif
    if (ev.tbl_refused) fail("refused table among the datapath's events");
    want_sec += sec_due[0];
    want_ded += ded_due[0];
    for (int i = 0; i < 3; i++) begin
      sec_due[i] = sec_due[i+1];
      ded_due[i] = ded_due[i+1];
    end
    sec_due[3]  = 0;
    ded_due[3]  = 0;
    locked_hist = {locked_hist[1:0], tt.locked};
    if (relock_request && !tt.locked && (odd == relock_odd)) begin
      lbs_time_t t0 = tt;
      t0.locked = 1'b1;
      drop_after(slot);
      timeline[slot] = t0;
      relock_request = 0;
      if (odd) return;
    end
    cycle++;
    if (odd && is_origin(slot)) cycle = 2 * jump_target(slot);
  endtask

  function automatic longint ahead_slot(lbs_time_t tt);
    return longint'(tt.slot) + 3;
  endfunction

  task automatic check_outputs(longint slot, bit odd);
    serve_t m;
    serve_t d;

    // Match of slot t = slot + 1 in the even cycle of slot t - 1, when the marker has been locked
    // through the lookup
    if (odd) begin
      if (match_valid) fail($sformatf("slot %0d: match in an odd cycle", slot));
    end else if (!match_valid) begin
      if (cycle >= reset_done + 6 && reset_done >= 0 && (&locked_hist))
        fail($sformatf("slot %0d: no match", slot));
    end else if (!(&locked_hist)) begin
      fail($sformatf("slot %0d: match looked up or carried while unlocked", slot));
    end else if (near_jump(slot)) begin
      if (match.valid) fail($sformatf("slot %0d: valid match across a jump", slot));
    end else begin
      m = expected_match(slot + 1);
      if (match.mslot !== LBS_SLOT_W'(slot + 1)) begin
        fail($sformatf("slot %0d: match slot %0d", slot, match.mslot));
      end else if (match.valid !== m.valid) begin
        fail($sformatf(
             "match slot %0d: valid %0b, expected %0b (out %0d)",
             slot + 1,
             match.valid,
             m.valid,
             m.out
             ));
      end else if (m.valid && (match.out !== LBS_NODE_W'(m.out) ||
                               match.epoch !== LBS_EPOCH_W'(m.epoch) ||
                               match.cioq !== frame_is_cioq(slot + 1))) begin
        fail($sformatf(
             "match slot %0d: out %0d epoch %0d, expected %0d %0d",
             slot + 1,
             match.out,
             match.epoch,
             m.out,
             m.epoch
             ));
      end
      if (match.valid) begin
        matches_valid++;
        matches_epoch[match.epoch]++;
        if (pick_bvn.exists(frame_first_slot(slot + 1))) begin
          if (pick_bvn[frame_first_slot(slot+1)]) bvn_matches++;
        end
        if (frame_is_cioq(slot + 1)) cioq_matches++;
      end
    end

    // A CIOQ grant with no eligible class in cycle 2t
    if (cioq_empty !== want_empty.exists(cycle)) begin
      fail($sformatf("cycle %0d: CIOQ empty grant %0b, expected %0b", cycle, cioq_empty,
                     want_empty.exists(cycle)));
    end
    if (cioq_empty) cioq_empties++;
    want_empty.delete(cycle);

    // Dequeue in cycle 2t
    d = want_deq.exists(cycle) ? want_deq[cycle] : '{default: 0};
    if (deq_valid !== d.valid) begin
      fail($sformatf(
           "cycle %0d slot %0d: dequeue %0b, expected %0b", cycle, slot, deq_valid, d.valid));
    end else if (d.valid && (deq.qid !== queue_of(LBS_NODE_W'(d.out), LBS_CLASS_W'(d.cls)))) begin
      fail($sformatf(
           "match slot %0d: dequeue queue %0d/%0d, expected %0d/%0d",
           d.mslot,
           deq.qid[LBS_CLASS_W+:LBS_NODE_W],
           deq.qid[LBS_CLASS_W-1:0],
           d.out,
           d.cls
           ));
    end
    if (deq_valid && d.valid) begin
      longint frame = longint'(time_of(d.mslot).frame);
      dequeues++;
      served_frame[frame][d.out] += 1;
    end

    // Launch in cycle 2t + 3
    d = want_launch.exists(cycle) ? want_launch[cycle] : '{default: 0};
    if (launch_valid !== d.valid) begin
      fail($sformatf("cycle %0d: launch %0b, expected %0b", cycle, launch_valid, d.valid));
    end else if (d.valid && (launch.mslot !== LBS_SLOT_W'(d.mslot) ||
                             launch.dst !== LBS_NODE_W'(d.out) ||
                             launch.cls !== LBS_CLASS_W'(d.cls) ||
                             launch.epoch !== LBS_EPOCH_W'(d.epoch) ||
                             launch.ptr !== LBS_PTR_W'(d.ptr) || launch.nends !== 3'(d.nends))) begin
      fail($sformatf("cycle %0d: launch of match slot %0d wrong", cycle, d.mslot));
    end
    want_launch.delete(cycle);
  endtask

  task automatic run_slots(int count);
    longint stop = (cycle >> 1) + count;
    while ((cycle >> 1) < stop) step();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Set-up helpers
  // ---------------------------------------------------------------------------------------------

  task automatic do_reset();
    if (cycle[0]) step();
    hold_reset();
    repeat (4) step();
    release_reset();
  endtask

  // Datapath reset from the next cycle on. Table reads in flight still return their words.
  task automatic hold_reset();
    reset_request = 1'b1;
    reset_done = -1;
    want_deq.delete();
    want_launch.delete();
    for (int i = 0; i < DEQ_LAT; i++) begin
      rsp_pipe[i] = '{default: 0};
      rsp_ok_pipe[i] = 0;
    end
    for (int i = 0; i < 2; i++) pick_pipe[i] = '{default: 0};
    sel_valid    = 0;
    restart_seen = 0;
    err_latched  = 0;
    sec_due      = '{default: 0};
    ded_due      = '{default: 0};
  endtask

  // Released in an even cycle, so that the first lookup has its look-ahead time
  task automatic release_reset();
    if (cycle[0]) step();
    reset_request = 1'b0;
    reset_done = cycle;
    pick_valid.delete();
    pick_table.delete();
    pick_bvn.delete();
    pick_cioq.delete();
    cioq_grant.delete();
    want_empty.delete();
    sel_cioq = 0;
    for (int i = 0; i < 2; i++) cioq_pipe[i] = '{default: 0};
    sel_valid = 0;
    sel_table = 0;
    sel_bvn   = 0;
    for (int k = 0; k < N; k++) begin
      cur_class[k] = 0;
      credit[k] = 0;
    end
    want_deq.delete();
    want_launch.delete();
  endtask

  // Time of a node in service from slot s on, frame 0 at slot 0
  function automatic lbs_time_t cold_time(longint s, int frame_len, int epoch);
    lbs_time_t t0 = '0;
    t0.node_state = LBS_NODE_IN_SERVICE;
    t0.locked = 1'b1;
    t0.tx_enable = 1'b1;
    t0.input_enable = 1'b1;
    t0.slot = LBS_SLOT_W'(s);
    t0.rx_slot = LBS_SLOT_W'(s - 1);
    t0.frame = LBS_FRAME_W'(s / frame_len);
    t0.pos = LBS_POS_W'(s % frame_len);
    t0.frame_start = (s % frame_len) == 0;
    t0.frame_len = LBS_FLEN_W'(frame_len);
    t0.epoch = LBS_EPOCH_W'(epoch);
    t0.prev_epoch = LBS_EPOCH_W'(epoch);
    return t0;
  endfunction

  task automatic start(int frame_len, int epoch, longint first_slot);
    for (int c = 0; c < LBS_MAX_CLASSES; c++) ctrl_next.class_quantum[c] = LBS_QUANTUM_W'(1);
    timeline.delete();
    cycle = 2 * first_slot;
    timeline[first_slot] = cold_time(first_slot, frame_len, epoch);
    for (int n = 0; n < N; n++) begin
      masks_now.peer[n]  = LBS_PEER_UP;
      masks_now.fence[n] = '0;
    end
    do_reset();
  endtask

  // Program a switch in the timeline from slot s on
  function automatic void arm_switch(longint s, int frame, int epoch, int frame_len);
    lbs_time_t t0 = time_of(s);
    t0.switch_armed = 1'b1;
    t0.switch_frame = LBS_FRAME_W'(frame);
    t0.switch_epoch = LBS_EPOCH_W'(epoch);
    t0.switch_len   = LBS_FLEN_W'(frame_len);
    drop_after(s);
    timeline[s] = t0;
  endfunction

  task automatic load_table(int tbl, int epoch, int entries[]);
    for (int a = 0; a < entries.size(); a++) begin
      table_write(tbl, a, entries[a]);
      step();
    end
    ctrl_next.tbl[tbl].epoch = LBS_EPOCH_W'(epoch);
    ctrl_next.tbl[tbl].ready = 1'b1;
  endtask

  function automatic void random_entries(ref int entries[], input int len, input int fill);
    entries = new[len];
    foreach (entries[a]) entries[a] = ($urandom_range(99) < fill) ? $urandom_range(N - 1) : -1;
  endfunction

  function automatic void random_classes();
    for (int c = 0; c < LBS_MAX_CLASSES; c++) begin
      ctrl_next.class_strict[c]  = ($urandom_range(3) == 0);
      ctrl_next.class_quantum[c] = LBS_QUANTUM_W'($urandom_range(4));
    end
  endfunction

  function automatic void random_masks();
    for (int n = 0; n < N; n++) begin
      int r = $urandom_range(9);
      masks_now.peer[n] = (r == 0) ? LBS_PEER_DOWN : (r == 1) ? LBS_PEER_JOINING : LBS_PEER_UP;
      for (int k = 0; k < N; k++) masks_now.fence[n][k] = ($urandom_range(15) == 0);
    end
  endfunction

  function automatic void random_enqueues(int rate);
    for (int q = 0; q < QUEUES; q++) if ($urandom_range(99) < rate) enqueue(q, 1);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------

  // Loading, entries and masks: both tables, random entries, random masks and queues
  task automatic test_load();
    int e0[];
    int e1[];
    int frame_len = 2 * N;
    start(frame_len, 3, 40 * frame_len + 5);
    random_classes();
    random_entries(e0, frame_len, 80);
    load_table(0, 3, e0);
    random_entries(e1, DEPTH, 70);
    load_table(1, 4, e1);
    for (int r = 0; r < 200; r++) begin
      if (r % 8 == 0) random_masks();
      random_enqueues(20);
      step();
      step();
    end
    // Both tables qualify and table 0 is used; then table 0 is withdrawn and table 1 takes over
    ctrl_next.tbl[1].epoch = 3;
    run_slots(3 * frame_len);
    ctrl_next.tbl[0].ready = 1'b0;
    run_slots(3 * frame_len);
    if (sel_table != 1) fail("table 1 did not take over");
    // Writes to the active table are refused, to the other taken
    for (int a = 0; a < 4; a++) begin
      table_write(sel_table, a, (a + 1) % N);
      step();
      step();
    end
    for (int a = 0; a < 4; a++) begin
      table_write(1 - sel_table, a, a % N);
      step();
      step();
    end
    run_slots(6 * frame_len);
    if (want_refused == 0) fail("no refused write");
  endtask

  // Epoch switch at a programmed frame, a missing table, and a node relearning its timing
  // after the switch frame (the table is found by its epoch, never by the switch)
  task automatic test_switch();
    int        e0 [];
    int        e1 [];
    int        e2 [];
    longint    s;
    lbs_time_t t0;
    int        f;
    start(N, 5, 20 * N + 1);
    for (int q = 0; q < QUEUES; q++) backlogged[q] = 1;
    random_entries(e0, N, 100);
    load_table(0, 5, e0);
    random_entries(e1, 3 * N, 100);
    load_table(1, 6, e1);
    run_slots(3 * N);

    // Switch to epoch 6 and frame length 3N
    s = cycle >> 1;
    f = time_of(s).frame + 3;
    arm_switch(s, f, 6, 3 * N);
    run_slots(12 * N);
    if (time_of(cycle >> 1).epoch != 6) fail("switch did not happen");

    // Switch to epoch 7 with no table: misses until table 0 is loaded with epoch 7. A switch
    // armed for the frame after it comes too soon and is skipped.
    s = cycle >> 1;
    f = time_of(s).frame + 2;
    arm_switch(s, f, 7, 2 * N);
    while (time_of(cycle >> 1).frame != f) step();
    arm_switch((cycle >> 1) + 1, f + 1, 10, N);
    run_slots(10 * N);
    if (time_of(cycle >> 1).epoch != 7) fail("switch to epoch 7 not made, or the next not skipped");
    ctrl_next.tbl[0].ready = 1'b0;
    step();
    random_entries(e2, 2 * N, 100);
    load_table(0, 7, e2);
    run_slots(8 * N);

    // Relearn: a switch to epoch 8 at frame f is pending, the node loses its timing before f and
    // comes back after it, loading epoch 8 from a status cell. Table 1 gets epoch 8 meanwhile.
    s = cycle >> 1;
    f = time_of(s).frame + 3;
    arm_switch(s, f, 8, 2 * N);
    ctrl_next.tbl[1].ready = 1'b0;
    step();
    random_entries(e1, 2 * N, 100);
    load_table(1, 8, e1);
    s = (cycle >> 1) + 2;
    lose_timing(s);
    relearn(s + 2 * N, 5 * N, f + 1, 8, 2 * N, f + 2);
    run_slots(14 * N);
    if (time_of(cycle >> 1).epoch != 8) fail("relearn did not happen");

    // Relearn into an epoch no table has: misses every frame
    s  = (cycle >> 1) + 2;
    t0 = time_of(s);
    lose_timing(s);
    relearn(s + 2 * N, 3 * N, int'(t0.frame) + 3, 9, 2 * N, int'(t0.frame) + 4);
    run_slots(16 * N);
    if (want_switch < 2 || want_miss < 4) fail("switch or miss not exercised");
    if (matches_epoch[6] == 0 || matches_epoch[7] == 0 || matches_epoch[8] == 0)
      fail("an epoch was never matched");
    if (matches_epoch[9] != 0) fail("epoch 9 has no table but was matched");
  endtask

  // The node goes unlocked from slot s on
  function automatic void lose_timing(longint s);
    lbs_time_t t0 = time_of(s);
    t0.node_state   = LBS_NODE_UNLOCKED;
    t0.input_enable = 1'b0;
    t0.rejoin_valid = 1'b0;
    drop_after(s - 1);
    timeline[s] = t0;
  endfunction

  // After slot 'origin' time jumps ahead by 'gap' slots: the node has relearned its timing and is
  // in service at position 1 of frame 'frame' under 'epoch', and rejoins at frame 'rejoin'.
  function automatic void relearn(longint origin, int gap, int frame, int epoch, int frame_len,
                                  int rejoin);
    lbs_time_t t0 = '0;
    longint    target = origin + gap;
    t0.node_state = LBS_NODE_IN_SERVICE;
    t0.locked = 1'b1;
    t0.tx_enable = 1'b1;
    t0.slot = LBS_SLOT_W'(target);
    t0.rx_slot = LBS_SLOT_W'(target - 1);
    t0.frame = LBS_FRAME_W'(frame);
    t0.pos = 1;
    t0.frame_len = LBS_FLEN_W'(frame_len);
    t0.epoch = LBS_EPOCH_W'(epoch);
    t0.prev_epoch = LBS_EPOCH_W'(epoch - 1);
    t0.epoch_slot = LBS_SLOT_W'(target - 1 - frame_len);
    t0.rejoin_valid = 1'b1;
    t0.rejoin_frame = LBS_FRAME_W'(rejoin);
    jump_to[target] = t0;
    jump_origin[target] = origin;
  endfunction

  // The marker lock is lost at slot s and the free-running phase goes on
  function automatic void lose_lock(longint s);
    lbs_time_t t0 = time_of(s);
    t0.node_state   = LBS_NODE_UNLOCKED;
    t0.locked       = 1'b0;
    t0.tx_enable    = 1'b0;
    t0.input_enable = 1'b0;
    t0.rejoin_valid = 1'b0;
    drop_after(s - 1);
    timeline[s] = t0;
  endfunction

  // Loss of the marker lock in service and relock, in an odd cycle of the free-running phase
  // (that cycle repeats) or in an even one, after 0 to 3 unlocked slots; then the timing is
  // relearned and matching resumes. A relock in the odd cycle of the first unlocked slot catches
  // a lookup in flight.
  task automatic test_phase();
    int     e0             [];
    longint s;
    int     matches_before;
    int     repeated = 0;
    start(2 * N, 4, 25 * N + 2);
    random_classes();
    random_entries(e0, 2 * N, 100);
    load_table(0, 4, e0);
    for (int q = 0; q < QUEUES; q++) backlogged[q] = 1;
    run_slots(4 * N);
    for (int round = 0; round < 8; round++) begin
      int unlocked_slots = round % 4;
      if (cycle[0]) step();
      s = (cycle >> 1) + 1;
      lose_lock(s);
      while ((cycle >> 1) < s + unlocked_slots) step();
      relock_request = 1;
      relock_odd = (round < 4) || (round % 2 == 0);
      if (relock_odd) repeated++;
      while (relock_request) step();
      matches_before = matches_valid;
      s = (cycle >> 1) + N;
      relearn(s, 3 * N, 40 * round + 7, 4, 2 * N, 40 * round + 8);
      run_slots(N + 3 * N + 8 * N);
      if (matches_valid == matches_before)
        fail($sformatf("round %0d: no match after the relock", round));
    end
    if (repeated == 0) fail("no odd cycle repeated");
  endtask

  // Now and then, empty the queue that the coming dequeue was chosen from after its sample
  task automatic empty_chosen();
    if ($urandom_range(15) == 0 && want_deq.exists(cycle) && want_deq[cycle].valid) begin
      enq_count[want_deq[cycle].out*C+want_deq[cycle].cls] = 0;
    end
  endtask

  // Class selection against the model, with flushed queues answering ok = 0
  task automatic test_classes();
    int e0[];
    start(4 * N, 1, 100 * N);
    random_classes();
    random_entries(e0, 4 * N, 90);
    load_table(1, 1, e0);
    for (int r = 0; r < 1500; r++) begin
      if (r % 200 == 0) random_classes();
      random_enqueues(6);
      empty_chosen();
      step();
      if ($urandom_range(30) == 0) begin
        int q = $urandom_range(QUEUES - 1);
        enq_count[q] = 0;
      end
      empty_chosen();
      step();
    end
    run_slots(8);
    if (empty_responses == 0) fail("no dequeue was answered with ok = 0");

    // Each of the three ways a class is chosen must have been taken
    if (C > 1) begin
      $display("classes: %0d strict, %0d on credit, %0d with a reload", strict_picks, credit_picks,
               reload_picks);
      if (strict_picks == 0 || credit_picks == 0 || reload_picks == 0) begin
        fail("a class rule was never taken");
      end
    end
  endtask

  // Service per frame of continuously backlogged pairs, N = 4 and T = 8 at node 0
  task automatic test_psi();
    int sched[] = '{0, 1, 1, 2, 3, 3, -1, 3};
    int psi[] = '{1, 2, 1, 3};
    longint first_frame;
    longint last_frame;
    if (N != 4) $fatal(1, "psi test is written for N = 4");
    start(8, 2, 64);
    for (int c = 0; c < LBS_MAX_CLASSES; c++) begin
      ctrl_next.class_strict[c]  = (c == 7);
      ctrl_next.class_quantum[c] = LBS_QUANTUM_W'(1 + c % 3);
    end
    for (int q = 0; q < QUEUES; q++) backlogged[q] = 1;
    load_table(0, 2, sched);
    first_frame = time_of(cycle >> 1).frame + 2;
    run_slots(8 * 40);
    last_frame = time_of(cycle >> 1).frame - 2;
    for (longint f = first_frame; f <= last_frame; f++) begin
      for (int k = 0; k < N; k++) begin
        if (served_frame[f][k] != psi[k]) begin
          fail($sformatf(
               "frame %0d output %0d: %0d cells, psi %0d", f, k, served_frame[f][k], psi[k]));
        end
      end
    end
  endtask

  // Datapath resets in mid-traffic, each followed by a table write in its first cycle; a later
  // switch puts the written table in use
  task automatic test_reset();
    int     e0[];
    int     e1[];
    longint s;
    start(2 * N, 2, 30 * N + 3);
    random_classes();
    random_entries(e0, 2 * N, 90);
    load_table(0, 2, e0);
    random_entries(e1, 2 * N, 90);
    load_table(1, 3, e1);
    for (int round = 0; round < 4; round++) begin
      int length = 40 + $urandom_range(40);
      for (int r = 0; r < length; r++) begin
        random_enqueues(15);
        step();
      end
      do_reset();
      table_write(1, $urandom_range(2 * N - 1), $urandom_range(N - 1));
      for (int r = 0; r < 60; r++) begin
        random_enqueues(15);
        step();
      end
    end
    s = cycle >> 1;
    arm_switch(s + 1, time_of(s).frame + 3, 3, 2 * N);
    for (int r = 0; r < 20 * N; r++) begin
      random_enqueues(15);
      step();
    end
    if (matches_epoch[2] == 0 || matches_epoch[3] == 0) fail("an epoch was never matched");
  endtask

  // Register resets alone in mid-traffic, short and long, with the selector stand-in reading: the
  // table RAM goes on serving frame lookups and reads, and takes a write in the first cycle after
  // each reset. No write is in flight when a reset starts, as the register block's isolation
  // ensures.
  task automatic test_preg();
    int e0[];
    int e1[];
    start(2 * N, 2, 30 * N + 3);
    random_classes();
    for (int q = 0; q < QUEUES; q++) backlogged[q] = 1;
    random_entries(e0, DEPTH, 100);
    load_table(0, 2, e0);
    random_entries(e1, DEPTH, 100);
    load_table(1, 5, e1);
    read_rate = 80;
    run_slots(4 * N);
    for (int round = 0; round < 6; round++) begin
      int length = (round % 2 == 0) ? 4 + $urandom_range(8) : 40 + $urandom_range(160);
      repeat (3 + $urandom_range(4)) step();
      preg_request = 1;
      repeat (length) step();
      preg_request = 0;
      table_write(1, $urandom_range(2 * N - 1), $urandom_range(N - 1));
      for (int r = 0; r < 2 * N; r++) begin
        random_enqueues(15);
        step();
        step();
      end
    end
    if (preg_cycles < 100 || preg_reads < 20) fail("register resets too short or without reads");
  endtask

  // CRC-32/BZIP2 of the specification's signature stream, most significant bit first per byte
  function automatic logic [31:0] crc_le32(logic [31:0] crc_in, logic [31:0] value);
    logic [31:0] crc = crc_in;
    for (int i = 0; i < 32; i++) begin
      bit feedback = crc[31] ^ value[8*(i/8)+7-(i%8)];
      crc = crc << 1;
      if (feedback) crc = crc ^ 32'h04c1_1db7;
    end
    return crc;
  endfunction

  function automatic logic [31:0] table_signature(int ids[], int weights[], logic [31:0] excluded,
                                                  int frame_len);
    logic [31:0] crc = 32'hffff_ffff;
    foreach (weights[h]) crc = crc_le32(crc, {6'd0, 10'(ids[h]), 16'(weights[h] - 1)});
    crc = crc_le32(crc, excluded);
    crc = crc_le32(crc, 32'(frame_len));
    return ~crc;
  endfunction

  function automatic logic [31:0] bank_signature(int b);
    int ids[] = new[bvn_entries[b]];
    int weights[] = new[bvn_entries[b]];
    foreach (ids[h]) begin
      ids[h] = bvn_id[b][h];
      weights[h] = bvn_weight[b][h];
    end
    return table_signature(ids, weights, 32'(bvn_excl[b]), bvn_len[b]);
  endfunction

  // An accepted BvN bank as the registers show it
  task automatic expect_accepted(int b, string what);
    logic [31:0] want = bank_signature(b);
    if (!bank_ready[b] || bank_cause[b] != LBS_BVN_OK || plan[b].sig !== want)
      fail($sformatf("%s: ready %0b cause %0d signature %h, expected 1 0 %h", what, bank_ready[b],
                     bank_cause[b], plan[b].sig, want));
  endtask

  // Table checks while the datapath alone is in reset: one started in the reset, one started a
  // few cycles before it, and a table whose T_b is not a multiple of N, refused with cause LENGTH
  // and counted in the reset
  task automatic test_dpreset();
    int e0[];
    int ids[] = '{0, 1, 2, 3};
    int weights[] = '{3, 2, 2, 1};
    if (table_signature(ids, weights, 0, 8) !== 32'hc0ab_a6ae)
      fail("signature reference differs from the specification's example");
`ifndef LBS_TB_REAL_SEL
    $fatal(1, "the dpreset test needs the table check");
`endif
    start(2 * N, 3, 40 * N + 5);
    random_classes();
    for (int q = 0; q < QUEUES; q++) backlogged[q] = 1;
    random_entries(e0, 2 * N, 90);
    load_table(0, 3, e0);
    run_slots(4 * N);

    // Started in the reset, after the isolation time
    hold_reset();
    repeat (6) step();
    prepare_bvn(1, 4);
    await_check(1);
    expect_accepted(1, "check in a reset");
    repeat (10) step();
    release_reset();
    run_slots(4 * N);
    expect_accepted(1, "check in a reset, after the release");

    // Started a few cycles before the reset, on a bank cleared first
    ctrl_next.tbl[1].ready = 1'b0;
    config_clear[1] = 1'b1;
    repeat (2) step();
    prepare_bvn(1, 4);
    repeat (2 + $urandom_range(3)) step();
    if (cycle[0]) step();
    hold_reset();
    await_check(1);
    expect_accepted(1, "check running into a reset");
    repeat (10) step();
    release_reset();
    run_slots(4 * N);
    expect_accepted(1, "check running into a reset, after the release");

    // A wrong length, refused and counted in the reset
    ctrl_next.tbl[1].ready = 1'b0;
    config_clear[1] = 1'b1;
    repeat (2) step();
    if (cycle[0]) step();
    hold_reset();
    repeat (6) step();
    prepare_bvn(1, 4);
    ctrl_next.tbl[1].bvn_len = LBS_FLEN_W'(bvn_len[1] + 1);
    want_tbl_refused++;
    await_check(1);
    repeat (4) step();
    if (bank_ready[1] || bank_cause[1] != LBS_BVN_LENGTH || plan[1].sig !== '0)
      fail($sformatf("wrong length: ready %0b cause %0d signature %h, expected 0 %0d 0",
                     bank_ready[1], bank_cause[1], plan[1].sig, LBS_BVN_LENGTH));
    release_reset();
    run_slots(4 * N);
  endtask

  // A BvN bank beside a frame bank: switches both ways, a refused write to the BvN bank in use, a
  // pick error and a signature stop that each stop the input stage for the rest of the epoch, and
  // a switch to a length other than the bank's T_b, which misses every frame
  task automatic test_bvn();
    int     e0             [];
    int     len;
    longint s;
    int     f;
    int     matches_before;
    start(2 * N, 3, 40 * N + 5);
    random_classes();
    for (int q = 0; q < QUEUES; q++) backlogged[q] = 1;
    random_entries(e0, 2 * N, 90);
    load_table(0, 3, e0);
    load_bvn(1, 4);
    len = bvn_len[1];
    $display("BvN table: %0d entries, T_b %0d, excluded %b", bvn_entries[1], len, bvn_excl[1]);
    run_slots(4 * N);

    // Into the BvN bank for three frames
    s = cycle >> 1;
    f = time_of(s).frame + 2;
    arm_switch(s, f, 4, len);
    while (time_of(cycle >> 1).frame != f) step();
    run_slots(len);
    table_write(1, 0, 0);
    step();
    step();
    run_slots(2 * len);
    if (bvn_matches == 0) fail("no match from the BvN bank");

`ifndef LBS_TB_REAL_SEL
    // A pick error in the next frame stops the input stage for the rest of the epoch
    err_at_pos = N + 1 + int'(noise() % (len - 2 * N));
    run_slots(3 * len);
    if (err_at_pos >= 0) fail("the pick error was never given");
`endif

    // Back to the frame bank, which clears the stop
    matches_before = matches_epoch[3];
    s = cycle >> 1;
    f = time_of(s).frame + 2;
    arm_switch(s, f, 3, 2 * N);
    while (time_of(cycle >> 1).frame != f) step();
    run_slots(10 * N);
    if (matches_epoch[3] == matches_before) fail("no match after leaving the stopped epoch");

    // BvN again, then a signature stop halfway through its second frame
    s = cycle >> 1;
    f = time_of(s).frame + 2;
    arm_switch(s, f, 4, len);
    while (time_of(cycle >> 1).frame != f) step();
    run_slots(len + len / 2);
    sig_stop_request = 1;
    run_slots(2 * len);

    // A BvN frame of another length has no table
    s = cycle >> 1;
    f = time_of(s).frame + 2;
    arm_switch(s, f, 4, len + N);
    while (time_of(cycle >> 1).frame != f) step();
    run_slots(3 * (len + N));

`ifdef LBS_TB_REAL_SEL
    // Two flipped bits in an entry of the idle BvN bank: back in BvN mode, the selector's first
    // fetch of that entry stops the input stage from the slot that uses it
    if (CFG.secded) begin
      int p = 0;
      while (p < len && !bvn_fetched[1][p]) p++;
      if (p < len) begin
        longint first;
        flips.push_back('{1, bvn_seq[1][p], int'(noise() % (LBS_TBL_WORD_W - 1)), 2});
        s = cycle >> 1;
        f = time_of(s).frame + 2;
        arm_switch(s, f, 4, len);
        first = s;
        while (time_of(first).frame != f) first++;
        note_stop(ded_stopped, longint'(time_of(first).epoch_slot), first + p, want_ded);
        bad_pos  = p;
        bad_from = first;
        $display("entry %0d made uncorrectable, first fetched use at position %0d", bvn_seq[1][p],
                 p);
        while (time_of(cycle >> 1).frame != f) step();
        run_slots(2 * len);
      end
    end
`endif

    if (matches_epoch[3] == 0 || matches_epoch[4] == 0) fail("an epoch was never matched");
    if (steps_seen == 0 || sig_checked == 0) fail("no step or signature checked");
`ifdef LBS_TB_REAL_SEL
    if (picks_checked == 0 || want_sig_stop != 1) fail("no pick checked or no stop made");
`else
    if (want_ded != 1 || want_sig_stop != 1) fail("a stop was not made");
`endif
  endtask

  // Single and double bit errors in stored words: frame lookups still match on a single error
  // and match nothing on a double one, both counted, and selector reads flag them
  task automatic test_ecc();
    int e0[];
    int e1[];
    if (!CFG.secded) $fatal(1, "the ecc test needs a build with SECDED");
    start(2 * N, 2, 30 * N + 1);
    random_classes();
    for (int q = 0; q < QUEUES; q++) backlogged[q] = 1;
    random_entries(e0, 2 * N, 100);
    load_table(0, 2, e0);
    random_entries(e1, 2 * N, 100);
    for (int a = 0; a < 2 * N; a++) begin
      table_write(1, a, e1[a]);
      step();
    end
    run_slots(4 * N);
    for (int i = 0; i < 3; i++) begin
      flip_word(0, 1 + i % 2);
      flip_word(1, 1 + i % 2);
      run_slots(6 * N);
    end
    if (want_sec == 0 || want_ded == 0 || reads_checked == 0) fail("errors not exercised");
  endtask

  // Random masks now and then, with traffic light enough to leave queues empty
  task automatic run_traffic(int slots);
    for (int r = 0; r < slots; r++) begin
      if (r % 16 == 0) random_masks();
      if ($urandom_range(99) < 40) enqueue($urandom_range(QUEUES - 1), 1);
      step();
      step();
    end
  endtask

  // Switch at the frame two ahead and run into it
  task automatic switch_to(int epoch, int frame_len);
    longint s = cycle >> 1;
    int f = time_of(s).frame + 2;
    arm_switch(s, f, epoch, frame_len);
    while (time_of(cycle >> 1).frame != f) step();
  endtask

  // A CIOQ bank beside frame and BvN banks, with a scheduler stand-in that grants in every slot
  // of every frame: its grants are used only in CIOQ frames and masked there like frame words,
  // switches go frame, CIOQ, BvN, CIOQ and frame at frame boundaries, and the CIOQ bank is not
  // ready while the mode is not in effect or its length is not the frame length
  task automatic test_cioq();
    int e0[];
    int len;
    int cioq_len = 64 * N;
    int mark;
    start(2 * N, 3, 40 * N + 5);
    random_classes();
    random_entries(e0, 2 * N, 90);
    load_table(0, 3, e0);
    ctrl_next.tbl[1].mode = LBS_TBL_CIOQ;
    ctrl_next.tbl[1].epoch = 4;
    ctrl_next.tbl[1].bvn_len = LBS_FLEN_W'(cioq_len);
    ctrl_next.tbl[1].excluded = '0;
    if (noise() % 2 == 0) ctrl_next.tbl[1].excluded[noise()%N] = 1'b1;
    ctrl_next.tbl[1].ready = 1'b1;
    config_clear[1] = 1'b1;
    cioq_on_next = 1;
    run_traffic(4 * N);

    // Frame to CIOQ, then the mode leaves effect for two frames: misses, and grants ignored
    switch_to(4, cioq_len);
    run_traffic(2 * cioq_len);
    if (cioq_matches == 0) fail("no match from the CIOQ bank");
    cioq_on_next = 0;
    mark = want_miss;
    run_traffic(2 * cioq_len);
    if (want_miss == mark) fail("no miss while the mode was not in effect");
    cioq_on_next = 1;
    run_traffic(cioq_len);

    // CIOQ to BvN, loaded into the idle bank, and back to CIOQ
    load_bvn(0, 5);
    len = bvn_len[0];
    switch_to(5, len);
    run_traffic(2 * len);
    if (bvn_matches == 0) fail("no match from the BvN bank");
    mark = cioq_matches;
    switch_to(4, cioq_len);
    run_traffic(2 * cioq_len);
    if (cioq_matches == mark) fail("no match from the CIOQ bank after BvN");

    // A CIOQ frame of another length has no table
    mark = want_miss;
    switch_to(4, cioq_len + N);
    run_traffic(2 * (cioq_len + N));
    if (want_miss < mark + 2) fail("CIOQ bank used in frames of another length");

    // Back to a frame table in bank 0, loaded while the CIOQ bank runs, then mode 3 is never ready
    switch_to(4, cioq_len);
    ctrl_next.tbl[0].ready = 1'b0;
    ctrl_next.tbl[0].mode  = LBS_TBL_FRAME;
    step();
    random_entries(e0, 2 * N, 90);
    load_table(0, 6, e0);
    run_traffic(cioq_len);
    switch_to(6, 2 * N);
    run_traffic(8 * N);
    ctrl_next.tbl[1].mode = lbs_tbl_mode_e'(2'd3);
    mark = want_miss;
    switch_to(4, cioq_len);
    run_traffic(2 * cioq_len);
    if (want_miss < mark + 2) fail("bank of mode 3 used");

    $display("cioq: %0d active steps, %0d CIOQ matches, %0d empty grants", cioq_steps_active,
             cioq_matches, cioq_empties);
    if (matches_epoch[3] == 0 || matches_epoch[4] == 0 || matches_epoch[5] == 0 ||
        matches_epoch[6] == 0)
      fail("an epoch was never matched");
    if (cioq_empties == 0) fail("no empty CIOQ grant");
  endtask

  initial begin
    #(10 * WATCHDOG_CYCLES);
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    #1 rst_n = 1'b0;
    preset_n = 1'b0;
    por_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "load";
    if (!$value$plusargs("node=%d", node)) node = 0;
    if ($value$plusargs("noise=%d", noise_seed)) noise_state ^= longint'(noise_seed) << 20;
    ctrl_next = '0;
    ctrl = '0;
    ctrl_next.enable = 1'b1;
    ctrl_next.node_id = LBS_NODE_W'(node);
    ctrl_next.lambda = 1;
    tbl_wr_valid = 1'b0;
    tbl_wr = '0;
    slot_time = '0;
    sig_stop_request = 0;
    tbl_clear = '0;
    config_clear = '0;
    config_check = '0;
    refused_now = '0;
    sig_stop = 1'b0;
    cioq_on_next = 0;
    cioq_on = 1'b0;
    cioq_pick_valid = 1'b0;
    cioq_pick = '0;
    sel_cioq = 0;
    cioq_steps_active = 0;
    cioq_matches = 0;
    cioq_empties = 0;
    for (int i = 0; i < 2; i++) cioq_pipe[i] = '{default: 0};
`ifndef LBS_TB_REAL_SEL
    tbl_rd_req = 1'b0;
    tbl_rd_addr = '0;
    pick_in_valid = 1'b0;
    pick_in = '0;
    bvn_ev = '0;
    bank_ready = '0;
`endif
    for (int b = 0; b < 2; b++) begin
`ifndef LBS_TB_REAL_SEL
      plan[b] = '0;
`endif
      bvn_ready[b] = 0;
      bvn_entries[b] = 0;
      bvn_len[b] = 0;
      bvn_excl[b] = '0;
      bvn_signature[b] = '0;
      pick_pipe[b] = '{default: 0};
      read_pipe[b] = '{default: 0};
    end
    eff_ready_prev = '0;
    sec_due = '{default: 0};
    ded_due = '{default: 0};
    restart_seen = 0;
    err_latched = 0;
    locked_hist = '0;
    relock_request = 0;
    relock_odd = 0;
    sel_valid = 0;
    sel_table = 0;
    next_ptr = 1;
    for (int q = 0; q < QUEUES; q++) begin
      enq_count[q]   = 0;
      enq_pipe[0][q] = 0;
      enq_pipe[1][q] = 0;
      backlogged[q]  = 0;
    end
    for (int i = 0; i < DEQ_LAT; i++) begin
      rsp_pipe[i] = '{default: 0};
      rsp_ok_pipe[i] = 0;
    end
    foreach (table_image[b, a]) begin
      table_image[b][a]  = -1;
      word_written[b][a] = 0;
      word_error[b][a]   = 0;
    end

    case (test_name)
      "load": test_load();
      "switch": test_switch();
      "classes": test_classes();
      "psi": test_psi();
      "reset": test_reset();
      "phase": test_phase();
      "bvn": test_bvn();
      "ecc": test_ecc();
      "cioq": test_cioq();
      "preg": test_preg();
      "dpreset": test_dpreset();
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    if (got_miss != want_miss)
      fail($sformatf("table misses %0d, expected %0d", got_miss, want_miss));
    if (got_switch != want_switch)
      fail($sformatf("epoch switches %0d, expected %0d", got_switch, want_switch));
    if (got_refused != want_refused)
      fail($sformatf("refused writes %0d, expected %0d", got_refused, want_refused));
    if (got_sec != want_sec)
      fail($sformatf("corrected table errors %0d, expected %0d", got_sec, want_sec));
    if (got_ded != want_ded)
      fail($sformatf("uncorrectable table errors and stops %0d, expected %0d", got_ded, want_ded));
    if (got_sig_stop != want_sig_stop)
      fail($sformatf("signature stops %0d, expected %0d", got_sig_stop, want_sig_stop));
    if (got_tbl_refused != want_tbl_refused)
      fail($sformatf("refused BvN tables %0d, expected %0d", got_tbl_refused, want_tbl_refused));
    if (matches_valid == 0 || dequeues == 0) fail("nothing matched or dequeued");
    if (reads_checked == 0) fail("no selector read checked");
    $display("%s: %0d matches, %0d dequeues, %0d misses, %0d switches, %0d refused", test_name,
             matches_valid, dequeues, got_miss, got_switch, got_refused);
    $display("%s: %0d steps, %0d picks, %0d BvN matches, %0d selector reads, %0d signatures",
             test_name, steps_seen, picks_checked, bvn_matches, reads_checked, sig_checked);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
