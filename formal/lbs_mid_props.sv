// No-overwrite and accounting properties of the intermediate store, bound to lbs_mid
// Only some fields of the unit's structs are read
/* verilator lint_off UNUSEDSIGNAL */
module lbs_mid_props
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter bit TRACK_ALL = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input lbs_time_t slot_time,
    input lbs_ctrl_t ctrl,

    input logic        mid_wr_valid,
    input lbs_mid_wr_t mid_wr,
    input logic        mid_rd_valid,
    input lbs_mid_rd_t mid_rd,
    input lbs_mid_ev_t ev,

    input logic [LBS_NODE_W:0] track_sel
);

  localparam int unsigned N = CFG.nodes;
  localparam int unsigned NODE_BITS = $clog2(N);
  localparam int unsigned ENTRY_W = NODE_BITS + 1;
  localparam int unsigned TRACKERS = TRACK_ALL ? 2 * N : 1;
  localparam int unsigned LEFT_W = 6;
  localparam int unsigned OWED_W = ENTRY_W + 3;
  localparam int unsigned AGE_W = $clog2(4 * N + 1) + 1;

  // Pipeline constants of the specification, written out here rather than taken from the package
  localparam int unsigned L_SLOTS = 6;
  localparam int unsigned M_SLOTS = 1;
  localparam int unsigned H_BASE = L_SLOTS + N - 1 + M_SLOTS;

  // Stale drops of cells lost to a departure must be counted within 2N slots of it, and within
  // 2N + 1 slots of a slot count reload
  localparam int unsigned STALE_CYCLES = 4 * N;
  localparam int unsigned RELOAD_CYCLES = 4 * N + 2;

  typedef logic [LBS_SLOT_W-1:0] slot_t;

  // Delivery offset D(k) = H + ((k - H) mod N), with H = L + N - 1 + lambda + M
  function automatic slot_t drain_offset(logic [NODE_BITS-1:0] out,
                                         logic [LBS_LAMBDA_W-1:0] lambda);
    slot_t h;
    h = slot_t'(H_BASE) + slot_t'(lambda);
    return h + slot_t'(NODE_BITS'(out - NODE_BITS'(h)));
  endfunction

  // Slot count steps, so that a tracker can drop a cell whose drain slot the count jumped over
  slot_t                    slot_prev;
  logic                     odd_prev;
  logic                     slot_jump;
  logic  [   NODE_BITS-1:0] node_prev;
  logic  [LBS_LAMBDA_W-1:0] lambda_prev;
  logic                     place_change;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_prev   <= '0;
      odd_prev    <= 1'b0;
      node_prev   <= '0;
      lambda_prev <= '0;
    end else begin
      slot_prev   <= slot_time.slot;
      odd_prev    <= slot_time.odd;
      node_prev   <= ctrl.node_id[NODE_BITS-1:0];
      lambda_prev <= ctrl.lambda;
    end
  end

  assign slot_jump = slot_time.odd ? (slot_time.slot != slot_prev) || odd_prev :
      (slot_time.slot != slot_prev + 1'b1) || !odd_prev;

  // The node number and the fabric latency place the drain checks as the slot count does. A
  // register reset alone changes them in the cycle in which the node stops sending.
  assign place_change = (ctrl.node_id[NODE_BITS-1:0] != node_prev) || (ctrl.lambda != lambda_prev);

  // Output of the cell due out in this even cycle, and the bank of its match slot. A cell can be
  // shown only while the node is in service and the transmitter is not held.
  logic                 in_service;
  logic                 send_ok;
  logic                 send_prev;
  logic [NODE_BITS-1:0] drain_out;
  logic                 drain_bank;
  logic [  ENTRY_W-1:0] drain_low;

  always_comb begin
    in_service = slot_time.node_state == LBS_NODE_IN_SERVICE;
    send_ok    = in_service && !slot_time.tx_hold;
    drain_out  = ctrl.node_id[NODE_BITS-1:0] + slot_time.slot[NODE_BITS-1:0];
    drain_low  = ENTRY_W'(slot_time.slot - drain_offset(drain_out, ctrl.lambda));
    drain_bank = drain_low[NODE_BITS];
  end

  // Accounting of every entry in simulation, of the selected one in the proof
  //
  // A tracker follows the first cell of its entry from arrival to its one outcome: shown at its
  // drain slot, a conflict, fenced or stale drop in its write stage, a fenced or stale drop at
  // its drain check, or a double error. A cell still undecided when the node can no longer send
  // is handed to the late account, which expects one stale drop for it.
  logic [TRACKERS-1:0] hit_vec;
  logic [TRACKERS-1:0] first_vec;
  logic [TRACKERS-1:0] hold_vec;
  logic [TRACKERS-1:0] drain_vec;
  logic [TRACKERS-1:0] shown_vec;
  logic [TRACKERS-1:0] write_vec;
  logic [TRACKERS-1:0] claim_vec;
  logic [TRACKERS-1:0] owed_vec;
  logic [TRACKERS-1:0] check_vec;
  logic [TRACKERS-1:0] held_vec;
  logic                leave;

  // Slots from an arrival to its drain slot, and the entry it claims
  logic [  LEFT_W-1:0] arrival_left;
  logic [ ENTRY_W-1:0] arrival_entry;

  always_comb begin
    leave = send_prev && !send_ok;
    arrival_left = LEFT_W
        '(mid_wr.mslot + drain_offset(mid_wr.dst[NODE_BITS-1:0], ctrl.lambda) - slot_time.slot);
    arrival_entry = {mid_wr.mslot[NODE_BITS], mid_wr.dst[NODE_BITS-1:0]};
  end

  for (genvar i = 0; i < TRACKERS; i++) begin : gen_track
    logic [ENTRY_W-1:0] entry;

    assign entry = TRACK_ALL ? ENTRY_W'(i) : track_sel[ENTRY_W-1:0];

    logic              busy;
    logic              gone_q;
    logic              drained;
    logic [LEFT_W-1:0] left_q;
    logic [       1:0] first_pipe;
    logic [       1:0] outcomes;
    logic              write_drop;

    logic              hit;
    logic              first;
    logic              live;
    logic              hold;
    logic              gone;
    logic [LEFT_W-1:0] left;
    logic              at_check;
    logic              at_drain;
    logic              write_event;
    logic              check_event;
    logic              drain_outcome;
    logic [       1:0] outcome_now;
    logic [       1:0] total;
    logic              retire;
    logic              handed;
    logic              finish;
    logic              unaccounted;

    always_comb begin
      // A held cell is gone once the node cannot send, and it ends after its write stage.
      // A cell that was due in service ends after its drain.
      gone = busy && (gone_q || leave || slot_jump);
      retire = busy && !gone && drained && (first_pipe == '0);
      handed = gone && (first_pipe == '0);
      finish = retire || handed;
      hold = busy && !finish;

      hit = mid_wr_valid && (32'(mid_wr.dst) < N) && (arrival_entry == entry);
      first = hit && !hold;
      live = hold || first;
      left = hold ? left_q : arrival_left;

      // Drain check in the odd cycle of the slot before the drain slot, drain in its even cycle.
      // The check is taken from the registered state, so that a cell fenced at its check in the
      // last cycle in service is credited in the cycle it is handed to the late account.
      at_check = busy && !gone_q && !drained && !slot_jump && slot_time.odd &&
          (left_q == LEFT_W'(1));
      at_drain = live && !gone && !drained && send_ok && !slot_jump && !slot_time.odd &&
          (left == '0);

      // In even cycles the conflict, fenced and stale events belong to the write stage of the
      // arrival two cycles earlier, and in odd cycles to the drain check. A drop at the drain
      // check is the tracked cell's only if that cell was stored, that is, if it arrived two or
      // more slots before its drain slot and its write stage dropped nothing.
      write_event = hold && first_pipe[1] && (ev.conflict || ev.fenced_drop || ev.stale_drop);
      check_event = at_check && (first_pipe == '0) && !write_drop &&
          (ev.fenced_drop || ev.stale_drop);
      drain_outcome = at_drain && (mid_rd_valid || ev.ded);
      outcome_now = 2'(write_event) + 2'(check_event) + 2'(drain_outcome);
      total = outcomes + 2'(write_event) + 2'(check_event);

      // A cell due while the node could send must have been shown or dropped by its drain
      unaccounted = retire && (total != 2'd1);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy       <= 1'b0;
        gone_q     <= 1'b0;
        drained    <= 1'b0;
        left_q     <= '0;
        first_pipe <= '0;
        outcomes   <= '0;
        write_drop <= 1'b0;
      end else begin
        first_pipe <= {first_pipe[0], first};
        if (live) begin
          busy       <= 1'b1;
          gone_q     <= hold ? gone : !send_ok || slot_jump;
          left_q     <= slot_time.odd ? left - 1'b1 : left;
          outcomes   <= hold ? outcomes + outcome_now : 2'(drain_outcome);
          drained    <= (hold && drained) || at_drain;
          write_drop <= hold && (write_drop || write_event);
        end else if (finish) begin
          busy       <= 1'b0;
          gone_q     <= 1'b0;
          drained    <= 1'b0;
          outcomes   <= '0;
          write_drop <= 1'b0;
        end
      end
    end

`ifdef FORMAL
    a_one_outcome :
    assert property (@(posedge clk) !rst_n || (3'(outcomes) + 3'(outcome_now) <= 3'd1));
    a_accounted :
    assert property (@(posedge clk) !rst_n || !unaccounted);
`else
    a_one_outcome :
    assert property (@(posedge clk) disable iff (!rst_n) 3'(outcomes) + 3'(outcome_now) <= 3'd1);
    a_accounted :
    assert property (@(posedge clk) disable iff (!rst_n) !unaccounted);
`endif

    assign hit_vec[i]   = hit;
    assign first_vec[i] = first;
    assign hold_vec[i]  = hold;
    assign drain_vec[i] = at_drain;
    assign shown_vec[i] = at_drain && mid_rd_valid;
    assign write_vec[i] = first_pipe[1];
    assign claim_vec[i] = write_event || check_event;
    assign owed_vec[i]  = handed && (total == '0);
    assign check_vec[i] = check_event;
    assign held_vec[i]  = at_check && (first_pipe == '0) && !write_drop;
  end

  // Data and conflicts of each tracked entry
  logic [TRACKERS-1:0] second_vec;

  for (genvar k = 0; k < TRACKERS; k++) begin : gen_check
    logic [NODE_BITS-1:0] out;
    logic                 bank;

    assign out  = gen_track[k].entry[NODE_BITS-1:0];
    assign bank = gen_track[k].entry[NODE_BITS];

    logic [LBS_MSLOT_W-1:0] tag_q;
    logic [ LBS_CELL_W-1:0] word_q;
    logic [            1:0] later_pipe;
    logic [            1:0] service_pipe;
    logic                   seen_q;
    logic [LBS_MSLOT_W-1:0] seen_tag_q;
    logic                   seen_next;
    logic [LBS_MSLOT_W-1:0] seen_tag_next;

    logic                   later;
    logic [ LBS_CELL_W-1:0] word;
    logic                   spurious;
    logic                   first_conflict;

    always_comb begin
      // A second arrival for the held cell's match slot
      later = hit_vec[k] && hold_vec[k] && !slot_jump && (mid_wr.mslot[LBS_MSLOT_W-1:0] == tag_q);
      word = hold_vec[k] ? word_q : mid_wr.word;

      // A cell leaving toward this entry's output and bank with no arrival behind it
      spurious = mid_rd_valid && in_service && !slot_time.odd && (drain_out == out) &&
          (drain_bank == bank) && !drain_vec[k];

      // A first arrival in service is a conflict only with an earlier cell of its match slot
      first_conflict = write_vec[k] && service_pipe[1] && ev.conflict &&
          !(seen_q && (seen_tag_q == tag_q));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_q        <= '0;
        later_pipe   <= '0;
        service_pipe <= '0;
      end else begin
        later_pipe   <= {later_pipe[0], later};
        service_pipe <= {service_pipe[0], in_service};
        if (first_vec[k]) tag_q <= mid_wr.mslot[LBS_MSLOT_W-1:0];
      end
    end

    // Match slot tag of the arrival before the tracked one
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seen_q        <= 1'b0;
        seen_tag_q    <= '0;
        seen_next     <= 1'b0;
        seen_tag_next <= '0;
      end else if (hit_vec[k]) begin
        seen_q        <= seen_next;
        seen_tag_q    <= seen_tag_next;
        seen_next     <= 1'b1;
        seen_tag_next <= mid_wr.mslot[LBS_MSLOT_W-1:0];
      end
    end

    // Cell words carry no reset
    always_ff @(posedge clk) begin
      if (first_vec[k]) word_q <= mid_wr.word;
    end

`ifdef FORMAL
    a_no_overwrite :
    assert property (@(posedge clk) !rst_n || !shown_vec[k] || (mid_rd.word == word));
    a_second_counted :
    assert property (@(posedge clk) !rst_n || !later_pipe[1] || ev.conflict);
    a_no_spurious :
    assert property (@(posedge clk) !rst_n || !spurious);
    a_first_no_conflict :
    assert property (@(posedge clk) !rst_n || !first_conflict);
`else
    a_no_overwrite :
    assert property (@(posedge clk) disable iff (!rst_n) shown_vec[k] |-> mid_rd.word == word);
    a_second_counted :
    assert property (@(posedge clk) disable iff (!rst_n) later |-> ##2 ev.conflict);
    a_no_spurious :
    assert property (@(posedge clk) disable iff (!rst_n) !spurious);
    a_first_no_conflict :
    assert property (@(posedge clk) disable iff (!rst_n) !first_conflict);
`endif

    assign second_vec[k] = later_pipe[1];
  end

  // Late stale drops
  //
  // A stale drop that belongs to no arrival's write stage and to no tracked cell's drain check is
  // a late one, and it pays a cell lost to a departure. The owed cells of the last two departures
  // are counted apart, and the older ones are paid first, since each must be paid within 2N slots
  // of its departure. Departures are more than 2N slots apart, so a third never overlaps. A slot
  // count reload, or a change of the node number or the fabric latency while the node cannot
  // send, moves the drain checks and restarts the window of every open debt at 2N + 1 slots, so
  // the two groups merge there. A late drop waits for a cycle with no other store event,
  // so a debt past its window is overdue only in a cycle in which the store is free. With every
  // entry tracked, a late drop that nothing is owed is a double count. With one entry tracked, the
  // late drops of other cells look the same as its own and pay it as well.
  logic [       1:0] arrival_pipe;
  logic [       1:0] write_pipe;
  logic              store_busy;
  logic              late_drop;
  logic [OWED_W-1:0] owed_add;
  logic [OWED_W-1:0] owed_old;
  logic [OWED_W-1:0] owed_new;
  logic              pay_old;
  logic              pay_new;
  logic              pay_add;
  logic [OWED_W-1:0] old_next;
  logic [OWED_W-1:0] new_next;
  logic [OWED_W-1:0] add_next;
  logic [ AGE_W-1:0] age_old;
  logic [ AGE_W-1:0] age_new;
  logic              reload_old;
  logic              reload_new;
  logic              due_old;
  logic              due_new;
  logic              late_unowed;
  logic              late_overdue;
  logic              drain_move;

  always_comb begin
    drain_move = slot_jump || (!send_ok && place_change);
    late_drop = ev.stale_drop && !arrival_pipe[1] && (claim_vec == '0);
    owed_add = OWED_W'($countones(owed_vec));
    pay_old = late_drop && (owed_old != '0);
    pay_new = late_drop && (owed_old == '0) && (owed_new != '0);
    pay_add = late_drop && (owed_old == '0) && (owed_new == '0) && (owed_add != '0);
    old_next = owed_old - OWED_W'(pay_old);
    new_next = owed_new - OWED_W'(pay_new);
    add_next = owed_add - OWED_W'(pay_add);
    late_unowed = TRACK_ALL && late_drop && (owed_old == '0) && (owed_new == '0) &&
        (owed_add == '0);

    // Another store event takes the stale count of the cycle: an arrival in its write stage in
    // even cycles, a held cell at its drain check in odd ones
    store_busy = slot_time.odd ? ev.fenced_drop || (held_vec != '0) : write_pipe[1];
    due_old = 32'(age_old) >= (reload_old ? RELOAD_CYCLES : STALE_CYCLES);
    due_new = 32'(age_new) >= (reload_new ? RELOAD_CYCLES : STALE_CYCLES);

    // At a departure the cells owed since the one before become the older group
    late_overdue = ((old_next != '0) && ((due_old && !store_busy) || (leave && !drain_move))) ||
        ((new_next + add_next != '0) && !leave && due_new && !store_busy);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_pipe <= '0;
      write_pipe <= '0;
      send_prev <= 1'b0;
      reload_old <= 1'b0;
      reload_new <= 1'b0;
      owed_old <= '0;
      owed_new <= '0;
      age_old <= '0;
      age_new <= '0;
    end else begin
      arrival_pipe <= {arrival_pipe[0], mid_wr_valid && (first_vec == '0)};
      write_pipe <= {write_pipe[0], mid_wr_valid};
      send_prev <= send_ok;
      if (drain_move) begin
        owed_old <= '0;
        owed_new <= old_next + new_next + add_next;
        age_old <= AGE_W'(1);
        age_new <= AGE_W'(1);
        reload_old <= 1'b0;
        reload_new <= 1'b1;
      end else if (leave) begin
        owed_old <= new_next;
        owed_new <= add_next;
        age_old <= (age_new == '1) ? age_new : age_new + 1'b1;
        age_new <= AGE_W'(1);
        reload_old <= reload_new;
        reload_new <= 1'b0;
      end else begin
        owed_old <= old_next;
        owed_new <= new_next + add_next;
        if (age_old != '1) age_old <= age_old + 1'b1;
        if (age_new != '1) age_new <= age_new + 1'b1;
      end
    end
  end

`ifdef FORMAL
  a_late_owed :
  assert property (@(posedge clk) !rst_n || !late_unowed);
  a_late_in_time :
  assert property (@(posedge clk) !rst_n || !late_overdue);
`else
  a_late_owed :
  assert property (@(posedge clk) disable iff (!rst_n) !late_unowed);
  a_late_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) !late_overdue);
`endif

  // A cell goes out only while the node is in service, since the transmitter sends nothing else
`ifdef FORMAL
  a_in_service :
  assert property (@(posedge clk) !rst_n || !mid_rd_valid || in_service);
`else
  a_in_service :
  assert property (@(posedge clk) disable iff (!rst_n) mid_rd_valid |-> in_service);
`endif

`ifndef FORMAL
  // Checks made, printed at the end so that a run shows the properties were exercised
  int unsigned checks = 0;
  int unsigned late_paid = 0;

  always_ff @(posedge clk) begin
    if (rst_n && ((shown_vec != '0) || (second_vec != '0))) checks <= checks + 1;
    if (rst_n && late_drop) late_paid <= late_paid + 1;
  end

  final $display("SVA %m: %0d checks, %0d late stale drops", checks, late_paid);
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */

`ifndef FORMAL
bind lbs_mid lbs_mid_props #(
    .CFG(CFG)
) u_mid_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .slot_time   (slot_time),
    .ctrl        (ctrl),
    .mid_wr_valid(mid_wr_valid),
    .mid_wr      (mid_wr),
    .mid_rd_valid(mid_rd_valid),
    .mid_rd      (mid_rd),
    .ev          (ev),
    .track_sel   ('0)
);
`endif
