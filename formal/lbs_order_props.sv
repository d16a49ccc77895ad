// Sequence numbers and launch slots of the transmitter, bound to lbs_fab_tx
// Only some fields of the unit's structs are read
/* verilator lint_off UNUSEDSIGNAL */
module lbs_order_props
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter bit TRACK_ALL = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input lbs_ctrl_t   ctrl,
    input lbs_time_t   slot_time,
    input logic        launch_valid,
    input lbs_launch_t launch,
    input logic        init_done,

    input logic                                       flush_skip_valid,
    input logic [     LBS_NODE_W-1:0]                 flush_skip_dst,
    input logic [LBS_MAX_CLASSES-1:0][ LBS_SEQ_W-1:0] flush_skip_cells,
    input logic [LBS_MAX_CLASSES-1:0][LBS_ENDS_W-1:0] flush_skip_ends,
    input logic                                       trunc_skip_valid,
    input logic [    LBS_QUEUE_W-1:0]                 trunc_skip_queue,
    input logic [      LBS_SEQ_W-1:0]                 trunc_skip_cells,
    input logic [     LBS_ENDS_W-1:0]                 trunc_skip_ends,

    input logic [LBS_CELL_W-1:0] fab_tx_data,
    input logic                  fab_tx_valid,
    input logic                  fab_tx_sos,

    // Inside lbs_fab_tx: the numbers given to the launch of the previous cycle
    input logic                            count_valid,
    input logic [     $clog2(CFG.nodes):0] count_idx,
    input logic [LBS_SEQ_W+LBS_ENDS_W-1:0] count,

    input logic [LBS_QUEUE_W-1:0] track_flow
);

  localparam int unsigned N = CFG.nodes;
  localparam int unsigned Classes = CFG.classes;
  localparam int unsigned NodeW = $clog2(N);
  localparam int unsigned IdxW = NodeW + 1;
  // A cell may leave up to L + N - 1 slots after its match slot, later than the launch of the
  // match slot 2N on, which reuses its launch-table entry, so the reference keeps 4N entries
  localparam int unsigned Entries = 4 * N;
  localparam int unsigned RefW = NodeW + 2;
  localparam int unsigned Trackers = TRACK_ALL ? N * Classes : 1;
  localparam int unsigned ClassW = (Classes > 1) ? $clog2(Classes) : 0;

  // Launches that a skip message still finds in flight keep their numbers: those in the cycle of
  // a flush message and the one after it, and those in the cycle of a truncation message.
  localparam int unsigned FlushHold = 2;
  localparam int unsigned TruncHold = 1;

  lbs_hdr_t sent;
  logic     sent_data;

  always_comb begin
    sent = lbs_hdr_t'(fab_tx_data[LBS_HDR_W-1:0]);
    // First-stage cells go out in the even cycle, which the slot-start marker flags
    sent_data = fab_tx_valid && fab_tx_sos && sent.is_data && (sent.src == ctrl.node_id);
  end

  // Slot of the cell on the port and the peer it goes to
  typedef logic [LBS_MSLOT_W-1:0] mslot_t;

  logic   [NodeW-1:0] port_peer;
  mslot_t             port_age;
  logic               stage1_data;
  logic               stage2_data;
  logic               stage1_wrong;
  logic               stage2_wrong;

  always_comb begin
    port_peer = NodeW'(ctrl.node_id) + NodeW'(slot_time.slot);
    port_age = mslot_t'(slot_time.slot) - sent.mslot;
    stage1_data = fab_tx_valid && !slot_time.odd && sent.is_data;
    stage2_data = fab_tx_valid && slot_time.odd && sent.is_data;
    stage1_wrong = stage1_data && ((sent.src != ctrl.node_id) || (32'(sent.dst) >= N) ||
        (port_age < mslot_t'(LBS_L_SLOTS)) || (port_age >= mslot_t'(LBS_L_SLOTS + N)) ||
        (NodeW'(sent.mslot) + port_peer != '0));
    stage2_wrong = stage2_data &&
        ((NodeW'(sent.dst) != port_peer) || (port_age != offset_d(CFG, ctrl.lambda, sent.dst)));
  end

`ifdef FORMAL
  a_stage1_slot :
  assert property (@(posedge clk) !rst_n || !stage1_wrong);
  a_stage2_slot :
  assert property (@(posedge clk) !rst_n || !stage2_wrong);
`else
  a_stage1_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage1_data |-> sent.src == ctrl.node_id && port_age >= mslot_t'(LBS_L_SLOTS) &&
      port_age < mslot_t'(LBS_L_SLOTS + N) && NodeW'(sent.mslot) + port_peer == '0);
  a_stage2_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage2_data |-> NodeW'(sent.dst) == port_peer &&
      port_age == offset_d(
      CFG, ctrl.lambda, sent.dst
  ));
`endif

  logic [Trackers-1:0] sent_vec;

  for (genvar i = 0; i < Trackers; i++) begin : gen_flow
    logic [ LBS_NODE_W-1:0] dst;
    logic [LBS_CLASS_W-1:0] cls;

    if (TRACK_ALL) begin : gen_all
      assign dst = LBS_NODE_W'(i >> ClassW);
      assign cls = LBS_CLASS_W'(i) & LBS_CLASS_W'(Classes - 1);
    end else begin : gen_one
      assign dst = track_flow[LBS_CLASS_W+:LBS_NODE_W];
      assign cls = track_flow[LBS_CLASS_W-1:0] & LBS_CLASS_W'(Classes - 1);
    end

    // Next numbers of the flow, and skips waiting for their first launch
    logic [ LBS_SEQ_W-1:0] next_seq;
    logic [LBS_ENDS_W-1:0] next_ends;
    logic [ LBS_SEQ_W-1:0] held_seq       [FlushHold];
    logic [LBS_ENDS_W-1:0] held_ends      [FlushHold];
    logic [ LBS_SEQ_W-1:0] trunc_held_seq [TruncHold];
    logic [LBS_ENDS_W-1:0] trunc_held_ends[TruncHold];
    logic [ LBS_SEQ_W-1:0] skip_seq;
    logic [LBS_ENDS_W-1:0] skip_ends;
    logic [ LBS_SEQ_W-1:0] flush_seq;
    logic [LBS_ENDS_W-1:0] flush_ends;
    logic [ LBS_SEQ_W-1:0] trunc_seq;
    logic [LBS_ENDS_W-1:0] trunc_ends;
    logic                  mine;

    // Numbers given to the launch of each launch-table entry
    logic [   Entries-1:0] due;
    logic [ LBS_SEQ_W-1:0] due_seq        [  Entries];
    logic [LBS_ENDS_W-1:0] due_ends       [  Entries];
    logic [      RefW-1:0] sent_idx;
    logic                  sent_mine;
    logic                  wrong_numbers;
    logic                  sent_twice;
    logic                  mine_q;
    logic [      RefW-1:0] mine_idx_q;
    logic                  wrong_count;

    always_comb begin
      mine = launch_valid && init_done && (launch.dst == dst) &&
          ((launch.cls & LBS_CLASS_W'(Classes - 1)) == cls);

      flush_seq = '0;
      flush_ends = '0;
      if (flush_skip_valid && (flush_skip_dst == dst)) begin
        flush_seq  = flush_skip_cells[cls];
        flush_ends = flush_skip_ends[cls];
      end
      trunc_seq  = '0;
      trunc_ends = '0;
      if (trunc_skip_valid && (trunc_skip_queue == {dst, cls})) begin
        trunc_seq  = trunc_skip_cells;
        trunc_ends = trunc_skip_ends;
      end

      // Skips that apply to a launch in this cycle
      skip_seq = held_seq[FlushHold-1] + trunc_held_seq[TruncHold-1];
      skip_ends = held_ends[FlushHold-1] + trunc_held_ends[TruncHold-1];

      sent_idx = RefW'(sent.mslot);
      sent_mine = sent_data && (sent.dst == dst) && (sent.cls == cls);
      wrong_numbers = sent_mine && due[sent_idx] &&
          ((sent.seq != due_seq[sent_idx]) || (sent.ends != due_ends[sent_idx]));
      sent_twice = sent_mine && !due[sent_idx];

      // The launch of the previous cycle gets its numbers now
      wrong_count = mine_q && !(count_valid && (count_idx == IdxW'(mine_idx_q)) &&
          (count == {due_seq[mine_idx_q], due_ends[mine_idx_q]}));
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        next_seq        <= '0;
        next_ends       <= '0;
        held_seq        <= '{default: '0};
        held_ends       <= '{default: '0};
        trunc_held_seq  <= '{default: '0};
        trunc_held_ends <= '{default: '0};
        due             <= '0;
        mine_q          <= 1'b0;
        mine_idx_q      <= '0;
      end else begin
        mine_q       <= mine;
        mine_idx_q   <= RefW'(launch.mslot);
        held_seq[0]  <= flush_seq;
        held_ends[0] <= flush_ends;
        for (int h = 1; h < FlushHold; h++) begin
          held_seq[h]  <= held_seq[h-1];
          held_ends[h] <= held_ends[h-1];
        end
        trunc_held_seq[0]  <= trunc_seq;
        trunc_held_ends[0] <= trunc_ends;
        for (int h = 1; h < TruncHold; h++) begin
          trunc_held_seq[h]  <= trunc_held_seq[h-1];
          trunc_held_ends[h] <= trunc_held_ends[h-1];
        end
        next_seq  <= next_seq + skip_seq + LBS_SEQ_W'(mine);
        next_ends <= next_ends + skip_ends + (mine ? LBS_ENDS_W'(launch.nends) : '0);
        if (mine) begin
          due[RefW'(launch.mslot)]      <= 1'b1;
          due_seq[RefW'(launch.mslot)]  <= next_seq + skip_seq;
          due_ends[RefW'(launch.mslot)] <= next_ends + skip_ends;
        end
        if (sent_mine) due[sent_idx] <= 1'b0;
      end
    end

`ifdef FORMAL
    a_count_in_order :
    assert property (@(posedge clk) !rst_n || !wrong_count);
    a_seq_in_order :
    assert property (@(posedge clk) !rst_n || !wrong_numbers);
    a_sent_once :
    assert property (@(posedge clk) !rst_n || !sent_twice);
`else
    a_count_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) mine |=> count_valid && count_idx == $past(
        IdxW'(launch.mslot)
    ) && count == {$past(
        next_seq + skip_seq
    ), $past(
        next_ends + skip_ends
    )});
    a_seq_in_order :
    assert property (@(posedge clk) disable iff (!rst_n) !wrong_numbers);
    a_sent_once :
    assert property (@(posedge clk) disable iff (!rst_n) sent_mine |-> due[sent_idx]);
`endif

    assign sent_vec[i] = sent_mine;
  end

`ifndef FORMAL
  // Checks made, printed at the end so that a run shows the properties were exercised
  int unsigned checks = 0;

  always_ff @(posedge clk) begin
    if (rst_n && (|sent_vec || stage1_data || stage2_data)) checks <= checks + 1;
  end

  final $display("SVA %m: %0d checks", checks);
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */

`ifndef FORMAL
bind lbs_fab_tx lbs_order_props #(
    .CFG(CFG)
) u_order_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctrl            (ctrl),
    .slot_time       (slot_time),
    .launch_valid    (launch_valid),
    .launch          (launch),
    .init_done       (init_done),
    .flush_skip_valid(flush_skip_valid),
    .flush_skip_dst  (flush_skip_dst),
    .flush_skip_cells(flush_skip_cells),
    .flush_skip_ends (flush_skip_ends),
    .trunc_skip_valid(trunc_skip_valid),
    .trunc_skip_queue(trunc_skip_queue),
    .trunc_skip_cells(trunc_skip_cells),
    .trunc_skip_ends (trunc_skip_ends),
    .fab_tx_data     (fab_tx_data),
    .fab_tx_valid    (fab_tx_valid),
    .fab_tx_sos      (fab_tx_sos),
    .count_valid     (count_valid),
    .count_idx       (count_idx),
    .count           (count),
    .track_flow      ('0)
);
`endif
