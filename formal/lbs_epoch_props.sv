// Epoch and table mode of every schedule lookup, bound to lbs_sched_tbl
// Only some fields of the unit's structs are read
/* verilator lint_off UNUSEDSIGNAL */
module lbs_epoch_props
  import lbs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input lbs_time_t  slot_time,
    input logic       match_valid,
    input lbs_match_t match,

    // Banks as the frame pick sees them
    input lbs_ctrl_t           ctrl,
    input logic          [1:0] bank_ready,
    input lbs_bvn_plan_t       plan      [2],

    // Lookups: the time looked up, the selector's steps and picks, and the RAM reads
    input logic          lookup_fire,
    input lbs_time_t     ahead,
    input logic          step_valid,
    input lbs_bvn_step_t step,
    input logic          pick_valid,
    input lbs_bvn_pick_t pick,
    input logic          frame_read,
    input logic          frame_bank,

    // CIOQ banks: which are ready (the mode in effect and a valid length, by the unit's own
    // rule), the steps to the scheduler and its grants
    input logic           [1:0] cioq_ready,
    input logic                 cioq_step_valid,
    input lbs_cioq_step_t       cioq_step,
    input logic                 cioq_pick_valid,
    input lbs_cioq_pick_t       cioq_pick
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

  // Table of each frame, picked at the lookup of its first slot: the ready bank whose epoch is
  // the frame's, bank 0 first, and a BvN or CIOQ bank only when its length is the frame length
  typedef struct packed {
    logic                   valid;
    logic [LBS_FRAME_W-1:0] frame;
    logic                   used;
    logic                   bvn;
    logic                   cioq;
    logic                   bank;
  } frame_table_t;

  logic         [1:0] bank_usable;
  logic         [1:0] bank_hit;
  frame_table_t       picked;
  frame_table_t       picked_q;
  frame_table_t       table_now;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_usable[b] = ctrl.tbl[b].ready && ((ctrl.tbl[b].mode == LBS_TBL_FRAME) ||
          ((ctrl.tbl[b].mode == LBS_TBL_BVN) && bank_ready[b]) ||
          ((ctrl.tbl[b].mode == LBS_TBL_CIOQ) && cioq_ready[b]));
      bank_hit[b] = bank_usable[b] && (ctrl.tbl[b].epoch == ahead.epoch);
    end
    picked.valid = 1'b1;
    picked.frame = ahead.frame;
    picked.bank = !bank_hit[0];
    picked.bvn = ctrl.tbl[picked.bank].mode == LBS_TBL_BVN;
    picked.cioq = ctrl.tbl[picked.bank].mode == LBS_TBL_CIOQ;
    picked.used  = (|bank_hit) && (!picked.bvn || (plan[picked.bank].tb == ahead.frame_len)) &&
        (!picked.cioq || (ctrl.tbl[picked.bank].bvn_len == ahead.frame_len));
    table_now = ahead.frame_start ? picked : picked_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) picked_q <= '0;
    else if (lookup_fire && ahead.frame_start) picked_q <= picked;
  end

  // Every lookup of a picked frame takes its entry from that table's mode: a step to the selector
  // in a BvN frame, a RAM read of the picked bank in a frame-table frame, an active step to the
  // scheduler in a CIOQ frame, and none of them without a table
  logic table_known;
  logic lookup_wrong;

  assign table_known = lookup_fire && table_now.valid && (table_now.frame == ahead.frame);
  assign lookup_wrong = table_known && (
      (step_valid != (table_now.used && table_now.bvn)) ||
      (step_valid && (step.bank != table_now.bank)) ||
      ((cioq_step_valid && cioq_step.active) != (table_now.used && table_now.cioq)) ||
      (frame_read && !(table_now.used && !table_now.bvn && !table_now.cioq &&
                       (frame_bank == table_now.bank))));

  // Lookups on their way to their matches, three cycles later. A match of a lookup made before
  // our reset ended is not judged.
  typedef struct packed {
    logic known;
    logic fire;
    logic bvn;
    logic cioq;
    logic frame;
    logic bank;
  } lookup_t;

  lookup_t lookup_q[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 3; i++) lookup_q[i] <= '0;
    end else begin
      lookup_q[0] <= '{
          known: 1'b1,
          fire: lookup_fire,
          bvn: step_valid,
          cioq: cioq_step_valid && cioq_step.active,
          frame: frame_read,
          bank: step_valid ? step.bank : frame_bank
      };
      lookup_q[1] <= lookup_q[0];
      lookup_q[2] <= lookup_q[1];
    end
  end

  // A valid match of a BvN lookup is the selector's pick and one of a CIOQ lookup the
  // scheduler's grant, each presented the cycle before, and one of any other lookup is a RAM word
  // and never a pick
  logic                  pick_q_valid;
  logic                  pick_q_usable;
  logic [LBS_NODE_W-1:0] pick_q_out;
  logic                  grant_q_usable;
  logic [LBS_NODE_W-1:0] grant_q_out;
  logic                  source_wrong;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_q_valid   <= 1'b0;
      pick_q_usable  <= 1'b0;
      pick_q_out     <= '0;
      grant_q_usable <= 1'b0;
      grant_q_out    <= '0;
    end else begin
      pick_q_valid   <= pick_valid;
      pick_q_usable  <= pick_valid && pick.used && pick.valid && !pick.err;
      pick_q_out     <= pick.out;
      grant_q_usable <= cioq_pick_valid && cioq_pick.valid;
      grant_q_out    <= cioq_pick.out;
    end
  end

  assign source_wrong = match_valid && match.valid && lookup_q[2].known && (!lookup_q[2].fire ||
      (lookup_q[2].bvn ? !(pick_q_usable && (pick_q_out == match.out)) :
      lookup_q[2].cioq ? !(grant_q_usable && (grant_q_out == match.out) && !pick_q_valid) :
      (!lookup_q[2].frame || pick_q_valid)));

  // Matches waiting for their slot
  logic                    wait_valid;
  slot_t                   wait_slot;
  logic  [LBS_EPOCH_W-1:0] wait_epoch;
  logic  [            1:0] wait_mode;
  logic                    wait_bank;
  logic                    at_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid <= 1'b0;
      wait_slot  <= '0;
      wait_epoch <= '0;
      wait_mode  <= '0;
      wait_bank  <= 1'b0;
    end else begin
      if (match_valid && looked_in_service) begin
        wait_valid <= 1'b1;
        wait_slot  <= match.mslot;
        wait_epoch <= match.epoch;
        wait_mode  <= {lookup_q[2].cioq, lookup_q[2].bvn};
        wait_bank  <= lookup_q[2].bank;
      end else if (at_slot || !in_service) begin
        wait_valid <= 1'b0;
      end
    end
  end

  assign at_slot = wait_valid && !slot_time.odd && (slot_time.slot == wait_slot);

  // Last match checked in this service period: its frame, epoch and mode
  logic                   last_valid;
  logic [LBS_FRAME_W-1:0] last_frame;
  logic [LBS_EPOCH_W-1:0] last_epoch;
  logic [            1:0] last_mode;
  logic                   last_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_frame <= '0;
      last_epoch <= '0;
      last_mode  <= '0;
      last_bank  <= 1'b0;
    end else if (!in_service) begin
      last_valid <= 1'b0;
    end else if (at_slot) begin
      last_valid <= 1'b1;
      last_frame <= slot_time.frame;
      last_epoch <= wait_epoch;
      last_mode  <= wait_mode;
      last_bank  <= wait_bank;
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
  logic mixed_mode;
  logic epoch_moved;

  assign wrong_epoch = at_slot && in_service && (wait_epoch != slot_time.epoch);
  assign mixed_frame = at_slot && in_service && last_valid && (slot_time.frame == last_frame) &&
      (wait_epoch != last_epoch);
  assign mixed_mode = at_slot && in_service && last_valid && (slot_time.frame == last_frame) &&
      (wait_mode != last_mode);
  assign epoch_moved = stepped && !slot_time.frame_start && (slot_time.epoch != prev_epoch);

