// Frame-limited random arrivals for one input: Bernoulli cell arrivals at rate psi / T per
// output, turned into packets of random length, with at most psi cells appended in any T
// consecutive slots (or in any aligned frame, for the aligned variant)

class lbs_tb_traffic;
  int unsigned node;
  int unsigned nodes;
  lbs_tb_axis_driver driver;
  virtual lbs_tb_clock_if clock;
  lbs_tb_rand rng;
  lbs_tb_timebase timebase;
  lbs_tb_schedule schedule;
  int unsigned pack_latency = 0;
  bit packing = 1;

  bit enabled = 0;
  bit aligned = 0;
  int unsigned boost_percent = 100;
  int unsigned min_length = 64;
  int unsigned max_length = 1518;
  int unsigned class_set[$];
  bit backlogged[];
  bit fill_ahead[];
  bit dst_enabled[];
  int unsigned backlog_limit = 16;
  bit backlog_first = 0;
  lbs_tb_model model;

  longint credit[];
  int unsigned next_length[];
  int unsigned next_class[];
  int unsigned open_fill[int];
  int unsigned open_ends[int];
  longint history[][$];
  longint last_slot = -1;
  longint packets_sent = 0;
  longint cells_sent = 0;
  longint bytes_sent = 0;

  function new(int unsigned node, int unsigned nodes, lbs_tb_axis_driver driver,
               virtual lbs_tb_clock_if clock, lbs_tb_timebase timebase, lbs_tb_schedule schedule,
               longint unsigned seed);
    this.node = node;
    this.nodes = nodes;
    this.driver = driver;
    this.clock = clock;
    this.timebase = timebase;
    this.schedule = schedule;
    rng = new(seed);
    credit = new[nodes];
    next_length = new[nodes];
    next_class = new[nodes];
    history = new[nodes];
    shaped_due = new[nodes];
    backlogged = new[nodes];
    fill_ahead = new[nodes];
    dst_enabled = new[nodes];
    class_set.push_back(0);
    foreach (credit[k]) begin
      credit[k] = 0;
      backlogged[k] = 0;
      fill_ahead[k] = 0;
      dst_enabled[k] = 1;
    end
  endfunction

  function int unsigned longest(int unsigned dst);
    longint cap;
    cap = longint'(schedule.psi[node][dst]) * lbs_tb_model::payload_limit;
    if (backlogged[dst] || cap > max_length) cap = max_length;

    // A packet that closes two cells at once would break the burst of one
    if (schedule.bvn && !backlogged[dst] && cap > lbs_tb_model::payload_limit) begin
      cap = lbs_tb_model::payload_limit;
    end
    return int'(cap);
  endfunction

  function void choose_next(int unsigned dst);
    int unsigned high;
    high = longest(dst);
    next_length[dst] = high < min_length ? 0 : rng.range(min_length, high);
    next_class[dst] = class_set[rng.below(class_set.size())];
  endfunction

  // Append slots of the cells a packet closes, given the cycle of each of its beats
  function void completions(int unsigned dst, int unsigned cls, int unsigned length,
                            longint beat_cycle[$], ref longint slots[$]);
    int unsigned fill_now;
    int unsigned ends_now;
    int unsigned points[$];
    longint previous;
    fill_now = open_fill.exists(dst * 8 + cls) ? open_fill[dst*8+cls] : 0;
    ends_now = open_ends.exists(dst * 8 + cls) ? open_ends[dst*8+cls] : 0;
    lbs_tb_model::cut_points(packing, length, fill_now, ends_now, points);
    previous = -1;
    slots.delete();
    foreach (points[n]) begin
      longint cycle;
      cycle = beat_cycle[points[n]/LBS_BEAT_BYTES] + pack_latency;
      if (cycle <= previous) cycle = previous + 1;
      previous = cycle;
      slots.push_back(timebase.slot_of_cycle(cycle));
    end
  endfunction

  // BvN epochs: every pair's cells keep to its rate with a burst of one cell, a cell being due in
  // the slot of its theoretical arrival time
  real shaped_due[];

  function bit fits_shaped(int unsigned dst, longint slots[$]);
    real due;
    due = shaped_due[dst];
    foreach (slots[n]) begin
      if (real'(slots[n]) <= due - 1.0 + 1.0e-6) return 0;
      due = (real'(slots[n]) > due ? real'(slots[n]) : due) +
          real'(schedule.frame_len) / real'(schedule.psi[node][dst]);
    end
    return 1;
  endfunction

  function bit fits(int unsigned dst, longint slots[$]);
    longint all[$];
    int unsigned limit;
    if (schedule.bvn) return fits_shaped(dst, slots);
    limit = schedule.psi[node][dst];
    all   = history[dst];
    foreach (slots[n]) begin
      int count;
      all.push_back(slots[n]);
      count = 0;
      foreach (all[m]) begin
        if (aligned ? timebase.frame_of(
                all[m]
            ) == timebase.frame_of(
                slots[n]
            ) : all[m] > slots[n] - longint'(schedule.frame_len))
          count++;
      end
      if (count > limit) return 0;
    end
    return 1;
  endfunction

  function void record(int unsigned dst, int unsigned cls, int unsigned length, longint slots[$]);
    int unsigned fill_now;
    int unsigned ends_now;
    int unsigned points[$];
    foreach (slots[n]) history[dst].push_back(slots[n]);
    if (schedule.bvn && schedule.psi[node][dst] != 0) begin
      foreach (slots[n]) begin
        if (real'(slots[n]) > shaped_due[dst]) shaped_due[dst] = real'(slots[n]);
        shaped_due[dst] += real'(schedule.frame_len) / real'(schedule.psi[node][dst]);
      end
    end
    fill_now = open_fill.exists(dst * 8 + cls) ? open_fill[dst*8+cls] : 0;
    ends_now = open_ends.exists(dst * 8 + cls) ? open_ends[dst*8+cls] : 0;
    lbs_tb_model::cut_points(packing, length, fill_now, ends_now, points);
    open_fill[dst*8+cls] = fill_now;
    open_ends[dst*8+cls] = ends_now;
    cells_sent += slots.size();
  endfunction

  function void arrivals(longint slot);
    if (last_slot < 0) last_slot = slot - 1;
    while (last_slot < slot) begin
      last_slot++;
      for (int unsigned k = 0; k < nodes; k++) begin
        int unsigned rate;
        if (!enabled || !dst_enabled[k] || schedule.psi[node][k] == 0) continue;
        rate = schedule.psi[node][k] * boost_percent * 10_000 / schedule.frame_len;
        if (rng.ppm(rate)) credit[k] += lbs_tb_model::payload_limit;
        // Keep no more than a frame's worth of unused credit, so that a quiet spell is not
        // followed by a burst
        if (credit[k] > longint'(schedule.psi[node][k]) * lbs_tb_model::payload_limit) begin
          credit[k] = longint'(schedule.psi[node][k]) * lbs_tb_model::payload_limit;
        end
      end
      foreach (history[k]) begin
        while (history[k].size() != 0 &&
               history[k][0] <= last_slot - 2 * longint'(schedule.frame_len)) begin
          void'(history[k].pop_front());
        end
      end
    end
  endfunction

  // The node closed or lost its open cells (flush timeout, reset), so the next packet of every
  // queue starts a new cell
  function void forget_open_cells();
    open_fill.delete();
    open_ends.delete();
  endfunction

  // A new schedule from the given slot on; arrivals keep to its Psi from then on
  function void use_schedule(lbs_tb_schedule new_schedule);
    schedule = new_schedule;
    foreach (fill_ahead[k]) fill_ahead[k] = 0;
    foreach (credit[k]) credit[k] = 0;
    foreach (next_length[k]) next_length[k] = 0;
  endfunction

  function longint backlog_of(int unsigned dst);
    longint count;
    count = 0;
    for (int c = 0; c < 8; c++) begin
      int k;
      k = lbs_tb_model::key(node, dst, c);
      // Without predictions the model keeps every cell, so the launches tell what is left. After
      // a datapath reset a cell launched before it can be counted against the new numbering, so a
      // negative count is taken as empty.
      if (model != null && model.streams.exists(k)) begin
        longint left;
        left = model.exact ? model.streams[k].waiting.size() :
            model.streams[k].cells - model.streams[k].sent;
        if (left > 0) count += left;
      end
    end
    return count;
  endfunction

  // Picks a packet that keeps every window within Psi if sent now. With backlog_first the
  // backlogged outputs are offered the port before the others. A backlogged output marked
  // fill_ahead is filled while the schedule in force gives it no rate, because the port has too
  // little bandwidth to spare to fill its queue from empty once the next schedule serves it.
  function lbs_tb_packet pick(longint cycle);
    int unsigned start;
    start = rng.below(nodes);
    for (int n = backlog_first ? 0 : int'(nodes); n < 2 * int'(nodes); n++) begin
      int unsigned k;
      longint beat_cycle[$];
      longint slots[$];
      k = (start + n) % nodes;
      if (n < int'(nodes) && !backlogged[k]) continue;
      if (!dst_enabled[k]) continue;
      if (schedule.psi[node][k] == 0 && !(backlogged[k] && fill_ahead[k])) continue;
      if (next_length[k] == 0) choose_next(k);
      if (next_length[k] == 0) continue;
      if (backlogged[k]) begin
        if (backlog_of(k) >= longint'(backlog_limit)) continue;
      end else if (credit[k] < next_length[k]) continue;
      for (int b = 0; b < int'((next_length[k] + LBS_BEAT_BYTES - 1) / LBS_BEAT_BYTES); b++) begin
        beat_cycle.push_back(cycle + 1 + b);
      end
      completions(k, next_class[k], next_length[k], beat_cycle, slots);
      if (!backlogged[k] && !fits(k, slots)) continue;
      begin
        lbs_tb_packet packet;
        packet = new();
        packet.src = node;
        packet.dst = k;
        packet.cls = next_class[k];
        packet.fill_random(rng, next_length[k]);
        if (!backlogged[k]) credit[k] -= next_length[k];
        next_length[k] = 0;
        return packet;
      end
    end
    return null;
  endfunction

  task run();
    driver.idle();
    forever begin
      @(posedge clock.clk);
      forever begin
        lbs_tb_packet packet;
        longint slots[$];
        longint cycle;
        cycle = clock.cycle;
        if (!timebase.known || !timebase.frame_known) break;
        arrivals(timebase.slot_of_cycle(cycle));
        if (!enabled) break;
        packet = pick(cycle);
        if (packet == null) break;
        driver.send(packet);
        completions(packet.dst, packet.cls, packet.data.size(), packet.beat_cycle, slots);
        record(packet.dst, packet.cls, packet.data.size(), slots);
        packets_sent++;
        bytes_sent += packet.data.size();
      end
    end
  endtask
endclass
