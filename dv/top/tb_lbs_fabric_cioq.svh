// CIOQ mode at the top level: the bit turned on under traffic, CIOQ banks loaded over APB, and
// every matching held to the shadow scheduler

string cioq_pattern = "uniform";
int unsigned cioq_frame = 0;
int unsigned cioq_rounds = 0;
int unsigned cioq_frames = 16;
int unsigned cioq_load_percent = 90;
int unsigned cioq_samples = 24;
int unsigned cioq_parts = 4;
int unsigned cioq_excluded_node = 0;
longint unsigned cioq_seed = 1;
longint cioq_en_cycle = 0;

// Rates of a CIOQ frame at the load's share of half the fabric cell rate: uniform, diagonal
// (3/4 to itself and 1/4 to the next member), or a sum of random permutations of the members
function automatic lbs_tb_schedule cioq_rates(string kind, int unsigned length,
                                              longint unsigned excluded);
  lbs_tb_schedule rates;
  int unsigned members[$];
  int unsigned row;
  lbs_tb_rand rng;
  rates = new(N, length);
  rates.cioq = 1;
  rates.excluded = excluded;
  foreach (rates.entry[i, p]) rates.entry[i][p] = '0;
  foreach (rates.psi[i, k]) rates.psi[i][k] = 0;
  for (int i = 0; i < N; i++) if (!excluded[i]) members.push_back(i);
  row = length * cioq_load_percent / 200;
  rng = new(cioq_seed * 131 + 7);
  case (kind)
    "uniform": begin
      foreach (members[a]) begin
        foreach (members[b]) rates.psi[members[a]][members[b]] = row / members.size();
      end
    end
    "diagonal": begin
      foreach (members[a]) begin
        int unsigned next;
        next = members[(a+1)%members.size()];
        rates.psi[members[a]][members[a]] = 3 * row / 4;
        rates.psi[members[a]][next] += row / 4;
      end
    end
    "random": begin
      int unsigned left;
      left = row;
      for (int p = 0; p < 4; p++) begin
        int unsigned weight;
        int unsigned order[$];
        weight = p == 3 ? left : rng.range(1, left - (3 - p));
        left -= weight;
        order = members;
        for (int a = order.size() - 1; a > 0; a--) begin
          int unsigned b;
          int unsigned swap;
          b = rng.below(a + 1);
          swap = order[a];
          order[a] = order[b];
          order[b] = swap;
        end
        foreach (members[a]) rates.psi[members[a]][order[a]] += weight;
      end
    end
    default: $fatal(1, "unknown CIOQ rate pattern %s", kind);
  endcase
  for (int i = 0; i < N; i++) begin
    string line;
    line = "";
    for (int k = 0; k < N; k++) line = {line, $sformatf(" %3d", rates.psi[i][k])};
    $display("CIOQ rates (%s, T = %0d) of input %0d:%s", kind, length, i, line);
  end
  return rates;
endfunction

