// Cover points of a packet that straddles an epoch switch at its output, of the CIOQ bit held off
// while long cells drain, and of register writes that reach the datapath as isolation begins
module lbs_cov_top
  import lbs_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input lbs_time_t     slot_time,
    input logic          out_valid,
    input lbs_out_cell_t out_cell,
    input logic          cioq_en,
    input logic          cioq_drained,
    input logic          cioq_on,
    input logic          reg_first,
    input logic          reg_command,
    input logic          reg_table,
    input logic          reg_config
);

  localparam int unsigned Contexts = LBS_MAX_NODES * LBS_MAX_CLASSES;

  typedef logic [LBS_SLOT_W-1:0] slot_t;
  typedef logic [LBS_QUEUE_W-1:0] context_t;

  // Slot numbers wrap, so order is taken from the sign of the difference
  function automatic logic earlier(slot_t first, slot_t second);
    slot_t difference = first - second;
    return difference[LBS_SLOT_W-1];
  endfunction

  slot_t                    last_slot[Contexts];
  logic     [LBS_SEQ_W-1:0] last_seq [Contexts];
  logic     [ Contexts-1:0] seen;
  context_t                 index;
  logic                     straddle;

  // A continuation cell in sequence whose match slot is in the epoch in force while the previous
  // cell of its flow was matched before that epoch began
  always_comb begin
    index = {out_cell.src, out_cell.cls};
    straddle = out_valid && seen[index] && !out_cell.desc.starts_pkt &&
        (out_cell.seq == last_seq[index] + LBS_SEQ_W'(1)) &&
        earlier(last_slot[index], slot_time.epoch_slot) &&
        !earlier(out_cell.mslot, slot_time.epoch_slot);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= '0;
    end else if (out_valid) begin
      seen[index]      <= 1'b1;
      last_slot[index] <= out_cell.mslot;
      last_seq[index]  <= out_cell.seq;
    end
  end

  // CIOQ_CTRL.EN set while long cells are open or queued, and the bit in effect once they left
  logic drain_wait;
  logic drained_on;
  logic waited_q;
  logic on_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= 1'b0;
      on_q     <= 1'b0;
    end else begin
      on_q <= cioq_on;
      if (!cioq_en || drained_on) waited_q <= 1'b0;
      else if (drain_wait) waited_q <= 1'b1;
    end
  end

  always_comb begin
    drain_wait = cioq_en && !cioq_drained && !cioq_on;
    drained_on = cioq_on && !on_q && waited_q;
  end

  covergroup cioq_turn_on with function sample (logic wait_in, logic on_in);
    drain_wait: coverpoint wait_in {bins hit = {1};}
    active_after_drain: coverpoint on_in {bins hit = {1};}
  endgroup

  cioq_turn_on turn_on = new();

  always @(posedge clk) if (rst_n) turn_on.sample(drain_wait, drained_on);

  covergroup epoch_switch with function sample (logic straddle_in);
    straddling_packet: coverpoint straddle_in {bins hit = {1};}
  endgroup

  epoch_switch switches = new();

  always @(posedge clk) if (rst_n) switches.sample(straddle);

  // A write whose access ended in the last cycle before the register block's isolation
  covergroup register_edge with function sample (logic command_in, logic table_in, logic config_in);
    command_taken: coverpoint command_in {bins hit = {1};}
    table_word_taken: coverpoint table_in {bins hit = {1};}
    config_taken: coverpoint config_in {bins hit = {1};}
  endgroup

  register_edge edge_writes = new();

  always @(posedge clk)
    if (rst_n)
      edge_writes.sample(reg_first && reg_command, reg_first && reg_table, reg_first && reg_config);

endmodule