`ifdef FORMAL
  a_match_epoch :
  assert property (@(posedge clk) !rst_n || !wrong_epoch);
  a_frame_one_epoch :
  assert property (@(posedge clk) !rst_n || !mixed_frame);
  a_epoch_at_frame_start :
  assert property (@(posedge clk) !rst_n || !epoch_moved);
  a_frame_one_mode :
  assert property (@(posedge clk) !rst_n || !mixed_mode);
  a_lookup_mode :
  assert property (@(posedge clk) !rst_n || !lookup_wrong);
  a_match_source :
  assert property (@(posedge clk) !rst_n || !source_wrong);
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
  a_frame_one_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_slot && in_service && last_valid && slot_time.frame == last_frame |->
      wait_mode == last_mode);
  a_lookup_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_known |-> step_valid == (table_now.used && table_now.bvn) &&
      (!step_valid || step.bank == table_now.bank) &&
      ((cioq_step_valid && cioq_step.active) == (table_now.used && table_now.cioq)) &&
      (!frame_read || (table_now.used && !table_now.bvn && !table_now.cioq &&
                       frame_bank == table_now.bank)));
  a_match_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_valid && match.valid && lookup_q[2].known |-> lookup_q[2].fire && (lookup_q[2].bvn ?
      (pick_q_usable && pick_q_out == match.out) : lookup_q[2].cioq ?
      (grant_q_usable && grant_q_out == match.out && !pick_q_valid) :
      (lookup_q[2].frame && !pick_q_valid)));
`endif

`ifndef FORMAL
  // Checks made, printed at the end so that a run shows the properties were exercised
  int unsigned checks = 0;
  int unsigned bvn_checks = 0;

  always_ff @(posedge clk) begin
    if (rst_n && (at_slot && in_service)) checks <= checks + 1;
    if (rst_n && (at_slot && in_service && wait_mode[0])) bvn_checks <= bvn_checks + 1;
  end

  final $display("SVA %m: %0d checks, %0d of them in BvN frames", checks, bvn_checks);
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */

`ifndef FORMAL
bind lbs_sched_tbl lbs_epoch_props u_epoch_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_time      (slot_time),
    .match_valid    (match_valid),
    .match          (match),
    .ctrl           (ctrl),
    .bank_ready     (bank_ready),
    .plan           (plan),
    .lookup_fire    (lookup_fire),
    .ahead          (ahead),
    .step_valid     (step_valid),
    .step           (step),
    .pick_valid     (pick_valid),
    .pick           (pick),
    .frame_read     (frame_read),
    .frame_bank     (frame_addr[ADDR_W]),
    .cioq_ready     (tbl_ready & bank_cioq),
    .cioq_step_valid(cioq_step_valid),
    .cioq_step      (cioq_step),
    .cioq_pick_valid(cioq_pick_valid),
    .cioq_pick      (cioq_pick)
);
`endif
