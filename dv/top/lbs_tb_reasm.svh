// Reference of the gap, purge and packet counts of every output, fed with the cells that reach
// its reassembly in the order they arrive

class lbs_tb_reasm_ref;
  typedef enum {
    NO_BASELINE,
    IDLE,
    IN_PACKET,
    HUNTING
  } state_e;

  int unsigned nodes;
  state_e state[int];
  int unsigned expected_seq[int];
  int unsigned expected_ends[int];
  bit reset_flag_seen[int];

  longint gaps[];
  longint lost_cells[];
  longint lost_packets[];
  longint purged[];
  longint done[];
  longint aborted[];
  longint cells[];

  function new(int unsigned nodes);
    this.nodes = nodes;
    gaps = new[nodes];
    lost_cells = new[nodes];
    lost_packets = new[nodes];
    purged = new[nodes];
    done = new[nodes];
    aborted = new[nodes];
    cells = new[nodes];
    clear_counts();
  endfunction

  function void clear_counts();
    foreach (gaps[i]) begin
      gaps[i] = 0;
      lost_cells[i] = 0;
      lost_packets[i] = 0;
      purged[i] = 0;
      done[i] = 0;
      aborted[i] = 0;
      cells[i] = 0;
    end
  endfunction

  static function int key(int unsigned node, int unsigned src, int unsigned cls);
    return int'(node * 256 + src * 8 + cls);
  endfunction

  // Datapath reset of the output: every context loses its baseline
  function void reset_node(int unsigned node);
    int gone[$];
    foreach (state[k]) if (k / 256 == node) gone.push_back(k);
    foreach (gone[n]) state.delete(gone[n]);
    for (int src = 0; src < int'(nodes); src++) reset_flag_seen.delete(int'(node * 32 + src));
  endfunction

  function void purge_source(int unsigned node, int unsigned src);
    for (int c = 0; c < 8; c++) state.delete(key(node, src, c));
  endfunction

  // A good status cell from src at node; the first one with the reset flag set purges src
  function void status(int unsigned node, int unsigned src, bit reset_flag);
    int k;
    k = int'(node * 32 + src);
    if (reset_flag && !(reset_flag_seen.exists(k) && reset_flag_seen[k])) purge_source(node, src);
    reset_flag_seen[k] = reset_flag;
  endfunction

  // Packets completed by the ends of a cell, from the given state
  function state_e cut(int unsigned node, state_e from, lbs_tb_hdr_t hdr, int unsigned ends,
                       bit last_is_end);
    int unsigned complete;
    if (from == HUNTING && !hdr.starts_pkt) begin
      if (ends == 0) return HUNTING;
      // The skipped packet ends here, and is counted at its end
      purged[node]++;
      complete = ends - 1;
    end else begin
      complete = ends;
    end
    if (complete != 0) begin
      if (hdr.aborted) begin
        aborted[node]++;
        done[node] += complete - 1;
      end else begin
        done[node] += complete;
      end
    end
    if (ends == 0) return IN_PACKET;
    return last_is_end ? IDLE : IN_PACKET;
  endfunction

  function void accept(int unsigned node, lbs_tb_hdr_t hdr);
    int k;
    int unsigned ends;
    bit last_is_end;
    state_e now;
    k = key(node, hdr.src, hdr.cls);
    ends = 0;
    for (int e = 0; e < LBS_MAX_ENDS; e++) if (hdr.end_off[e] != 8'hff) ends++;
    last_is_end = ends != 0 && int'(hdr.end_off[ends-1]) == int'(hdr.valid_bytes) - 1;
    now = state.exists(k) ? state[k] : NO_BASELINE;
    cells[node]++;

    if (now == NO_BASELINE) begin
      // The first cell after a reset or purge sets the baseline; a fragment ahead of its first
      // end is skipped and counted at that end
      now = hdr.starts_pkt ? IDLE : HUNTING;
    end else if (hdr.seq == LBS_SEQ_W'(expected_seq[k])) begin
      // An open packet cut off by a packet start is counted here
      if ((now == HUNTING || now == IN_PACKET) && hdr.starts_pkt) begin
        purged[node]++;
        now = IDLE;
      end else if (now == IDLE && !hdr.starts_pkt) begin
        now = HUNTING;
      end
    end else begin
      int unsigned missing;
      int unsigned delta;
      missing = lbs_tb_mod(longint'(hdr.seq) - expected_seq[k], 4096);
      delta   = lbs_tb_mod(longint'(hdr.ends) - expected_ends[k], 64);
      gaps[node]++;
      lost_cells[node] += missing;
      // Every end in the lost cells is a lost packet, the open one included
      lost_packets[node] += delta;
      now = hdr.starts_pkt ? IDLE : HUNTING;
    end

    state[k] = cut(node, now, hdr, ends, last_is_end);
    expected_seq[k] = (int'(hdr.seq) + 1) % 4096;
    expected_ends[k] = (int'(hdr.ends) + ends) % 64;
  endfunction
endclass
