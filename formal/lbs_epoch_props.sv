// Epoch of every schedule lookup, bound to lbs_sched_tbl
// Only some fields of the unit's structs are read
/* verilator lint_off UNUSEDSIGNAL */
module lbs_epoch_props
  import lbs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input lbs_time_t  slot_time,
    input logic       match_valid,
    input lbs_match_t match
);

  typedef logic [LBS_SLOT_W-1:0] slot_t;

  logic       in_service;
  logic [2:0] service_cycles;
  logic       looked_in_service;

  assign in_service = (slot_time.node_state == LBS_NODE_IN_SERVICE) && slot_time.locked;

  // A match is looked up three cycles before it is presented, so one presented after four
  // cycles in service was looked up in service
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) service_cycles <= '0;
    else if (!in_service) service_cycles <= '0;
    else if (service_cycles != '1) service_cycles <= service_cycles + 1'b1;
  end

  assign looked_in_service = in_service && (service_cycles >= 3'd3);

  // Matches waiting for their slot
  logic                    wait_valid;
  slot_t                   wait_slot;
  logic  [LBS_EPOCH_W-1:0] wait_epoch;
  logic                    at_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid <= 1'b0;
      wait_slot  <= '0;
      wait_epoch <= '0;
    end else begin
      if (match_valid && looked_in_service) begin
        wait_valid <= 1'b1;
        wait_slot  <= match.mslot;
        wait_epoch <= match.epoch;
      end else if (at_slot || !in_service) begin
        wait_valid <= 1'b0;
      end
    end
  end

  assign at_slot = wait_valid && !slot_time.odd && (slot_time.slot == wait_slot);

  // Last match checked in this service period: its frame and epoch
  logic                   last_valid;
  logic [LBS_FRAME_W-1:0] last_frame;
  logic [LBS_EPOCH_W-1:0] last_epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_frame <= '0;
      last_epoch <= '0;
    end else if (!in_service) begin
      last_valid <= 1'b0;
    end else if (at_slot) begin
      last_valid <= 1'b1;
      last_frame <= slot_time.frame;
      last_epoch <= wait_epoch;
    end
  end

  // The time base in service, one slot to the next
  slot_t                   prev_slot;
  logic                    prev_service;
  logic  [LBS_EPOCH_W-1:0] prev_epoch;
  logic                    stepped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_slot    <= '0;
      prev_service <= 1'b0;
      prev_epoch   <= '0;
    end else if (!slot_time.odd) begin
      prev_slot    <= slot_time.slot;
      prev_service <= in_service;
      prev_epoch   <= slot_time.epoch;
    end
  end

  assign stepped = !slot_time.odd && in_service && prev_service &&
      (slot_time.slot == prev_slot + 1'b1);

  logic wrong_epoch;
  logic mixed_frame;
  logic epoch_moved;

  assign wrong_epoch = at_slot && in_service && (wait_epoch != slot_time.epoch);
  assign mixed_frame = at_slot && in_service && last_valid && (slot_time.frame == last_frame) &&
      (wait_epoch != last_epoch);
  assign epoch_moved = stepped && !slot_time.frame_start && (slot_time.epoch != prev_epoch);

`ifdef FORMAL
  a_match_epoch :
  assert property (@(posedge clk) !rst_n || !wrong_epoch);
  a_frame_one_epoch :
  assert property (@(posedge clk) !rst_n || !mixed_frame);
  a_epoch_at_frame_start :
  assert property (@(posedge clk) !rst_n || !epoch_moved);
`else
  a_match_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_valid && looked_in_service ##2 (in_service && slot_time.slot == $past(
      match.mslot, 2
  )) |-> slot_time.epoch == $past(
      match.epoch, 2
  ));
  a_frame_one_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) !mixed_frame);
  a_epoch_at_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      stepped && !slot_time.frame_start |-> slot_time.epoch == prev_epoch);
`endif

`ifndef FORMAL
  // Checks made, printed at the end so that a run shows the properties were exercised
  int unsigned checks = 0;

  always_ff @(posedge clk) begin
    if (rst_n && (at_slot && in_service)) checks <= checks + 1;
  end

  final $display("SVA %m: %0d checks", checks);
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */

`ifndef FORMAL
bind lbs_sched_tbl lbs_epoch_props u_epoch_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .slot_time  (slot_time),
    .match_valid(match_valid),
    .match      (match)
);
`endif
