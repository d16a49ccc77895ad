// Unit testbench of the packer. Cells are checked against per-queue byte streams built from
// the accepted beats by the packing rules, so the flush point is checked by its bounds.
`ifndef LBS_TB_CFG
`define LBS_TB_CFG LBS_CFG_N4
`endif

module tb_lbs_pack;
  import lbs_pkg::*;

  localparam lbs_cfg_t CFG = lbs_pkg::`LBS_TB_CFG;
  localparam int Q = num_queues(CFG);
  localparam int CELL = LBS_PAYLOAD_BYTES;
  localparam int SHORT = LBS_CIOQ_PAYLOAD_BYTES;  // cell end while short cells are asked for
  localparam int BEAT = LBS_BEAT_BYTES;
  localparam bit PACKING = CFG.packing;
  localparam int LATENCY = 4;  // accept to enq when nothing stalls
  localparam int ADMIT_WINDOW = 4;
  localparam longint WATCHDOG = 600000;
  // Code word of one open cell in the partial-cell RAM: start flag, three end offsets, payload
  localparam int OPEN_W = 1 + (LBS_MAX_ENDS - 1) * LBS_BYTE_IDX_W + LBS_PAYLOAD_W;
  localparam int CODE_W = CFG.secded ? OPEN_W + secded_check_bits(OPEN_W) : OPEN_W;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n;
  lbs_ctrl_t ctrl;
  logic [LBS_BEAT_W-1:0] tdata;
  logic [LBS_KEEP_W-1:0] tkeep;
  logic tlast;
  logic [LBS_TUSER_IN_W-1:0] tuser;
  logic tvalid;
  logic tready;
  logic port_open = 1'b1;
  logic [Q-1:0] queue_over;
  logic free_low;
  logic enq_valid;
  logic enq_ready;
  lbs_enq_req_t enq;
  lbs_pack_ev_t ev;
  logic cioq_req = 1'b0;
  logic long_open;

  always #1 clk = ~clk;

  lbs_pack #(
      .CFG(CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl),
      .cioq_req     (cioq_req),
      .s_axis_tdata (tdata),
      .s_axis_tkeep (tkeep),
      .s_axis_tlast (tlast),
      .s_axis_tuser (tuser),
      .s_axis_tvalid(tvalid),
      .s_axis_tready(tready),
      .port_open    (port_open),
      .queue_over   (queue_over),
      .free_low     (free_low),
      .enq_valid    (enq_valid),
      .enq_ready    (enq_ready),
      .enq          (enq),
      .ev           (ev),
      .long_open    (long_open)
  );

  // ---------------------------------------------------------------------------------------------
  // Test knobs
  // ---------------------------------------------------------------------------------------------

  string test_name;
  int gap_pct = 0;  // chance of an idle cycle before a beat
  int bp_pct = 0;  // chance of enq_ready low
  int hold_pct = 0;  // chance of a run of cycles with enq_ready low
  int hold_max = 0;  // longest such run
  int over_mode = 0;  // 0 off, 1 toggling queue_over and free_low
  int over_pct = 0;
  int close_pct = 0;  // chance of closing the port for a run of cycles
  bit check_bound = 1'b0;  // flush bound holds: VOQ always ready, no oversize
  bit check_rate = 1'b0;  // tready high except one cycle for each beat that closes two cells
  bit check_latency = 1'b0;  // VOQ always ready
  bit in_drain = 1'b0;
  int errors = 0;

  // ---------------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    bit idle;
    int idle_cycles;
    logic [LBS_BEAT_W-1:0] data;
    logic [LBS_KEEP_W-1:0] keep;
    bit last;
    logic [LBS_TUSER_IN_W-1:0] user;
  } drv_t;

  drv_t drv_q[$];
  int idle_left = 0;

  function automatic logic [LBS_KEEP_W-1:0] keep_of(int n);
    logic [LBS_KEEP_W-1:0] k;
    k = '0;
    for (int i = 0; i < n; i++) k[i] = 1'b1;
    return k;
  endfunction

  function automatic logic [LBS_BEAT_W-1:0] random_beat();
    logic [LBS_BEAT_W-1:0] d;
    for (int i = 0; i < LBS_BEAT_W / 32; i++) d[32*i+:32] = $urandom;
    return d;
  endfunction

  function automatic int queue_of_user(logic [LBS_TUSER_IN_W-1:0] user);
    int dst;
    int cls;
    dst = int'(user[4:0]);
    cls = int'(user[7:5]);
    return (CFG.classes > 1) ? dst * CFG.classes + cls : dst;
  endfunction

  // Bad kinds: 1 hole in the keep, 2 keep all zero, 3 short keep on a beat that is not last,
  // 4 destination outside the fabric
  function automatic void gen_packet(int dst, int cls, int len, int bad_kind = 0);
    int nb;
    int bad_beat;
    nb = (len + BEAT - 1) / BEAT;
    if (bad_kind == 3 && nb == 1) begin
      nb  = 2;
      len = len + BEAT;
    end
    bad_beat = (bad_kind == 3) ? $urandom_range(nb - 2) : $urandom_range(nb - 1);
    for (int b = 0; b < nb; b++) begin
      drv_t d;
      int   n;
      n = (b == nb - 1) ? len - BEAT * (nb - 1) : BEAT;
      d.idle = 1'b0;
      d.idle_cycles = 0;
      d.data = random_beat();
      d.keep = keep_of(n);
      d.last = (b == nb - 1);
      d.user = {3'(cls), 5'(dst)};
      if (b == bad_beat) begin
        case (bad_kind)
          1: begin
            if (n == 1) d.keep = 128'h2;
            else d.keep[$urandom_range(n-2)] = 1'b0;
          end
          2: d.keep = '0;
          3: d.keep = keep_of($urandom_range(BEAT - 1, 1));
          default: ;
        endcase
      end
      if (bad_kind == 4) d.user = {3'(cls), 5'($urandom_range(31, CFG.nodes))};
      drv_q.push_back(d);
    end
  endfunction

  function automatic void gen_idle(int cycles);
    drv_t d;
    d = '{idle: 1'b1, idle_cycles: cycles, data: '0, keep: '0, last: 1'b0, user: '0};
    drv_q.push_back(d);
  endfunction

  function automatic int rand_len(int lo, int hi);
    return $urandom_range(hi, lo);
  endfunction

  // Ingress driver and admission flags
  //
  // Admission may judge a packet on counts up to ADMIT_WINDOW cycles old, so a flag that moves
  // near a first beat leaves the outcome open. We keep both flags still from ADMIT_WINDOW cycles
  // before a first beat is offered until ADMIT_WINDOW cycles after it was last on the port.
  bit drv_first;
  int since_first;
  int since_change;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tvalid <= 1'b0;
      tdata <= '0;
      tkeep <= '0;
      tlast <= 1'b0;
      tuser <= '0;
      queue_over <= '0;
      free_low <= 1'b0;
      drv_first = 1'b1;
      since_first = ADMIT_WINDOW + 1;
      since_change = ADMIT_WINDOW + 1;
    end else begin
      bit need;
      bit hold_first;

      // Accepted beat
      need = !tvalid || tready;
      if (tvalid && drv_first) since_first = 0;
      else if (since_first <= ADMIT_WINDOW) since_first++;
      if (tvalid && tready) begin
        drv_first = tlast;
        void'(drv_q.pop_front());
      end

      // Flags, moved only away from first beats
      if (since_change <= ADMIT_WINDOW) since_change++;
      if (over_mode == 1) begin
        if (since_first > ADMIT_WINDOW) begin
          logic [Q-1:0] over_next;
          logic low_next;
          over_next = queue_over;
          low_next  = free_low;
          for (int q = 0; q < Q; q++) begin
            if ($urandom_range(99) < 5) over_next[q] = ($urandom_range(99) < over_pct);
          end
          if ($urandom_range(99) < 3) low_next = ($urandom_range(99) < over_pct);
          if (over_next != queue_over || low_next != free_low) since_change = 0;
          queue_over <= over_next;
          free_low   <= low_next;
        end
      end else begin
        queue_over <= '0;
        free_low   <= 1'b0;
      end

      // Next beat
      hold_first = over_mode == 1 && drv_first && since_change <= ADMIT_WINDOW;
      if (need) begin
        tvalid <= 1'b0;
        if (idle_left > 0) begin
          idle_left--;
        end else if (drv_q.size() > 0 && drv_q[0].idle) begin
          idle_left = drv_q[0].idle_cycles - 1;
          void'(drv_q.pop_front());
        end else if (drv_q.size() > 0 && !hold_first && $urandom_range(99) >= gap_pct) begin
          tvalid <= 1'b1;
          tdata  <= drv_q[0].data;
          tkeep  <= drv_q[0].keep;
          tlast  <= drv_q[0].last;
          tuser  <= drv_q[0].user;
        end
      end
    end
  end

  // VOQ side, ready low on random cycles or held low for runs of cycles
  int hold_left = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enq_ready <= 1'b0;
      hold_left = 0;
    end else if (in_drain) begin
      enq_ready <= 1'b1;
      hold_left = 0;
    end else if (hold_left > 0) begin
      enq_ready <= 1'b0;
      hold_left--;
    end else if (enq_ready && $urandom_range(99) < hold_pct) begin
      enq_ready <= 1'b0;
      hold_left = $urandom_range(hold_max, 1) - 1;
    end else begin
      enq_ready <= ($urandom_range(99) >= bp_pct);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    logic [7:0] data;
    bit start;
    bit endp;
    bit aborted;
    bit short_mode;  // taken while cioq_req was high
    longint acc;
    longint stalls;
  } sbyte_t;

  sbyte_t stream[Q][$];
  longint last_beat_acc[Q];
  longint last_close_acc[Q];  // beat that wrote the last byte of the queue's latest cell
  longint last_close_cyc[Q];  // cycle in which the queue's latest cell was offered
  longint stall_total;  // cycles with s_axis_tready low
  int double_closes;
  int rate_stalls;
  longint cyc = 0;

  // Packet in progress
  bit m_busy;
  bit m_pass;
  int m_q;
  int m_len;
  int m_limit;

  // Accepted beat waiting for the admission inputs of the next cycle
  bit acc_valid;
  drv_t acc_beat;
  longint acc_cycle;
  longint acc_stalls;
  bit acc_short;

  // Short cells. The request only moves while ingress is idle, so every byte has one rule.
  // A queue whose open cell held more than 229 bytes when the request rose is pending until
  // that cell is enqueued.
  int short_age;  // consecutive edges with cioq_req high
  int low_age;  // consecutive edges with cioq_req low
  bit long_pending[Q];
  bit clear_seen;  // long_open seen low since the request rose
  int clear_run;  // edges with the request settled and no long cell pending
  bit track_pending = 1'b1;  // the open cells are known when the request rises
  longint cells_grown, cells_long_closed, cells_cap_moved, cells_short_full;

  // Expected and observed counts
  int exp_accepted, exp_thresh, exp_reserve, exp_malformed, exp_oversize, exp_flushed, exp_cells;
  int got_accepted, got_thresh, got_reserve, got_malformed, got_oversize, got_flushed, got_closed;
  int exp_sec, exp_ded, got_sec, got_ded;

  // An open cell lost to a double error goes out as one aborted one-byte cell per packet end
  int lost_left  [Q];
  int lost_bytes [Q];
  bit lost_start [Q];
  int lost_cells;

  // Cell statistics
  longint cells_full, cells_four, cells_abort, cells_flush, cells_end;
  longint stat_cells, stat_bytes;
  longint flush_lat_min, flush_lat_max;
  int race_join, race_flush;
  int race_timeout;
  longint stall_cycles;

  function automatic int limit_now();
    int l;
    l = int'(ctrl.max_pkt_bytes);
    if (l == 0 || l > int'(CFG.max_packet)) l = int'(CFG.max_packet);
    return l;
  endfunction

  function automatic void model_reset();
    for (int q = 0; q < Q; q++) begin
      stream[q].delete();
      last_beat_acc[q] = 0;
    end
    m_busy = 0;
    m_pass = 0;
    acc_valid = 0;
    {exp_accepted, exp_thresh, exp_reserve, exp_malformed, exp_oversize, exp_flushed} = '0;
    exp_cells = 0;
    {got_accepted, got_thresh, got_reserve, got_malformed, got_oversize, got_flushed} = '0;
    got_closed = 0;
    {exp_sec, exp_ded, got_sec, got_ded} = '0;
    for (int q = 0; q < Q; q++) begin
      lost_left[q] = 0;
      lost_bytes[q] = 0;
      lost_start[q] = 0;
      last_close_acc[q] = -1;
      last_close_cyc[q] = -1;
      long_pending[q] = 0;
    end
    clear_seen = 0;
    clear_run = 0;
    {double_closes, rate_stalls} = '0;
    stall_total = 0;
  endfunction

  // Cell standing for one packet end of a lost open cell
  function automatic void check_lost_cell(int q, lbs_enq_req_t c);
    bit start;
    start = (lost_bytes[q] > 0 && lost_left[q] == count_ends(q, lost_bytes[q])) ? lost_start[q] : 1;
    if (c.desc.valid_bytes !== 8'd1 || c.desc.nends !== 3'd1 || c.desc.aborted !== 1'b1 ||
        c.desc.end_off !== {LBS_NO_END, LBS_NO_END, LBS_NO_END, 8'd0} || c.payload !== '0) begin
      fail($sformatf("queue %0d: cell for a lost packet end is %p", q, c.desc));
    end
    if (c.desc.starts_pkt !== start) begin
      fail($sformatf(
           "queue %0d: lost-end cell starts_pkt %0b, expected %0b", q, c.desc.starts_pkt, start));
    end
    lost_left[q]--;
    lost_cells++;
    if (lost_left[q] == 0) begin
      repeat (lost_bytes[q]) void'(stream[q].pop_front());
      lost_bytes[q] = 0;
    end
  endfunction

  function automatic int count_ends(int q, int bytes);
    int n;
    n = 0;
    for (int i = 0; i < bytes; i++) if (stream[q][i].endp) n++;
    return n;
  endfunction

  function automatic void model_beat(drv_t b, longint acc, longint stalls, logic [Q-1:0] over,
                                     logic low, bit short_mode);
    int n;
    bit contig;
    bit bad;
    bit first;
    n = 0;
    while (n < BEAT && b.keep[n]) n++;
    contig = (n > 0);
    for (int i = n; i < BEAT; i++) if (b.keep[i]) contig = 0;
    bad   = !contig || (!b.last && n != BEAT);
    first = !m_busy;

    if (first) begin
      int dst;
      dst = int'(b.user[4:0]);
      m_q = queue_of_user(b.user);
      m_len = 0;
      m_limit = limit_now();
      m_pass = 0;
      if (bad || dst >= int'(CFG.nodes)) exp_malformed++;
      else if (over[m_q]) exp_thresh++;
      else if (low) exp_reserve++;
      else begin
        exp_accepted++;
        m_pass = 1;
      end
    end

    if (m_pass) begin
      int take;
      bit endp;
      bit ab;
      if (!first && bad) begin
        take = 1;
        endp = 1;
        ab   = 1;
        exp_oversize++;
      end else if (m_len + n > m_limit) begin
        take = m_limit - m_len + 1;
        endp = 1;
        ab   = 1;
        exp_oversize++;
      end else begin
        take = n;
        endp = b.last;
        ab   = 0;
      end
      for (int i = 0; i < take; i++) begin
        sbyte_t s;
        s.data = b.data[8*i+:8];
        s.start = first && (i == 0);
        s.endp = endp && (i == take - 1);
        s.aborted = ab;
        s.short_mode = short_mode;
        s.acc = acc;
        s.stalls = stalls;
        stream[m_q].push_back(s);
      end
      last_beat_acc[m_q] = acc;
      m_len += take;
      if (endp) m_pass = 0;
    end
    m_busy = !b.last;
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cyc, msg);
  endfunction

  function automatic void check_cell(lbs_enq_req_t c);
    int q;
    int vb;
    int k;
    int ends[$];
    bit last_abort;
    bit forced;
    bit second;
    int cap;
    bit switch_close;
    bit by_next;
    longint close_acc;
    // The VOQ numbers queues {destination, class}
    q = (CFG.classes > 1) ? int'(c.qid) : int'(c.qid >> 3);
    if (CFG.classes == 1 && c.qid[2:0] != 3'd0) fail($sformatf("qid %0d has a class", c.qid));
    vb = int'(c.desc.valid_bytes);
    exp_cells++;
    if (q >= Q) begin
      fail($sformatf("cell for queue %0d out of range", q));
      return;
    end
    if (vb < 1 || vb > CELL) begin
      fail($sformatf("queue %0d: valid bytes %0d", q, vb));
      return;
    end
    if (lost_left[q] > 0) begin
      check_lost_cell(q, c);
      return;
    end
    if (stream[q].size() < vb) begin
      fail($sformatf("queue %0d: cell of %0d bytes, only %0d expected", q, vb, stream[q].size()));
      return;
    end

    // The beat that wrote the last byte set the cell's end. A cell of more than 228 bytes of
    // the long rule is closed by the next beat if that one is short.
    cap = stream[q][vb-1].short_mode ? SHORT : CELL;
    switch_close = !stream[q][vb-1].short_mode && vb >= SHORT && stream[q].size() > vb &&
        stream[q][vb].short_mode;
    if (vb > cap) fail($sformatf("queue %0d: cell of %0d bytes under the 229-byte rule", q, vb));
    if (clear_seen && vb > SHORT) begin
      fail($sformatf("queue %0d: cell of %0d bytes after long_open fell", q, vb));
    end
    if (!stream[q][vb-1].short_mode && vb > SHORT) long_pending[q] = 0;

    for (int i = 0; i < vb; i++) begin
      if (c.payload[8*i+:8] !== stream[q][i].data) begin
        fail(
            $sformatf(
            "queue %0d: byte %0d is %02x, expected %02x", q, i, c.payload[8*i+:8], stream[q][i].data
            ));
        break;
      end
    end
    for (int i = vb; i < CELL; i++) begin
      if (c.payload[8*i+:8] !== 8'h00) begin
        fail($sformatf("queue %0d: unused byte %0d not zero", q, i));
        break;
      end
    end
    if (c.desc.starts_pkt !== stream[q][0].start) begin
      fail($sformatf(
           "queue %0d: starts_pkt %0b, expected %0b", q, c.desc.starts_pkt, stream[q][0].start));
    end

    last_abort = 0;
    for (int i = 0; i < vb; i++) begin
      if (stream[q][i].endp) begin
        ends.push_back(i);
        last_abort = stream[q][i].aborted;
        if (stream[q][i].aborted && i != vb - 1) begin
          fail($sformatf("queue %0d: bytes packed after an aborted end", q));
        end
      end
    end
    k = ends.size();
    if (k > LBS_MAX_ENDS) fail($sformatf("queue %0d: %0d ends in one cell", q, k));
    if (int'(c.desc.nends) != k)
      fail($sformatf("queue %0d: nends %0d, expected %0d", q, c.desc.nends, k));
    for (int j = 0; j < LBS_MAX_ENDS; j++) begin
      logic [7:0] e;
      e = (j < k) ? 8'(ends[j]) : LBS_NO_END;
      if (c.desc.end_off[j] !== e) begin
        fail($sformatf("queue %0d: end_off[%0d] %0d, expected %0d", q, j, c.desc.end_off[j], e));
      end
    end
    if (c.desc.aborted !== (k > 0 && last_abort)) begin
      fail($sformatf("queue %0d: aborted %0b", q, c.desc.aborted));
    end
    if (k == LBS_MAX_ENDS && ends[k-1] != vb - 1) begin
      fail($sformatf("queue %0d: bytes packed after the fourth end", q));
    end

    // Close rule
    forced  = 1;
    by_next = 0;
    if (vb < cap) begin
      forced = stream[q][vb-1].endp && (!PACKING || k == LBS_MAX_ENDS || last_abort);
      if (!forced && switch_close) begin
        forced  = 1;
        by_next = 1;
      end else if (!stream[q][vb-1].endp) begin
        fail($sformatf("queue %0d: partial cell of %0d bytes not at a packet end", q, vb));
      end
    end
    if (!PACKING && k > 1) fail($sformatf("queue %0d: two packets in one cell", q));
    if (by_next && vb > SHORT) cells_long_closed++;
    if (by_next && vb == SHORT) cells_cap_moved++;
    if (vb == SHORT && cap == SHORT) cells_short_full++;
    if (vb == SHORT && cap == SHORT && !stream[q][0].short_mode) cells_grown++;
    if (vb == cap || by_next) cells_full++;
    else if (last_abort) cells_abort++;
    else if (!PACKING) cells_end++;
    else if (k == LBS_MAX_ENDS) cells_four++;
    else cells_flush++;

    if (!forced) begin
      longint age;
      exp_flushed++;
      age = cyc - stream[q][0].acc;
      if (ctrl.flush_timeout == 0) begin
        fail($sformatf("queue %0d: partial cell closed with the timeout disabled", q));
      end else if (age < longint'(ctrl.flush_timeout) + 7) begin
        fail($sformatf(
             "queue %0d: flushed %0d cycles after opening, timeout %0d", q, age, ctrl.flush_timeout
             ));
      end
      if (!in_drain) begin
        if (age < flush_lat_min) flush_lat_min = age;
        if (age > flush_lat_max) flush_lat_max = age;
      end
    end

    // Flush race bookkeeping
    for (int i = 0; i < vb; i++) begin
      if (stream[q][i].start && i > 0 &&
          stream[q][i].acc >= stream[q][0].acc + longint'(race_timeout)) begin
        race_join++;
        break;
      end
    end

    // A cell closed by a beat reaches the VOQ LATENCY cycles after that beat, and may come one
    // cycle later for each cycle in between with tready low, since the packer may have stood still
    // then. When one beat closes two cells, the second follows the first in the next cycle.
    close_acc = by_next ? stream[q][vb].acc : stream[q][vb-1].acc;
    second = forced && (last_close_acc[q] == close_acc);
    if (second) double_closes++;
    last_close_acc[q] = close_acc;
    if (forced && check_latency) begin
      longint earliest;
      longint latest;
      earliest = close_acc + LATENCY;
      latest = earliest + (stall_total - (by_next ? stream[q][vb].stalls : stream[q][vb-1].stalls));
      if (second && cyc != last_close_cyc[q] + 1) begin
        fail($sformatf(
             "queue %0d: second cell of the beat of cycle %0d enqueued in cycle %0d, the first in %0d",
             q,
             stream[q][vb-1].acc,
             cyc,
             last_close_cyc[q]
             ));
      end else if (!second && (cyc < earliest || cyc > latest)) begin
        fail($sformatf(
             "queue %0d: cell closed by the beat of cycle %0d enqueued in cycle %0d, not in [%0d, %0d]",
             q,
             close_acc,
             cyc,
             earliest,
             latest
             ));
      end
    end
    last_close_cyc[q] = cyc;

    if (!in_drain) begin
      stat_cells++;
      stat_bytes += vb;
    end
    repeat (vb) void'(stream[q].pop_front());
    if (!forced && stream[q].size() > 0) race_flush++;
  endfunction

  // Monitor. A cell offered to the VOQ side must stay unchanged until it is taken. We also count
  // the stalls in which the packer held two closed cells for the VOQ.
  bit held_valid = 1'b0;
  lbs_enq_req_t held_enq;
  bit held_two = 1'b0;
  int two_held_runs = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
      held_valid = 1'b0;
      held_two   = 1'b0;
    end else begin
      cyc++;
      if (acc_valid) begin
        model_beat(acc_beat, acc_cycle, acc_stalls, queue_over, free_low, acc_short);
        acc_valid = 0;
      end
      if (tvalid && tready) begin
        acc_valid  = 1;
        acc_beat   = '{idle: 0, idle_cycles: 0, data: tdata, keep: tkeep, last: tlast, user: tuser};
        acc_cycle  = cyc;
        acc_stalls = stall_total;
        acc_short  = cioq_req;
      end

      // long_open: high while the request is low or has just risen, and while a long cell is
      // pending; low soon after the last one is enqueued
      if (cioq_req) begin
        short_age++;
        low_age = 0;
      end else begin
        low_age++;
        short_age  = 0;
        clear_seen = 0;
      end
      if ((low_age >= 3 || (short_age >= 1 && short_age <= 2)) && !long_open) begin
        fail("long_open low while short cells are not yet in force");
      end
      if (short_age > 2) begin
        bit pending;
        pending = 0;
        for (int q = 0; q < Q; q++) pending |= long_pending[q];
        if (pending && !long_open) fail("long_open low with a long open cell");
        if (!long_open) clear_seen = 1;
        clear_run = pending ? 0 : clear_run + 1;
        if (track_pending && clear_run > 6 && long_open) begin
          fail("long_open still high with no long cell left");
          clear_run = 0;
        end
      end else begin
        clear_run = 0;
      end
      if (held_valid && !(enq_valid && enq == held_enq)) begin
        fail("cell withdrawn or changed while the VOQ side was not ready");
      end
      held_valid = enq_valid && !enq_ready;
      held_enq   = enq;
      if (enq_valid && enq_ready) check_cell(enq);
      if (enq_valid && !enq_ready) stall_cycles++;
      if (enq_valid && !enq_ready && dut.u_data.out_count == 2'd2) begin
        if (!held_two) two_held_runs++;
        held_two = 1'b1;
      end else if (enq_valid && enq_ready) begin
        held_two = 1'b0;
      end

      got_accepted += ev.pkt_accepted;
      got_thresh += ev.drop_thresh;
      got_reserve += ev.drop_reserve;
      got_malformed += ev.malformed;
      got_oversize += ev.oversize;
      got_flushed += ev.cell_flushed;
      got_closed += ev.cell_closed;
      got_sec += ev.sec;
      got_ded += ev.ded;

      if (check_rate && tvalid && !tready) rate_stalls++;
      if (!tready) stall_total++;
      if (check_bound && ctrl.flush_timeout != 0) begin
        for (int q = 0; q < Q; q++) begin
          if (stream[q].size() > 0 && !(m_busy && m_q == q)) begin
            longint lim;
            lim = stream[q][0].acc + longint'(ctrl.flush_timeout) + Q + 6;
            if (last_beat_acc[q] + Q + 7 > lim) lim = last_beat_acc[q] + Q + 7;
            if (cyc > lim) begin
              fail($sformatf(
                   "queue %0d: partial cell opened in cycle %0d not flushed by %0d",
                   q,
                   stream[q][0].acc,
                   lim
                   ));
              stream[q][0].acc = cyc;
            end
          end
        end
      end
      if (cyc > WATCHDOG) $fatal(1, "watchdog: test %s still running", test_name);
    end
  end

  // Reset holds tready low
  always @(negedge clk) begin
    if (!rst_n && tready) fail("tready high in reset");
    if (!port_open && tready) fail("tready high with the port closed");
  end

  // Port closed for runs of 1 to 12 cycles, as the top level does at isolation. The driver
  // keeps its beat offered throughout.
  int closed_left = 0;

  always @(posedge clk) begin
    if (closed_left > 0) closed_left--;
    else if (close_pct > 0 && $urandom_range(99) < close_pct) closed_left = $urandom_range(12, 1);
    port_open <= (closed_left == 0);
  end

  // ---------------------------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------------------------

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_queue(int below);
    while (drv_q.size() >= below) @(posedge clk);
  endtask

  task automatic wait_ingress_idle();
    while (drv_q.size() > 0 || tvalid || idle_left > 0) @(posedge clk);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    wait_cycles(4);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic int streams_left();
    int n;
    n = 0;
    for (int q = 0; q < Q; q++) n += stream[q].size();
    return n;
  endfunction

  // Close every open cell and check the account
  task automatic drain_and_check();
    int waited;
    wait_ingress_idle();
    wait_cycles(16);
    in_drain = 1'b1;
    if (check_rate && rate_stalls > double_closes) begin
      fail($sformatf(
           "tready low with the VOQ ready in %0d cycles, %0d beats closed two cells",
           rate_stalls,
           double_closes
           ));
    end
    check_rate = 1'b0;
    check_bound = 1'b0;
    check_latency = 1'b0;
    if (PACKING) ctrl.flush_timeout = 16'd1;
    waited = 0;
    while (streams_left() > 0 && waited < 8 * Q + 200) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(16);
    for (int q = 0; q < Q; q++) begin
      if (stream[q].size() > 0)
        fail($sformatf("queue %0d: %0d bytes never sent", q, stream[q].size()));
    end
    if (m_busy) fail("a packet was left unfinished by the test");
    if (got_accepted != exp_accepted)
      fail($sformatf("pkt_accepted %0d, expected %0d", got_accepted, exp_accepted));
    if (got_thresh != exp_thresh)
      fail($sformatf("drop_thresh %0d, expected %0d", got_thresh, exp_thresh));
    if (got_reserve != exp_reserve)
      fail($sformatf("drop_reserve %0d, expected %0d", got_reserve, exp_reserve));
    if (got_malformed != exp_malformed)
      fail($sformatf("malformed %0d, expected %0d", got_malformed, exp_malformed));
    if (got_oversize != exp_oversize)
      fail($sformatf("oversize %0d, expected %0d", got_oversize, exp_oversize));
    if (got_flushed != exp_flushed)
      fail($sformatf("cell_flushed %0d, expected %0d", got_flushed, exp_flushed));
    if (got_closed != exp_cells)
      fail($sformatf("cell_closed %0d, cells seen %0d", got_closed, exp_cells));
    if (got_sec != exp_sec) fail($sformatf("sec %0d, expected %0d", got_sec, exp_sec));
    if (got_ded != exp_ded) fail($sformatf("ded %0d, expected %0d", got_ded, exp_ded));
    for (int q = 0; q < Q; q++) begin
      if (lost_left[q] > 0)
        fail($sformatf("queue %0d: %0d lost-end cells missing", q, lost_left[q]));
    end
    $display("cells: %0d full, %0d four ends, %0d aborted, %0d flushed, %0d packet end",
             cells_full, cells_four, cells_abort, cells_flush, cells_end);
    $display("packets: %0d accepted, %0d over threshold, %0d reserve, %0d malformed, %0d oversize",
             exp_accepted, exp_thresh, exp_reserve, exp_malformed, exp_oversize);
    if (flush_lat_max > 0) begin
      $display("flush latency from opening: %0d to %0d cycles (timeout %0d, %0d queues)",
               flush_lat_min, flush_lat_max, race_timeout, Q);
    end
  endtask

  // Random traffic over the given queues
  task automatic traffic(int npkts, int lo, int hi, int bad_pct = 0, int qlo = 0, int qhi = Q - 1);
    for (int i = 0; i < npkts; i++) begin
      int q;
      int dst;
      int cls;
      int bad;
      q   = $urandom_range(qhi, qlo);
      dst = (CFG.classes > 1) ? q / CFG.classes : q;
      cls = (CFG.classes > 1) ? q % CFG.classes : $urandom_range(7);
      bad = 0;
      if (bad_pct > 0 && $urandom_range(99) < bad_pct) begin
        bad = $urandom_range((CFG.nodes < 32) ? 4 : 3, 1);
      end
      gen_packet(dst, cls, rand_len(lo, hi), bad);
      if (drv_q.size() > 64) wait_queue(32);
    end
  endtask

  function automatic void gen_to_queue(int q, int len);
    int dst;
    int cls;
    dst = (CFG.classes > 1) ? q / CFG.classes : q;
    cls = (CFG.classes > 1) ? q % CFG.classes : 0;
    gen_packet(dst, cls, len);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------

  task automatic test_random();
    ctrl.flush_timeout = 16'd300;
    race_timeout = 300;
    gap_pct = 20;
    bp_pct = 30;
    traffic(PACKING ? 1500 : 1200, 1, int'(CFG.max_packet));
    traffic(400, 1, 200);
  endtask

  task automatic test_port_closed();
    ctrl.flush_timeout = 16'd300;
    race_timeout = 300;
    gap_pct = 10;
    bp_pct = 20;
    close_pct = 8;
    traffic(PACKING ? 1000 : 800, 1, int'(CFG.max_packet));
    traffic(400, 1, 200);
    close_pct = 0;
  endtask

  task automatic test_b2b();
    int q;
    check_latency = 1'b1;
    ctrl.flush_timeout = 16'd0;
    check_rate = 1'b1;
    for (int r = 0; r < 6; r++) begin
      q = $urandom_range(Q - 1);
      for (int i = 0; i < 150; i++) begin
        gen_to_queue(q, (i % 3 == 0) ? rand_len(1, 40) : rand_len(1, 700));
      end
      wait_queue(32);
    end
  endtask

  task automatic test_one_beat_runs();
    check_latency = 1'b1;
    ctrl.flush_timeout = 16'd0;
    check_rate = 1'b1;
    for (int i = 0; i < 4000; i++) begin
      gen_to_queue($urandom_range(Q - 1), rand_len(1, BEAT));
      if (drv_q.size() > 64) wait_queue(32);
    end
  endtask

  // A packet starts on a queue around the moment its open cell times out
  task automatic test_flush_race();
    int t0;
    t0 = 64;
    check_latency = 1'b1;
    ctrl.flush_timeout = 16'(t0);
    race_timeout = t0;
    check_bound = 1'b1;
    for (int r = 0; r < 300; r++) begin
      int q;
      int first_len;
      q = $urandom_range(Q - 1);
      first_len = rand_len(1, 200);
      gen_to_queue(q, first_len);
      gen_idle(t0 + $urandom_range(Q + 8));
      // Half the time a one-beat packet that completes the expired cell and spills
      if ($urandom_range(1) == 0 && first_len > CELL - BEAT) begin
        gen_to_queue(q, rand_len(CELL - first_len + 1, BEAT));
      end else begin
        gen_to_queue(q, rand_len(1, 400));
      end
      gen_idle($urandom_range(2 * Q + 80, Q + 40));
      wait_queue(8);
    end
    wait_ingress_idle();
    $display("flush race: %0d late packets joined an expired cell, %0d flushes raced a new packet",
             race_join, race_flush);
    if (race_join == 0 || race_flush == 0) fail("flush race not exercised both ways");
  endtask

  // One-beat packets every cycle while other cells go stale
  task automatic test_flush_starve();
    int t0;
    t0 = 100;
    check_latency = 1'b1;
    ctrl.flush_timeout = 16'(t0);
    race_timeout = t0;
    check_bound = 1'b1;
    for (int r = 0; r < 4; r++) begin
      int stale;
      stale = $urandom_range(Q - 1);
      gen_to_queue(stale, rand_len(1, 100));
      for (int i = 0; i < t0 + 4 * Q; i++) begin
        int q;
        do q = $urandom_range(Q - 1); while (q == stale);
        gen_to_queue(q, rand_len(1, BEAT));
        if (drv_q.size() > 64) wait_queue(32);
      end
    end
  endtask

  // The VOQ side holds ready low for runs of up to 40 cycles while cells keep closing, so that
  // closed cells wait in the packer and the pipeline behind them stands still
  task automatic test_voq_hold();
    ctrl.flush_timeout = 16'd48;
    race_timeout = 48;
    hold_pct = 8;
    hold_max = 40;
    bp_pct = 10;
    for (int r = 0; r < 40; r++) begin
      traffic(30, 1, 400, 0, 0, Q / 4);
      traffic(10, CELL, 3 * CELL);
      gen_idle($urandom_range(60, 1));
    end
    wait_ingress_idle();
    $display("VOQ hold: %0d stalls with two cells waiting", two_held_runs);
    if (two_held_runs < 20)
      fail($sformatf("only %0d stalls with two cells waiting", two_held_runs));
  endtask

  task automatic test_tail_drop();
    check_latency = 1'b1;
    ctrl.flush_timeout = 16'd200;
    race_timeout = 200;
    over_mode = 1;
    over_pct = 30;
    gap_pct = 10;
    traffic(1500, 1, 1000);
    wait_ingress_idle();
    over_mode = 0;
    if (exp_thresh == 0 || exp_reserve == 0) fail("both drop causes not exercised");
  endtask

  task automatic test_oversize();
    int limits[] = '{1, 100, 127, 128, 129, 239, 240, 241, 256, 300, 480, 1000};
    ctrl.flush_timeout = 16'd200;
    race_timeout = 200;
    bp_pct = 20;
    foreach (limits[i]) begin
      int l;
      l = limits[i];
      wait_ingress_idle();
      wait_cycles(8);
      ctrl.max_pkt_bytes = 14'(l);
      for (int p = 0; p < 60; p++) begin
        int len;
        case ($urandom_range(
            5
        ))
          0: len = l;
          1: len = l + 1;
          2: len = ((l + BEAT - 1) / BEAT) * BEAT;
          default: len = rand_len(1, 2 * l + 2 * BEAT);
        endcase
        if (len > int'(CFG.max_packet)) len = int'(CFG.max_packet);
        gen_to_queue($urandom_range(Q - 1), len);
      end
    end
    wait_ingress_idle();
    if (exp_oversize == 0) fail("no oversize packet");
  endtask

  task automatic test_malformed();
    ctrl.flush_timeout = 16'd200;
    race_timeout = 200;
    gap_pct = 10;
    bp_pct = 20;
    traffic(1200, 1, 700, 25);
    wait_ingress_idle();
    if (exp_malformed == 0) fail("no malformed packet");
  endtask

  task automatic test_efficiency();
    real eff;
    check_latency = 1'b1;
    ctrl.flush_timeout = 16'd1024;
    race_timeout = 1024;
    traffic(3000, 64, 1518);
    wait_ingress_idle();
    eff = (stat_cells == 0) ? 0.0 : real'(stat_bytes) / real'(stat_cells * CELL);
    $display("packing efficiency: %0.4f over %0d cells (%0d payload bytes), target 0.95", eff,
             stat_cells, stat_bytes);
    if (eff < 0.95) fail($sformatf("packing efficiency %0.4f below 0.95", eff));
  endtask

  task automatic test_reset();
    ctrl.flush_timeout = 16'd300;
    race_timeout = 300;
    gap_pct = 10;
    bp_pct = 20;
    for (int r = 0; r < 3; r++) begin
      traffic(150, 1, 1500);
      wait_cycles($urandom_range(200, 20));
      // Reset in mid-traffic; the beats of the cut packet are not offered again
      rst_n = 1'b0;
      drv_q.delete();
      idle_left = 0;
      wait_cycles(3);
      @(negedge clk);
      rst_n = 1'b1;
      // Offer a beat in the first cycle after reset
      gen_to_queue($urandom_range(Q - 1), rand_len(1, 300));
    end
    traffic(300, 1, 1500);
  endtask

  // Errors in the partial-cell RAM. An open cell is left in the RAM, a packet to another queue
  // takes the working register (unless the round tests the queue held there, whose RAM copy is
  // never read), bits of the stored word are flipped, and the cell is then used by the next
  // packet of its queue or by the flush.
  // Only a build with packing has the RAM
  if (PACKING) begin : g_ram_model
    function automatic void flip(int q, int nbits);
      logic [CODE_W-1:0] word;
      int pos[$];
      word = dut.u_data.g_ram.u_ram.gen_flops.mem_q[q];
      while (pos.size() < nbits) begin
        int p;
        p = $urandom_range(CODE_W - 1);
        if (!(p inside {pos})) pos.push_back(p);
      end
      foreach (pos[i]) word[pos[i]] = !word[pos[i]];
      dut.u_data.g_ram.u_ram.gen_flops.mem_q[q] = word;
    endfunction
  end else begin : g_ram_model
    function automatic void flip(int q, int nbits);
      fail($sformatf("no partial-cell RAM for queue %0d (%0d bits)", q, nbits));
    endfunction
  end

  task automatic test_secded();
    int kinds[4];
    kinds = '{default: 0};
    if (!PACKING || !CFG.secded) begin
      fail("secded test needs a build with packing and SECDED");
      return;
    end
    bp_pct = 30;
    race_timeout = 1 << 30;
    for (int r = 0; r < 240; r++) begin
      int q;
      int other;
      int kind;  // 0 single, 1 double, 2 double in the working register's queue
      bit by_flush;
      int npk;
      int n;
      q = $urandom_range(Q - 1);
      do other = $urandom_range(Q - 1); while (other == q);
      kind = $urandom_range(2);
      by_flush = ($urandom_range(3) == 0);
      ctrl.flush_timeout = 16'd0;
      wait_ingress_idle();
      wait_cycles(12);

      // Leave an open cell on q
      npk = $urandom_range(3, 1);
      for (int i = 0; i < npk; i++) gen_to_queue(q, rand_len(1, 160));
      if (kind != 2) gen_to_queue(other, rand_len(1, 300));
      wait_ingress_idle();
      wait_cycles(12);
      if (stream[q].size() == 0) continue;
      n = count_ends(q, stream[q].size());
      if (!stream[q][stream[q].size()-1].endp || n < 1 || n > LBS_MAX_ENDS - 1) begin
        fail($sformatf("queue %0d: open cell of %0d bytes with %0d ends", q, stream[q].size(), n));
      end

      g_ram_model.flip(q, (kind == 0) ? 1 : 2);
      kinds[kind]++;
      if (kind == 0) begin
        exp_sec++;
      end else if (kind == 1) begin
        exp_ded++;
        lost_left[q]  = n;
        lost_bytes[q] = stream[q].size();
        lost_start[q] = stream[q][0].start;
      end
      if (by_flush) begin
        kinds[3]++;
        ctrl.flush_timeout = 16'd1;
        while (streams_left() > 0) @(posedge clk);
        ctrl.flush_timeout = 16'd0;
      end

      // The next packet of q, with traffic close behind on q and other queues
      gen_to_queue(q, rand_len(1, 700));
      for (int i = 0; i < $urandom_range(4); i++) begin
        gen_to_queue(($urandom_range(1) == 0) ? q : $urandom_range(Q - 1), rand_len(1, 400));
      end
    end
    wait_ingress_idle();
    $display("secded: %0d single, %0d double, %0d double unread, %0d by flush, %0d lost-end cells",
             kinds[0], kinds[1], kinds[2], kinds[3], lost_cells);
    if (kinds[0] == 0 || kinds[1] == 0 || kinds[2] == 0 || kinds[3] == 0 || lost_cells == 0)
      fail("secded cases not all exercised");
  endtask

  // Short cells from the start, with random traffic, flushes and backpressure
  task automatic test_cioq_random();
    @(negedge clk) cioq_req = 1'b1;
    wait_cycles(4);
    ctrl.flush_timeout = 16'd300;
    race_timeout = 300;
    gap_pct = 20;
    bp_pct = 30;
    traffic(PACKING ? 1500 : 1200, 1, int'(CFG.max_packet));
    traffic(400, 1, 200);
    wait_ingress_idle();
    if (cells_short_full == 0) fail("no cell closed at 229 bytes");
  endtask

  // Wait until ingress is idle and every closed cell is enqueued
  task automatic settle();
    int quiet;
    wait_ingress_idle();
    quiet = 0;
    while (quiet < 8) begin
      @(posedge clk);
      quiet = enq_valid ? 0 : quiet + 1;
    end
  endtask

  // Open cells of 221 to 239 bytes are left on some queues with the long rule, and the request
  // rises with ingress idle. Short beats then close the long cells before adding to them and fill
  // the others to 229 bytes; some packets are cut at the length limit, so that a beat closes a
  // long cell and an aborted one. The request falls again with short cells open.
  task automatic test_cioq_switch();
    int qs[$];
    ctrl.flush_timeout = 16'd0;
    bp_pct = 20;
    for (int r = 0; r < 40; r++) begin
      int nq;
      settle();
      @(negedge clk) cioq_req = 1'b0;
      ctrl.max_pkt_bytes = '0;
      traffic(20, 1, 600);
      settle();

      // Open cells near the end
      qs.delete();
      nq = $urandom_range(Q < 8 ? Q : 8, 1);
      while (qs.size() < nq) begin
        int q;
        q = $urandom_range(Q - 1);
        if (!(q inside {qs})) qs.push_back(q);
      end
      foreach (qs[i]) begin
        int f;
        int e;
        int t;
        f = stream[qs[i]].size();
        e = count_ends(qs[i], f);
        t = $urandom_range(CELL - 1, SHORT - 8);
        if (!PACKING) gen_to_queue(qs[i], t);
        else if (e < LBS_MAX_ENDS - 1 && t > f) gen_to_queue(qs[i], t - f);
        else gen_to_queue(qs[i], CELL - f + t);
      end
      settle();

      // The request rises with the cells open
      @(negedge clk) cioq_req = 1'b1;
      for (int q = 0; q < Q; q++) long_pending[q] = (stream[q].size() > SHORT);
      wait_cycles($urandom_range(40, 1));
      if ($urandom_range(1) == 0) ctrl.max_pkt_bytes = 14'($urandom_range(300, 100));
      foreach (qs[i]) begin
        for (int p = 0; p < $urandom_range(3, 1); p++) gen_to_queue(qs[i], rand_len(1, 400));
      end
      traffic(20, 1, 600);
      settle();
    end
    @(negedge clk) cioq_req = 1'b0;
    ctrl.max_pkt_bytes = '0;
    $display("short cells: %0d long cells closed, %0d at 229 moved, %0d grown to 229, %0d full",
             cells_long_closed, cells_cap_moved, cells_grown, cells_short_full);
    if (PACKING && (cells_long_closed == 0 || cells_grown == 0 || cells_cap_moved == 0))
      fail("switch cases not all exercised");
  endtask

  // The request moves at random cycles under traffic. The VOQ side is always ready and no
  // packet is cut, so the packer never stands still and a beat takes the rule in force when it
  // is accepted. Beats taken just before a rise may still make long cells, and long_open must
  // cover them.
  task automatic test_cioq_toggle();
    int rises;
    check_latency = 1'b1;
    track_pending = 1'b0;
    ctrl.flush_timeout = 16'd300;
    race_timeout = 300;
    gap_pct = 20;
    rises = 0;
    fork
      traffic(4000, 1, 600);
      begin
        while (drv_q.size() > 0 || tvalid) begin
          wait_cycles($urandom_range(120, 8));
          @(negedge clk) cioq_req = !cioq_req;
          if (cioq_req) rises++;
        end
      end
    join
    wait_ingress_idle();
    @(negedge clk) cioq_req = 1'b0;
    $display("short cells: %0d rises, %0d long cells closed, %0d grown to 229, %0d full", rises,
             cells_long_closed, cells_grown, cells_short_full);
    if (cells_long_closed == 0 || cells_grown == 0) fail("switch cases not all exercised");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------

  initial begin
    ctrl = '0;
    rst_n = 1'b0;
    flush_lat_min = 64'h7fffffff;
    flush_lat_max = 0;
    {cells_full, cells_four, cells_abort, cells_flush, cells_end} = '0;
    {stat_cells, stat_bytes, stall_cycles} = '0;
    {race_join, race_flush, race_timeout} = '0;
    lost_cells = 0;
    {cells_grown, cells_long_closed, cells_cap_moved, cells_short_full} = '0;
    short_age = 0;
    low_age = 0;
    model_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    $display("test %s, %0d queues, packing %0b", test_name, Q, PACKING);
    apply_reset();
    wait_cycles(2);

    case (test_name)
      "random": test_random();
      "port_closed": test_port_closed();
      "b2b": test_b2b();
      "one_beat_runs": test_one_beat_runs();
      "flush_race": test_flush_race();
      "flush_starve": test_flush_starve();
      "tail_drop": test_tail_drop();
      "oversize": test_oversize();
      "malformed": test_malformed();
      "efficiency": test_efficiency();
      "reset": test_reset();
      "secded": test_secded();
      "voq_hold": test_voq_hold();
      "cioq_random": test_cioq_random();
      "cioq_switch": test_cioq_switch();
      "cioq_toggle": test_cioq_toggle();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    drain_and_check();
    $display("%0d cycles, %0d with the VOQ stalling", cyc, stall_cycles);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