function automatic longint now_slot();
  return timebase.slot_of_cycle(longint'(cycle_count));
endfunction

// The input ports pause between packets, so that no beat meets a change of the packer's rule
task automatic pause_traffic(output bit was[N]);
  foreach (traffic[i]) begin
    was[i] = traffic[i].enabled;
    traffic[i].enabled = 0;
  end
  for (int i = 0; i < N; i++) while (driver[i].busy) @(posedge clk);
  wait_cycles(8);
endtask

task automatic resume_traffic(bit was[N]);
  foreach (traffic[i]) traffic[i].enabled = was[i];
endtask

// CIOQ_CTRL.EN at every live node; ACTIVE must follow once the long cells have drained, and
// not before
task automatic cioq_set_en(bit value);
  bit was[N];
  pause_traffic(was);
  write_all(lbs_reg_pkg::LBS_REG_CIOQ_CTRL, 32'(value) << lbs_reg_pkg::LBS_CIOQ_CTRL_EN_LSB);
  for (int i = 0; i < N; i++) if (live[i]) cioq.write_en(i, value, now_slot());
  lbs_tb_model::payload_limit = value ? lbs_tb_cioq::BLOCK_AT : LBS_PAYLOAD_BYTES;

  // Packet lengths drawn for the old cell size may exceed the credit a pair can now hold
  foreach (traffic[i]) foreach (traffic[i].next_length[k]) traffic[i].next_length[k] = 0;
  cioq_en_cycle = longint'(cycle_count);
  $display("CIOQ_CTRL.EN = %0b at every node from slot %0d", value, now_slot());
  resume_traffic(was);
endtask

task automatic nudge_open_cells(int unsigned node);
  bit was;
  was = traffic[node].enabled;
  traffic[node].enabled = 0;
  while (driver[node].busy) @(posedge clk);
  foreach (model.streams[k]) begin
    if ((k >> 8) != node) continue;
    if (model.streams[k].total - model.streams[k].open_start > lbs_tb_cioq::BLOCK_AT) begin
      lbs_tb_packet packet;
      packet = new();
      packet.src = node;
      packet.dst = (k >> 3) & 31;
      packet.cls = k & 7;
      packet.fill_random(traffic[node].rng, 64);
      $display("CIOQ: node %0d gets a packet for %0d class %0d to close its open cell of %0d bytes",
               node, packet.dst, packet.cls,
               model.streams[k].total - model.streams[k].open_start);
      driver[node].send(packet);
      while (driver[node].busy) @(posedge clk);
    end
  end
  traffic[node].enabled = was;
endtask

task automatic cioq_wait_active(int unsigned limit);
  longint start;
  bit active[N];
  bit nudged;
  int unsigned left;
  nudged = 0;
  start = longint'(cycle_count);
  foreach (active[i]) active[i] = !live[i];
  forever begin
    left = 0;
    for (int i = 0; i < REAL_NODES; i++) begin
      logic [31:0] status;
      int unsigned long_cells;
      if (active[i]) continue;
      long_cells = model.long_cells_of(i);
      apb[i].read(lbs_reg_pkg::LBS_REG_CIOQ_STATUS, status);
      if (status[lbs_reg_pkg::LBS_CIOQ_STATUS_ACTIVE_LSB]) begin
        active[i] = 1;
        $display("CIOQ: node %0d reads ACTIVE in cycle %0d, %0d cycles after EN", i, cycle_count,
                 longint'(cycle_count) - cioq_en_cycle);
        if (long_cells != 0) begin
          lbs_tb_log::fail("cioq_active_early", $sformatf(
                           "node %0d: ACTIVE with %0d long cells still queued or open in the model",
                           i,
                           long_cells
                           ));
        end
      end else left++;
    end
    // Behavioral peers show the bit in effect by their first request block
    for (int i = REAL_NODES; i < N; i++) begin
      if (!active[i] && cioq.on[i]) active[i] = 1;
      if (!active[i]) left++;
    end
    if (left == 0) break;

    // A queue whose open cell is past 229 bytes and gets no more traffic would hold the bit off
    // for good, so it gets one short packet, before which the packer closes that cell
    if (!nudged && longint'(cycle_count) - start > 2000) begin
      nudged = 1;
      for (int i = 0; i < N; i++) if (!active[i]) nudge_open_cells(i);
    end
    if (longint'(cycle_count) - start > limit) begin
      for (int i = 0; i < REAL_NODES; i++) begin
        if (!active[i]) begin
          $display("CIOQ: node %0d not ACTIVE, the model holds %0d long cells for it", i,
                   model.long_cells_of(i));
        end
      end
      lbs_tb_log::fail("cioq_active_late", $sformatf(
                       "%0d nodes not ACTIVE %0d cycles after EN", left, limit));
      return;
    end
    wait_cycles(16);
  end
endtask

// A CIOQ bank: frame length, excluded nodes, then READY with mode 2
task automatic cioq_load_bank(int unsigned bank, lbs_tb_schedule rates, int unsigned epoch);
  for (int i = 0; i < REAL_NODES; i++) begin
    if (!live[i]) continue;
    apb[i].write(bank ? lbs_reg_pkg::LBS_REG_TABLE1_BVN : lbs_reg_pkg::LBS_REG_TABLE0_BVN,
                 rates.frame_len << lbs_reg_pkg::LBS_TABLE0_BVN_FRAME_LSB);
    apb[i].write(bank ? lbs_reg_pkg::LBS_REG_TABLE1_EXCL : lbs_reg_pkg::LBS_REG_TABLE0_EXCL,
                 32'(rates.excluded));
    apb[i].write(table_cfg(bank), (1 << lbs_reg_pkg::LBS_TABLE0_CFG_READY_LSB) |
                 (2 << lbs_reg_pkg::LBS_TABLE0_CFG_MODE_LSB) |
                 (epoch << lbs_reg_pkg::LBS_TABLE0_CFG_EPOCH_LSB));
  end
endtask

task automatic cioq_switch(int unsigned bank, lbs_tb_schedule rates, int unsigned epoch,
                           output longint switch_slot);
  longint switch_frame;
  cioq_load_bank(bank, rates, epoch);
  arm_at(rates, epoch, rates.frame_len, switch_frame);
  switch_slot = switch_frame < 0 ? -1 : timebase.frame_start(switch_frame);
endtask

task automatic cioq_check_status(int unsigned bank, int unsigned mode, int unsigned epoch,
                                 int unsigned length);
  for (int i = 0; i < REAL_NODES; i++) begin
    logic [31:0] status;
    if (!live[i]) continue;
    apb[i].read(lbs_reg_pkg::LBS_REG_TABLE_STATUS, status);
    if (status[lbs_reg_pkg::LBS_TABLE_STATUS_ACTIVE_LSB] != bank ||
        !status[lbs_reg_pkg::LBS_TABLE_STATUS_ACTIVE_VALID_LSB] ||
        status[lbs_reg_pkg::LBS_TABLE_STATUS_MODE_LSB+:2] != mode ||
        status[lbs_reg_pkg::LBS_TABLE_STATUS_EPOCH_LSB+:4] != epoch ||
        status[lbs_reg_pkg::LBS_TABLE_STATUS_FRAME_LEN_LSB+:17] != length) begin
      lbs_tb_log::fail("table_status", $sformatf(
                       "node %0d: TABLE_STATUS %h, expected table %0d, mode %0d, epoch %0d, T = %0d",
                       i,
                       status,
                       bank,
                       mode,
                       epoch,
                       length
                       ));
    end
  end
endtask

// The bit at every node, then a switch to a CIOQ bank at the next allowed frame. Nodes become
// voters only in frames of at least K + A rounds, so we wait for them in the first CIOQ frame.
task automatic cioq_enter(lbs_tb_schedule rates, int unsigned bank, int unsigned epoch,
                          output longint switch_slot);
  cioq_set_en(1);
  cioq_wait_active(20_000);
  cioq_switch(bank, rates, epoch, switch_slot);
  if (switch_slot >= 0) begin
    wait_slot(switch_slot);
    cioq_check_status(bank, 2, epoch, rates.frame_len);
    $display("CIOQ frames from slot %0d, T = %0d, A = %0d, K = %0d", switch_slot,
             rates.frame_len, cioq.apply_rounds, cioq.slice_rounds);

    // Captures in flight are applied over the frame start, so grants flow as soon as the nodes
    // vote. We take the counters' base while they hold, when no grant can count.
    cioq_clear_counters();
    cioq_wait_voters();
  end
endtask

// Every live node a voter in the shadow, and the register says so too
task automatic cioq_wait_voters();
  longint start;
  longint limit;

  // A frame start, K + A rounds held and A rounds until the role applies, four times over
  limit = 8 * (2 * timebase.frame_len_at(now_slot()) +
               (cioq.slice_rounds + 2 * cioq.apply_rounds + 4) * N);
  start = longint'(cycle_count);
  forever begin
    bit all;
    all = 1;
    for (int i = 0; i < REAL_NODES; i++) begin
      if (live[i] && cioq.role_for(i, now_slot() / N - 1) != lbs_tb_cioq::VOTER) all = 0;
    end
    if (all) break;
    if (longint'(cycle_count) - start > limit) begin
      for (int i = 0; i < REAL_NODES; i++) begin
        $display("CIOQ: node %0d is %s, %s for round %0d", i, cioq.role[i].name(),
                 cioq.role_for(i, now_slot() / N).name(), now_slot() / N);
      end
      lbs_tb_log::fail("cioq_voters", $sformatf(
                       "the shadow has not made every node a voter %0d cycles after ACTIVE",
                       limit
                       ));
      return;
    end
    wait_cycles(2 * N + 1);
  end
  cioq_check_roles("once every node votes");
endtask

// CIOQ_STATUS.VOTER and HOLDING against the shadow's role for the current round
task automatic cioq_check_roles(string when);
  for (int i = 0; i < REAL_NODES; i++) begin
    logic [31:0] status;
    lbs_tb_cioq::role_e expected;
    if (!live[i]) continue;
    apb[i].read(lbs_reg_pkg::LBS_REG_CIOQ_STATUS, status);
    expected = cioq.role[i];
    if (status[lbs_reg_pkg::LBS_CIOQ_STATUS_VOTER_LSB] != (expected == lbs_tb_cioq::VOTER) ||
        status[lbs_reg_pkg::LBS_CIOQ_STATUS_HOLDING_LSB] != (expected == lbs_tb_cioq::HOLDING))
    begin
      lbs_tb_log::fail("cioq_status", $sformatf(
                       "node %0d %s: CIOQ_STATUS %h, the shadow's role is %s",
                       i,
                       when,
                       status,
                       expected.name()
                       ));
    end
  end
endtask

// The mode's counters, less their values when the shadow's counts were last cleared
localparam int EMPTY_GRANT_LAG = 4;
longint unsigned cioq_counter_base[int];

int unsigned cioq_counters[$] = '{
    lbs_reg_pkg::LBS_CNT_CIOQ_EMPTY_GRANT,
    lbs_reg_pkg::LBS_CNT_CIOQ_OUT_OF_STEP,
    lbs_reg_pkg::LBS_CNT_CONFLICT,
    lbs_reg_pkg::LBS_CNT_CIOQ_VETOED,
    lbs_reg_pkg::LBS_CNT_CIOQ_MISSED,
    lbs_reg_pkg::LBS_CNT_CIOQ_SIG
};

task automatic read_cioq_counter(int unsigned node, int unsigned index,
                                 output longint unsigned value);
  read_counter(node, index, value);
  if (cioq_counter_base.exists(node * 1024 + index)) value -= cioq_counter_base[node*1024+index];
endtask

task automatic cioq_check_counters(string when, bit all_counters = 1);
  for (int i = 0; i < REAL_NODES; i++) begin
    longint unsigned value;
    string where;
    if (!live[i]) continue;
    where = $sformatf("node %0d %s", i, when);
    read_cioq_counter(i, lbs_reg_pkg::LBS_CNT_CIOQ_OUT_OF_STEP, value);
    check_count(where, "CIOQ_OUT_OF_STEP", value, cioq.out_of_step[i]);
    read_cioq_counter(i, lbs_reg_pkg::LBS_CNT_CONFLICT, value);
    check_count(where, "CONFLICT", value, 0);
    if (!all_counters) continue;
    // The shadow counts an empty grant in its match slot, and the node may count it up to four
    // slots later, so a read with traffic running may miss the latest ones
    read_cioq_counter(i, lbs_reg_pkg::LBS_CNT_CIOQ_EMPTY_GRANT, value);
    if (value < cioq.empty_grants[i] &&
        value >= cioq.empty_grants_to(i, cioq.next_slot - 1 - EMPTY_GRANT_LAG))
      value = cioq.empty_grants[i];
    check_count(where, "CIOQ_EMPTY_GRANT", value, cioq.empty_grants[i]);
    read_cioq_counter(i, lbs_reg_pkg::LBS_CNT_CIOQ_VETOED, value);
    check_count(where, "CIOQ_VETOED", value, cioq.vetoed_rows[i]);
    read_cioq_counter(i, lbs_reg_pkg::LBS_CNT_CIOQ_MISSED, value);
    check_count(where, "CIOQ_MISSED", value, cioq.missed_parts[i]);
    read_cioq_counter(i, lbs_reg_pkg::LBS_CNT_CIOQ_SIG, value);
    check_count(where, "CIOQ_SIG", value, cioq.sig_differs[i]);
  end
endtask

// The counters' values and the shadow's counts restart together at a round boundary
task automatic cioq_clear_counters();
  while (lbs_tb_mod(now_slot(), N) != 1) @(posedge clk);
  cioq.clear_counts();
  foreach (cioq_counters[n]) begin
    for (int i = 0; i < REAL_NODES; i++) begin
      longint unsigned value;
      if (!live[i]) continue;
      read_counter(i, cioq_counters[n], value);
      cioq_counter_base[i*1024+cioq_counters[n]] = value;
    end
  end
endtask

// VOQ occupancy over the run: the last quarter's peak no more than N above the second's
function automatic void cioq_occupancy_report();
  longint second;
  longint last;
  second = cioq.quarter_peak(1);
  last = cioq.quarter_peak(3);
  $display("CIOQ occupancy: %0d rounds, largest VOQ occupancy per quarter %0d, %0d, %0d, %0d",
           cioq.occupancy.size(), cioq.quarter_peak(0), second, cioq.quarter_peak(2), last);
  for (int p = 0; p < int'(cioq_parts); p++) begin
    longint largest;
    longint all;
    largest = cioq.part_mean(p, cioq_parts, 0);
    all = cioq.part_mean(p, cioq_parts, 1);
    $display("CIOQ occupancy: part %0d of %0d, mean of the largest input %0d.%02d, mean of all inputs %0d.%02d cells",
             p + 1, cioq_parts, largest / 100, largest % 100, all / 100, all % 100);
  end
  if (cioq.occupancy.size() < 400) begin
    lbs_tb_log::fail("cioq_rounds", $sformatf(
                     "only %0d rounds measured, at least 400 needed", cioq.occupancy.size()));
  end
  if (last > second + N) begin
    lbs_tb_log::fail("cioq_throughput", $sformatf(
                     "largest VOQ occupancy %0d in the last quarter, %0d in the second",
                     last,
                     second
                     ));
  end
endfunction

// Offered load, served grants and empty grants of every input over the measured slots
function automatic void cioq_load_report(longint from, lbs_tb_schedule rates,
                                         longint cells_from[N], longint empty_from[N],
                                         longint served_from[N]);
  longint slots;
  longint frames;
  slots = now_slot() - from;
  frames = slots / rates.frame_len;
  for (int i = 0; i < N; i++) begin
    longint cells;
    longint empty;
    longint served;
    int unsigned offered;
    cells = model.cells_of[i] - cells_from[i];
    empty = cioq.empty_grants[i] - empty_from[i];
    served = cioq.served_of[i] - served_from[i];
    offered = 0;
    for (int k = 0; k < N; k++) offered += rates.psi[i][k];
    $display("CIOQ load of input %0d over %0d slots: %0d cells formed (%0d.%04d per slot, Psi row %0d per %0d slots, %0d.%04d per slot), %0d grants served, %0d empty grants (%0d.%02d per frame)",
             i, slots, cells, cells * 10000 / slots / 10000, cells * 10000 / slots % 10000,
             offered, rates.frame_len, offered * 10000 / rates.frame_len / 10000,
             offered * 10000 / rates.frame_len % 10000, served, empty,
             frames ? empty * 100 / frames / 100 : 0, frames ? empty * 100 / frames % 100 : 0);
  end
endfunction

function automatic void cioq_report();
  $display(
      "CIOQ shadow: %0d matchings observed, %0d compared, %0d agreement checks, %0d request blocks checked, %0d grants served, %0d copies of behavioral peers compared",
      cioq.matchings_observed, cioq.matchings_compared, cioq.agreements, cioq.blocks_checked,
      cioq.served_grants, cioq.copies_compared);
  if (cioq.matchings_compared == 0) begin
    lbs_tb_log::fail("cioq_compared", "no matching was compared with the shadow");
  end
endfunction

// ---------------------------------------------------------------------------------------------
// Exact emulation at load 0.9 of half the fabric cell rate, over at least 400 rounds

task automatic cioq_exact();
  lbs_tb_schedule rates;
  longint slot;
  longint cells_from[N];
  longint empty_from[N];
  longint served_from[N];
  longint measured_from;
  rates = cioq_rates(cioq_pattern, cioq_frame, 0);
  traffic_for(2000);
  cioq_enter(rates, 1, 1, slot);
  if (slot < 0) return;

  // Whole frames from the second CIOQ frame on, a quarter of them in each quarter
  if (cioq_rounds == 0) cioq_rounds = cioq_frames * rates.frame_len / N;
  wait_slot(slot + rates.frame_len);
  cioq.start_occupancy(now_slot());
  for (int i = 0; i < N; i++) begin
    cells_from[i] = model.cells_of[i];
    empty_from[i] = cioq.empty_grants[i];
    served_from[i] = cioq.served_of[i];
  end
  measured_from = now_slot();
  wait_slot(slot + rates.frame_len + longint'(cioq_rounds) * N);
  cioq.stop_occupancy();
  cioq_load_report(measured_from, rates, cells_from, empty_from, served_from);
  cioq_occupancy_report();
  cioq_check_roles("at the end of the run");
  cioq_check_counters("at the end of the run");
endtask

// ---------------------------------------------------------------------------------------------
// Light load: one cell at a time on an otherwise idle fabric, each delivered within
// (K + A) N + 2N - 1 slots plus 32 cycles of its append

task automatic cioq_latency();
  lbs_tb_schedule rates;
  longint slot;
  lbs_tb_rand rng;
  longint bound;
  rates = cioq_rates("uniform", cioq_frame, 0);
  foreach (traffic[i]) traffic[i].enabled = 0;
  cioq_enter(rates, 1, 1, slot);
  if (slot < 0) return;
  bound = (cioq.slice_rounds + cioq.apply_rounds) * N + 2 * N - 1;
  fabmon.cioq_target_cycles = 2 * bound + 32;
  rng = new(cioq_seed * 17 + 3);
  for (int n = 0; n < cioq_samples; n++) begin
    lbs_tb_packet packet;
    longint delivered;
    packet = new();
    packet.src = rng.below(N);
    packet.dst = rng.below(N);
    packet.cls = 0;
    packet.fill_random(rng, lbs_tb_cioq::BLOCK_AT);

    // A random offset into the capture cycle, so the samples cover its phases
    wait_cycles(rng.below(2 * cioq.slice_rounds * N));
    delivered = scoreboard.delivered_packets;
    driver[packet.src].send(packet);
    while (scoreboard.delivered_packets == delivered) begin
      @(posedge clk);
      if (longint'(cycle_count) > packet.beat_cycle[0] + 4 * bound + 400) begin
        lbs_tb_log::fail("cioq_latency", $sformatf(
                         "cell %0d->%0d not delivered %0d cycles after its packet",
                         packet.src,
                         packet.dst,
                         4 * bound + 400
                         ));
        break;
      end
    end
  end
  $display(
      "CIOQ light load: %0d cells, worst %0d cycles from append to acceptance, target %0d cycles ((K + A) N + 2N - 1 = %0d slots plus 32 cycles)",
      fabmon.cioq_delay_count, fabmon.cioq_delay_max, fabmon.cioq_target_cycles, bound);
  if (fabmon.cioq_delay_count < cioq_samples) begin
    lbs_tb_log::fail("cioq_latency", $sformatf(
                     "%0d of %0d cells timed", fabmon.cioq_delay_count, cioq_samples));
  end
  cioq_check_counters("after the light load");
endtask

// ---------------------------------------------------------------------------------------------
// The bit set with full cells queued and partial cells of more than 229 bytes open

task automatic cioq_enable();
  lbs_tb_schedule rates;
  longint slot;
  rates = cioq_rates(cioq_pattern, cioq_frame, 0);

  // The packets added here go past Psi, so the frame-mode delay is reported and not held
  fabmon.target_cycles = 0;

  // A backlog of full cells at every input, then an open cell of 235 bytes on an idle queue
  for (int i = 0; i < N; i++) begin
    int unsigned k;
    k = (i + 1) % N;
    traffic[i].backlog_first = 1;
    traffic[i].backlog_limit = 40;
    traffic[i].backlogged[k] = 1;
    model.backlogged_pair[i*32+k] = 1;
  end
  traffic_for(3000);
  begin
    bit was[N];
    pause_traffic(was);
    for (int i = 0; i < N; i++) begin
      lbs_tb_packet packet;
      packet = new();
      packet.src = i;
      packet.dst = (i + 2) % N;
      packet.cls = CFG.classes > 1 ? 1 : 0;
      packet.fill_random(traffic[i].rng, 235);
      driver[i].send(packet);
    end
    for (int i = 0; i < N; i++) while (driver[i].busy) @(posedge clk);
    resume_traffic(was);
  end
  cioq_set_en(1);
  for (int i = 0; i < REAL_NODES; i++) begin
    logic [31:0] status;
    int unsigned queued;
    queued = model.long_cells_of(i);
    apb[i].read(lbs_reg_pkg::LBS_REG_CIOQ_STATUS, status);
    $display("CIOQ: node %0d reads LONG_CELLS = %0d and ACTIVE = %0b after EN, the model holds %0d long cells",
             i, status[lbs_reg_pkg::LBS_CIOQ_STATUS_LONG_CELLS_LSB+:17],
             status[lbs_reg_pkg::LBS_CIOQ_STATUS_ACTIVE_LSB], queued);
    if (status[lbs_reg_pkg::LBS_CIOQ_STATUS_ACTIVE_LSB]) begin
      lbs_tb_log::fail("cioq_active_early", $sformatf(
                       "node %0d ACTIVE with an open cell of 235 bytes", i));
    end
    if (status[lbs_reg_pkg::LBS_CIOQ_STATUS_LONG_CELLS_LSB+:17] + 2 < queued ||
        status[lbs_reg_pkg::LBS_CIOQ_STATUS_LONG_CELLS_LSB+:17] > queued) begin
      lbs_tb_log::fail("cioq_long_cells", $sformatf(
                       "node %0d: LONG_CELLS %0d, the model holds %0d long cells, one open",
                       i,
                       status[lbs_reg_pkg::LBS_CIOQ_STATUS_LONG_CELLS_LSB+:17],
                       queued
                       ));
    end
  end

  // The open cells stay open until a byte is added, which closes them first
  wait_cycles(4000);
  for (int i = 0; i < REAL_NODES; i++) begin
    logic [31:0] status;
    apb[i].read(lbs_reg_pkg::LBS_REG_CIOQ_STATUS, status);
    if (status[lbs_reg_pkg::LBS_CIOQ_STATUS_ACTIVE_LSB]) begin
      lbs_tb_log::fail("cioq_active_early", $sformatf(
                       "node %0d ACTIVE while its open cell of 235 bytes waits", i));
    end
  end
  begin
    bit was[N];
    pause_traffic(was);
    for (int i = 0; i < N; i++) begin
      lbs_tb_packet packet;
      packet = new();
      packet.src = i;
      packet.dst = (i + 2) % N;
      packet.cls = CFG.classes > 1 ? 1 : 0;
      packet.fill_random(traffic[i].rng, 229);
      driver[i].send(packet);
    end
    for (int i = 0; i < N; i++) while (driver[i].busy) @(posedge clk);
    foreach (traffic[i]) traffic[i].backlogged[(i+1)%N] = 0;
    foreach (model.backlogged_pair[k]) model.backlogged_pair.delete(k);
    resume_traffic(was);
  end
  cioq_wait_active(20_000);
  cioq_switch(1, rates, 1, slot);
  if (slot < 0) return;
  wait_slot(slot);
  cioq_wait_voters();
  wait_slot(slot + 128 * N);
  cioq_check_roles("after the switch");
  cioq_check_counters("after the switch", 0);
endtask

// ---------------------------------------------------------------------------------------------
// Payload efficiency with the bit in effect, in frame mode and then in CIOQ mode, every queue of
// node 0 backlogged with packets of 64 to 1,518 bytes

longint cioq_eff_cells = 0;
longint cioq_eff_bytes = 0;
bit cioq_eff_counting = 0;

always @(posedge clk) begin
  if (cioq_eff_counting && rst_n && tx_valid[0] === 1'b1 && !$isunknown(tx_data[0]) &&
      cycle_count % 2 == 0) begin
    lbs_tb_hdr_t hdr;
    hdr = lbs_tb_header(tx_data[0]);
    if (hdr.is_data && hdr.src == 0 && hdr.crc == lbs_tb_crc::of_cell(tx_data[0])) begin
      cioq_eff_cells++;
      cioq_eff_bytes += hdr.valid_bytes;
    end
  end
end

task automatic cioq_efficiency_phase(string mode, int unsigned cycles);
  real share;
  cioq_eff_cells = 0;
  cioq_eff_bytes = 0;
  cioq_eff_counting = 1;
  wait_cycles(cycles);
  cioq_eff_counting = 0;
  share = cioq_eff_cells == 0 ? 0.0 :
      100.0 * real'(cioq_eff_bytes) / real'(cioq_eff_cells * LBS_PAYLOAD_BYTES);
  $display("CIOQ efficiency in %s mode: node 0 launched %0d cells carrying %0d packet bytes, %.2f%% of the payload",
           mode, cioq_eff_cells, cioq_eff_bytes, share);
  if (cioq_eff_cells < 500) begin
    lbs_tb_log::fail("efficiency_sample", $sformatf(
                     "%s mode: only %0d cells launched", mode, cioq_eff_cells));
  end else if (share < 95.0) begin
    lbs_tb_log::fail("efficiency", $sformatf(
                     "%s mode: %.2f%% of the payload bytes carry packet data, the target is 95%%",
                     mode,
                     share
                     ));
  end
endtask

task automatic cioq_efficiency();
  lbs_tb_schedule rates;
  longint slot;
  rates = cioq_rates("uniform", cioq_frame, 0);
  cioq_set_en(1);
  cioq_wait_active(20_000);
  foreach (traffic[0].backlogged[k]) begin
    traffic[0].backlogged[k] = 1;
    model.backlogged_pair[k] = 1;
  end
  traffic[0].backlog_limit = 24;
  wait_cycles(2000);
  cioq_efficiency_phase("frame", 6000);
  cioq_switch(1, rates, 1, slot);
  if (slot < 0) return;
  wait_slot(slot);
  cioq_wait_voters();
  wait_slot(slot + cioq.apply_rounds * N + N);
  cioq_efficiency_phase("CIOQ", 8000);
  foreach (traffic[0].backlogged[k]) traffic[0].backlogged[k] = 0;
endtask

// ---------------------------------------------------------------------------------------------
// Faults in CIOQ frames. The fault phase leaves the model without exact predictions, while the
// shadow goes on following every node's role and checking that the voters agree.

task automatic cioq_running(output lbs_tb_schedule rates, output longint slot);
  rates = cioq_rates(cioq_pattern, cioq_frame, 0);
  traffic_for(2000);
  cioq_enter(rates, 1, 1, slot);
  if (slot < 0) return;
endtask

// Every node but the victims stays a voter; a victim is back by the rules
task automatic cioq_after_fault(string fault, int unsigned victims[$]);
  for (int i = 0; i < REAL_NODES; i++) begin
    bit hit;
    hit = 0;
    foreach (victims[v]) if (victims[v] == i) hit = 1;
    if (!live[i] || hit) continue;
    if (cioq.out_of_step[i] != 0 || cioq.voter_losses[i] != 0) begin
      lbs_tb_log::fail("cioq_in_step", $sformatf(
                       "node %0d left the voters during the %s", i, fault));
    end
  end
  cioq_check_roles($sformatf("after the %s", fault));
  cioq_check_counters($sformatf("after the %s", fault), 0);
endtask

// Waits until the node is a voter again in the shadow, at most two CIOQ frames and K + A rounds
task automatic cioq_wait_back(int unsigned node, int unsigned length);
  longint limit;
  limit = now_slot() + 2 * length + (cioq.slice_rounds + 2 * cioq.apply_rounds) * N;
  while (cioq.role[node] != lbs_tb_cioq::VOTER) begin
    if (now_slot() > limit) begin
      lbs_tb_log::fail("cioq_back", $sformatf(
                       "node %0d not a voter again by slot %0d", node, limit));
      return;
    end
    wait_cycles(2 * N);
  end
  $display("CIOQ: node %0d a voter again from slot %0d", node, now_slot());
endtask

task automatic cioq_reset();
  lbs_tb_schedule rates;
  longint slot;
  int unsigned victims[$];
  cioq_running(rates, slot);
  if (slot < 0) return;
  victims.push_back(victim);
  recovery_cycles = 4 * cioq_frame;
  reset_alone(victim, 0);
  cioq_wait_back(victim, rates.frame_len);
  wait_cycles(4 * cioq.apply_rounds * N);
  cioq_after_fault("reset", victims);
endtask

task automatic cioq_lock();
  lbs_tb_schedule rates;
  longint slot;
  int unsigned victims[$];
  cioq_running(rates, slot);
  if (slot < 0) return;
  victims.push_back(victim);
  recovery_cycles = 4 * cioq_frame;
  lock_loss(0);
  cioq_wait_back(victim, rates.frame_len);
  wait_cycles(4 * cioq.apply_rounds * N);
  cioq_after_fault("loss of lock", victims);
endtask

// The receive path of the victim gains a slot while CIOQ frames run, so it declares the slip,
// relocks and rejoins like after a long loss of lock, once software clears its fence at the peers
task automatic cioq_slip();
  lbs_tb_schedule rates;
  longint slot;
  longint slip_at;
  longint entries;
  longint took;
  longint unsigned misaligned;
  int unsigned victims[$];
  int unsigned peers[$];
  cioq_running(rates, slot);
  if (slot < 0) return;
  victims.push_back(victim);
  recovery_cycles = 4 * cioq_frame;
  traffic_for(traffic_cycles / 2);
  enter_fault_phase();
  reasm_checked[victim] = 0;
  cell_counts_checked   = 0;
  read_counter(victim, lbs_reg_pkg::LBS_CNT_MISALIGN, misaligned);
  entries = fabmon.service_entries[victim];
  receive_slip_event(slip_at);
  // Its syncing cells reach every peer with the wrong destination, so real peers time it out.
  // The behavioral peers of the mixed bench time nobody out.
  if (REAL_NODES == N) begin
    others_than(victim, peers);
    refence_cleared(victim, peers);
  end
  wait_rejoin(victim, entries, 20_000, took);
  check_rejoin_frame(victim);
  begin
    longint unsigned now;
    read_counter(victim, lbs_reg_pkg::LBS_CNT_MISALIGN, now);
    check_count($sformatf("node %0d after a receive slip", victim), "MISALIGN", now - misaligned,
                1);
  end
  cioq_wait_back(victim, rates.frame_len);
  quiesce(40_000);
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  fabmon.quiet_from.delete();
  resume_exact();
  traffic_for(traffic_cycles / 2);
  cioq_after_fault("receive slip", victims);
  fault_expectations();
  expected_totals[lbs_reg_pkg::LBS_CNT_EPOCH_ERR] = -1;
  expected_totals[lbs_reg_pkg::LBS_CNT_PEER_DOWN] = -1;
endtask

// A node dies: its rows are vetoed everywhere and every other node goes on voting, then software
// excludes it with a degraded CIOQ bank
task automatic cioq_kill();
  lbs_tb_schedule rates;
  lbs_tb_schedule degraded;
  longint slot;
  int unsigned peers[$];
  int unsigned victims[$];
  longint deadline[int];
  cioq_running(rates, slot);
  if (slot < 0) return;
  victims.push_back(victim);
  others_than(victim, peers);
  traffic_for(4 * cioq_frame);

  // The victim's own packets reach their outputs first, so that the account of the others closes
  traffic[victim].enabled = 0;
  foreach (traffic[i]) traffic[i].dst_enabled[victim] = 0;
  while (driver[victim].busy) @(posedge clk);
  apb[victim].write(lbs_reg_pkg::LBS_REG_FLUSH_TIMEOUT, 16);
  model.close_open_cells_of(victim);
  begin
    int unsigned waited;
    waited = 0;
    while (scoreboard.outstanding_of(victim, -1) != 0) begin
      wait_cycles(16);
      waited += 16;
      if (waited > 20_000) $fatal(1, "packets of node %0d not delivered", victim);
    end
  end
  between_edges();
  fabric.hold_node_reset(victim, 1);
  enter_fault_phase();
  live[victim] = 0;
  reasm_checked[victim] = 0;
  for (int i = 0; i < N; i++) begin
    fabmon.link_quiet[lbs_tb_fabric_monitor::link_key(i, victim)] = 1;
    fabmon.link_quiet[lbs_tb_fabric_monitor::link_key(victim, i)] = 1;
  end
  $display("node %0d held in reset from cycle %0d", victim, cycle_count);
  wait_cycles(6);
  expect_declared_down(victim, peers, deadline);
  report_declared_down(victim, peers, deadline);
  wait_peer_down(victim, peers, 4000);
  wait_cycles(4 * (cioq.slice_rounds + cioq.apply_rounds) * N);
  cioq_after_fault("death of a node", victims);

  // The degraded bank, with the queues toward the dead node dropped
  degraded = cioq_rates(cioq_pattern, cioq_frame, longint'(1) << victim);
  cioq_switch(0, degraded, 2, slot);
  if (slot < 0) return;
  write_all(lbs_reg_pkg::LBS_REG_VOQ_FLUSH, victim);
  wait_slot(slot + degraded.frame_len);
  quiesce(40_000, victim);
  check_fault_account();
  $display("%0d packets toward the dead node written off", scoreboard.forget(-1, int'(victim)));
  new_account();
  foreach (peers[n]) fabmon.expected_fence[peers[n]] = longint'(1) << victim;
  fabmon.expected_fence[victim] = -1;
  fabmon.allow_loss = 0;
  scoreboard.allow_loss = 0;
  lossy = 0;
  resume_exact();
  cioq_clear_counters();
  traffic_for(4 * cioq_frame);
  cioq_check_status(0, 2, 2, degraded.frame_len);
  cioq_after_fault("degraded bank", victims);
  cioq_check_counters("on the degraded bank");
endtask

// A one-way link cut: both ends lose each other's blocks, so both rows are vetoed everywhere
// alike; then a degraded bank excludes one end
task automatic cioq_link_cut();
  lbs_tb_schedule rates;
  lbs_tb_schedule degraded;
  longint slot;
  int unsigned listener[$];
  int unsigned talker[$];
  int unsigned none[$];
  longint deadline[int];
  longint deadline_back[int];
  longint vetoed_before[N];
  cioq_running(rates, slot);
  if (slot < 0) return;
  traffic_for(4 * cioq_frame);
  enter_fault_phase();
  traffic[cut_src].dst_enabled[cut_dst] = 0;
  traffic[cut_dst].dst_enabled[cut_src] = 0;
  between_edges();
  fabric.cut_link(cut_src, cut_dst, 1);
  $display("link %0d -> %0d cut in cycle %0d", cut_src, cut_dst, cycle_count);
  wait_cycles(4);
  listener.push_back(cut_dst);
  expect_declared_down(cut_src, listener, deadline);
  while (longint'(cycle_count) < deadline[cut_dst] + 2) @(posedge clk);
  talker.push_back(cut_src);
  expect_declared_down(cut_dst, talker, deadline_back);
  report_declared_down(cut_src, listener, deadline);
  report_declared_down(cut_dst, talker, deadline_back);
  foreach (vetoed_before[i]) vetoed_before[i] = cioq.vetoed_rows[i];
  wait_cycles(4 * (cioq.slice_rounds + cioq.apply_rounds) * N);
  cioq_after_fault("link cut", none);
  for (int i = 0; i < REAL_NODES; i++) begin
    if (cioq.vetoed_rows[i] == vetoed_before[i]) begin
      lbs_tb_log::fail("cioq_veto", $sformatf(
                       "the shadow vetoed no row at node %0d while link %0d -> %0d was cut",
                       i,
                       cut_src,
                       cut_dst
                       ));
    end
  end

  // The degraded bank leaves out the link's source, whose queues and those toward it are dropped
  degraded = cioq_rates(cioq_pattern, cioq_frame, longint'(1) << cut_src);
  traffic[cut_src].enabled = 0;
  foreach (traffic[i]) traffic[i].dst_enabled[cut_src] = 0;
  cioq_switch(0, degraded, 2, slot);
  if (slot < 0) return;
  wait_slot(slot + degraded.frame_len);
  between_edges();
  fabric.cut_link(cut_src, cut_dst, 0);
  clear_fence(cut_dst, cut_src);
  clear_fence(cut_src, cut_dst);
  wait_peer_up(cut_dst, cut_src, 4000);
  wait_peer_up(cut_src, cut_dst, 4000);
  // Its open cells close first, so that the flush leaves nothing behind in the excluded node
  while (driver[cut_src].busy) @(posedge clk);
  apb[cut_src].write(lbs_reg_pkg::LBS_REG_FLUSH_TIMEOUT, 16);
  model.close_open_cells_of(cut_src);
  wait_cycles(64 + 2 * N * CFG.classes);
  for (int k = 0; k < N; k++) apb[cut_src].write(lbs_reg_pkg::LBS_REG_VOQ_FLUSH, k);
  quiesce(40_000, cut_src);
  $display("%0d packets toward the excluded node written off", scoreboard.forget(-1, int'(cut_src)));
  new_account();
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  fabmon.allow_loss = 0;
  scoreboard.allow_loss = 0;
  lossy = 0;
  resume_exact();
  traffic[cut_src].enabled = 0;
  cioq_clear_counters();
  traffic_for(4 * cioq_frame);
  cioq_check_status(0, 2, 2, degraded.frame_len);
  cioq_after_fault("degraded bank", none);
  cioq_check_counters("on the degraded bank");
endtask

// One first-stage cell with a CRC error: the receiver misses the sender's block, its list
// names the sender, and every node zeroes that row alike
task automatic cioq_lost_block();
  lbs_tb_schedule rates;
  longint slot;
  int unsigned none[$];
  cioq_running(rates, slot);
  if (slot < 0) return;
  traffic_for(2 * cioq_frame);

  // The model stays exact: the lost cell is counted missing at its output, and the shadow sees
  // the lost block through the receptions
  fabmon.allow_loss = 1;
  scoreboard.allow_loss = 1;
  lossy = 1;
  #1 fabric.corrupt_next(cut_src, cut_dst, 0, 128 + 8 * 100 + 3, 1);
  while (!fabric.corrupt_done) @(posedge clk);
  $display("CIOQ: first-stage cell %0d -> %0d damaged in cycle %0d, slot %0d", cut_src, cut_dst,
           fabric.corrupt_cycle, timebase.slot_of_cycle(fabric.corrupt_cycle));
  wait_cycles(4 * (cioq.slice_rounds + cioq.apply_rounds) * N);
  cioq_after_fault("lost block", none);
  cioq_check_counters("after the lost block");
  expected_totals[lbs_reg_pkg::LBS_CNT_CRC_ERR_S1] = 1;
  expected_totals[lbs_reg_pkg::LBS_CNT_GAP] = -1;
  expected_totals[lbs_reg_pkg::LBS_CNT_LOST_CELLS] = -1;
  expected_totals[lbs_reg_pkg::LBS_CNT_LOST_PKTS] = -1;
  expected_totals[lbs_reg_pkg::LBS_CNT_PURGED] = -1;
  expected_totals[lbs_reg_pkg::LBS_CNT_STALE_DROP] = -1;
endtask

// A flush of a backlogged queue after its capture: the count overstates the queue, so a grant
// finds no cell and is counted
task automatic cioq_flush();
  lbs_tb_schedule rates;
  longint slot;
  int unsigned none[$];
  longint unsigned empty;
  int unsigned src;
  int unsigned dst;
  src = cut_src;
  dst = cut_dst;
  cioq_running(rates, slot);
  if (slot < 0) return;
  traffic[src].backlog_first = 1;
  traffic[src].backlog_limit = 40;
  traffic[src].backlogged[dst] = 1;
  traffic_for(2 * cioq_frame);

  // Just after a capture of the slice, so that its count holds the flushed cells
  while (lbs_tb_mod(now_slot() / N, cioq.slice_rounds) != 1 || lbs_tb_mod(now_slot(), N) != 1)
    @(posedge clk);
  enter_fault_phase();
  traffic[src].dst_enabled[dst] = 0;
  apb[src].write(lbs_reg_pkg::LBS_REG_VOQ_FLUSH, dst);
  $display("CIOQ: node %0d flushes its queues for %0d in slot %0d", src, dst, now_slot());
  wait_cycles(4 * (cioq.slice_rounds + cioq.apply_rounds) * N);
  read_cioq_counter(src, lbs_reg_pkg::LBS_CNT_CIOQ_EMPTY_GRANT, empty);
  $display("CIOQ: node %0d counts %0d grants that found no cell", src, empty);
  if (empty == 0) begin
    lbs_tb_log::fail("cioq_empty_grant", $sformatf(
                     "node %0d counted no empty grant after its flush", src));
  end
  cioq_after_fault("flush", none);
  traffic[src].backlogged[dst] = 0;
  traffic[src].dst_enabled[dst] = 1;
  quiesce(40_000);
  new_account();
  fabmon.allow_loss = 0;
  scoreboard.allow_loss = 0;
  lossy = 0;
  foreach (fabmon.expected_fence[i]) fabmon.expected_fence[i] = 0;
  resume_exact();
  cioq_clear_counters();
  traffic_for(2 * cioq_frame);
  cioq_check_counters("after the flush");
endtask

// Frame -> CIOQ -> BvN -> CIOQ -> frame with traffic running
task automatic cioq_switches();
  lbs_tb_schedule rates;
  lbs_tb_bvn_table bvn_table;
  lbs_tb_schedule frames;
  longint slots[4];
  longint switch_frame;
  rates = cioq_rates(cioq_pattern, cioq_frame, 0);
  bvn_table = read_bvn(pattern, bvn_frame);
  frames = read_schedule(pattern, frame_len);
  fabmon.record_launches = 1;
  traffic_for(2000);
  cioq_enter(rates, 1, 1, slots[0]);
  if (slots[0] < 0) return;
  run_frames(slots[0], 3);

  switch_to_bvn(0, bvn_table, 2, slots[1]);
  if (slots[1] < 0) return;
  run_frames(slots[1], 3);
  check_table_status(0, 1, 2, bvn_table.frame_len);

  // Table 1 still holds the CIOQ bank
  arm_at(rates, 1, rates.frame_len, switch_frame);
  if (switch_frame < 0) return;
  slots[2] = timebase.frame_start(switch_frame);
  run_frames(slots[2], 3);
  cioq_check_status(1, 2, 1, rates.frame_len);

  switch_to_frame(0, frames, 3, slots[3]);
  if (slots[3] < 0) return;
  run_frames(slots[3], 32);
  check_table_status(0, 0, 3, frames.frame_len);
  check_straddle(slots[0], "switch from frame to CIOQ");
  check_straddle(slots[1], "switch from CIOQ to BvN");
  check_straddle(slots[2], "switch from BvN to CIOQ");
  check_straddle(slots[3], "switch from CIOQ to frame");
  cioq_check_counters("after the switches", 0);
  for (int i = 0; i < REAL_NODES; i++) begin
    expected_node_counts[i*1024+lbs_reg_pkg::LBS_CNT_EPOCH_SWITCH] = 4;
  end
endtask

// ---------------------------------------------------------------------------------------------
// Peers whose status cells carry cioq_on = 1 while this node's bit is not in effect, first with
// CIOQ_CTRL.EN clear and then between the write of EN and ACTIVE. Neither CNT_CIOQ_SIG nor the
// CIOQ_SIG cause may move, because the mode's counters count only while the bit is in effect.

task automatic cioq_sig_check(int unsigned node, longint unsigned base, string when);
  longint unsigned value;
  logic [31:0] causes;
  read_counter(node, lbs_reg_pkg::LBS_CNT_CIOQ_SIG, value);
  apb[node].read(lbs_reg_pkg::LBS_REG_IRQ_STATUS, causes);
  $display("CIOQ: node %0d %s: CNT_CIOQ_SIG %0d, IRQ_STATUS %h", node, when, value - base, causes);
  check_count($sformatf("node %0d %s", node, when), "CIOQ_SIG", value - base, 0);
  if (causes[lbs_reg_pkg::LBS_IRQ_CIOQ_SIG]) begin
    lbs_tb_log::fail("cioq_sig_cause", $sformatf(
                     "node %0d %s: IRQ_STATUS.CIOQ_SIG is set, IRQ_STATUS %h", node, when, causes));
  end
endtask

// Waits until every stand-in sends its blocks and cioq_on, then the given number of slots
task automatic cioq_wait_stand_ins(int unsigned slots);
  longint start;
  start = longint'(cycle_count);
  for (int i = REAL_NODES; i < N; i++) begin
    while (!cioq.on[i]) begin
      @(posedge clk);
      if (longint'(cycle_count) - start > 8 * N) $fatal(1, "stand-in %0d never set cioq_on", i);
    end
  end
  wait_slot(now_slot() + slots);
endtask

task automatic cioq_sig_gate();
  longint unsigned base;
  logic [31:0] status;
  lbs_tb_packet packet;
  foreach (traffic[i]) traffic[i].enabled = 0;
  wait_cycles(4 * N);
  read_counter(0, lbs_reg_pkg::LBS_CNT_CIOQ_SIG, base);
  cioq_sig_check(0, base, "before the peers set the bit");

  // EN clear at node 0, in effect at every stand-in, whose queues are empty
  for (int i = REAL_NODES; i < N; i++) cioq.write_en(i, 1, now_slot());
  cioq_wait_stand_ins(4 * N);
  cioq_sig_check(0, base, $sformatf("after %0d slots of peers with cioq_on and EN clear", 4 * N));

  // An open cell of 235 bytes holds node 0's bit off after EN, as long as its queue gets no
  // byte and FLUSH_TIMEOUT is 0
  packet = new();
  packet.src = 0;
  packet.dst = 1;
  packet.cls = 0;
  packet.fill_random(traffic[0].rng, 235);
  driver[0].send(packet);
  while (driver[0].busy) @(posedge clk);
  wait_cycles(16);
  apb[0].write(lbs_reg_pkg::LBS_REG_CIOQ_CTRL, 32'h1 << lbs_reg_pkg::LBS_CIOQ_CTRL_EN_LSB);
  cioq.write_en(0, 1, now_slot());
  lbs_tb_model::payload_limit = lbs_tb_cioq::BLOCK_AT;
  cioq_en_cycle = longint'(cycle_count);
  wait_slot(now_slot() + 4 * N);
  apb[0].read(lbs_reg_pkg::LBS_REG_CIOQ_STATUS, status);
  if (status[lbs_reg_pkg::LBS_CIOQ_STATUS_ACTIVE_LSB]) begin
    lbs_tb_log::fail("cioq_active_early", $sformatf(
                     "node 0 ACTIVE with an open cell of 235 bytes, CIOQ_STATUS %h", status));
  end
  cioq_sig_check(0, base, $sformatf("%0d slots after EN, before ACTIVE", 4 * N));

  // A short packet closes the long cell, after which the bit takes effect and matches the peers
  packet = new();
  packet.src = 0;
  packet.dst = 1;
  packet.cls = 0;
  packet.fill_random(traffic[0].rng, 64);
  driver[0].send(packet);
  while (driver[0].busy) @(posedge clk);
  cioq_wait_active(20_000);

  // From here the bit is in effect at every node, so the count starts afresh and stays still
  read_counter(0, lbs_reg_pkg::LBS_CNT_CIOQ_SIG, base);
  apb[0].write(lbs_reg_pkg::LBS_REG_IRQ_STATUS, 32'h1 << lbs_reg_pkg::LBS_IRQ_CIOQ_SIG);
  wait_slot(now_slot() + 4 * N);
  cioq_sig_check(0, base, $sformatf("%0d slots after ACTIVE", 4 * N));
endtask

task automatic cioq_scenario();
  void'($value$plusargs("cioq_frame=%d", cioq_frame));
  void'($value$plusargs("cioq_rounds=%d", cioq_rounds));
  void'($value$plusargs("cioq_frames=%d", cioq_frames));
  void'($value$plusargs("cioq_load=%d", cioq_load_percent));
  void'($value$plusargs("cioq_samples=%d", cioq_samples));
  void'($value$plusargs("cioq_parts=%d", cioq_parts));
  void'($value$plusargs("bvn_frame=%d", bvn_frame));
  if (!$value$plusargs("cioq_pattern=%s", cioq_pattern)) cioq_pattern = pattern;
  if (!$value$plusargs("seed=%d", cioq_seed)) cioq_seed = 1;
  // The shortest CIOQ frame of at least 64 rounds that is a whole number of capture periods, so
  // every frame meets the captures in the same phase and the quarters of a run compare alike
  if (cioq_frame == 0) begin
    cioq_frame = N * cioq.slice_rounds * ((64 + cioq.slice_rounds - 1) / cioq.slice_rounds);
  end
  void'($value$plusargs("cioq_skew=%d", cioq.skew));
  void'($value$plusargs("cioq_bias=%d", cioq.capture_bias));
  void'($value$plusargs("cioq_entry_blocks=%d", cioq.entry_blocks_checked));

  // Behavioral peers have been in service since the bring-up, and act on the shadow's copies
  for (int i = REAL_NODES; i < N; i++) cioq.enter_service(i, now_slot());
  cioq.copies_agree = REAL_NODES < N;
  cioq.probed_nodes = REAL_NODES;
  cioq.enabled = 1;
  case (test_name)
    "cioq_exact": cioq_exact();
    "cioq_latency": cioq_latency();
    "cioq_enable": cioq_enable();
    "cioq_efficiency": cioq_efficiency();
    "cioq_reset": cioq_reset();
    "cioq_lock": cioq_lock();
    "cioq_kill": cioq_kill();
    "cioq_link_cut": cioq_link_cut();
    "cioq_lost_block": cioq_lost_block();
    "cioq_flush": cioq_flush();
    "cioq_switches": cioq_switches();
    "cioq_sig_gate": cioq_sig_gate();
    "cioq_slip": cioq_slip();
    default: $fatal(1, "unknown CIOQ test %s", test_name);
  endcase
  cioq_report();
endtask
