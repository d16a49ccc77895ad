// Reference model: cell formation from the accepted host bytes and the shadow input-queued
// crossbar that predicts every cell's match slot

typedef class lbs_tb_schedule;

// An epoch after a switch: its first slot and frame, frame length, number and schedule
class lbs_tb_epoch;
  longint start_slot;
  longint first_frame;
  int unsigned frame_len;
  int unsigned epoch;
  lbs_tb_schedule schedule;
endclass

// Node slot numbering against the fabric's cycle count, learned from status cells
class lbs_tb_timebase;
  int unsigned nodes;
  int unsigned lambda = 1;
  bit known = 0;
  longint slot_offset = 0;
  bit frame_known = 0;
  longint epoch_slot = 0;
  int unsigned frame_len = 0;
  int unsigned epoch = 0;
  lbs_tb_schedule schedule;

  // Later epochs in slot order; the fields above describe the first one
  lbs_tb_epoch switches[$];

  function new(int unsigned nodes);
    this.nodes = nodes;
  endfunction

  // Index into switches of the epoch in force at a slot, -1 for the first epoch
  function int epoch_index(longint slot);
    int found;
    found = -1;
    foreach (switches[n]) if (slot >= switches[n].start_slot) found = n;
    return found;
  endfunction

  function bit switches_at(longint slot);
    foreach (switches[n]) if (switches[n].start_slot == slot) return 1;
    return 0;
  endfunction

  function int unsigned epoch_at(longint slot);
    int n;
    n = epoch_index(slot);
    return n < 0 ? epoch : switches[n].epoch;
  endfunction

  function int unsigned frame_len_at(longint slot);
    int n;
    n = epoch_index(slot);
    return n < 0 ? frame_len : switches[n].frame_len;
  endfunction

  function lbs_tb_schedule schedule_at(longint slot);
    int n;
    n = epoch_index(slot);
    return n < 0 ? schedule : switches[n].schedule;
  endfunction

  function longint frame_start(longint frame);
    int n;
    n = -1;
    foreach (switches[m]) if (frame >= switches[m].first_frame) n = m;
    if (n < 0) return epoch_slot + frame * frame_len;
    return switches[n].start_slot + (frame - switches[n].first_frame) * switches[n].frame_len;
  endfunction

  // A switch at the first slot of the given frame
  function void add_switch(longint frame, int unsigned new_len, int unsigned new_epoch,
                           lbs_tb_schedule new_schedule);
    lbs_tb_epoch item;
    item = new();
    item.start_slot = frame_start(frame);
    item.first_frame = frame;
    item.frame_len = new_len;
    item.epoch = new_epoch;
    item.schedule = new_schedule;
    switches.push_back(item);
  endfunction

  function longint slot_of_cycle(longint cycle);
    return cycle / 2 + slot_offset;
  endfunction

  function longint cycle_of_slot(longint slot);
    return 2 * (slot - slot_offset);
  endfunction

  function int unsigned pos_of(longint slot);
    int n;
    n = epoch_index(slot);
    if (n >= 0) return lbs_tb_mod(slot - switches[n].start_slot, switches[n].frame_len);
    return lbs_tb_mod(slot - epoch_slot, frame_len);
  endfunction

  function longint frame_of(longint slot);
    longint diff;
    int n;
    n = epoch_index(slot);
    if (n >= 0)
      return switches[n].first_frame + (slot - switches[n].start_slot) / switches[n].frame_len;
    diff = slot - epoch_slot;
    return diff >= 0 ? diff / frame_len : -((-diff + frame_len - 1) / frame_len);
  endfunction

  function int unsigned intermediate(longint match_slot);
    return lbs_tb_mod(-match_slot, nodes);
  endfunction

  function longint offset_h();
    return LBS_L_SLOTS + nodes - 1 + lambda + LBS_M_SLOTS;
  endfunction

  function longint offset_d(int unsigned k);
    return offset_h() + lbs_tb_mod(longint'(k) - offset_h(), nodes);
  endfunction
endclass

// One frame schedule: entry of node i at frame position p, bit 5 valid and bits 4:0 output. A
// BvN table is held as the selector's sequence over one BvN frame, in the same form.
class lbs_tb_schedule;
  int unsigned nodes;
  int unsigned frame_len;
  bit [5:0] entry[][];
  int unsigned psi[][];

  // BvN only: the specification's service-lag bound of pair (i, k), and the longest wait in slots
  // from eligibility to match under this very sequence, plus one, for arrivals that keep to the
  // pair's rate with a burst of one cell
  bit bvn = 0;
  int unsigned bound[][];

  // CIOQ only: the frame has no entries, the shadow scheduler matches, and these nodes are out
  bit cioq = 0;
  longint unsigned excluded = 0;
  int unsigned lag[][];

  function new(int unsigned nodes, int unsigned frame_len);
    this.nodes = nodes;
    this.frame_len = frame_len;
    entry = new[nodes];
    psi = new[nodes];
    foreach (entry[i]) begin
      entry[i] = new[frame_len];
      psi[i]   = new[nodes];
    end
  endfunction

  function bit valid(int unsigned node, int unsigned pos);
    return entry[node][pos][5];
  endfunction

  function int unsigned out(int unsigned node, int unsigned pos);
    return entry[node][pos][4:0];
  endfunction

  // The tables must cover Psi, or the test would measure against the wrong rates
  function void check_against_psi();
    foreach (psi[i, k]) begin
      int unsigned count;
      count = 0;
      for (int p = 0; p < frame_len; p++) if (valid(i, p) && out(i, p) == k) count++;
      if (count != psi[i][k]) begin
        lbs_tb_log::fail("schedule_psi", $sformatf(
                         "(%0d,%0d) has %0d positions, Psi is %0d", i, k, count, psi[i][k]));
      end
    end
  endfunction

  // Service lag of every pair under the sequence, which repeats every frame. A cell that becomes
  // eligible at e waits for the first use at or after e; the worst start of a busy period is the
  // slot after a use, and cell n of a shaped run becomes eligible floor(n T / psi) slots later.
  function void find_lags();
    lag = new[nodes];
    foreach (lag[i]) begin
      lag[i] = new[nodes];
      for (int k = 0; k < int'(nodes); k++) begin
        longint uses[$];
        longint worst;
        int m;
        lag[i][k] = 0;
        for (int p = 0; p < frame_len; p++) if (valid(i, p) && out(i, p) == k) uses.push_back(p);
        m = uses.size();
        if (m == 0) continue;
        worst = 0;
        for (int j = 0; j < m; j++) begin
          longint start;
          start = (j == 0 ? uses[m-1] - frame_len : uses[j-1]) + 1;
          for (int n = 0; n < m; n++) begin
            longint match;
            longint eligible;
            match = uses[(j+n)%m] + longint'(frame_len) * ((j + n) / m);
            eligible = start + longint'(n) * frame_len / m;
            if (match - eligible > worst) worst = match - eligible;
          end
        end
        lag[i][k] = int'(worst) + 1;
      end
    end
  endfunction
endclass

// A BvN table as software loads it: the window words of every node, the entry count, the BvN
// frame and the excluded intermediates, with the selector's sequence from the model
class lbs_tb_bvn_table;
  string name;
  int unsigned nodes;
  int unsigned entries;
  int unsigned frame_len;
  longint unsigned excluded;
  logic [31:0] signature;
  logic [31:0] word[][];
  lbs_tb_schedule expanded;

  function new(string name, int unsigned nodes, int unsigned entries);
    this.name = name;
    this.nodes = nodes;
    this.entries = entries;
    word = new[nodes];
    foreach (word[i]) word[i] = new[entries];
  endfunction

  // B_ik = ceil((9 m + 1) T_b / psi_ik) slots, m being the number of entries that serve the pair.
  // The weights of those entries must add up to psi_ik.
  function void find_bounds();
    expanded.bound = new[nodes];
    foreach (expanded.bound[i]) begin
      expanded.bound[i] = new[nodes];
      for (int k = 0; k < int'(nodes); k++) begin
        longint served;
        longint weight;
        served = 0;
        weight = 0;
        for (int h = 0; h < int'(entries); h++) begin
          lbs_bvn_entry_t entry;
          entry = word[i][h];
          if (entry.valid && entry.out == k) begin
            served++;
            weight += longint'(entry.wcode) + 1;
          end
        end
        if (weight != expanded.psi[i][k]) begin
          lbs_tb_log::fail("bvn_psi", $sformatf(
                           "%s: pair (%0d,%0d) has weight %0d in %0d entries, psi is %0d",
                           name,
                           i,
                           k,
                           weight,
                           served,
                           expanded.psi[i][k]
                           ));
        end
        expanded.bound[i][k] = weight == 0 ? 0 :
            int'(((9 * served + 1) * frame_len + weight - 1) / weight);
      end
    end
  endfunction
endclass

// A cell as the model forms it
class lbs_tb_cell;
  int unsigned src;
  int unsigned dst;
  int unsigned cls;
  longint index;
  longint start;
  int unsigned length;
  longint append_cycle;
  longint append_slot;
  bit timing_known = 1;
  bit append_seen = 0;
  longint close_cycle;
  bit conforming = 1;
  bit aligned_conforming = 1;
  longint match_slot = -1;
endclass

// Bytes accepted for one queue of one input, and the cells cut from them
class lbs_tb_stream;
  byte unsigned bytes[$];
  longint base = 0;
  longint total = 0;
  longint open_start = 0;
  longint cells = 0;
  longint sent = 0;
  longint starts[$];
  longint ends[$];
  longint ends_trimmed = 0;
  int unsigned open_ends = 0;
  lbs_tb_cell waiting[$];
  longint probe_cycles[$];
  lbs_tb_cell launched[$];

  function byte unsigned at(longint offset);
    return bytes[offset-base];
  endfunction

  // Forget bytes that every cell still expected lies past
  function void trim();
    longint offset;
    offset = open_start;
    if (waiting.size() != 0) offset = waiting[0].start;
    foreach (launched[n]) if (launched[n].start < offset) offset = launched[n].start;
    while (base < offset && bytes.size() != 0) begin
      void'(bytes.pop_front());
      base++;
    end
    while (starts.size() != 0 && starts[0] < offset) void'(starts.pop_front());
    while (ends.size() != 0 && ends[0] < offset) begin
      void'(ends.pop_front());
      ends_trimmed++;
    end
  endfunction
endclass

class lbs_tb_model;
  // Payload bytes at which the packer closes a cell, 229 while CIOQ_CTRL.EN is set
  static int unsigned payload_limit = LBS_PAYLOAD_BYTES;

  int unsigned nodes;
  int unsigned classes;
  bit packing = 1;
  int unsigned pack_latency = 0;
  lbs_tb_timebase timebase;
  lbs_tb_schedule schedule;
  lbs_tb_cioq cioq;

  // Exact prediction needs every append time; a test with drops or flushes clears it
  bit exact = 1;
  bit check_payload = 1;
  bit end_off_last_byte = 1;

  // Class selection
  bit [7:0] strict_classes = 8'h00;
  int unsigned quantum[8] = '{1, 1, 1, 1, 1, 1, 1, 1};
  int unsigned current_class[int];
  int unsigned credit[int];

  lbs_tb_stream streams[int];
  longint history[int][$];

  // Appends seen on the packer-to-buffer handshake; without probes they are taken as the closing
  // beat plus pack_latency
  bit observe_appends = 0;
  bit observe_node[];
  int trace_node = -1;
  int unsigned append_lag_limit = 4;
  longint append_lag_max = 0;
  longint appends_late = 0;
  longint lag_histogram[longint];
  longint nonconforming = 0;
  bit backlogged_pair[int];

  // Fewest eligible cells a backlogged pair held at its match slots, per frame, keyed as the
  // fabric monitor's served count
  int backlog_depth[longint];
  longint next_match[];
  longint input_start[];
  longint cells_formed = 0;
  longint cells_of[];
  longint flushed_of[];
  longint cells_matched = 0;
  longint cells_launched = 0;

  // A pair stays out of the delay bound until its queue has emptied once it had an arrival over
  // Psi, held cells when its schedule changed, or took cells while its input matched nothing.
  // The cells behind are delayed too, so the bound's premise of an empty start no longer holds.
  bit tainted[int];
  longint cells_carried = 0;

  // Peers an input holds down, keyed node * 32 + peer; entries toward them or through them as
  // intermediate are masked
  bit peer_down[int];

  // Slots in which an input matches nothing, [from, to) per node, for a node without a table
  longint masked_from[int][$];
  longint masked_to[int][$];

  function new(int unsigned nodes, int unsigned classes, lbs_tb_timebase timebase,
               lbs_tb_schedule schedule);
    this.nodes = nodes;
    this.classes = classes;
    this.timebase = timebase;
    this.schedule = schedule;
    next_match = new[nodes];
    input_start = new[nodes];
    cells_of = new[nodes];
    flushed_of = new[nodes];
    foreach (next_match[i]) begin
      next_match[i]  = -1;
      input_start[i] = 0;
    end
  endfunction

  static function int key(int unsigned src, int unsigned dst, int unsigned cls);
    return int'((src << 8) | (dst << 3) | cls);
  endfunction

  function lbs_tb_stream stream(int unsigned src, int unsigned dst, int unsigned cls);
    int k;
    k = key(src, dst, cls);
    if (!streams.exists(k)) streams[k] = new();
    return streams[k];
  endfunction

  function void form_cell(lbs_tb_stream s, int unsigned src, int unsigned dst, int unsigned cls,
                          longint length, longint cycle);
    lbs_tb_cell item;
    item = new();
    item.src = src;
    item.dst = dst;
    item.cls = cls;
    item.index = s.cells++;
    item.start = s.open_start;
    item.length = int'(length);
    item.close_cycle = cycle - pack_latency;
    item.timing_known = exact;
    s.open_start += length;
    s.waiting.push_back(item);
    cells_formed++;
    cells_of[src]++;
    if (!observed(src)) set_append(item, cycle);
    else if (s.probe_cycles.size() != 0) set_append(item, s.probe_cycles.pop_front());
  endfunction

  // Appends of this input come from its probe; a stand-in node appends at the closing beat
  function bit observed(int unsigned src);
    return observe_appends && (observe_node.size() == 0 || observe_node[src]);
  endfunction

  function void set_append(lbs_tb_cell item, longint cycle);
    longint lag;
    item.append_cycle = cycle;
    item.append_slot  = timebase.slot_of_cycle(cycle);
    item.append_seen  = 1;
    classify(item);
    if (!item.timing_known) return;
    lag = cycle - item.close_cycle;
    if (lag > append_lag_max) append_lag_max = lag;
    if (observed(item.src) && lag < 0) begin
      lbs_tb_log::fail("append_early", $sformatf(
                       "cell %0d of %0d->%0d class %0d appended in cycle %0d, before its last byte in %0d",
                       item.index,
                       item.src,
                       item.dst,
                       item.cls,
                       cycle,
                       item.close_cycle
                       ));
    end
    if (lag > append_lag_limit) appends_late++;
    if (lag_histogram.exists(lag)) lag_histogram[lag]++;
    else lag_histogram[lag] = 1;
  endfunction

  // Enqueue handshake of node src for queue (dst, cls)
  function void observed_append(int unsigned src, int unsigned dst, int unsigned cls,
                                longint cycle);
    lbs_tb_stream s;
    s = stream(src, dst, cls);
    foreach (s.waiting[n]) begin
      if (!s.waiting[n].append_seen) begin
        set_append(s.waiting[n], cycle);
        return;
      end
    end
    s.probe_cycles.push_back(cycle);
  endfunction

  // Arrivals against Psi, over every window of T slots and over aligned frames
  function void classify(lbs_tb_cell item);
    int pair;
    int unsigned limit;
    int sliding;
    int aligned;
    lbs_tb_schedule in_force;
    pair = int'(item.src * 32 + item.dst);
    in_force = timebase.schedule_at(item.append_slot);
    if (in_force == null) in_force = schedule;
    limit = in_force.psi[item.src][item.dst];
    if (in_force.bvn) begin
      classify_shaped(item, in_force);
      return;
    end
    history[pair].push_back(item.append_slot);
    while (history[pair][0] <= item.append_slot - longint'(in_force.frame_len))
    void'(history[pair].pop_front());
    sliding = history[pair].size();
    aligned = 0;
    for (int n = 0; n < history[pair].size(); n++) begin
      if (timebase.frame_of(history[pair][n]) == timebase.frame_of(item.append_slot)) aligned++;
    end
    if (sliding > limit || input_masked(item.src, item.append_slot)) tainted[pair] = 1;
    item.conforming = sliding <= limit && !tainted.exists(pair) && !backlogged_pair.exists(pair);
    item.aligned_conforming = aligned <= limit;
    if (!item.conforming) nonconforming++;
  endfunction

  // In BvN mode arrivals are held to the pair's rate with a burst of one cell: a cell conforms when
  // its last byte came in the slot of the pair's theoretical arrival time or later, and that time
  // then moves on by one cell's share of the frame. Cells m and n of a run are then at least
  // floor((n - m) T / psi) slots apart. The slot is rounded down because a stricter rule would hold
  // a pair whose share is not a whole number of slots well below its rate. We take the host
  // arrival rather than the append, because the packer serializes cells that close together.
  real shaped_due[int];

  function void classify_shaped(lbs_tb_cell item, lbs_tb_schedule in_force);
    int pair;
    int unsigned psi;
    real now;
    bit on_time;
    pair = int'(item.src * 32 + item.dst);
    psi = in_force.psi[item.src][item.dst];
    now = real'(timebase.slot_of_cycle(item.close_cycle));
    on_time = psi != 0 && (!shaped_due.exists(pair) || now > shaped_due[pair] - 1.0 + 1.0e-6);
    if (psi != 0) begin
      if (!shaped_due.exists(pair) || now > shaped_due[pair]) shaped_due[pair] = now;
      shaped_due[pair] += real'(in_force.frame_len) / real'(psi);
    end
    if (!on_time || input_masked(item.src, item.append_slot)) tainted[pair] = 1;
    item.conforming = on_time && !tainted.exists(pair) && !backlogged_pair.exists(pair);
    item.aligned_conforming = item.conforming;
    if (!item.conforming) nonconforming++;
  endfunction

  // Where the packer closes cells: full, at the fourth packet end, or at every packet end when
  // packing is left out. Returns the packet byte indices that close a cell.
  static function void cut_points(bit packing, int unsigned length, ref int unsigned fill,
                                  ref int unsigned ends, ref int unsigned points[$]);
    points.delete();
    if (fill >= payload_limit) begin
      fill = 0;
      ends = 0;
    end
    for (int unsigned b = 0; b < length; b++) begin
      bit last;
      last = (b == length - 1);
      fill++;
      if (last) ends++;
      if (fill == payload_limit || (last && (ends == LBS_MAX_ENDS || !packing))) begin
        points.push_back(b);
        fill = 0;
        ends = 0;
      end
    end
  endfunction

  // One accepted ingress beat of input src
  function void ingress_beat(int unsigned src, int unsigned dst, int unsigned cls,
                             logic [1023:0] data, int unsigned count, bit first, bit last,
                             longint cycle);
    lbs_tb_stream s;
    longint append;
    s = stream(src, dst, cls);
    if (first) s.starts.push_back(s.total);

    // A beat closes at most one cell in the packer; a second one waits a cycle
    append = cycle + pack_latency;

    // An open cell past the CIOQ size is closed before the beat adds to it
    if (s.total - s.open_start >= payload_limit) begin
      form_cell(s, src, dst, cls, s.total - s.open_start, append);
      s.open_ends = 0;
      append++;
    end
    for (int b = 0; b < int'(count); b++) begin
      bit packet_end;
      s.bytes.push_back(data[8*b+:8]);
      s.total++;
      packet_end = last && b == int'(count) - 1;
      if (packet_end) begin
        s.ends.push_back(s.total - 1);
        s.open_ends++;
      end
      if (s.total - s.open_start == payload_limit ||
          (packet_end && (s.open_ends == LBS_MAX_ENDS || !packing))) begin
        form_cell(s, src, dst, cls, s.total - s.open_start, append);
        s.open_ends = 0;
        append++;
      end
    end
  endfunction

  // Cells still in the packer, closed by a flush, take their time from what the fabric shows
  function void close_open_cells();
    foreach (streams[k]) begin
      lbs_tb_stream s;
      s = streams[k];
      if (s.total > s.open_start) begin
        lbs_tb_cell item;
        item = new();
        item.src = k >> 8;
        item.dst = (k >> 3) & 31;
        item.cls = k & 7;
        item.index = s.cells++;
        item.start = s.open_start;
        item.length = int'(s.total - s.open_start);
        item.timing_known = 0;
        s.open_start = s.total;
        s.open_ends = 0;
        s.waiting.push_back(item);
        cells_formed++;
        cells_of[item.src]++;
        flushed_of[item.src]++;
      end
    end
  endfunction

  function bit eligible(lbs_tb_stream s, longint match_slot);
    if (s.waiting.size() == 0) return 0;

    // A cell closed by a flush has no predicted append, but the shadow CIOQ scheduler counts it
    // from its observed one, so in CIOQ tests it is served from then on
    if (!s.waiting[0].append_seen || (!s.waiting[0].timing_known && cioq == null)) return 0;
    return s.waiting[0].append_slot <= match_slot - LBS_E_SLOTS;
  endfunction

  // Strict classes first, the highest eligible one; then deficit round robin in cells over the
  // weighted classes, keeping a current class and its remaining credit per output
  function int pick_class(int unsigned src, int unsigned dst, longint match_slot);
    int pair;
    bit [7:0] weighted;
    pair = int'(src * 32 + dst);
    if (classes == 1) return eligible(stream(src, dst, 0), match_slot) ? 0 : -1;
    for (int c = int'(classes) - 1; c >= 0; c--) begin
      if (strict_classes[c] && eligible(stream(src, dst, c), match_slot)) return c;
    end
    weighted = '0;
    for (int c = 0; c < int'(classes); c++) begin
      weighted[c] = !strict_classes[c] && quantum[c] != 0 &&
          eligible(stream(src, dst, c), match_slot);
    end
    if (weighted == 0) return -1;
    if (!current_class.exists(pair)) begin
      current_class[pair] = 0;
      credit[pair] = 0;
    end
    if (weighted[current_class[pair]] && credit[pair] > 0) begin
      credit[pair]--;
      return current_class[pair];
    end
    for (int step = 1; step <= 8; step++) begin
      int c;
      c = (current_class[pair] + step) % 8;
      if (weighted[c]) begin
        current_class[pair] = c;
        credit[pair] = quantum[c] - 1;
        return c;
      end
    end
    return -1;
  endfunction

  function bit masked_by_peer(int unsigned src, int unsigned dst, longint t);
    return peer_down.exists(int'(src * 32 + dst)) ||
        peer_down.exists(int'(src * 32 + timebase.intermediate(t)));
  endfunction

  // Queues of the input that hold cells appended before match slot t leave the bound
  function void carry_over(int unsigned src, longint t);
    foreach (streams[k]) begin
      lbs_tb_stream s;
      bit held;
      if ((k >> 8) != src) continue;
      s = streams[k];
      held = 0;
      foreach (s.waiting[n]) if (s.waiting[n].append_seen && s.waiting[n].append_slot < t) held = 1;
      if (!held) continue;
      tainted[int'(src*32+((k>>3)&31))] = 1;
      foreach (s.waiting[n]) begin
        if (s.waiting[n].append_seen && s.waiting[n].conforming) begin
          s.waiting[n].conforming = 0;
          nonconforming++;
          cells_carried++;
        end
      end
    end
  endfunction

  function void note_backlog(int unsigned src, int unsigned dst, longint t);
    longint frame_key;
    int depth;
    frame_key = (longint'(src * 32 + dst) << 32) | timebase.frame_of(t);
    depth = 0;
    for (int c = 0; c < int'(classes); c++) begin
      lbs_tb_stream s;
      s = stream(src, dst, c);
      foreach (s.waiting[n]) begin
        if (s.waiting[n].timing_known && s.waiting[n].append_seen &&
            s.waiting[n].append_slot <= t - LBS_E_SLOTS)
          depth++;
      end
    end
    if (!backlog_depth.exists(frame_key) || depth < backlog_depth[frame_key]) begin
      backlog_depth[frame_key] = depth;
    end
  endfunction

  function int fewest_waiting(int unsigned src, int unsigned dst, longint frame);
    longint frame_key;
    frame_key = (longint'(src * 32 + dst) << 32) | frame;
    return backlog_depth.exists(frame_key) ? backlog_depth[frame_key] : -1;
  endfunction

  // Shadow crossbar decisions for every match slot up to now
  function void advance(longint now_slot);
    if (!timebase.known || !timebase.frame_known) return;
    if (cioq != null) cioq.advance_to(now_slot);
    if (!exact) return;
    for (int i = 0; i < int'(nodes); i++) begin
      if (next_match[i] < 0) next_match[i] = now_slot;
      while (next_match[i] <= now_slot) begin
        longint t;
        int unsigned pos;
        lbs_tb_schedule in_force;
        t = next_match[i]++;
        if (t < input_start[i]) continue;
        if (input_masked(i, t) || timebase.switches_at(t)) carry_over(i, t);
        if (input_masked(i, t)) continue;
        pos = timebase.pos_of(t);
        in_force = timebase.schedule_at(t);
        if (in_force == null) in_force = schedule;
        if (in_force.cioq ? cioq.grant_of(i, t) >= 0 && cioq.serves(i, t) : in_force.valid(i, pos))
        begin
          int unsigned k;
          int c;
          k = in_force.cioq ? cioq.grant_of(i, t) : in_force.out(i, pos);
          if (masked_by_peer(i, k, t)) continue;
          if (backlogged_pair.exists(int'(i * 32 + k))) note_backlog(i, k, t);
          c = pick_class(i, k, t);
          if (in_force.cioq && c < 0) cioq.empty_grant(i, k, t);
          if (c >= 0) begin
            lbs_tb_stream s;
            lbs_tb_cell   item;
            s = stream(i, k, c);
            item = s.waiting.pop_front();
            item.match_slot = t;
            if (in_force.cioq) cioq.served(i, k, t);
            s.launched.push_back(item);
            cells_matched++;
            if (tainted.exists(int'(i * 32 + k)) && pair_empty(i, k))
              tainted.delete(int'(i * 32 + k));
            if (i == trace_node) begin
              $display("trace: model matches cell %0d of %0d->%0d class %0d in slot %0d, %0d left",
                       item.index, i, k, c, t, s.waiting.size());
            end
          end
        end
      end
    end
  endfunction

  // A first-stage data cell seen on the fabric; returns the model's cell for it. An input
  // launches the cells of one round out of match order, so the cell is found by its match slot.
  function lbs_tb_cell observe_launch(int unsigned src, lbs_tb_hdr_t hdr, longint match_slot,
                                      lbs_tb_word_t word);
    lbs_tb_stream s;
    lbs_tb_cell item;
    int found;
    string flow;
    s = stream(src, hdr.dst, hdr.cls);
    flow = $sformatf("%0d->%0d class %0d", src, hdr.dst, hdr.cls);
    cells_launched++;
    s.sent++;
    if (!exact) return null;
    found = -1;
    foreach (s.launched[n]) if (s.launched[n].match_slot == match_slot) found = n;
    if (found >= 0) begin
      item = s.launched[found];
      s.launched.delete(found);
    end else if (s.waiting.size() != 0 && !s.waiting[0].timing_known) begin
      // Flushed at the end of the test, so its append time is not predicted
      item = s.waiting.pop_front();
      item.match_slot = match_slot;
    end else if (s.launched.size() != 0) begin
      item = s.launched.pop_front();
      lbs_tb_log::fail("match_slot", $sformatf(
                       "cell %0d of %s launched for match slot %0d, the model matched it in %0d",
                       item.index,
                       flow,
                       match_slot,
                       item.match_slot
                       ));
    end else begin
      lbs_tb_log::fail(
          "unexpected_cell", $sformatf(
          "%s launched a cell for match slot %0d, the model has no cell for it", flow, match_slot));
      return null;
    end
    if (hdr.seq != LBS_SEQ_W'(item.index)) begin
      lbs_tb_log::fail("cell_seq", $sformatf(
                       "cell %0d of %s carries sequence number %0d", item.index, flow, hdr.seq));
    end
    if (check_payload) check_cell_bytes(s, item, hdr, word);
    s.trim();
    return item;
  endfunction

  // Payload bytes, packet starts and ends of a cell against the accepted bytes
  function void check_cell_bytes(lbs_tb_stream s, lbs_tb_cell item, lbs_tb_hdr_t hdr,
                                 lbs_tb_word_t word);
    string where;
    longint ends_seen[$];
    longint ends_before;
    bit starts;
    where = $sformatf("cell %0d of %0d->%0d class %0d", item.index, item.src, item.dst, item.cls);
    if (hdr.valid_bytes != item.length) begin
      lbs_tb_log::fail("cell_length", $sformatf(
                       "%s: %0d valid bytes, expected %0d", where, hdr.valid_bytes, item.length));
      return;
    end
    for (int b = 0; b < int'(item.length); b++) begin
      byte unsigned seen;
      seen = lbs_tb_payload_byte(word, b);
      if (seen != s.at(item.start + b)) begin
        lbs_tb_log::fail(
            "cell_bytes", $sformatf(
            "%s: payload byte %0d is %h, expected %h", where, b, seen, s.at(item.start + b)));
        break;
      end
    end
    starts = 0;
    foreach (s.starts[n]) if (s.starts[n] == item.start) starts = 1;
    if (hdr.starts_pkt != starts) begin
      lbs_tb_log::fail("cell_start_flag", $sformatf("%s: starts_pkt %0b", where, hdr.starts_pkt));
    end
    ends_before = s.ends_trimmed;
    foreach (s.ends[n]) begin
      if (s.ends[n] < item.start) ends_before++;
      else if (s.ends[n] < item.start + item.length) ends_seen.push_back(s.ends[n] - item.start);
    end
    for (int e = 0; e < LBS_MAX_ENDS; e++) begin
      int unsigned expected;
      expected = 8'hff;
      if (e < ends_seen.size()) expected = end_off_last_byte ? ends_seen[e] : ends_seen[e] + 1;
      if (hdr.end_off[e] != expected) begin
        lbs_tb_log::fail(
            "cell_end_offsets", $sformatf(
            "%s: end offset %0d is %0d, expected %0d", where, e, hdr.end_off[e], expected));
      end
    end
    if (hdr.ends != 6'(ends_before)) begin
      lbs_tb_log::fail("cell_end_count", $sformatf(
                       "%s: end count %0d, expected %0d", where, hdr.ends, ends_before % 64));
    end
    if (hdr.aborted) lbs_tb_log::fail("cell_aborted", $sformatf("%s: aborted flag set", where));
  endfunction

  // Cells matched by the model that the fabric has not launched in time
  function void check_launch_deadlines(longint now_slot);
    // Every eighth slot is often enough to find a late launch, and far cheaper at N = 32
    if (!exact || now_slot % 8 != 0) return;
    foreach (streams[k]) begin
      lbs_tb_stream s;
      s = streams[k];
      while (s.launched.size() != 0 &&
             s.launched[0].match_slot + LBS_L_SLOTS + nodes + 1 < now_slot) begin
        lbs_tb_cell item;
        item = s.launched.pop_front();
        lbs_tb_log::fail("missing_launch", $sformatf(
                         "cell %0d of %0d->%0d class %0d, matched in slot %0d, never launched",
                         item.index,
                         item.src,
                         item.dst,
                         item.cls,
                         item.match_slot
                         ));
      end
    end
  endfunction

  function bit pair_empty(int unsigned src, int unsigned dst);
    for (int c = 0; c < int'(classes); c++) begin
      int k;
      k = key(src, dst, c);
      if (streams.exists(k) && streams[k].waiting.size() != 0) return 0;
    end
    return 1;
  endfunction

  // Cells closed by a flush that the node never appended
  function int unsigned unappended(int unsigned src);
    int unsigned count;
    count = 0;
    foreach (streams[k]) begin
      if ((k >> 8) != src) continue;
      foreach (streams[k].waiting[n]) if (!streams[k].waiting[n].append_seen) count++;
    end
    return count;
  endfunction

  function bit input_masked(int unsigned node, longint t);
    if (!masked_from.exists(node)) return 0;
    for (int n = 0; n < masked_from[node].size(); n++) begin
      if (t >= masked_from[node][n] && t < masked_to[node][n]) return 1;
    end
    return 0;
  endfunction

  function void mask_input(int unsigned node, longint from_slot, longint to_slot);
    masked_from[node].push_back(from_slot);
    masked_to[node].push_back(to_slot);
  endfunction

  // Ends the latest mask of the node
  function void unmask_input(int unsigned node, longint to_slot);
    masked_to[node][masked_to[node].size()-1] = to_slot;
  endfunction

  // A datapath reset numbers the node's flows from zero again
  function void restart_source(int unsigned src);
    int gone[$];
    foreach (streams[k]) if ((k >> 8) == src) gone.push_back(k);
    foreach (gone[n]) streams.delete(gone[n]);
    for (int k = 0; k < int'(nodes); k++) history.delete(int'(src * 32 + k));
  endfunction

  // After a quiet spell with nothing in flight the model starts over from empty queues. Cells
  // still listed were lost with a fault; their sequence numbers stay used.
  function longint resync();
    longint dropped;
    dropped = 0;
    foreach (streams[k]) begin
      dropped += streams[k].waiting.size() + streams[k].launched.size();
      streams[k].waiting.delete();
      streams[k].launched.delete();
      streams[k].probe_cycles.delete();
      streams[k].open_start = streams[k].total;
      streams[k].open_ends  = 0;
      streams[k].trim();
    end
    history.delete();
    tainted.delete();
    foreach (next_match[i]) next_match[i] = -1;
    exact = 1;
    return dropped;
  endfunction

  // The open cells of one input, closed by its flush timeout
  function void close_open_cells_of(int unsigned src);
    foreach (streams[k]) begin
      lbs_tb_stream s;
      s = streams[k];
      if ((k >> 8) == src && s.total > s.open_start) begin
        lbs_tb_cell item;
        item = new();
        item.src = src;
        item.dst = (k >> 3) & 31;
        item.cls = k & 7;
        item.index = s.cells++;
        item.start = s.open_start;
        item.length = int'(s.total - s.open_start);
        item.timing_known = 0;
        s.open_start = s.total;
        s.open_ends = 0;
        s.waiting.push_back(item);
        cells_formed++;
        cells_of[item.src]++;
        flushed_of[item.src]++;
      end
    end
  endfunction

  function longint cells_waiting();
    longint count;
    count = 0;
    foreach (streams[k]) count += streams[k].waiting.size() + streams[k].launched.size();
    return count;
  endfunction

  // Cells over the CIOQ size still queued, or open in the packer
  function int unsigned long_cells_of(int unsigned src);
    int unsigned found;
    found = 0;
    foreach (streams[k]) begin
      if ((k >> 8) != src) continue;
      foreach (streams[k].waiting[n]) begin
        if (streams[k].waiting[n].length > lbs_tb_cioq::BLOCK_AT) found++;
      end
      if (streams[k].total - streams[k].open_start > lbs_tb_cioq::BLOCK_AT) found++;
    end
    return found;
  endfunction

  function longint bytes_unpacked();
    longint count;
    count = 0;
    foreach (streams[k]) count += streams[k].total - streams[k].open_start;
    return count;
  endfunction
endclass
