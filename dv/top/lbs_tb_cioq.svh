// Shadow CIOQ crossbar with speedup two: every node's copy of the counts and the wavefront
// arbiter, its request blocks, agreement and voter state, fed by the model's queue account

// What the probes in lbs_cioq_sched showed, one entry per node and match slot
class lbs_tb_cioq_log;
  typedef struct {
    int unsigned node;
    longint mslot;
    longint unsigned req[LBS_MAX_NODES];
    int grant[LBS_MAX_NODES];
  } obs_t;
  static obs_t pending[$];

  static function void record(string path, longint unsigned mslot,
                              logic [LBS_MAX_NODES-1:0][LBS_MAX_NODES-1:0] req,
                              logic [LBS_MAX_NODES-1:0] grant_valid,
                              logic [LBS_MAX_NODES-1:0][LBS_NODE_W-1:0] grant_out);
    obs_t entry;
    int node;
    node = lbs_tb_append_log::node_of(path);
    if (node < 0) return;
    entry.node  = node;
    entry.mslot = longint'(mslot);
    for (int i = 0; i < LBS_MAX_NODES; i++) begin
      entry.req[i]   = $isunknown(req[i]) ? '1 : longint'(req[i]);
      entry.grant[i] = grant_valid[i] === 1'b1 ? int'(grant_out[i]) : -1;
      if ($isunknown(grant_valid[i]) || (grant_valid[i] && $isunknown(grant_out[i]))) begin
        entry.grant[i] = -2;
      end
    end
    pending.push_back(entry);
  endfunction
endclass

