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

  // Settings, changed by the testbench between cycles
  int unsigned lambda = 1;
  longint unsigned slot_base = 0;
  bit cut[NODES][NODES];
  int marker_shift[NODES];
  int marker_drop_slots[NODES];
  bit hold_reset[NODES];

  // One pending bit flip
  bit corrupt_armed = 0;
  int corrupt_src;
  int corrupt_dst;
  int corrupt_stage;
  bit corrupt_data_only;
  int corrupt_bit;
  bit corrupt_done = 0;
  longint unsigned corrupt_cycle;

  logic [WORD_W-1:0] line_data[NODES][DEPTH];
  logic line_valid[NODES][DEPTH];
  longint unsigned cycle;

  initial begin
    for (int i = 0; i < NODES; i++) begin
      marker_shift[i] = 0;
      marker_drop_slots[i] = 0;
      hold_reset[i] = 0;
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
    corrupt_done = 0;
    corrupt_armed = 1;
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
        if (corrupt_armed && tx_valid[src] && !cut[src][k] && src == corrupt_src &&
            k == corrupt_dst && (corrupt_stage < 0 || corrupt_stage == int'(cycle % 2)) &&
            (!corrupt_data_only || word[0])) begin
          word[corrupt_bit] = !word[corrupt_bit];
          corrupt_armed = 0;
          corrupt_done = 1;
          corrupt_cycle = cycle;
        end
        line_data[k][arrival%DEPTH]  = word;
        line_valid[k][arrival%DEPTH] = tx_valid[src] && !cut[src][k];
      end

      // Words and markers seen in the next cycle
      for (int k = 0; k < NODES; k++) begin
        longint shifted;
        rx_data[k]  <= line_data[k][next%DEPTH];
        rx_valid[k] <= line_valid[k][next%DEPTH];
        line_valid[k][next%DEPTH] = 1'b0;
        shifted = longint'(next) - marker_shift[k];
        rx_sos[k] <= (shifted >= 0) && (shifted % 2 == 0) && (marker_drop_slots[k] == 0);
        if (next % 2 == 0 && marker_drop_slots[k] > 0) marker_drop_slots[k]--;
      end
      cycle <= next;
    end
  end

endmodule
