// This node's row of the frame schedule, double-buffered, with the epoch switch and the peer
// masks. A lookup runs three slots ahead of its match slot: the time of match slot t is stepped
// forward from slot t-3 in that slot's even cycle and used in its odd cycle, the table is read in
// slot t-2 and the masked match is presented in the even cycle of slot t-1. A table is picked at
// each frame start by its epoch number, so a node that relearns its timing after a switch still
// finds the right table.
module lbs_sched_tbl
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter type time_t = lbs_time_t,
    parameter type ctrl_t = lbs_ctrl_t,
    parameter type tbl_wr_t = lbs_tbl_wr_t,
    parameter type match_t = lbs_match_t,
    parameter type ev_t = lbs_sched_ev_t
) (
    input logic clk,
    input logic rst_n,
    // Register-domain reset, for the table RAM alone
    input logic preset_n,

    // Only the timing fields, the marker lock, the node state and the input role are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input time_t slot_time,
    // Only the node id, the fabric latency, the switch and the table fields are used.
    input ctrl_t ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input lbs_peer_state_e peer_state[LBS_MAX_NODES],
    input logic [LBS_MAX_NODES-1:0] fence_view[LBS_MAX_NODES],

    // Table writes from the register file
    input logic    tbl_wr_valid,
    input tbl_wr_t tbl_wr,

    output logic   match_valid,
    output match_t match,

    output logic active_table,
    output logic active_valid,
    output ev_t  ev
);

  localparam int unsigned N = CFG.nodes;
  localparam int unsigned NODE_BITS = node_bits(CFG);
  localparam int unsigned DEPTH = CFG.max_frame;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned ENTRY_W = $bits(lbs_tbl_entry_t);
  localparam int unsigned STEP_W = NODE_BITS + 1;
  localparam int unsigned LOOKAHEAD = 3;

  // Time of match slot t, stepped by the timer's own rule so that frame ends and epoch switches
  // land exactly where the timer puts them. Only some of its fields are used.
  /* verilator lint_off UNUSEDSIGNAL */
  time_t                  ahead_next;
  time_t                  ahead;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   in_service;
  logic                   role_ahead;
  logic                   lookup_fire;

  // A switch closer than H + N slots to the previous one is skipped, by the span rule of the
  // slot timer
  logic  [LBS_SPAN_W-1:0] min_span_q;
  logic                   switch_allow;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                   ahead_skipped;  // counted by the slot timer
  /* verilator lint_on UNUSEDSIGNAL */

  assign switch_allow = slot_time.epoch_span >= min_span_q;

  // Switch fields as the slot timer holds them from the next cycle
  lbs_switch_t switch_ctrl;
  lbs_switch_t switch_seen_q;
  time_t       step_from;

  // The timer takes changed switch fields from ctrl one cycle after they appear there. With
  // four-slot frames an arm accepted in the last cycle of a frame lands in the odd cycle of the
  // lookup for the switch frame's first slot, after its step, so we apply the timer's own rule
  // here a cycle early and step from the fields it is about to take.
  always_comb begin
    switch_ctrl = '{
        armed: ctrl.switch_armed,
        frame: ctrl.switch_frame,
        epoch: ctrl.switch_epoch,
        len: ctrl.switch_len
    };
    step_from = slot_time;
    if (switch_ctrl != switch_seen_q) begin
      step_from.switch_armed = ctrl.switch_armed;
      step_from.switch_frame = ctrl.switch_frame;
      step_from.switch_epoch = ctrl.switch_epoch;
      step_from.switch_len   = ctrl.switch_len;
    end
  end

  lbs_slot_timer_step #(
      .CFG   (CFG),
      .time_t(time_t)
  ) u_ahead (
      .cur         (step_from),
      .step        (STEP_W'(LOOKAHEAD)),
      .switch_allow(switch_allow),
      .next        (ahead_next),
      .skipped     (ahead_skipped)
  );

  // The time of a slot is the same in both its cycles while the node is locked, so the step is
  // taken in the even cycle and registered for the lookup in the odd one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_span_q    <= '0;
      ahead         <= '0;
      switch_seen_q <= '0;
    end else begin
      min_span_q    <= LBS_SPAN_W'(offset_h(CFG, ctrl.lambda)) + LBS_SPAN_W'(N);
      ahead         <= ahead_next;
      switch_seen_q <= switch_ctrl;
    end
  end

  // The input role starts at the first slot of the rejoin frame. The cycle phase is only
  // trusted while the marker is locked, because the timer repeats an odd cycle when it locks to a
  // marker that disagrees with its free-running phase. So we look up only while locked and drop
  // any lookup still in the pipeline in an unlocked cycle, which keeps every match pulse in an
  // even cycle of the phase in force.
  always_comb begin
    in_service = slot_time.node_state == LBS_NODE_IN_SERVICE;
    role_ahead  = in_service && (slot_time.input_enable ||
        (slot_time.rejoin_valid && (ahead.frame == slot_time.rejoin_frame)));
    lookup_fire = slot_time.odd && slot_time.locked;
  end

  // Table choice by epoch at every frame start, table 0 when both qualify
  logic       sel_valid;
  logic       sel_table;
  logic [1:0] epoch_hit;
  logic       pick_valid;
  logic       pick_table;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      epoch_hit[b] = ctrl.tbl_ready[b] && (ctrl.tbl_epoch[b] == ahead.epoch);
    end
    pick_valid = |epoch_hit;
    pick_table = !epoch_hit[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
      sel_table <= 1'b0;
    end else if (lookup_fire && ahead.frame_start) begin
      sel_valid <= pick_valid;
      if (pick_valid) sel_table <= pick_table;
    end
  end

  assign active_table = sel_table;
  assign active_valid = sel_valid;

  // Lookup pipeline
  logic                   read_valid;
  logic [ LBS_SLOT_W-1:0] read_slot;
  logic [LBS_EPOCH_W-1:0] read_epoch;
  logic                   read_table;
  logic                   read_ok;
  logic [     ADDR_W-1:0] read_pos;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_slot  <= '0;
      read_epoch <= '0;
      read_table <= 1'b0;
      read_ok    <= 1'b0;
      read_pos   <= '0;
    end else begin
      read_valid <= lookup_fire;
      if (lookup_fire) begin
        read_slot <= ahead.slot;
        read_epoch <= ahead.epoch;
        read_table <= ahead.frame_start ? pick_table : sel_table;
        read_ok    <= (ahead.frame_start ? pick_valid : sel_valid) && role_ahead &&
            (32'(ahead.pos) < DEPTH);
        read_pos <= ADDR_W'(ahead.pos);
      end
    end
  end

  // Schedule RAM, both tables
  logic                         wr_refused;
  logic                         ram_we;
  logic           [   ADDR_W:0] ram_waddr;
  logic           [   ADDR_W:0] ram_raddr;
  logic           [ENTRY_W-1:0] ram_rdata;
  lbs_tbl_entry_t               entry;

  // A write also loses to a table being picked in the same cycle.
  assign wr_refused = tbl_wr_valid && ((sel_valid && (tbl_wr.table_sel == sel_table)) ||
      (lookup_fire && ahead.frame_start && pick_valid && (tbl_wr.table_sel == pick_table)));
  assign ram_we = tbl_wr_valid && !wr_refused && (32'(tbl_wr.addr) < DEPTH);
  assign ram_waddr = {tbl_wr.table_sel, tbl_wr.addr[ADDR_W-1:0]};
  assign ram_raddr = {read_table, read_pos};

  // The tables outlive a datapath reset and take writes from the register file during one, so
  // the RAM's pending-write flag follows the register domain, whose reset also clears the ready
  // bits of both tables.
  lbs_ram_1r1w #(
      .DEPTH(2 * DEPTH),
      .WIDTH(ENTRY_W)
  ) u_table_ram (
      .clk  (clk),
      .rst_n(preset_n),
      .re   (read_valid),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(tbl_wr.entry)
  );

  assign entry = lbs_tbl_entry_t'(ram_rdata);

  logic                   mask_valid;
  logic [ LBS_SLOT_W-1:0] mask_slot;
  logic [LBS_EPOCH_W-1:0] mask_epoch;
  logic                   mask_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_valid <= 1'b0;
      mask_slot  <= '0;
      mask_epoch <= '0;
      mask_ok    <= 1'b0;
    end else begin
      mask_valid <= read_valid && slot_time.locked;
      if (read_valid) begin
        mask_slot  <= read_slot;
        mask_epoch <= read_epoch;
        mask_ok    <= read_ok;
      end
    end
  end

  // Masks: output and intermediate up at this node, and the output not reported fenced by the
  // intermediate. The node itself is always up.
  logic [        N-1:0] node_up;
  logic [NODE_BITS-1:0] out_node;
  logic [NODE_BITS-1:0] mid_node;
  logic                 entry_ok;

  always_comb begin
    for (int n = 0; n < N; n++) begin
      node_up[n] = peer_state[n] == LBS_PEER_UP;
    end
    node_up[ctrl.node_id[NODE_BITS-1:0]] = 1'b1;

    out_node = entry.out[NODE_BITS-1:0];
    mid_node = NODE_BITS'(-mask_slot[NODE_BITS-1:0]);
    entry_ok = mask_ok && entry.valid && (LBS_NODE_W'(out_node) == entry.out) &&
        node_up[out_node] && node_up[mid_node] && !fence_view[mid_node][out_node];
  end

  logic   match_q_valid;
  match_t match_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q_valid <= 1'b0;
      match_q       <= '0;
    end else begin
      match_q_valid <= mask_valid && slot_time.locked;
      if (mask_valid) begin
        match_q.mslot <= mask_slot;
        match_q.epoch <= mask_epoch;
        match_q.valid <= entry_ok;
        match_q.out   <= entry.out;
      end
    end
  end

  // A node that leaves service between lookup and match matches nothing.
  always_comb begin
    match_valid = match_q_valid;
    match       = match_q;
    match.valid = match_q.valid && in_service;
  end

  // Events. A miss counts once per frame, at its first lookup.
  ev_t ev_next;

  always_comb begin
    ev_next = '0;
    ev_next.table_miss = lookup_fire && ahead.frame_start && !pick_valid && in_service && ctrl.enable;
    ev_next.epoch_switch  = lookup_fire && in_service && ahead.frame_start &&
        (ahead.epoch_slot != slot_time.epoch_slot);
    ev_next.write_refused = wr_refused;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ev <= '0;
    else ev <= ev_next;
  end

`ifndef SYNTHESIS
  a_lookup_locked :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_time.locked |=> !match_valid [* 3]);
  a_match_even :
  assert property (@(posedge clk) disable iff (!rst_n) match_valid |-> !slot_time.odd);
  a_match_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) match_valid |=> !match_valid);
  a_match_out_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_valid && match.valid |-> 32'(match.out) < N);
  a_no_write_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_we |-> !(sel_valid && tbl_wr.table_sel == sel_table));
  // Changed switch fields reach the timer in the next cycle, as the look-ahead assumes
  lbs_switch_t timer_switch;

  assign timer_switch = '{
          armed: slot_time.switch_armed,
          frame: slot_time.switch_frame,
          epoch: slot_time.switch_epoch,
          len: slot_time.switch_len
      };

  a_switch_mirror :
  assert property (@(posedge clk) disable iff (!rst_n)
      switch_ctrl != switch_seen_q |=> timer_switch == $past(
      switch_ctrl
  ));
  a_match_has_table :
  assert property (@(posedge clk) disable iff (!rst_n) match_valid && match.valid |-> $past(
      mask_ok, 1
  ));
`endif

endmodule