class lbs_tb_cioq;
  typedef enum int {
    WAITING,
    HOLDING,
    VOTER
  } role_e;

  // Signed, so that rounds before slot 0 compare as they should
  int nodes;
  int unsigned apply_rounds;
  int unsigned slice_rounds;
  int unsigned slices;
  lbs_tb_timebase timebase;
  lbs_tb_model model;

  // The shadow runs once enabled, and compares while checking. A skew of the arbiter's diagonal
  // and a bias of the captures are planted faults that the checks must catch.
  int skew = 0;
  int capture_bias = 0;
  bit enabled = 0;
  bit checking = 1;
  longint next_slot = -1;

  // CIOQ_CTRL.EN written, and the bit in effect as the node's first block showed it
  bit en_written[];
  longint en_slot[];
  bit on[];
  longint blocks_from[];

  // The bit has been seen in effect and EN has stayed set since. Leaving service does not take
  // the bit out of effect, so such a node's first in-service cell already carries a block.
  bit in_effect[];
  longint effect_from[];

  // Count parts that a peer must have taken from a real node once the node was back in service
  bit entry_blocks_checked = 0;

  // Last match slot of a long cell while the bit waits to take effect
  longint long_until[];

  // Slots from the last long cell's dequeue to the bit in effect, and how far ahead of its
  // match slot the input stage may dequeue a cell
  localparam int DEQUEUE_LEAD = 4;

  // Slot in which the node entered service, -1 while it is out of service, and the slot of its
  // latest leave. The entry can read as the old one for a while after a datapath reset, because
  // the testbench sees the state only in status cells.
  longint service_from[];
  longint last_leave[];

  // Voter state: current role, rounds held, and the role decided at every decision point
  role_e role[];
  int held[];
  role_e decided[longint];

  // First frame start at which the node's copy is a function of agreed blocks only, -1 for none
  longint synced_from[];

  // Each node's copy: counts and grants since the capture of the pair's slice, by i * N + k
  int count[][];
  int grants_since[][];
  longint cleared_round[];

  // By round * 64 + node: captures of the sender, applied counts decided by the node, the
  // signature of the node's round, its receptions and its missed list
  int capture[longint][];
  int applied[longint][];
  int signature[longint];
  longint unsigned got_count[longint];
  longint unsigned got_list[longint];
  int missed_list[longint];

  // Windows whose captures of a probed node were taken from the count part it sent
  bit count_sent[longint];

  // Matchings by match slot * 64 + node, the node's own copy
  int matching[longint][];
  longint unsigned requests[longint][];

  // Observations by match slot * 64 + node
  lbs_tb_cioq_log::obs_t observed[longint];

  // Counters the nodes must show, and the figures of the run
  longint empty_grants[];
  longint recent_empty[][$];
  longint out_of_step[];
  longint vetoed_rows[];
  longint missed_parts[];
  longint sig_differs[];
  longint voter_losses[];
  longint agreements = 0;
  longint copies_compared = 0;

  // Counts and signatures are compared from this slot on, once a resync has settled
  longint compare_from = 0;
  longint matchings_compared = 0;
  longint matchings_observed = 0;
  longint grants_total = 0;
  longint blocks_checked = 0;
  longint occupancy[$];
  longint occupancy_total[$];
  longint occupancy_from = -1;
  longint served_grants = 0;
  longint served_of[];

  // Constants of the mode: W, Delta, the largest fabric latency, destinations per block and the
  // first payload byte of the block
  localparam int WINDOW_LEAD = 6;
  localparam int LIST_LAG = 12;
  localparam int LAMBDA_MAX = 6;
  localparam int SLICE = 8;
  localparam int BLOCK_AT = 229;
  localparam int BLOCK_BYTES = 11;

  function new(int unsigned nodes, lbs_tb_timebase timebase, lbs_tb_model model);
    this.nodes = nodes;
    apply_rounds = 3 + (WINDOW_LEAD + LIST_LAG + LAMBDA_MAX + 8 + nodes - 1) / nodes;
    slices = (nodes + SLICE - 1) / SLICE;
    slice_rounds = slices > apply_rounds ? slices : apply_rounds;
    this.timebase = timebase;
    this.model = model;
    en_written = new[nodes];
    en_slot = new[nodes];
    on = new[nodes];
    blocks_from = new[nodes];
    in_effect = new[nodes];
    effect_from = new[nodes];
    long_until = new[nodes];
    service_from = new[nodes];
    last_leave = new[nodes];
    role = new[nodes];
    held = new[nodes];
    synced_from = new[nodes];
    count = new[nodes];
    grants_since = new[nodes];
    cleared_round = new[nodes];
    empty_grants = new[nodes];
    recent_empty = new[nodes];
    served_of = new[nodes];
    out_of_step = new[nodes];
    vetoed_rows = new[nodes];
    missed_parts = new[nodes];
    sig_differs = new[nodes];
    voter_losses = new[nodes];
    foreach (on[n]) begin
      en_written[n] = 0;
      on[n] = 0;
      blocks_from[n] = -1;
      in_effect[n] = 0;
      long_until[n] = -1;
      service_from[n] = -1;
      last_leave[n] = -1;
      role[n] = WAITING;
      held[n] = 0;
      synced_from[n] = -1;
      count[n] = new[nodes * nodes];
      grants_since[n] = new[nodes * nodes];
      cleared_round[n] = 0;
      served_of[n] = 0;
    end
    if (nodes == 4) check_example();
  endfunction

  // The specification's example at N = 4, t = 9: grants (0, 1), (1, 2) and (3, 0)
  function void check_example();
    longint unsigned req[];
    int grant[];
    req = new[4];
    req[0] = 4'b0110;
    req[1] = 4'b0100;
    req[2] = 4'b0100;
    req[3] = 4'b0011;
    wavefront(req, 9, grant);
    if (grant[0] != 1 || grant[1] != 2 || grant[2] != -1 || grant[3] != 0) begin
      $fatal(1, "shadow wavefront: example of t = 9 gives %p", grant);
    end
  endfunction

  function void clear_counts();
    foreach (empty_grants[n]) begin
      empty_grants[n] = 0;
      recent_empty[n].delete();
      out_of_step[n] = 0;
      vetoed_rows[n] = 0;
      missed_parts[n] = 0;
      sig_differs[n] = 0;
      voter_losses[n] = 0;
    end
  endfunction

  // The end of the test flushes cells whose timing the model does not know
  function void freeze();
    checking = 0;
  endfunction

  // After a resync the copies hold counts of the fault phase until every slice has been
  // captured and applied again
  function void settle_from(longint slot);
    compare_from = slot + longint'(slice_rounds + apply_rounds + 1) * nodes;
  endfunction

  static function longint key(longint index, int unsigned node);
    return index * 64 + node;
  endfunction

  function bit holds_destinations(longint round);
    return lbs_tb_mod(round, slice_rounds) < slices;
  endfunction

  // Excluded nodes of the CIOQ bank in use for the frame that holds the round's first slot
  function longint unsigned excluded(longint round);
    lbs_tb_schedule in_force;
    in_force = timebase.schedule_at(round * nodes);
    if (in_force == null || !in_force.cioq) return 0;
    return in_force.excluded;
  endfunction

  function bit cioq_slot(longint t);
    lbs_tb_schedule in_force;
    in_force = timebase.schedule_at(t);
    return in_force != null && in_force.cioq;
  endfunction

  function bit frame_start(longint t);
    return timebase.pos_of(t) == 0;
  endfunction

  // The role that applies to the node's lists of L(round), its capture of the round and its
  // launches of the match round
  function role_e role_for(int unsigned n, longint round);
    longint k;
    k = key(round - apply_rounds, n);
    return decided.exists(k) ? decided[k] : WAITING;
  endfunction

  // Windows of a transmit or receive slot
  function longint count_round(longint slot);
    return lbs_tb_floor_div(slot - WINDOW_LEAD, nodes) - 1;
  endfunction

  function longint list_round(longint slot);
    return lbs_tb_floor_div(slot - WINDOW_LEAD - LIST_LAG, nodes) - 2;
  endfunction

  function longint count_window_start(longint round);
    return (round + 1) * nodes + WINDOW_LEAD;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Node events

  function void write_en(int unsigned n, bit value, longint slot);
    en_written[n] = value;
    en_slot[n] = slot;
    long_until[n] = -1;
    if (!value) begin
      in_effect[n] = 0;
      leave(n, slot);
    end
  endfunction

  // A datapath reset, leaving service, or the bit off: the node waits and its copy starts over
  function void leave(int unsigned n, longint slot);
    longint round;
    round = lbs_tb_floor_div(slot, nodes);
    if (role[n] == VOTER) voter_losses[n]++;
    $display("CIOQ: node %0d waits from slot %0d", n, slot);
    on[n] = 0;
    blocks_from[n] = -1;
    service_from[n] = -1;
    last_leave[n] = slot;
    role[n] = WAITING;
    held[n] = 0;
    synced_from[n] = -1;
    // Lists sent from now on say waiting, even those of windows whose role was decided before
    for (longint r = list_round(slot) - apply_rounds; r <= round + 1; r++) begin
      decided[key(r, n)] = WAITING;
    end
    foreach (observed[k]) if (k % 64 == n && k / 64 >= slot - 2 * nodes) observed.delete(k);
  endfunction

  // The node's first block after the bit took effect; the model must hold no long cell for it
  function void first_block(int unsigned n, longint slot);
    int unsigned long_cells;
    on[n] = 1;
    blocks_from[n] = slot;
    long_cells = model.long_cells_of(n);
    if (in_effect[n]) begin
      $display("CIOQ: node %0d sends a request block again in slot %0d", n, slot);
      return;
    end
    in_effect[n] = 1;
    effect_from[n] = slot;
    $display("CIOQ: node %0d sends its first request block in slot %0d", n, slot);
    if (!en_written[n]) begin
      lbs_tb_log::fail("cioq_on", $sformatf(
                       "node %0d sends request blocks in slot %0d without CIOQ_CTRL.EN", n, slot));
    end else if (long_until[n] >= 0 &&
                 slot < long_until[n] + 2 * nodes + 8 - DEQUEUE_LEAD) begin
      lbs_tb_log::fail("cioq_on", $sformatf(
                       "node %0d sends request blocks in slot %0d, its last long cell was matched in %0d, %0d slots before",
                       n,
                       slot,
                       long_until[n],
                       slot - long_until[n]
                       ));
    end else if (long_cells != 0) begin
      lbs_tb_log::fail("cioq_on", $sformatf(
                       "node %0d sends request blocks in slot %0d with %0d cells over %0d bytes still queued or open",
                       n,
                       slot,
                       long_cells,
                       BLOCK_AT
                       ));
    end
  endfunction

  function void enter_service(int unsigned n, longint slot);
    if (service_from[n] < 0) service_from[n] = slot;
  endfunction

  // A block taken by node n from sender p in receive slot s, or the node's own block
  function void received(int unsigned n, int unsigned p, longint slot);
    got_count[key(count_round(slot), n)] |= longint'(1) << p;
    got_list[key(list_round(slot), n)] |= longint'(1) << p;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Captures, signatures, lists and the decision

  // Cells for k appended by transmit slot (r+1)N-2 and not yet served, all classes
  function int queued(int unsigned i, int unsigned k, longint last_append);
    int total;
    total = 0;
    for (int c = 0; c < int'(model.classes); c++) begin
      int index;
      index = lbs_tb_model::key(i, k, c);
      if (!model.streams.exists(index)) continue;
      foreach (model.streams[index].waiting[m]) begin
        if (model.streams[index].waiting[m].append_seen &&
            model.streams[index].waiting[m].append_slot <= last_append)
          total++;
      end
    end
    return total;
  endfunction

  function void take_capture(longint r);
    longint unsigned excl;
    int unsigned slice;
    excl  = excluded(r);
    slice = lbs_tb_mod(r, slice_rounds);
    for (int unsigned i = 0; i < nodes; i++) begin
      int row[];
      row = new[nodes];
      foreach (row[k]) begin
        int q;
        row[k] = 0;
        if (k / SLICE != slice) continue;
        if (excl[k] || model.peer_down.exists(int'(i * 32 + k))) continue;
        if (role_for(i, r) != VOTER) continue;
        q = queued(i, k, (r + 1) * nodes - 2) + capture_bias;
        row[k] = q > 255 ? 255 : q;
      end
      capture[key(r, i)] = row;
    end
  endfunction

  // CRC-16 0x1021 over g and o of every input, slot by slot
  function int round_signature(int unsigned n, longint r);
    bit [15:0] crc;
    crc = 16'hffff;
    for (longint t = r * nodes; t < (r + 1) * nodes; t++) begin
      if (!matching.exists(key(t, n))) return -1;
      for (int i = 0; i < int'(nodes); i++) begin
        bit [5:0] bits;
        int g;
        g = matching[key(t, n)][i];
        bits = g >= 0 ? {1'b1, 5'(g)} : 6'd0;
        for (int b = 5; b >= 0; b--) begin
          bit feedback;
          feedback = crc[15] ^ bits[b];
          crc = crc << 1;
          if (feedback) crc ^= 16'h1021;
        end
      end
    end
    return int'(crc);
  endfunction

  // Sender p's missed list for C(r): 62 for none, a node, or 63 for more than one
  function int missed(int unsigned p, longint r);
    longint k;
    longint unsigned excl;
    longint unsigned seen;
    int found;
    int misses;
    k = key(r, p);
    if (missed_list.exists(k)) return missed_list[k];
    excl = excluded(r);
    if (service_from[p] < 0 || service_from[p] > count_window_start(r)) begin
      missed_list[k] = 63;
      return 63;
    end
    seen = got_count.exists(k) ? got_count[k] : 0;
    misses = 0;
    found = 62;
    for (int q = 0; q < int'(nodes); q++) begin
      if (q == p || excl[q] || seen[q]) continue;
      misses++;
      found = q;
    end
    missed_list[k] = misses > 1 ? 63 : found;
    return missed_list[k];
  endfunction

  function void decide(int unsigned n, longint r);
    longint unsigned excl;
    longint unsigned counts_seen;
    longint unsigned lists_seen;
    longint unsigned vetoing;
    longint unsigned vetoed;
    int h;
    int m;
    int own_sig;
    bit own;
    int row[];
    excl = excluded(r);
    counts_seen = got_count.exists(key(r, n)) ? got_count[key(r, n)] : 0;
    lists_seen = got_list.exists(key(r, n)) ? got_list[key(r, n)] : 0;

    // A node uses its own parts directly once the bit is in effect. We take D(r) about four slots
    // after the last list of L(r) has arrived, and a node's first status cell with a block is
    // built two slots ahead.
    own = on[n] && blocks_from[n] - 2 <=
        (r + 3) * nodes + WINDOW_LEAD + LIST_LAG - 1 + timebase.lambda + 4;
    if (own) begin
      counts_seen[n] = 1;
      lists_seen[n] = 1;
    end

    // A real node back in service sends a block in every first-stage cell, so no peer misses its
    // count part of a window that begins at or after its first in-service status cell. A real
    // receiver must have been in service for the whole window as well.
    if (entry_blocks_checked && checking &&
        (int'(n) >= probed_nodes || (service_from[n] >= 0 && last_leave[n] <= service_from[n] &&
                                     service_from[n] + 3 <= count_window_start(r)))) begin
      for (int i = 0; i < probed_nodes && i < int'(nodes); i++) begin
        if (i == int'(n) || !in_effect[i] || excl[i] || service_from[i] < 0 ||
            last_leave[i] > service_from[i])
          continue;
        if (count_window_start(r) < service_from[i] + 3 || count_window_start(r) < effect_from[i] ||
            counts_seen[i])
          continue;
        lbs_tb_log::fail("cioq_entry_block", $sformatf(
                         "node %0d missed the count part of C(%0d) from node %0d, in service from slot %0d with the bit in effect; the window began in slot %0d",
                         n,
                         r,
                         i,
                         service_from[i],
                         count_window_start(
                             r
                         )
                         ));
      end
    end

    // Vetoing lists, or every list while no voter is heard
    vetoing = 0;
    for (int p = 0; p < int'(nodes); p++) begin
      if (lists_seen[p] && !excl[p] && role_for(p, r) == VOTER) vetoing[p] = 1;
    end
    if (vetoing == 0) vetoing = lists_seen & ~excl;
    vetoed = 0;
    for (int p = 0; p < int'(nodes); p++) begin
      int named;
      if (!vetoing[p]) continue;
      named = missed(p, r);
      if (named == 63) vetoed = '1;
      else if (named < int'(nodes)) vetoed[named] = 1;
    end

    // Applied counts of the slice
    if (holds_destinations(r)) begin
      row = new[nodes * nodes];
      foreach (row[x]) row[x] = 0;
      for (int i = 0; i < int'(nodes); i++) begin
        if (excl[i] || !counts_seen[i] || vetoed[i] || !capture.exists(key(r, i))) continue;
        for (int k = 0; k < int'(nodes); k++) row[i*nodes+k] = capture[key(r, i)][k];
      end
      applied[key(r, n)] = row;
    end
    if (on[n]) begin
      for (int i = 0; i < int'(nodes); i++) begin
        if (!excl[i] && counts_seen[i] && vetoed[i]) vetoed_rows[n]++;
      end
      if (service_from[n] >= 0 && service_from[n] <= count_window_start(r) &&
          blocks_from[n] <= count_window_start(r) + nodes) begin
        for (int i = 0; i < int'(nodes); i++) begin
          if (i != int'(n) && !excl[i] && !counts_seen[i]) missed_parts[n]++;
        end
      end
    end

    // Signatures of the voters heard
    own_sig = signature.exists(key(r, n)) ? signature[key(r, n)] : -1;
    h = 0;
    m = 0;
    for (int p = 0; p < int'(nodes); p++) begin
      if (p == int'(n) || !counts_seen[p] || !lists_seen[p] || role_for(p, r) != VOTER) continue;
      h++;
      if (!signature.exists(key(r, p)) || signature[key(r, p)] != own_sig) m++;
    end

    // Voter, waiting and holding, changed at the apply point of round r
    if (!own) role[n] = WAITING;
    else if (role[n] == VOTER) begin
      sig_differs[n] += m;
      if (2 * m > h) begin
        voter_losses[n]++;
        role[n] = WAITING;
        out_of_step[n]++;
        $display("CIOQ: node %0d out of step at D(%0d), %0d of %0d voters differ", n, r, m, h);
      end
    end else if (role[n] == WAITING) begin
      if (frame_start((r + apply_rounds) * nodes)) begin
        role[n] = HOLDING;
        held[n] = 0;
      end
    end
    if (own && role[n] == HOLDING) begin
      bit whole;
      // The K + A rounds count from the latest frame start, so frames shorter than that make
      // no voters
      if (frame_start((r + apply_rounds) * nodes)) held[n] = 0;
      whole = 1;
      for (int i = 0; i < int'(nodes); i++) begin
        if (i != int'(n) && !excl[i] && !vetoed[i] && !counts_seen[i]) whole = 0;
      end
      if (!whole) role[n] = WAITING;
      else begin
        held[n]++;
        if (held[n] >= int'(slice_rounds + apply_rounds) && 2 * m <= h) role[n] = VOTER;
      end
    end
    if (decided.exists(key(r - 1, n)) && decided[key(r - 1, n)] != role[n]) begin
      $display("CIOQ: node %0d %s at D(%0d), h = %0d, m = %0d", n, role[n].name(), r, h, m);
    end
    decided[key(r, n)] = role[n];
  endfunction

  // ---------------------------------------------------------------------------------------
  // Match slots

  function void wavefront(longint unsigned req[], longint t, ref int grant[]);
    bit input_taken[];
    bit output_taken[];
    int unsigned d;
    input_taken = new[nodes];
    output_taken = new[nodes];
    grant = new[nodes];
    foreach (grant[i]) grant[i] = -1;
    d = lbs_tb_mod(t + skew, nodes);
    for (int unsigned x = 0; x < nodes; x++) begin
      for (int unsigned i = 0; i < nodes; i++) begin
        int unsigned k;
        k = (i + d + x) % nodes;
        if (req[i][k] && !input_taken[i] && !output_taken[k]) begin
          grant[i] = k;
          input_taken[i] = 1;
          output_taken[k] = 1;
        end
      end
    end
  endfunction

  function void round_start(longint r);
    // Capture and signature of the round just ended, then the decision A rounds back
    if (holds_destinations(r - 1)) take_capture(r - 1);
    for (int unsigned n = 0; n < nodes; n++) begin
      int s;
      s = round_signature(n, r - 1);
      if (s >= 0) signature[key(r - 1, n)] = s;
    end
    for (int unsigned n = 0; n < nodes; n++) decide(n, r - apply_rounds);
    forget(r - 4 * (slice_rounds + apply_rounds));
  endfunction

  function void forget(longint r);
    for (int unsigned n = 0; n < nodes; n++) begin
      longint k;
      k = key(r, n);
      capture.delete(k);
      applied.delete(k);
      signature.delete(k);
      got_count.delete(k);
      got_list.delete(k);
      missed_list.delete(k);
      count_sent.delete(k);
      decided.delete(k);
      for (longint t = r * nodes; t < (r + 1) * nodes; t++) begin
        matching.delete(key(t, n));
        requests.delete(key(t, n));
        observed.delete(key(t, n));
      end
    end
  endfunction

  // One match slot at every node's copy
  function void step(longint t);
    longint r;
    r = lbs_tb_floor_div(t, nodes);
    if (lbs_tb_mod(t, nodes) == 0) round_start(r);
    for (int unsigned n = 0; n < nodes; n++) begin
      longint unsigned req[];
      longint unsigned excl;
      int grant[];
      // Captures in flight are applied over a frame start, so the copy is a function of agreed
      // blocks only once the node sent blocks from the count window of the oldest of them
      if (frame_start(t)) begin
        for (int x = 0; x < nodes * nodes; x++) begin
          count[n][x] = 0;
          grants_since[n][x] = 0;
        end
        cleared_round[n] = r;
        if (on[n] && blocks_from[n] <= count_window_start(r - apply_rounds) &&
            synced_from[n] < 0)
          synced_from[n] = t;
      end

      // Apply of the capture A rounds back, less the grants since its capture or the frame
      // start, and the grants counted from the next capture's end
      if (lbs_tb_mod(t, nodes) == 0) begin
        longint source;
        source = r - apply_rounds;
        if (applied.exists(key(source, n))) begin
          int unsigned slice;
          slice = lbs_tb_mod(source, slice_rounds);
          for (int x = 0; x < int'(nodes * nodes); x++) begin
            int left;
            if ((x % nodes) / SLICE != slice) continue;
            left = applied[key(source, n)][x] - grants_since[n][x];
            count[n][x] = left < 0 ? 0 : left;
          end
        end
        if (holds_destinations(r - 1)) begin
          int unsigned slice;
          slice = lbs_tb_mod(r - 1, slice_rounds);
          for (int x = 0; x < int'(nodes * nodes); x++) begin
            if ((x % nodes) / SLICE == slice) grants_since[n][x] = 0;
          end
        end
      end

      // Requests and the matching
      excl = excluded(r);
      req = new[nodes];
      foreach (req[i]) begin
        req[i] = 0;
        for (int k = 0; k < int'(nodes); k++) begin
          if (count[n][i*nodes+k] > 0 && !excl[i] && !excl[k] &&
              !excl[timebase.intermediate(t)] && !frame_start(t))
            req[i][k] = 1;
        end
      end
      wavefront(req, t, grant);
      foreach (grant[i]) begin
        if (grant[i] < 0) continue;
        count[n][i*nodes+grant[i]]--;
        grants_since[n][i*nodes+grant[i]]++;
      end
      matching[key(t, n)] = grant;
      requests[key(t, n)] = req;
      compare(n, t);
    end

    // A node that leaves service shows an empty matching in its last slot, and the testbench
    // learns of the leave a few slots later, so we compare the voters 2N slots behind
    agree(t - 2 * nodes);
  endfunction

  // Behavioral peers act on the shadow's copies, so with them the voters' copies must agree as
  // well. Nodes below probed_nodes carry a probed scheduler.
  bit copies_agree = 0;
  int probed_nodes = LBS_MAX_NODES;

  // Every node that votes for the round shows the same matching
  function void agree(longint t);
    int first;
    longint r;
    if (!checking) return;
    r = lbs_tb_floor_div(t, nodes);
    if (copies_agree) agree_copies(t, r);
    first = -1;
    for (int n = 0; n < nodes; n++) begin
      if (role_for(n, r) != VOTER || !observed.exists(key(t, n))) continue;
      if (first < 0) begin
        first = n;
        continue;
      end
      agreements++;
      for (int i = 0; i < nodes; i++) begin
        if (observed[key(t, n)].grant[i] != observed[key(t, first)].grant[i]) begin
          lbs_tb_log::fail("cioq_agreement", $sformatf(
                           "match slot %0d: voters %0d and %0d grant input %0d outputs %0d and %0d",
                           t,
                           first,
                           n,
                           i,
                           observed[key(
                               t, first
                           )].grant[i],
                           observed[key(
                               t, n
                           )].grant[i]
                           ));
          break;
        end
      end
    end
  endfunction

  function void agree_copies(longint t, longint r);
    int first;
    first = -1;
    for (int n = 0; n < nodes; n++) begin
      if (role_for(n, r) != VOTER || !matching.exists(key(t, n))) continue;
      if (first < 0) begin
        first = n;
        continue;
      end
      copies_compared++;
      for (int i = 0; i < nodes; i++) begin
        if (matching[key(t, n)][i] != matching[key(t, first)][i]) begin
          lbs_tb_log::fail("cioq_copies", $sformatf(
                           "match slot %0d: the copies of voters %0d and %0d grant input %0d outputs %0d and %0d",
                           t,
                           first,
                           n,
                           i,
                           matching[key(
                               t, first
                           )][i],
                           matching[key(
                               t, n
                           )][i]
                           ));
          return;
        end
      end
    end
  endfunction

  // The node's matching and requests against its copy, once the copy is a function of agreed
  // blocks
  function void compare(int unsigned n, longint t);
    lbs_tb_cioq_log::obs_t seen;
    string where;
    if (!checking || !model.exact || synced_from[n] < 0 || t < synced_from[n] || t < compare_from)
      return;
    if (int'(n) >= probed_nodes) return;
    where = $sformatf("node %0d, match slot %0d", n, t);
    if (!observed.exists(key(t, n))) begin
      lbs_tb_log::fail("cioq_obs_missing", $sformatf("%s: the scheduler showed no matching", where));
      return;
    end
    seen = observed[key(t, n)];
    matchings_compared++;
    for (int i = 0; i < int'(nodes); i++) begin
      if (seen.req[i] != requests[key(t, n)][i]) begin
        lbs_tb_log::fail("cioq_requests", $sformatf(
                         "%s: requests of input %0d are %h, the shadow's %h",
                         where,
                         i,
                         32'(seen.req[i]),
                         32'(requests[key(
                             t, n
                         )][i])
                         ));
        break;
      end
    end
    for (int i = 0; i < int'(nodes); i++) begin
      if (seen.grant[i] != matching[key(t, n)][i]) begin
        lbs_tb_log::fail("cioq_matching", $sformatf(
                         "%s: input %0d granted %0d, the shadow grants %0d",
                         where,
                         i,
                         seen.grant[i],
                         matching[key(
                             t, n
                         )][i]
                         ));
        break;
      end
    end
  endfunction

  // Every observed matching is a matching, maximal over its own requests
  function void observe(lbs_tb_cioq_log::obs_t seen);
    bit output_taken[];
    string where;
    where = $sformatf("node %0d, match slot %0d", seen.node, seen.mslot);
    matchings_observed++;
    if (observed.exists(key(seen.mslot, seen.node)) && on[seen.node]) begin
      lbs_tb_log::fail("cioq_obs_twice", $sformatf("%s shown twice", where));
    end
    observed[key(seen.mslot, seen.node)] = seen;
    output_taken = new[nodes];
    for (int i = 0; i < int'(nodes); i++) begin
      int g;
      g = seen.grant[i];
      if (g == -2 || seen.req[i] == '1) begin
        lbs_tb_log::fail("cioq_obs_x", $sformatf("%s: unknown bits for input %0d", where, i));
        return;
      end
      if (seen.req[i] >> nodes != 0) begin
        lbs_tb_log::fail("cioq_obs_range", $sformatf(
                         "%s: input %0d requests a node that does not exist", where, i));
      end
      if (g < 0) continue;
      if (g >= int'(nodes) || !seen.req[i][g]) begin
        lbs_tb_log::fail("cioq_grant_unrequested", $sformatf(
                         "%s: input %0d granted %0d without a request", where, i, g));
        continue;
      end
      if (output_taken[g]) begin
        lbs_tb_log::fail("cioq_grant_twice", $sformatf("%s: output %0d granted twice", where, g));
      end
      output_taken[g] = 1;
    end
    for (int i = 0; i < int'(nodes); i++) begin
      if (seen.grant[i] >= 0) continue;
      for (int k = 0; k < int'(nodes); k++) begin
        if (seen.req[i][k] && !output_taken[k]) begin
          lbs_tb_log::fail("cioq_not_maximal", $sformatf(
                           "%s: input %0d and output %0d both free with a request", where, i, k));
          return;
        end
      end
    end
  endfunction

  // Every match slot up to the given one
  function void advance_to(longint now_slot);
    if (!enabled) return;
    if (next_slot < 0) next_slot = now_slot;
    while (next_slot <= now_slot) begin
      for (int unsigned n = 0; n < nodes; n++) begin
        if (en_written[n] && !on[n] && model.long_cells_of(n) != 0) long_until[n] = next_slot;
      end
      step(next_slot);
      sample_occupancy(next_slot);
      next_slot++;
    end
  endfunction

  // The output node i's own copy grants its row in slot t, -1 for none
  function int grant_of(int unsigned i, longint t);
    if (!matching.exists(key(t, i))) return -1;
    return matching[key(t, i)][i];
  endfunction

  function void empty_grant(int unsigned i, int unsigned k, longint t);
    if (!on[i]) return;
    empty_grants[i]++;
    recent_empty[i].push_back(t);
    if (recent_empty[i].size() > 16) void'(recent_empty[i].pop_front());
  endfunction

  // Empty grants of match slots up to the given one
  function longint empty_grants_to(int unsigned i, longint t);
    longint total;
    total = empty_grants[i];
    foreach (recent_empty[i][x]) if (recent_empty[i][x] > t) total--;
    return total;
  endfunction

  function void served(int unsigned i, int unsigned k, longint t);
    served_grants++;
    served_of[i]++;
  endfunction

  function bit serves(int unsigned i, longint t);
    return role_for(i, lbs_tb_floor_div(t, nodes)) == VOTER;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Request blocks on the transmit side

  // The block that node p's copy puts in its first-stage cell of transmit slot s, for a
  // behavioral peer: the count part of C(rc) and the list part of L(rl)
  function void block_of(int unsigned p, longint slot, ref byte unsigned bytes[BLOCK_BYTES]);
    longint rc;
    longint rl;
    int unsigned slice;
    bit [15:0] sig;
    rc = count_round(slot);
    rl = list_round(slot);
    slice = lbs_tb_mod(rc, slice_rounds);
    foreach (bytes[b]) bytes[b] = 0;
    if (capture.exists(key(rc, p))) begin
      for (int b = 0; b < SLICE; b++) begin
        if (slice * SLICE + b < nodes) bytes[b] = 8'(capture[key(rc, p)][slice*SLICE+b]);
      end
    end
    sig = signature.exists(key(rc, p)) ? 16'(signature[key(rc, p)]) : 16'hffff;
    bytes[8] = {1'b1, role_for(p, rl) == VOTER, 6'(missed(p, rl))};
    bytes[9] = sig[7:0];
    bytes[10] = sig[15:8];
  endfunction

  // The first count part of C(rc) from a probed node stands for its capture in every copy
  function void take_count_part(int unsigned n, longint rc, byte unsigned bytes[BLOCK_BYTES],
                                string where);
    int unsigned slice;
    int row[];
    bit differs;
    if (rc < 0) return;
    slice = lbs_tb_mod(rc, slice_rounds);
    if (count_sent.exists(key(rc, n))) begin
      for (int b = 0; b < SLICE; b++) begin
        int unsigned k;
        int earlier;
        k = slice * SLICE + b;
        earlier = k < nodes ? capture[key(rc, n)][k] : 0;
        if (bytes[b] != earlier) begin
          lbs_tb_log::fail("cioq_block_count", $sformatf(
                           "%s: count of C(%0d) for destination %0d is %0d, an earlier block of the window carried %0d",
                           where,
                           rc,
                           k,
                           bytes[b],
                           earlier
                           ));
          break;
        end
      end
      return;
    end

    if (capture.exists(key(rc, n))) row = capture[key(rc, n)];
    else begin
      row = new[nodes];
      foreach (row[k]) row[k] = 0;
    end
    differs = 0;
    for (int b = 0; b < SLICE; b++) begin
      int unsigned k;
      k = slice * SLICE + b;
      if (k < nodes) begin
        if (row[k] != bytes[b]) differs = 1;
        row[k] = bytes[b];
      end else if (bytes[b] != 0) begin
        lbs_tb_log::fail("cioq_block_count", $sformatf(
                         "%s: count of C(%0d) for destination %0d, which does not exist, is %0d",
                         where,
                         rc,
                         k,
                         bytes[b]
                         ));
      end
    end
    if (differs && capture.exists(key(rc, n))) begin
      $display("CIOQ: node %0d sent counts of C(%0d) other than the model's estimate", n, rc);
    end
    capture[key(rc, n)] = row;
    count_sent[key(rc, n)] = 1;
  endfunction

  function void check_block(int unsigned n, longint slot, lbs_tb_word_t word, bit is_data,
                            int unsigned valid_bytes);
    byte unsigned bytes[BLOCK_BYTES];
    bit present;
    longint rc;
    longint rl;
    string where;
    for (int b = 0; b < BLOCK_BYTES; b++) begin
      bytes[b] = lbs_tb_payload_byte(word, BLOCK_AT + b);
    end
    where = $sformatf("node %0d, %s cell of transmit slot %0d", n, is_data ? "data" : "status",
                      slot);

    // Payload bytes past valid_bytes are zero, but for the block
    present = (!is_data || valid_bytes <= BLOCK_AT) && bytes[8][7];
    if (is_data) begin
      for (int b = int'(valid_bytes); b < (present ? BLOCK_AT : LBS_PAYLOAD_BYTES); b++) begin
        if (lbs_tb_payload_byte(word, b) != 0) begin
          lbs_tb_log::fail("cell_padding", $sformatf(
                           "%s: payload byte %0d past %0d valid bytes is %h",
                           where,
                           b,
                           valid_bytes,
                           lbs_tb_payload_byte(
                               word, b
                           )
                           ));
          break;
        end
      end
    end
    if (!present) begin
      if (en_written[n] && (on[n] ? slot >= blocks_from[n] + 4 : in_effect[n])) begin
        if (on[n]) begin
          lbs_tb_log::fail("cioq_block_missing", $sformatf(
                           "%s carries no request block, %0d valid bytes, the first block in slot %0d",
                           where,
                           valid_bytes,
                           blocks_from[n]
                           ));
        end else begin
          lbs_tb_log::fail("cioq_block_missing", $sformatf(
                           "%s carries no request block (byte 237 is %h), %0d valid bytes, in service again from slot %0d with the bit in effect",
                           where,
                           bytes[8],
                           valid_bytes,
                           service_from[n]
                           ));
        end
      end
      if (!is_data || valid_bytes <= BLOCK_AT) begin
        foreach (bytes[b]) begin
          if (bytes[b] != 0) begin
            lbs_tb_log::fail("cioq_block_stray", $sformatf(
                             "%s: byte %0d is %h without a block", where, 229 + b, bytes[b]));
            break;
          end
        end
      end
      return;
    end
    if (!on[n]) begin
      if (!en_written[n] && slot < en_slot[n] + 8) return;
      first_block(n, slot);
    end
    received(n, n, slot);
    if (!checking) return;
    rc = count_round(slot);
    rl = list_round(slot);
    blocks_checked++;

    // List part of L(rl). The testbench sees a node's entry into service only through its first
    // in-service status cell, which peers held down can put off by up to N slots, so a window
    // that begins in that span may carry 63 or the list.
    if (count_window_start(rl) <= service_from[n] - nodes ||
        count_window_start(rl) > service_from[n]) begin
      int expected;
      expected = missed(n, rl);
      if (bytes[8][5:0] != 6'(expected)) begin
        lbs_tb_log::fail("cioq_block_list", $sformatf(
                         "%s: missed list of C(%0d) is %0d, the model's %0d",
                         where,
                         rl,
                         bytes[8][5:0],
                         expected
                         ));
      end
      if (bytes[8][6] != (role_for(n, rl) == VOTER)) begin
        lbs_tb_log::fail("cioq_block_voter", $sformatf(
                         "%s: voter bit %0b for L(%0d), the model's role is %s",
                         where,
                         bytes[8][6],
                         rl,
                         role_for(
                             n, rl
                         ).name()
                         ));
      end
    end
    // Count part of C(rc). Where the model is exact it must give the node's capture. Elsewhere
    // the copies apply what the node sent, as its peers do, and the window's later blocks must
    // carry the same counts.
    if (rc >= 0 && !holds_destinations(rc)) begin
      for (int b = 0; b < SLICE; b++) begin
        if (bytes[b] != 0) begin
          lbs_tb_log::fail("cioq_block_count", $sformatf(
                           "%s: slice %0d of C(%0d) holds no destination, byte %0d is %0d",
                           where,
                           lbs_tb_mod(
                               rc, slice_rounds
                           ),
                           rc,
                           229 + b,
                           bytes[b]
                           ));
          break;
        end
      end
    end else if (!model.exact || slot < compare_from) begin
      take_count_part(n, rc, bytes, where);
    end else if (capture.exists(key(rc, n))) begin
      int unsigned slice;
      slice = lbs_tb_mod(rc, slice_rounds);
      for (int b = 0; b < SLICE; b++) begin
        int unsigned k;
        int expected;
        k = slice * SLICE + b;
        expected = k < nodes ? capture[key(rc, n)][k] : 0;
        if (bytes[b] != expected) begin
          lbs_tb_log::fail("cioq_block_count", $sformatf(
                           "%s: count of C(%0d) for destination %0d is %0d, the model's %0d",
                           where,
                           rc,
                           k,
                           bytes[b],
                           expected
                           ));
          break;
        end
      end
    end
    if (!model.exact || slot < compare_from) return;

    if (synced_from[n] >= 0 && rc * nodes >= synced_from[n] && signature.exists(key(rc, n)) &&
        {bytes[10], bytes[9]} != 16'(signature[key(rc, n)])) begin
      lbs_tb_log::fail("cioq_block_sig", $sformatf(
                       "%s: signature of round %0d is %h, the model's %h",
                       where,
                       rc,
                       {
                         bytes[10], bytes[9]
                       },
                       16'(signature[key(
                           rc, n
                       )])
                       ));
    end

  endfunction

  // ---------------------------------------------------------------------------------------
  // Figures

  function void sample_occupancy(longint t);
    longint largest;
    longint all;
    if (occupancy_from < 0) return;
    if (lbs_tb_mod(t, nodes) != 0) return;
    largest = 0;
    all = 0;
    for (int unsigned i = 0; i < nodes; i++) begin
      longint total;
      total = 0;
      foreach (model.streams[index]) begin
        if ((index >> 8) == i) total += model.streams[index].waiting.size();
      end
      if (total > largest) largest = total;
      all += total;
    end
    occupancy.push_back(largest);
    occupancy_total.push_back(all);
  endfunction

  function void start_occupancy(longint slot);
    occupancy.delete();
    occupancy_total.delete();
    occupancy_from = slot;
  endfunction

  function void stop_occupancy();
    occupancy_from = -1;
  endfunction

  // Largest VOQ occupancy of a quarter of the measured rounds
  function longint quarter_peak(int quarter);
    longint peak;
    int size;
    size = occupancy.size();
    peak = 0;
    for (int n = quarter * size / 4; n < (quarter + 1) * size / 4; n++) begin
      if (occupancy[n] > peak) peak = occupancy[n];
    end
    return peak;
  endfunction

  // Mean over one of equal parts of the measured rounds, in hundredths: of the largest input
  // total, or of the sum over all inputs
  function longint part_mean(int part, int parts, bit summed);
    longint sum;
    int size;
    int from;
    int to;
    size = occupancy.size();
    from = part * size / parts;
    to = (part + 1) * size / parts;
    sum = 0;
    for (int n = from; n < to; n++) sum += summed ? occupancy_total[n] : occupancy[n];
    return to > from ? sum * 100 / (to - from) : 0;
  endfunction
endclass
