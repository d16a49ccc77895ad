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

  // Pipeline constants of the specification, written out here rather than taken from the package
  localparam int unsigned L_SLOTS = 6;
  localparam int unsigned M_SLOTS = 1;
  localparam int unsigned H_BASE = L_SLOTS + N - 1 + M_SLOTS;

  typedef logic [LBS_SLOT_W-1:0] slot_t;

  // Delivery offset D(k) = H + ((k - H) mod N), with H = L + N - 1 + lambda + M
  function automatic slot_t drain_offset(logic [NODE_BITS-1:0] out,
                                         logic [LBS_LAMBDA_W-1:0] lambda);
    slot_t h;
    h = slot_t'(H_BASE) + slot_t'(lambda);
    return h + slot_t'(NODE_BITS'(out - NODE_BITS'(h)));
  endfunction

  // Slot count steps, so that a tracker can drop a cell whose drain slot the count jumped over
  slot_t slot_prev;
  logic  odd_prev;
  logic  slot_jump;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_prev <= '0;
      odd_prev  <= 1'b0;
    end else begin
      slot_prev <= slot_time.slot;
      odd_prev  <= slot_time.odd;
    end
  end

  assign slot_jump = slot_time.odd ? (slot_time.slot != slot_prev) || odd_prev :
      (slot_time.slot != slot_prev + 1'b1) || !odd_prev;

  // Output of the cell due out in this even cycle, and the bank of its match slot
  logic                 in_service;
  logic [NODE_BITS-1:0] drain_out;
  logic                 drain_bank;
  logic [  ENTRY_W-1:0] drain_low;

  always_comb begin
    in_service = slot_time.node_state == LBS_NODE_IN_SERVICE;
    drain_out  = ctrl.node_id[NODE_BITS-1:0] + slot_time.slot[NODE_BITS-1:0];
    drain_low  = ENTRY_W'(slot_time.slot - drain_offset(drain_out, ctrl.lambda));
    drain_bank = drain_low[NODE_BITS];
  end

  logic [TRACKERS-1:0] delivered_vec;

  for (genvar i = 0; i < TRACKERS; i++) begin : gen_track
    logic  [  ENTRY_W-1:0] entry;
    logic  [NODE_BITS-1:0] out;
    logic                  bank;
    slot_t                 offset;

    assign entry  = TRACK_ALL ? ENTRY_W'(i) : track_sel[ENTRY_W-1:0];
    assign out    = entry[NODE_BITS-1:0];
    assign bank   = entry[NODE_BITS];
    assign offset = drain_offset(out, ctrl.lambda);

    // Tracker state: the first cell's match slot tag, its word and the slots left to its drain
    logic                   busy;
    logic                   drained;
    logic [LBS_MSLOT_W-1:0] tag_q;
    logic [     LEFT_W-1:0] left_q;
    logic [ LBS_CELL_W-1:0] word_q;
    logic [            1:0] first_pipe;
    logic [            1:0] service_pipe;
    logic [            1:0] later_pipe;
    logic [            1:0] outcomes;
    logic                   write_drop;
    logic                   seen_q;
    logic [LBS_MSLOT_W-1:0] seen_tag_q;

    // The entry as seen in this cycle, a first arrival included
    logic                   hit;
    logic                   first;
    logic                   later;
    logic                   live;
    logic [LBS_MSLOT_W-1:0] tag;
    logic [     LEFT_W-1:0] left;
    logic [ LBS_CELL_W-1:0] word;
    logic                   at_check;
    logic                   at_drain;
    logic                   delivered;
    logic                   spurious;
    logic                   write_event;
    logic                   check_event;
    logic                   first_conflict;
    logic [            1:0] outcome_now;
    logic                   retire;
    logic                   abandon;

    always_comb begin
      hit = mid_wr_valid && (mid_wr.dst == LBS_NODE_W'(out)) && (mid_wr.mslot[NODE_BITS] == bank);
      first = hit && !busy && !slot_jump;
      later = hit && busy && !slot_jump && (mid_wr.mslot[LBS_MSLOT_W-1:0] == tag_q);
      live = busy || first;
      tag = busy ? tag_q : mid_wr.mslot[LBS_MSLOT_W-1:0];
      left = busy ? left_q : LEFT_W'(mid_wr.mslot + offset - slot_time.slot);
      word = busy ? word_q : mid_wr.word;

      // Drain check in the odd cycle of the slot before the drain slot, drain in its even cycle
      at_check = live && !drained && !slot_jump && slot_time.odd && (left == LEFT_W'(1));
      at_drain = live && !drained && !slot_jump && !slot_time.odd && (left == '0);
      delivered = at_drain && mid_rd_valid && in_service;

      // A cell leaving toward this entry's output and bank with no arrival behind it
      spurious = mid_rd_valid && in_service && !slot_time.odd && (drain_out == out) &&
          (drain_bank == bank) && !at_drain;

      // In even cycles the conflict, fenced and stale events belong to the write stage of the
      // arrival two cycles earlier, and in odd cycles to the drain check. A drop at the drain
      // check is the tracked cell's only if that cell was stored, that is, if it arrived two or
      // more slots before its drain slot and its write stage dropped nothing.
      write_event = first_pipe[1] && (ev.conflict || ev.fenced_drop || ev.stale_drop);
      check_event = at_check && (first_pipe == '0) && !write_drop &&
          (ev.fenced_drop || ev.stale_drop);
      outcome_now = 2'(write_event) + 2'(check_event) + 2'(at_drain && (mid_rd_valid || ev.ded));

      // A first arrival in service is a conflict only with an earlier cell of its match slot
      first_conflict = first_pipe[1] && service_pipe[1] && ev.conflict &&
          !(seen_q && (seen_tag_q == tag_q));

      retire = busy && drained && (first_pipe == '0);
      abandon = busy && slot_jump;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy         <= 1'b0;
        drained      <= 1'b0;
        tag_q        <= '0;
        left_q       <= '0;
        first_pipe   <= '0;
        later_pipe   <= '0;
        service_pipe <= '0;
        outcomes     <= '0;
        write_drop   <= 1'b0;
      end else begin
        first_pipe   <= {first_pipe[0], first};
        later_pipe   <= {later_pipe[0], later};
        service_pipe <= {service_pipe[0], in_service};
        if (retire || abandon) begin
          busy       <= 1'b0;
          drained    <= 1'b0;
          outcomes   <= '0;
          write_drop <= 1'b0;
        end else if (live) begin
          busy     <= 1'b1;
          tag_q    <= tag;
          left_q   <= slot_time.odd ? left - 1'b1 : left;
          outcomes <= outcomes + outcome_now;
          if (at_drain) drained <= 1'b1;
          if (write_event) write_drop <= 1'b1;
        end
      end
    end

    // Match slot tag of the arrival before the tracked one, for the conflict check
    logic                   seen_next;
    logic [LBS_MSLOT_W-1:0] seen_tag_next;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seen_q        <= 1'b0;
        seen_tag_q    <= '0;
        seen_next     <= 1'b0;
        seen_tag_next <= '0;
      end else if (hit) begin
        seen_q        <= seen_next;
        seen_tag_q    <= seen_tag_next;
        seen_next     <= 1'b1;
        seen_tag_next <= mid_wr.mslot[LBS_MSLOT_W-1:0];
      end
    end

    always_ff @(posedge clk) begin
      if (first) word_q <= mid_wr.word;
    end

`ifdef FORMAL
    a_no_overwrite :
    assert property (@(posedge clk) !rst_n || !delivered || (mid_rd.word == word));
    a_second_counted :
    assert property (@(posedge clk) !rst_n || !later_pipe[1] || ev.conflict);
    a_one_outcome :
    assert property (@(posedge clk) !rst_n || (3'(outcomes) + 3'(outcome_now) <= 3'd1));
    a_accounted :
    assert property (@(posedge clk) !rst_n || !retire || (outcomes == 2'd1));
    a_no_spurious :
    assert property (@(posedge clk) !rst_n || !spurious);
    a_first_no_conflict :
    assert property (@(posedge clk) !rst_n || !first_conflict);
`else
    a_no_overwrite :
    assert property (@(posedge clk) disable iff (!rst_n) delivered |-> mid_rd.word == word);
    a_second_counted :
    assert property (@(posedge clk) disable iff (!rst_n) later |-> ##2 ev.conflict);
    a_one_outcome :
    assert property (@(posedge clk) disable iff (!rst_n) 3'(outcomes) + 3'(outcome_now) <= 3'd1);
    a_accounted :
    assert property (@(posedge clk) disable iff (!rst_n) retire |-> outcomes == 2'd1);
    a_no_spurious :
    assert property (@(posedge clk) disable iff (!rst_n) !spurious);
    a_first_no_conflict :
    assert property (@(posedge clk) disable iff (!rst_n) !first_conflict);
`endif

    assign delivered_vec[i] = delivered || later;
  end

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

  always_ff @(posedge clk) begin
    if (rst_n && (|delivered_vec)) checks <= checks + 1;
  end

  final $display("SVA %m: %0d checks", checks);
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
