// Behavioral cyclic-permutation core joining the nodes, with fault hooks
`timescale 1ps / 1ps
module lbs_tb_fabric #(
    parameter int unsigned NODES = 4,
    parameter int unsigned WORD_W = 2048,
    parameter int unsigned MAX_LAMBDA = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [WORD_W-1:0] tx_data [NODES],
    input logic              tx_valid[NODES],
    input logic              tx_sos  [NODES],

    output logic [WORD_W-1:0] rx_data [NODES],
    output logic              rx_valid[NODES],
    output logic              rx_sos  [NODES],

    output logic        node_rst_n [NODES],
    output logic [63:0] cycle_count
);

  localparam int unsigned DEPTH = 2 * MAX_LAMBDA + 2;
  // Deep enough for a receive delay of NODES slots
  localparam int unsigned HISTORY = 2 * NODES + 4;

  // Settings, changed by the testbench between cycles
  int unsigned lambda = 1;
  longint unsigned slot_base = 0;
  bit cut[NODES][NODES];
  int marker_shift[NODES];
  int marker_drop_slots[NODES];
  bit hold_reset[NODES];
  int rx_delay[NODES];

  // Every cell a node sends leaves with this added to its slot stamp and a fresh CRC
  int restamp[NODES];

  // Data words lost on cut links, by receiving node and cycle parity
  longint cut_data_words[NODES][2];

  // One pending bit flip
  bit corrupt_armed = 0;
  int corrupt_src;
  int corrupt_dst;
  int corrupt_stage;
  bit corrupt_data_only;
  int corrupt_min_ends = 0;
  bit corrupt_mid_packet = 0;
  int corrupt_bit;
  bit corrupt_done = 0;
  longint unsigned corrupt_cycle;

  logic [WORD_W-1:0] line_data[NODES][DEPTH];
  logic line_valid[NODES][DEPTH];
  logic [WORD_W-1:0] seen_data[NODES][HISTORY];
  logic seen_valid[NODES][HISTORY];
  logic seen_sos[NODES][HISTORY];
  longint unsigned cycle;

  initial begin
    for (int i = 0; i < NODES; i++) begin
      marker_shift[i] = 0;
      marker_drop_slots[i] = 0;
      hold_reset[i] = 0;
      rx_delay[i] = 0;
      restamp[i] = 0;
      cut_data_words[i][0] = 0;
      cut_data_words[i][1] = 0;
      for (int k = 0; k < NODES; k++) cut[i][k] = 0;
    end
  end

  function automatic longint unsigned slot_of_cycle(longint unsigned c);
    return c / 2 + slot_base;
  endfunction

  function automatic int unsigned dest_of(int unsigned src, longint unsigned c);
    return int'((longint'(src) + slot_of_cycle(c)) % NODES);
  endfunction

  // Hooks
  task automatic cut_link(int src, int dst, bit on);
    cut[src][dst] = on;
  endtask

  task automatic corrupt_next(int src, int dst, int stage, int bit_index, bit data_only);
    corrupt_src = src;
    corrupt_dst = dst;
    corrupt_stage = stage;
    corrupt_bit = bit_index;
    corrupt_data_only = data_only;
    corrupt_min_ends = 0;
    corrupt_mid_packet = 0;
    corrupt_done = 0;
    corrupt_armed = 1;
  endtask

  // Narrows the next corruption to data cells with at least this many packet ends, or to cells
  // inside a packet (no start, no end)
  task automatic corrupt_filter(int min_ends, bit mid_packet);
    corrupt_min_ends   = min_ends;
    corrupt_mid_packet = mid_packet;
  endtask

  // The receiver of the node sees every word and marker this many slots late
  task automatic delay_rx(int node, int slots);
    rx_delay[node] = slots;
  endtask

  task automatic restamp_node(int node, int slots);
    restamp[node] = slots;
  endtask

  task automatic shift_marker(int node, int cycles);
    marker_shift[node] = cycles;
  endtask

  task automatic drop_marker(int node, int slots);
    marker_drop_slots[node] = slots;
  endtask

  task automatic hold_node_reset(int node, bit on);
    hold_reset[node] = on;
  endtask

  always_comb begin
    for (int i = 0; i < NODES; i++) node_rst_n[i] = rst_n && !hold_reset[i];
  end

  function automatic int unsigned ends_in(logic [WORD_W-1:0] word);
    int unsigned count;
    count = 0;
    for (int e = 0; e < 4; e++) if (word[64+8*e+:8] != 8'hff) count++;
    return count;
  endfunction

  function automatic bit corrupt_match(logic [WORD_W-1:0] word);
    if (corrupt_min_ends > 0 && (!word[0] || ends_in(word) < corrupt_min_ends)) return 0;
    if (corrupt_mid_packet && (!word[0] || word[62] || ends_in(word) != 0)) return 0;
    return 1;
  endfunction

  assign cycle_count = cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int k = 0; k < NODES; k++) begin
        rx_data[k]  <= '0;
        rx_valid[k] <= 1'b0;
        rx_sos[k]   <= 1'b0;
        for (int d = 0; d < DEPTH; d++) line_valid[k][d] = 1'b0;
      end
    end else begin
      longint unsigned arrival;
      longint unsigned next;
      arrival = cycle + 2 * lambda;
      next = cycle + 1;

      // Words sent in this cycle
      for (int k = 0; k < NODES; k++) begin
        int src;
        logic [WORD_W-1:0] word;
        src  = int'((longint'(k) + NODES * 64 - slot_of_cycle(cycle) % NODES) % NODES);
        word = tx_data[src];
        if (restamp[src] != 0 && tx_valid[src] === 1'b1) begin
          word[29:18] = word[29:18] + 12'(restamp[src]);
          word = lbs_tb_pkg::lbs_tb_crc::seal(word);
        end
        if (corrupt_armed && tx_valid[src] && !cut[src][k] && src == corrupt_src &&
            k == corrupt_dst && (corrupt_stage < 0 || corrupt_stage == int'(cycle % 2)) &&
            (!corrupt_data_only || word[0]) && corrupt_match(
                word
            )) begin
          word[corrupt_bit] = !word[corrupt_bit];
          corrupt_armed = 0;
          corrupt_done = 1;
          corrupt_cycle = cycle;
        end
        line_data[k][arrival%DEPTH]  = word;
        line_valid[k][arrival%DEPTH] = tx_valid[src] && !cut[src][k];
        if (tx_valid[src] === 1'b1 && cut[src][k] && word[0]) cut_data_words[k][cycle%2]++;
      end

      // Words and markers seen in the next cycle
      for (int k = 0; k < NODES; k++) begin
        longint shifted;
        int unsigned late;
        seen_data[k][next%HISTORY] = line_data[k][next%DEPTH];
        seen_valid[k][next%HISTORY] = line_valid[k][next%DEPTH];
        line_valid[k][next%DEPTH] = 1'b0;
        shifted = longint'(next) - marker_shift[k];
        seen_sos[k][next%HISTORY] = (shifted >= 0) && (shifted % 2 == 0) &&
            (marker_drop_slots[k] == 0);
        if (next % 2 == 0 && marker_drop_slots[k] > 0) marker_drop_slots[k]--;

        // A delayed receiver reads the history, which is why the delay is kept below its depth
        late = (next - 2 * rx_delay[k]) % HISTORY;
        if (rx_delay[k] == 0 || next < 2 * rx_delay[k]) late = next % HISTORY;
        rx_data[k]  <= seen_data[k][late];
        rx_valid[k] <= seen_valid[k][late];
        rx_sos[k]   <= seen_sos[k][late];
      end
      cycle <= next;
    end
  end

endmodule
