// Fabric monitor: decodes every transmitted word and checks the interleaved-matching timing

class lbs_tb_flight;
  lbs_tb_word_t word;
  longint launch_slot;
  longint match_slot;
  longint launch_cycle;
  lbs_tb_cell item;
endclass

typedef struct {
  int flow;
  longint   seq;
  longint   match_slot;
  longint   cycle;
} lbs_tb_launch_t;

class lbs_tb_fabric_monitor;
  int unsigned nodes;
  lbs_tb_timebase timebase;
  lbs_tb_schedule schedule;
  lbs_tb_model model;

  // Faults under test make cells vanish or arrive damaged; the loss is then counted, not failed
  bit allow_loss = 0;
  bit check_schedule = 1;

  // Set once every node is up everywhere: each slot then carries a data or status cell on every
  // link, both cycles
  bit links_full = 0;

  // Links that may stay silent while links_full is set, and cycles from which a node must not
  // send toward a peer that it holds down (-1 for none)
  bit link_quiet[longint];
  longint quiet_from[longint];
  longint sent_after_down = 0;

  // Fence vector each node must report in its headers, -1 when a test does not know it
  longint expected_fence[];

  // Last valid word each node sent on each link, and the first cycle after a given one in
  // which it sent nothing there
  longint last_sent[longint];
  longint watch_from[longint];
  longint first_silent[longint];

  // A node whose slot count is knowingly off; what it sends is not held to the timing rules
  bit unchecked[];

  // First slot of the rejoin frame each node announced, -1 before any announcement
  longint rejoin_start[];
  longint early_up = 0;

  // Nodes that keep peer states; the behavioral stand-ins send to everyone
  bit keeps_peers[];

  // Highest sequence number launched on every flow, unwrapped
  longint last_seq[int];

  // Entries into service seen in each node's status cells, and the slot of the latest
  longint service_entries[];
  longint service_entry_slot[];

  // Syncing status cells: whether a node ever set the reset flag in one, and the first one
  // from a given cycle on
  bit reset_flag_sent[];
  longint syncing_since[];
  longint first_syncing[];

  // Latest match slot of a lost cell that had the node as intermediate or output
  longint lost_match_involving[int];

  // Cells that never reached their output, by intermediate and output
  longint lost_by_path[longint];
  longint lost_match_max[longint];

  // Delay of the cells that involve the nodes under test, as input, intermediate or output
  bit focus[];
  longint focus_delay_max = 0;
  longint focus_delay_count = 0;

  // After a loss of lock under test the node sends nothing from lock_quiet_from until its first
  // syncing status cell, then nothing but syncing status cells until it reports in service
  longint lock_quiet_from[];
  longint resync_cycle[];
  longint back_in_service[];
  longint words_after_loss = 0;

  // Reference liveness on watched links, judged on the receive side with the receive checks
  // that make a cell good: receive slot of the latest good cell, and the longest run of receive
  // slots without one while the receiver was in service
  bit liveness_watch[longint];
  longint last_good[longint];
  longint longest_gap[longint];
  longint longest_gap_at[longint];

  // First-stage cells launched per flow, and the launches of the flows under watch
  longint launched_of_flow[int];
  bit record_launches = 0;
  lbs_tb_launch_t launches[$];

  logic [1:0] node_state[];
  bit node_reported[];
  bit rejoin_pending[];
  lbs_tb_flight flights[longint];
  int deliver_seq[int];
  longint launched_by_input[longint];
  longint launched_by_output[longint];
  longint served[longint];
  longint slot_now = 0;

  longint words_by[];
  longint launched_by[];
  longint forwarded_by[];
  longint held_at[];
  longint delivered_to[];
  longint first_stage_cells = 0;
  longint second_stage_cells = 0;
  longint status_cells = 0;
  longint lost_cells = 0;
  longint seq_gaps = 0;
  longint payload_bytes = 0;
  longint fabric_words = 0;

  // Delay of every delivered cell, from its VOQ append to its acceptance at the output
  longint delay_max = 0;
  longint delay_max_conforming = 0;
  longint delay_sum = 0;
  longint delay_count = 0;
  longint delay_over_target = 0;
  longint transit_max = 0;
  longint cut_through = 0;
  longint target_cycles = 0;
  string delay_note = "";

  // Cells matched in BvN epochs, held to their pair's bound, and the closest any came to it
  longint pipeline_cycles = 32;
  longint bvn_delay_count = 0;
  longint bvn_delay_max = 0;
  longint bvn_slack_min = 0;
  longint bvn_tight_slack_min = 0;

  // Cells matched in CIOQ frames, held to the light-load bound when it is set
  longint cioq_target_cycles = 0;
  longint cioq_delay_count = 0;
  longint cioq_delay_max = 0;

  function new(int unsigned nodes, lbs_tb_timebase timebase, lbs_tb_schedule schedule,
               lbs_tb_model model);
    this.nodes = nodes;
    this.timebase = timebase;
    this.schedule = schedule;
    this.model = model;
    node_state = new[nodes];
    expected_fence = new[nodes];
    reset_flag_sent = new[nodes];
    unchecked = new[nodes];
    service_entries = new[nodes];
    rejoin_start = new[nodes];
    service_entry_slot = new[nodes];
    keeps_peers = new[nodes];
    syncing_since = new[nodes];
    first_syncing = new[nodes];
    focus = new[nodes];
    lock_quiet_from = new[nodes];
    resync_cycle = new[nodes];
    back_in_service = new[nodes];
    node_reported = new[nodes];
    rejoin_pending = new[nodes];
    launched_by = new[nodes];
    words_by = new[nodes];
    forwarded_by = new[nodes];
    held_at = new[nodes];
    delivered_to = new[nodes];
    foreach (node_state[i]) begin
      node_state[i] = LBS_TB_UNLOCKED;
      expected_fence[i] = 0;
      reset_flag_sent[i] = 0;
      unchecked[i] = 0;
      service_entries[i] = 0;
      rejoin_start[i] = -1;
      keeps_peers[i] = 1;
      syncing_since[i] = -1;
      first_syncing[i] = -1;
      focus[i] = 0;
      lock_quiet_from[i] = -1;
      resync_cycle[i] = -1;
      back_in_service[i] = -1;
      node_reported[i] = 0;
      rejoin_pending[i] = 1;
      launched_by[i] = 0;
      words_by[i] = 0;
      forwarded_by[i] = 0;
      held_at[i] = 0;
      delivered_to[i] = 0;
    end
  endfunction

  function bit all_in_service();
    foreach (node_state[i]) if (node_state[i] != LBS_TB_IN_SERVICE) return 0;
    return timebase.known && timebase.frame_known;
  endfunction

  // Every node in service and past its rejoin frame, so every input role is enabled
  function bit all_rejoined();
    if (!all_in_service()) return 0;
    foreach (rejoin_pending[i]) if (rejoin_pending[i]) return 0;
    return 1;
  endfunction

  static function longint link_key(int unsigned src, int unsigned dst);
    return longint'(src) * 64 + dst;
  endfunction

  // Starts watching the link for its first silent cycle from the given cycle on
  function void watch_silence(int unsigned src, int unsigned dst, longint from_cycle);
    watch_from[link_key(src, dst)] = from_cycle;
    first_silent.delete(link_key(src, dst));
  endfunction

  function longint last_sent_on(int unsigned src, int unsigned dst);
    return last_sent.exists(link_key(src, dst)) ? last_sent[link_key(src, dst)] : -1;
  endfunction

  // Counts of what the monitor saw, for a new account after a quiet spell
  function void clear_counts();
    foreach (launched_by[i]) begin
      launched_by[i] = 0;
      forwarded_by[i] = 0;
      held_at[i] = 0;
      delivered_to[i] = 0;
    end
    lost_by_path.delete();
    lost_match_max.delete();
  endfunction

  static function longint flight_key(int unsigned src, int unsigned dst, int unsigned cls,
                                     int unsigned seq);
    return (longint'(lbs_tb_model::key(src, dst, cls)) << 12) | seq;
  endfunction

  // Called once per cycle and node with the node's transmit port in the cycle that just ended
  function void sample_tx(longint cycle, int unsigned node, logic valid, logic sos,
                          lbs_tb_word_t word);
    lbs_tb_hdr_t hdr;
    int unsigned link_dst;
    bit odd;
    odd = cycle[0];
    link_dst = int'((longint'(node) + cycle / 2) % nodes);
    if (valid === 1'b1) begin
      last_sent[link_key(node, link_dst)] = cycle;
      if (quiet_from.exists(
              link_key(node, link_dst)
          ) && cycle >= quiet_from[link_key(
              node, link_dst
          )]) begin
        sent_after_down++;
        lbs_tb_log::fail("tx_to_down", $sformatf(
                         "node %0d sent to %0d in cycle %0d, which it must hold down from cycle %0d",
                         node,
                         link_dst,
                         cycle,
                         quiet_from[link_key(
                             node, link_dst
                         )]
                         ));
      end
    end else if (watch_from.exists(
            link_key(node, link_dst)
        ) && cycle >= watch_from[link_key(
            node, link_dst
        )] && !first_silent.exists(
            link_key(node, link_dst)
        )) begin
      first_silent[link_key(node, link_dst)] = cycle;
    end
    if (valid === 1'b1 && lock_quiet_from[node] >= 0 && cycle >= lock_quiet_from[node]) begin
      after_lock_loss(cycle, node, word);
    end else if (valid === 1'b1 && back_in_service[node] >= 0) begin
      stale_after_rejoin(cycle, node, word);
    end
    if (odd && sos === 1'b1) begin
      lbs_tb_log::fail("tx_sos", $sformatf("node %0d: fab_tx_sos high in odd cycle %0d", node, cycle
                       ));
    end
    if (valid !== 1'b1) begin
      if (links_full && !link_quiet.exists(link_key(node, link_dst))) begin
        lbs_tb_log::fail("tx_gap", $sformatf(
                         "node %0d sent nothing in cycle %0d toward an up peer", node, cycle));
      end
      return;
    end
    fabric_words++;
    words_by[node]++;
    if (sos !== !odd) begin
      lbs_tb_log::fail(
          "tx_sos", $sformatf(
          "node %0d: fab_tx_sos %b in %s cycle %0d", node, sos, odd ? "odd" : "even", cycle));
    end
    if ($isunknown(word)) begin
      lbs_tb_log::fail("tx_x", $sformatf(
                       "node %0d: unknown bits in a valid word, cycle %0d", node, cycle));
      return;
    end
    hdr = lbs_tb_header(word);
    if (hdr.crc != lbs_tb_crc::of_cell(word)) begin
      lbs_tb_log::fail("tx_crc", $sformatf(
                       "node %0d: CRC %h, expected %h, cycle %0d",
                       node,
                       hdr.crc,
                       lbs_tb_crc::of_cell(
                           word
                       ),
                       cycle
                       ));
      return;
    end
    // Every peer brings a returning node up at its announced rejoin frame, so no data cell goes
    // toward it before then
    if (hdr.is_data && timebase.known && keeps_peers[node] && link_dst != node &&
        rejoin_start[link_dst] >= 0 &&
        timebase.slot_of_cycle(
            cycle
        ) < rejoin_start[link_dst]) begin
      early_up++;
      lbs_tb_log::fail("early_up", $sformatf(
                       "node %0d sent a data cell to %0d in slot %0d, before its rejoin frame starts in slot %0d",
                       node,
                       link_dst,
                       timebase.slot_of_cycle(
                           cycle
                       ),
                       rejoin_start[link_dst]
                       ));
    end
    if (!hdr.is_data) status_cell(cycle, node, link_dst, hdr, word);
    else if (!timebase.known) begin
      lbs_tb_log::fail("data_early", $sformatf("node %0d: data cell before any status cell", node));
    end else if (!odd) begin
      launched_by[node]++;
      held_at[link_dst]++;
      first_stage(cycle, node, link_dst, hdr, word);
    end else begin
      forwarded_by[node]++;
      delivered_to[link_dst]++;
      second_stage(cycle, node, link_dst, hdr, word);
    end
  endfunction

  // Arms the lock-loss watch of the node from the given cycle on
  function void watch_lock_loss(int unsigned node, longint from_cycle);
    lock_quiet_from[node] = from_cycle;
    resync_cycle[node] = -1;
  endfunction

  function void after_lock_loss(longint cycle, int unsigned node, lbs_tb_word_t word);
    lbs_tb_hdr_t hdr;
    lbs_tb_status_t status;
    string what;
    hdr = lbs_tb_header(word);
    status = lbs_tb_status(word);
    what = hdr.is_data ? "a data cell" : $sformatf("a status cell in state %0d", status.node_state);
    if (resync_cycle[node] < 0) begin
      if (!hdr.is_data && status.node_state == LBS_TB_SYNCING) begin
        resync_cycle[node] = cycle;
        return;
      end
      words_after_loss++;
      lbs_tb_log::fail("tx_after_lock_loss", $sformatf(
                       "node %0d sent %s in cycle %0d; it lost lock and must be silent from cycle %0d",
                       node,
                       what,
                       cycle,
                       lock_quiet_from[node]
                       ));
      return;
    end
    if (hdr.is_data) begin
      lbs_tb_log::fail("tx_while_syncing", $sformatf(
                       "node %0d sent a data cell in cycle %0d while syncing since cycle %0d",
                       node,
                       cycle,
                       resync_cycle[node]
                       ));
    end else if (status.node_state == LBS_TB_IN_SERVICE) begin
      // At least N slots of syncing come before service
      if (cycle - resync_cycle[node] < 2 * (longint'(nodes) - 1)) begin
        lbs_tb_log::fail("service_early", $sformatf(
                         "node %0d reports in service in cycle %0d, %0d cycles after its first syncing status cell",
                         node,
                         cycle,
                         cycle - resync_cycle[node]
                         ));
      end
      lock_quiet_from[node] = -1;
      back_in_service[node] = cycle;
    end
  endfunction

  // A syncing status cell prepared before the node entered service must not follow it out
  function void stale_after_rejoin(longint cycle, int unsigned node, lbs_tb_word_t word);
    lbs_tb_status_t status;
    if (cycle > back_in_service[node] + 4 * nodes) begin
      back_in_service[node] = -1;
      return;
    end
    status = lbs_tb_status(word);
    if (!word[0] && status.node_state == LBS_TB_SYNCING) begin
      lbs_tb_log::fail("stale_status", $sformatf(
                       "node %0d sent a syncing status cell in cycle %0d, after its first in-service one in cycle %0d",
                       node,
                       cycle,
                       back_in_service[node]
                       ));
    end
  endfunction

  // Receive side of node k in one cycle, for the reference liveness of its watched links
  function void sample_rx(longint cycle, int unsigned k, int unsigned sender, longint receive_slot,
                          logic valid, lbs_tb_word_t word);
    longint key;
    key = link_key(sender, k);
    if (!liveness_watch.exists(key) || valid !== 1'b1 || sender == k) return;
    if (!good_cell(cycle, k, sender, receive_slot, word)) return;
    if (last_good.exists(key) && node_state[k] == LBS_TB_IN_SERVICE) begin
      longint gap;
      gap = receive_slot - last_good[key];
      if (!longest_gap.exists(key) || gap > longest_gap[key]) begin
        longest_gap[key] = gap;
        longest_gap_at[key] = receive_slot;
      end
    end
    last_good[key] = receive_slot;
  endfunction

  // CRC, connection and stamp checks as an in-service receiver applies them
  function bit good_cell(longint cycle, int unsigned k, int unsigned sender, longint receive_slot,
                         lbs_tb_word_t word);
    lbs_tb_hdr_t hdr;
    int unsigned distance;
    hdr = lbs_tb_header(word);
    if (hdr.crc != lbs_tb_crc::of_cell(word)) return 0;
    distance = lbs_tb_mod(receive_slot - longint'(hdr.mslot), 4096);
    if (!hdr.is_data) begin
      lbs_tb_status_t status;
      status = lbs_tb_status(word);
      if (hdr.src != sender) return 0;
      return status.node_state == LBS_TB_SYNCING || distance == 0;
    end
    if (cycle % 2 == 0) begin
      return hdr.src == sender && distance >= LBS_L_SLOTS && distance <= LBS_L_SLOTS + nodes - 1 &&
          lbs_tb_mod(longint'(hdr.mslot) + k, nodes) == 0;
    end
    return lbs_tb_mod(-longint'(hdr.mslot), nodes) == sender && distance == timebase.offset_d(k);
  endfunction

  function void watch_liveness(int unsigned src, int unsigned dst);
    liveness_watch[link_key(src, dst)] = 1;
    longest_gap.delete(link_key(src, dst));
  endfunction

  function longint last_good_on(int unsigned src, int unsigned dst);
    return last_good.exists(link_key(src, dst)) ? last_good[link_key(src, dst)] : -1;
  endfunction

  function void status_cell(longint cycle, int unsigned node, int unsigned link_dst,
                            lbs_tb_hdr_t hdr, lbs_tb_word_t word);
    lbs_tb_status_t status;
    status = lbs_tb_status(word);
    status_cells++;
    // A syncing node knows its slot only modulo N, or not at all as a cold-start master, so the
    // link it names is checked once it is in service
    if (hdr.src != node || (status.node_state == LBS_TB_IN_SERVICE && hdr.dst != link_dst &&
                            !unchecked[node])) begin
      lbs_tb_log::fail("status_header", $sformatf(
                       "node %0d sent a status cell from %0d to %0d on its link to %0d",
                       node,
                       hdr.src,
                       hdr.dst,
                       link_dst
                       ));
    end
    if (hdr.cls != 0 || hdr.seq != 0 || hdr.ends != 0 || hdr.valid_bytes != 0 ||
        hdr.starts_pkt || hdr.aborted || hdr.end_off != '1 || !lbs_tb_status_tail_clear(
            word, cycle[0]
        )) begin
      lbs_tb_log::fail("status_fields", $sformatf(
                       "node %0d: status cell with data fields set, header %h", node, word[127:0]));
    end
    if (!node_reported[node] || node_state[node] != status.node_state) begin
      $display("cycle %0d: node %0d reports state %0d in its status cells", cycle, node,
               status.node_state);
    end
    if (status.node_state == LBS_TB_UNLOCKED) begin
      lbs_tb_log::fail("tx_unlocked", $sformatf(
                       "node %0d sent a status cell saying unlocked in cycle %0d; an unlocked node sends nothing",
                       node,
                       cycle
                       ));
    end
    if (status.node_state == LBS_TB_SYNCING) begin
      if (status.reset_flag) reset_flag_sent[node] = 1;
      if (syncing_since[node] >= 0 && cycle >= syncing_since[node] && first_syncing[node] < 0) begin
        first_syncing[node] = cycle;
      end
    end
    if (status.node_state == LBS_TB_IN_SERVICE && node_state[node] != LBS_TB_IN_SERVICE) begin
      service_entries[node]++;
      service_entry_slot[node] = status.slot;
    end
    node_state[node] = status.node_state;
    node_reported[node] = 1;
    rejoin_pending[node] = status.rejoin_valid;
    if (status.node_state != LBS_TB_IN_SERVICE || unchecked[node]) return;

    if (!timebase.known) begin
      timebase.slot_offset = longint'(status.slot) - cycle / 2;
      timebase.known = 1;
    end
    if (!timebase.frame_known) begin
      timebase.epoch_slot = longint'(status.epoch_slot);
      timebase.frame_len = status.frame_len;
      timebase.epoch = status.epoch;
      timebase.frame_known = 1;
    end
    if (status.rejoin_valid)
      rejoin_start[node] = timebase.frame_start(longint'(status.rejoin_frame));
    if (hdr.mslot != 12'(status.slot) || hdr.epoch != status.epoch ||
        hdr.fence_peer != 4'((status.slot / nodes) % (nodes / 2)) ||
        (!allow_loss && expected_fence[node] >= 0 && (hdr.fence_bit != fence_pair_bits(
            expected_fence[node], hdr.fence_peer
        ) || status.fence_vec != 32'(expected_fence[node])))) begin
      lbs_tb_log::fail("status_stamp", $sformatf(
                       "node %0d: status cell of slot %0d has mslot %0d, epoch %0d, fence report %0d:%b",
                       node,
                       status.slot,
                       hdr.mslot,
                       hdr.epoch,
                       hdr.fence_peer,
                       hdr.fence_bit
                       ));
    end
    if (longint'(status.slot) != timebase.slot_of_cycle(cycle)) begin
      lbs_tb_log::fail("status_slot", $sformatf(
                       "node %0d stamps slot %0d in fabric cycle %0d, other nodes say %0d",
                       node,
                       status.slot,
                       cycle,
                       timebase.slot_of_cycle(
                           cycle
                       )
                       ));
      return;
    end
    if ((longint'(node) + longint'(status.slot)) % nodes != link_dst) begin
      lbs_tb_log::fail("status_link", $sformatf(
                       "node %0d in slot %0d is connected to %0d, not %0d",
                       node,
                       status.slot,
                       link_dst,
                       (node + status.slot) % nodes
                       ));
    end
    if (status.epoch != timebase.epoch_at(
            status.slot
        ) || status.frame_len != timebase.frame_len_at(
            status.slot
        )) begin
      lbs_tb_log::fail("status_epoch", $sformatf(
                       "node %0d: slot %0d in epoch %0d with frame length %0d, expected %0d and %0d",
                       node,
                       status.slot,
                       status.epoch,
                       status.frame_len,
                       timebase.epoch_at(
                           status.slot
                       ),
                       timebase.frame_len_at(
                           status.slot
                       )
                       ));
    end else if ((status.pos != timebase.pos_of(
            status.slot
        ) || longint'(status.frame) != timebase.frame_of(
            status.slot
        ))) begin
      lbs_tb_log::fail("status_frame", $sformatf(
                       "node %0d: slot %0d is frame %0d position %0d, expected %0d and %0d",
                       node,
                       status.slot,
                       status.frame,
                       status.pos,
                       timebase.frame_of(
                           status.slot
                       ),
                       timebase.pos_of(
                           status.slot
                       )
                       ));
    end
  endfunction

  static function logic [1:0] fence_pair_bits(longint vector, int unsigned pair);
    return {vector[2*pair+1], vector[2*pair]};
  endfunction

  function void first_stage(longint cycle, int unsigned node, int unsigned link_dst,
                            lbs_tb_hdr_t hdr, lbs_tb_word_t word);
    longint s1;
    longint t;
    int fkey;
    lbs_tb_flight flight;
    string what;
    s1 = timebase.slot_of_cycle(cycle);
    t = lbs_tb_unwrap(hdr.mslot, LBS_MSLOT_W, s1 - LBS_L_SLOTS - (nodes - 1) / 2);
    what = $sformatf(
        "first-stage cell %0d->%0d class %0d seq %0d, match slot %0d, launched slot %0d",
        hdr.src,
        hdr.dst,
        hdr.cls,
        hdr.seq,
        t,
        s1
    );
    first_stage_cells++;
    begin
      int flow;
      longint number;
      flow   = lbs_tb_model::key(hdr.src, hdr.dst, hdr.cls);
      number = last_seq.exists(flow) ? lbs_tb_unwrap(hdr.seq, LBS_SEQ_W, last_seq[flow]) : hdr.seq;
      if (!last_seq.exists(flow) || number > last_seq[flow]) last_seq[flow] = number;
      if (launched_of_flow.exists(flow)) launched_of_flow[flow]++;
      else launched_of_flow[flow] = 1;
      if (record_launches) begin
        lbs_tb_launch_t launch;
        launch.flow = flow;
        launch.seq = number;
        launch.match_slot = t;
        launch.cycle = cycle;
        launches.push_back(launch);
      end
    end
    if (unchecked[node]) begin
      flight = new();
      flight.word = word;
      flight.launch_slot = s1;
      flight.match_slot = t;
      flight.launch_cycle = cycle;
      flight.item = null;
      flights[flight_key(hdr.src, hdr.dst, hdr.cls, hdr.seq)] = flight;
      return;
    end

    // Launch rule; the input role of a returning node starts at its rejoin frame
    if (rejoin_start[node] >= 0 && t < rejoin_start[node]) begin
      lbs_tb_log::fail(
          "early_input", $sformatf(
          "%s before the node's rejoin frame starts in slot %0d", what, rejoin_start[node]));
    end
    if (hdr.src != node) lbs_tb_log::fail("s1_src", $sformatf("%s by node %0d", what, node));
    if (link_dst != timebase.intermediate(t)) begin
      lbs_tb_log::fail(
          "s1_intermediate", $sformatf(
          "%s went to %0d, intermediate is %0d", what, link_dst, timebase.intermediate(t)));
    end
    if (s1 < t + LBS_L_SLOTS || s1 > t + LBS_L_SLOTS + nodes - 1 || lbs_tb_mod(
            s1 + t + node, nodes
        ) != 0) begin
      lbs_tb_log::fail("s1_slot", what);
    end
    // Fence report: pair floor(s / N) mod (N / 2), clear while nothing is fenced
    if (hdr.fence_peer != 4'(lbs_tb_mod(s1 / nodes, nodes / 2))) begin
      lbs_tb_log::fail("s1_fence_report", $sformatf("%s reports pair %0d", what, hdr.fence_peer));
    end
    if (!allow_loss && expected_fence[node] >= 0 && hdr.fence_bit != fence_pair_bits(
            expected_fence[node], hdr.fence_peer
        )) begin
      lbs_tb_log::fail("s1_fence_report", $sformatf(
                       "%s reports %b for pair %0d, expected vector %h",
                       what,
                       hdr.fence_bit,
                       hdr.fence_peer,
                       expected_fence[node]
                       ));
    end
    if (hdr.valid_bytes == 0 || hdr.valid_bytes > LBS_PAYLOAD_BYTES) begin
      lbs_tb_log::fail("s1_header", $sformatf("%s has %0d valid bytes", what, hdr.valid_bytes));
    end
    if (hdr.dst >= nodes || hdr.cls >= model.classes) begin
      lbs_tb_log::fail("s1_header", what);
      return;
    end
    if (hdr.epoch != timebase.epoch_at(t)) begin
      lbs_tb_log::fail("s1_epoch", $sformatf(
                       "%s carries epoch %0d, expected %0d", what, hdr.epoch, timebase.epoch_at(t)
                       ));
    end

    // The schedule and the matching rule
    if (check_schedule) begin
      int unsigned pos;
      lbs_tb_schedule in_force;
      pos = timebase.pos_of(t);
      in_force = timebase.schedule_at(t);
      if (in_force == null) in_force = schedule;
      if (in_force.cioq) begin
        if (model.exact && model.cioq.checking && (model.cioq.grant_of(node, t) != int'(hdr.dst) ||
                            !model.cioq.serves(node, t))) begin
          lbs_tb_log::fail("s1_cioq_grant", $sformatf(
                           "%s: the shadow grants output %0d, served %0b",
                           what,
                           model.cioq.grant_of(
                               node, t
                           ),
                           model.cioq.serves(
                               node, t
                           )
                           ));
        end
      end else if (!in_force.valid(node, pos) || in_force.out(node, pos) != hdr.dst) begin
        lbs_tb_log::fail("s1_schedule", $sformatf(
                         "%s: position %0d holds %h", what, pos, in_force.entry[node][pos]));
      end
    end
    if (launched_by_input.exists(t * 64 + node)) begin
      lbs_tb_log::fail("s1_twice", $sformatf("%s: input already launched for this match slot", what
                       ));
    end
    if (launched_by_output.exists(t * 64 + hdr.dst)) begin
      lbs_tb_log::fail("s1_conflict", $sformatf("%s: output already matched in this slot", what));
    end
    launched_by_input[t*64+node] = s1;
    launched_by_output[t*64+hdr.dst] = s1;
    served[(longint'(node*32+hdr.dst)<<32)|timebase.frame_of(t)]++;

    // Cells of one round leave an input out of match order, so the sequence number is checked
    // against the model here and for order at the output
    if (flights.exists(flight_key(hdr.src, hdr.dst, hdr.cls, hdr.seq))) begin
      lbs_tb_log::fail("s1_seq", $sformatf("%s: another cell with this number is in flight", what));
    end

    flight = new();
    flight.word = word;
    flight.launch_slot = s1;
    flight.match_slot = t;
    flight.launch_cycle = cycle;
    flight.item = model.observe_launch(node, hdr, t, word);
    flights[flight_key(hdr.src, hdr.dst, hdr.cls, hdr.seq)] = flight;
  endfunction

  function void second_stage(longint cycle, int unsigned node, int unsigned link_dst,
                             lbs_tb_hdr_t hdr, lbs_tb_word_t word);
    longint s2;
    longint t;
    longint key;
    int fkey;
    lbs_tb_flight flight;
    string what;
    s2 = timebase.slot_of_cycle(cycle);
    t = lbs_tb_unwrap(hdr.mslot, LBS_MSLOT_W, s2 - timebase.offset_d(hdr.dst));
    what = $sformatf(
        "second-stage cell %0d->%0d class %0d seq %0d, match slot %0d, sent slot %0d by %0d",
        hdr.src,
        hdr.dst,
        hdr.cls,
        hdr.seq,
        t,
        s2,
        node
    );
    second_stage_cells++;
    if (unchecked[node]) begin
      // Sent from a slot count that is off, so it reaches the wrong output and is dropped there
      flights.delete(flight_key(hdr.src, hdr.dst, hdr.cls, hdr.seq));
      lost_cells++;
      return;
    end
    if (hdr.dst != link_dst) begin
      lbs_tb_log::fail("s2_link", $sformatf("%s went to %0d", what, link_dst));
    end
    if (node != timebase.intermediate(t)) begin
      lbs_tb_log::fail("s2_intermediate", $sformatf(
                       "%s: intermediate should be %0d", what, timebase.intermediate(t)));
    end
    if (s2 != t + timebase.offset_d(hdr.dst)) begin
      lbs_tb_log::fail("s2_slot", $sformatf(
                       "%s: expected slot %0d", what, t + timebase.offset_d(hdr.dst)));
    end

    key = flight_key(hdr.src, hdr.dst, hdr.cls, hdr.seq);
    if (!flights.exists(key)) begin
      lbs_tb_log::fail("s2_unknown", $sformatf("%s was never launched", what));
      return;
    end
    flight = flights[key];
    flights.delete(key);
    if (flight.word != word) begin
      lbs_tb_log::fail("s2_changed", $sformatf("%s differs from the word launched", what));
    end
    if (flight.match_slot != t) begin
      lbs_tb_log::fail("s2_match_slot", $sformatf(
                       "%s was launched for match slot %0d", what, flight.match_slot));
    end
    if (s2 - flight.launch_slot > 2 * nodes - 2 + timebase.lambda + LBS_M_SLOTS) begin
      lbs_tb_log::fail("s2_transit", $sformatf(
                       "%s: %0d slots after its launch in slot %0d",
                       what,
                       s2 - flight.launch_slot,
                       flight.launch_slot
                       ));
    end
    if (s2 - flight.launch_slot > transit_max) transit_max = s2 - flight.launch_slot;
    if (s2 - flight.launch_slot == timebase.lambda + LBS_M_SLOTS) cut_through++;

    // Per-flow order at the output
    fkey = lbs_tb_model::key(hdr.src, hdr.dst, hdr.cls);
    if (deliver_seq.exists(fkey) && hdr.seq != LBS_SEQ_W'(deliver_seq[fkey] + 1)) begin
      seq_gaps++;
      if (!allow_loss) begin
        lbs_tb_log::fail("s2_seq", $sformatf("%s follows seq %0d", what, deliver_seq[fkey]));
      end
    end
    deliver_seq[fkey] = hdr.seq;
    payload_bytes += hdr.valid_bytes;

    // Delay from the VOQ append to the acceptance by the output
    if (flight.item != null && flight.item.timing_known) begin
      longint delay;
      delay = cycle + 2 * timebase.lambda + 2 * LBS_R_SLOTS - flight.item.append_cycle;
      delay_sum += delay;
      delay_count++;
      if (delay > delay_max) delay_max = delay;
      if (focus[hdr.src] || focus[node] || focus[link_dst]) begin
        focus_delay_count++;
        if (delay > focus_delay_max) focus_delay_max = delay;
      end
      begin
        lbs_tb_schedule matched_by;
        matched_by = timebase.schedule_at(flight.item.match_slot);
        if (matched_by != null && matched_by.cioq) begin
          cioq_delay_count++;
          if (delay > cioq_delay_max) cioq_delay_max = delay;
          if (cioq_target_cycles != 0 && delay > cioq_target_cycles) begin
            lbs_tb_log::fail("delay_target", $sformatf(
                             "%s: %0d cycles from VOQ append in slot %0d, CIOQ target %0d",
                             what,
                             delay,
                             flight.item.append_slot,
                             cioq_target_cycles
                             ));
          end
        end
      end
      if (flight.item.conforming) begin
        longint target;
        lbs_tb_schedule in_force;
        // The bound takes the frame length of the epoch that matched the cell
        target = target_cycles + 2 * (longint'(timebase.frame_len_at(flight.item.match_slot)) -
                                      longint'(timebase.frame_len));

        // A BvN epoch replaces the frame by the pair's service-lag bound. The wait the sequence
        // itself allows is far shorter, and the least slack to it is reported.
        in_force = timebase.schedule_at(flight.item.match_slot);
        // CIOQ frames have a bound of their own, checked above
        if (in_force != null && in_force.cioq) target = 0;
        if (in_force != null && in_force.bvn) begin
          longint tight;
          target = 2 * (longint'(in_force.bound[hdr.src][hdr.dst]) + 2 * nodes - 1) +
              pipeline_cycles;
          tight = 2 * (longint'(in_force.lag[hdr.src][hdr.dst]) + 2 * nodes - 1) + pipeline_cycles;
          bvn_delay_count++;
          if (delay > bvn_delay_max) bvn_delay_max = delay;
          if (bvn_delay_count == 1 || target - delay < bvn_slack_min)
            bvn_slack_min = target - delay;
          if (bvn_delay_count == 1 || tight - delay < bvn_tight_slack_min) begin
            bvn_tight_slack_min = tight - delay;
          end
        end
        if (delay > delay_max_conforming) delay_max_conforming = delay;
        if (target_cycles != 0 && target != 0 && delay > target) begin
          delay_over_target++;
          lbs_tb_log::fail("delay_target", $sformatf(
                           "%s: %0d cycles from VOQ append in slot %0d, target %0d",
                           what,
                           delay,
                           flight.item.append_slot,
                           target
                           ));
        end
      end
    end
  endfunction

  // Once per slot: cells past their delivery slot are lost
  function void end_of_slot(longint slot);
    longint lost[$];
    slot_now = slot;
    if (slot % 8 != 0) return;
    foreach (flights[key]) begin
      lbs_tb_flight flight;
      lbs_tb_hdr_t  hdr;
      flight = flights[key];
      hdr = lbs_tb_header(flight.word);
      if (flight.match_slot + timebase.offset_d(hdr.dst) + 1 < slot) lost.push_back(key);
    end
    foreach (lost[n]) begin
      lbs_tb_hdr_t hdr;
      longint path;
      hdr = lbs_tb_header(flights[lost[n]].word);
      lost_cells++;
      path = link_key(timebase.intermediate(flights[lost[n]].match_slot), hdr.dst);
      if (lost_by_path.exists(path)) lost_by_path[path]++;
      else lost_by_path[path] = 1;
      if (!lost_match_max.exists(path) || flights[lost[n]].match_slot > lost_match_max[path]) begin
        lost_match_max[path] = flights[lost[n]].match_slot;
      end
      foreach (focus[j]) begin
        if ((j == timebase.intermediate(
                flights[lost[n]].match_slot
            ) || j == hdr.dst) && (!lost_match_involving.exists(
                j
            ) || flights[lost[n]].match_slot > lost_match_involving[j])) begin
          lost_match_involving[j] = flights[lost[n]].match_slot;
        end
      end
      if (!allow_loss) begin
        lbs_tb_log::fail("lost_cell", $sformatf(
                         "cell %0d->%0d class %0d seq %0d of match slot %0d never reached its output",
                         hdr.src,
                         hdr.dst,
                         hdr.cls,
                         hdr.seq,
                         flights[lost[n]].match_slot
                         ));
      end
      flights.delete(lost[n]);
    end
    if (slot % 256 == 0) begin
      longint old[$];
      foreach (launched_by_input[key]) if (key / 64 < slot - 4 * nodes - 64) old.push_back(key);
      foreach (old[n]) launched_by_input.delete(old[n]);
      old.delete();
      foreach (launched_by_output[key]) if (key / 64 < slot - 4 * nodes - 64) old.push_back(key);
      foreach (old[n]) launched_by_output.delete(old[n]);
    end
  endfunction

  function longint lost_on_path(int unsigned intermediate, int unsigned dst);
    return lost_by_path.exists(link_key(intermediate, dst)) ?
        lost_by_path[link_key(intermediate, dst)] : 0;
  endfunction

  function longint served_in_frame(int unsigned src, int unsigned dst, longint frame);
    longint key;
    key = (longint'(src * 32 + dst) << 32) | frame;
    return served.exists(key) ? served[key] : 0;
  endfunction

  function void report();
    $display(
        "fabric: %0d first-stage, %0d second-stage (%0d cut through), %0d status cells, %0d lost, %0d gaps",
        first_stage_cells, second_stage_cells, cut_through, status_cells, lost_cells, seq_gaps);
    if (delay_count != 0 && target_cycles != 0) begin
      $display(
          "delay: %0d cells, mean %0d cycles, worst %0d cycles (%0d within Psi), target %0d cycles, longest transit %0d slots",
          delay_count, delay_sum / delay_count, delay_max, delay_max_conforming, target_cycles,
          transit_max);
      foreach (focus[i]) begin
        if (focus[i]) begin
          $display("delay through node %0d: %0d cells, worst %0d cycles, target %0d cycles", i,
                   focus_delay_count, focus_delay_max, target_cycles);
          break;
        end
      end
      if (cioq_delay_count != 0) begin
        $display("delay in CIOQ frames: %0d cells, worst %0d cycles, target %0d cycles",
                 cioq_delay_count, cioq_delay_max, cioq_target_cycles);
      end
      if (bvn_delay_count != 0) begin
        $display(
            "delay in BvN epochs: %0d cells within their pair's rate, worst %0d cycles, least slack %0d cycles to the pair's bound and %0d cycles to the sequence's own lag",
            bvn_delay_count, bvn_delay_max, bvn_slack_min, bvn_tight_slack_min);
      end
    end else if (delay_count != 0) begin
      $display(
          "delay with %s, not held to the target: %0d cells, mean %0d cycles, worst %0d cycles, longest transit %0d slots",
          delay_note, delay_count, delay_sum / delay_count, delay_max, transit_max);
    end
  endfunction
endclass
