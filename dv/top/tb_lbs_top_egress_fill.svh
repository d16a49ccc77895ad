// Egress buffer filled with the host port stalled, held to the overflow rule in free chunks

localparam int unsigned CHUNK_BYTES = 128;

// Drops may happen only with at most 3B + 4 chunks free, B being the chunks of one bank
localparam int unsigned EGRESS_BANK = CFG.egress_chunks / 6;
localparam int unsigned DROP_FREE_BOUND = 3 * EGRESS_BANK + 4;

// Packets cut from the second-stage cells at the node, with the cells that brought their chunks
typedef struct {
  int unsigned id;
  int unsigned beat;
  int unsigned length;
  int unsigned flow;
  int first_cell;
  int last_cell;
} fill_packet_t;

bit fill_watch = 0;
longint fill_cell_cycle[$];
int unsigned fill_cell_chunks[$];
int unsigned fill_cell_partial[$];
fill_packet_t fill_packets[$];
int unsigned fill_length[8];
int fill_first[8];
byte unsigned fill_head[8][6];

function automatic int unsigned fill_partials();
  int unsigned count;
  count = 0;
  for (int f = 0; f < 8; f++) if (fill_length[f] != 0) count++;
  return count;
endfunction

// Chunks of 128 bytes from packet byte 0: a chunk is complete at every 128th byte and at the
// packet's last byte, and it reaches egress with the cell that completes it
function automatic void fill_cell(longint c, lbs_tb_word_t word);
  lbs_tb_hdr_t hdr;
  int unsigned flow;
  int unsigned chunks;
  int cell_index;
  hdr = lbs_tb_header(word);
  flow = effective_class(hdr.cls);
  cell_index = fill_cell_cycle.size();
  chunks = 0;
  if (hdr.starts_pkt && fill_length[flow] != 0) begin
    fail("fill_model", $sformatf("class %0d: a cell starts a packet inside another", flow));
  end
  for (int b = 0; b < hdr.valid_bytes; b++) begin
    bit is_end;
    is_end = 0;
    for (int n = 0; n < LBS_MAX_ENDS; n++) if (hdr.end_off[n] == 8'(b)) is_end = 1;
    if (fill_length[flow] == 0) fill_first[flow] = cell_index;
    if (fill_length[flow] < 6) fill_head[flow][fill_length[flow]] = lbs_tb_payload_byte(word, b);
    fill_length[flow]++;
    if (fill_length[flow] % CHUNK_BYTES == 0 || is_end) chunks++;
    if (is_end) begin
      fill_packet_t packet;
      if (fill_length[flow] < 6 || fill_head[flow][0] != 8'hc3 ||
          fill_head[flow][5] != (8'h3c ^ fill_head[flow][1])) begin
        fail("fill_model", $sformatf(
             "class %0d: a packet of %0d bytes without a tag", flow, fill_length[flow]));
      end
      packet.id = {fill_head[flow][3], fill_head[flow][2], fill_head[flow][1]};
      packet.beat = fill_head[flow][4];
      packet.length = fill_length[flow];
      packet.flow = flow;
      packet.first_cell = fill_first[flow];
      packet.last_cell = cell_index;
      fill_packets.push_back(packet);
      fill_length[flow] = 0;
    end
  end
  fill_cell_cycle.push_back(c);
  fill_cell_chunks.push_back(chunks);
  fill_cell_partial.push_back(fill_partials());
endfunction

// Chunks in use after cell k at most: every chunk brought so far, dropped or not, and one
// reserved chunk for each partial packet
function automatic longint fill_in_use(int k, const ref longint sum[$]);
  if (k < 0) return 0;
  return sum[k] + fill_cell_partial[k];
endfunction

// Chunks that the cells seen up to cycle c brought, at most
function automatic longint fill_in_use_by(longint c, const ref longint sum[$]);
  int k;
  k = -1;
  while (k + 1 < fill_cell_cycle.size() && fill_cell_cycle[k+1] <= c) k++;
  return fill_in_use(k, sum);
endfunction

// A schedule row with the node's own slot valid in every rounds-th round, so that a cell
// arrives every 2N * rounds cycles
task automatic fill_table(int unsigned epoch, int unsigned rounds);
  for (int p = 0; p < frame_len; p++) begin
    reg_write(LBS_TABLE0_BASE + 16'(4 * p), self_position(p
              ) && (p / N) % rounds == 0 ? (1 << LBS_TABLE_VALID_LSB) | node_id : 32'h0);
  end
  reg_write(LBS_REG_TABLE0_CFG, (32'h1 << LBS_TABLE0_CFG_READY_LSB) | epoch);
endtask

task automatic test_egress_fill();
  string text;
  int unsigned lengths[$];
  int unsigned classes;
  int unsigned rounds;
  int gap;
  int unsigned offered;
  int unsigned target;
  int unsigned length_index;
  int unsigned drained_after;
  longint stall_from;
  longint first_drop_read;
  longint unsigned dropped_now;
  longint free_lowest;
  longint sum[$];
  longint reads[$];
  longint frees[$];
  int unsigned dropped;
  int unsigned delivered;
  int unsigned unknown;
  longint used;
  longint free_before_drop = -1;
  int unsigned quiet_reads;

  // Lengths cycled in order, classes taken in turn
  classes = 1;
  rounds = 1;
  gap = -1;
  void'($value$plusargs("fill_classes=%d", classes));
  void'($value$plusargs("fill_rounds=%d", rounds));
  void'($value$plusargs("fill_gap=%d", gap));
  void'($value$plusargs("fill_timeout=%d", flush_timeout));
  if (frame_len % (N * rounds) != 0)
    $fatal(1, "T = %0d is not a whole number of %0d rounds", frame_len, rounds);
  if ($value$plusargs("fill_lengths=%s", text)) begin
    int unsigned value;
    value = 0;
    for (int n = 0; n <= text.len(); n++) begin
      if (n == text.len() || text[n] == ",") begin
        lengths.push_back(value);
        value = 0;
      end else value = value * 10 + (text[n] - "0");
    end
  end else lengths = '{120};
  foreach (lengths[n]) begin
    if (lengths[n] == 0 || (lengths[n] % BEAT != 0 && lengths[n] % BEAT < 6)) begin
      $fatal(1, "fill length %0d leaves fewer than six bytes in its last beat", lengths[n]);
    end
  end
  target = CFG.egress_chunks + CFG.egress_chunks / 3;
  void'($value$plusargs("fill_chunks=%d", target));

  // Started by the test rather than as a process of the module, to keep the seeds of the other
  // tests as they were
  fork
    forever begin
      @(posedge clk);
      if (fill_watch && cyc() % 2 == 1 && fab_rx_valid === 1'b1 && fab_rx_data[0] === 1'b1) begin
        fill_cell(cyc(), fab_rx_data);
      end
    end
  join_none

  irq_enable = 1 << LBS_IRQ_EGRESS_OVERFLOW;
  wait_until(20);
  dp_reset_release();
  reg_reset_release();
  wait_init_done(INIT_LIMIT + 200);
  for (int c = 0; c < 8; c++) thresholds[c] = CFG.voq_cells;
  configure();
  fill_table(cold_epoch, rounds);
  cold_start(1);
  wait_input_enable();
  full_from = cyc() + 2;
  read_counters(0);

  // Egress stalled before the first packet is offered
  stall_from = cyc();
  sink_stall_until = FOREVER;
  fill_watch = 1;
  $display(
      "egress stalled from cycle %0d; %0d chunks in six banks of %0d, drops allowed at %0d free or fewer",
      stall_from, CFG.egress_chunks, EGRESS_BANK, DROP_FREE_BOUND);

  // Paced a little faster than the node's own slot serves, so that its queues stay short. With
  // fill_gap, eight classes and a short flush timeout every packet closes a cell of its own.
  fork
    begin
      offered = 0;
      length_index = 0;
      while (offered < target) begin
        int unsigned length;
        length = lengths[length_index%lengths.size()];
        queue_packet(node_id, length_index % classes, length);
        offered += (length + CHUNK_BYTES - 1) / CHUNK_BYTES;
        length_index++;
        if (gap >= 0) wait_cycles(gap);
        else wait_cycles((length * 2 * N * rounds * 9) / (LBS_PAYLOAD_BYTES * 10));
      end
    end
  join_none

  // Free chunks and drops while the buffer fills, until the queues are empty
  first_drop_read = -1;
  free_lowest = CFG.egress_chunks;
  quiet_reads = 0;
  while (quiet_reads < 16) begin
    logic [31:0] free;
    logic [31:0] voq_free;
    read_counter(LBS_CNT_OVERFLOW_DROP, dropped_now);
    if (dropped_now != counters[0][LBS_CNT_OVERFLOW_DROP] && first_drop_read < 0) begin
      first_drop_read = apb_setup_cycle + 1;
    end
    reg_read(LBS_REG_EGRESS_FREE, free);
    reads.push_back(apb_setup_cycle + 1);
    frees.push_back(free);
    if (free < free_lowest) free_lowest = free;
    reg_read(LBS_REG_VOQ_FREE, voq_free);
    if (send_queue.size() == 0 && !ingress_busy && offered >= target &&
        voq_free == CFG.voq_cells) begin
      quiet_reads++;
    end
  end
  $display("after the fill: %0d chunks free at the lowest, %0d packets dropped at egress",
           free_lowest, dropped_now - counters[0][LBS_CNT_OVERFLOW_DROP]);
  if (dropped_now != counters[0][LBS_CNT_OVERFLOW_DROP]) begin
    reg_check(LBS_REG_IRQ_STATUS, 32'h1 << LBS_IRQ_EGRESS_OVERFLOW,
              32'h1 << LBS_IRQ_EGRESS_OVERFLOW);
  end

  // Egress again, and everything out
  drained_after = cyc();
  fill_watch = 0;
  drain(3000, 60000);
  read_counters(1);

  // Chunks brought by the cells so far, cell by cell
  used = 0;
  foreach (fill_cell_chunks[k]) begin
    used += fill_cell_chunks[k];
    sum.push_back(used);
  end

  // Every dropped packet needed its chunk with at most 3B + 4 chunks free
  dropped   = 0;
  delivered = 0;
  unknown   = 0;
  foreach (fill_packets[n]) begin
    longint key;
    longint free_at_least;
    key = longint'(fill_packets[n].id) * 256 + fill_packets[n].beat;
    if (!npkt_of.exists(key)) begin
      unknown++;
      continue;
    end
    if (npkts[npkt_of[key]].delivered) begin
      delivered++;
      continue;
    end
    dropped++;
    free_at_least = longint'(CFG.egress_chunks) - fill_in_use(fill_packets[n].last_cell, sum);
    if (free_at_least > longint'(DROP_FREE_BOUND)) begin
      fail("egress_drop_with_room", $sformatf(
           "packet %0d (%0d bytes, class %0d) dropped, its last chunk came in cycle %0d with at least %0d chunks free",
           fill_packets[n].id,
           fill_packets[n].length,
           fill_packets[n].flow,
           fill_cell_cycle[fill_packets[n].last_cell],
           free_at_least
           ));
    end
  end
  if (unknown != 0)
    fail("fill_model", $sformatf("%0d packets in the cells were never offered", unknown));
  $display("%0d cells brought %0d chunks of %0d packets: %0d delivered, %0d dropped", sum.size(),
           used, fill_packets.size(), delivered, dropped);

  // The free count is at least what the cells so far leave, and after a drop at most 3B + 4.
  // The reader may hold chunks of the stalled packet that it has already read, so the count is
  // not held to the chunks of stored packets from below.
  foreach (reads[n]) begin
    longint least;
    if (reads[n] > drained_after) continue;
    least = longint'(CFG.egress_chunks) - fill_in_use_by(reads[n], sum);
    if (frees[n] < least) begin
      fail("egress_free", $sformatf(
           "EGRESS_FREE %0d in cycle %0d, the cells so far leave at least %0d free",
           frees[n],
           reads[n],
           least
           ));
    end
    if (first_drop_read >= 0 && reads[n] >= first_drop_read + 4 &&
        frees[n] > longint'(DROP_FREE_BOUND)) begin
      fail("egress_drop_with_room", $sformatf(
           "EGRESS_FREE %0d in cycle %0d, after a drop counted by cycle %0d",
           frees[n],
           reads[n],
           first_drop_read
           ));
    end
  end
  foreach (reads[n]) begin
    if (first_drop_read >= 0 && reads[n] < first_drop_read) free_before_drop = frees[n];
  end
  $display("first drop counted by cycle %0d, EGRESS_FREE %0d in the read before it",
           first_drop_read, free_before_drop);

  // The fill reached the overflow, and every drop was counted
  if (dropped == 0)
    fail("egress_fill", "the fill dropped nothing, so the overflow was not reached");
  if (counters[1][LBS_CNT_OVERFLOW_DROP] - counters[0][LBS_CNT_OVERFLOW_DROP] != dropped) begin
    fail("egress_fill", $sformatf(
         "%0d packets of the cells were not delivered, OVERFLOW_DROP counts %0d",
         dropped,
         counters[1][LBS_CNT_OVERFLOW_DROP] - counters[0][LBS_CNT_OVERFLOW_DROP]
         ));
  end
  account(0, 1, stall_from, "egress_fill");
endtask
