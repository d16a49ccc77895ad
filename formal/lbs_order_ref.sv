// End-to-end reference of one flow: launches at the source in match order, arrivals at the output
module lbs_order_ref
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_N4_MIN,
    parameter int unsigned REF_DEPTH = 32,
    parameter int unsigned EV_DELAY = 8
) (
    input logic clk,
    input logic rst_n,

    input logic [LBS_SLOT_W-1:0] slot,
    input logic                  odd,
    input logic [LBS_NODE_W-1:0] flow_dst,

    input logic        launch_valid,
    input lbs_launch_t launch,

    input logic                  skip_valid,
    input logic [ LBS_SEQ_W-1:0] skip_cells,
    input logic [LBS_ENDS_W-1:0] skip_ends,

    input logic          arrive,
    input lbs_out_cell_t arrive_cell,
    input lbs_reasm_ev_t reasm_ev
);

  localparam int unsigned REF_W = $clog2(REF_DEPTH);
  localparam int unsigned SKIP_HOLD = 2;

  typedef logic [LBS_MSLOT_W-1:0] mslot_t;

  // Numbers the flow's next launch gets. A skip applies to launches from two cycles after its
  // message, because cells dequeued before the flush are still being launched until then.
  logic [LBS_SEQ_W-1:0] next_seq;
  logic [LBS_ENDS_W-1:0] next_ends;
  logic [SKIP_HOLD-1:0] skip_pipe;
  logic [LBS_SEQ_W-1:0] skip_cells_pipe[SKIP_HOLD];
  logic [LBS_ENDS_W-1:0] skip_ends_pipe[SKIP_HOLD];
  logic [LBS_SEQ_W-1:0] launch_seq;
  logic [LBS_ENDS_W-1:0] launch_ends;
  logic mine;

  always_comb begin
    mine        = launch_valid && (launch.dst == flow_dst);
    launch_seq  = next_seq;
    launch_ends = next_ends;
    if (skip_pipe[SKIP_HOLD-1]) begin
      launch_seq  = launch_seq + skip_cells_pipe[SKIP_HOLD-1];
      launch_ends = launch_ends + skip_ends_pipe[SKIP_HOLD-1];
    end
  end

  // Launches not yet arrived, oldest first
  logic   [       REF_W:0] launched_q;
  logic   [       REF_W:0] arrived_q;
  mslot_t                  ref_mslot  [REF_DEPTH];
  logic   [ LBS_SEQ_W-1:0] ref_seq    [REF_DEPTH];
  logic   [LBS_ENDS_W-1:0] ref_ends   [REF_DEPTH];
  logic                    skipped    [REF_DEPTH];
  logic   [     REF_W-1:0] head;
  logic                    pending;
  mslot_t                  due_slot;
  logic                    late;
  mslot_t                  overdue;
  logic                    wrong_cell;
  logic                    checked_q;
  logic                    skipped_q;
  logic   [ LBS_SEQ_W-1:0] last_seq_q;

  always_comb begin
    head = arrived_q[REF_W-1:0];
    pending = launched_q != arrived_q;
    due_slot = ref_mslot[head] + offset_d(CFG, 4'd1, flow_dst);
    // Reassembly takes the cell five cycles after the even cycle of its drain slot
    overdue = mslot_t'(slot) - due_slot - mslot_t'(3);
    late = pending && !odd && !overdue[LBS_MSLOT_W-1];
    wrong_cell = arrive && (!pending || (mslot_t'(arrive_cell.mslot) != ref_mslot[head]) ||
                            (arrive_cell.seq != ref_seq[head]) ||
                            (arrive_cell.ends != ref_ends[head]));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq   <= '0;
      next_ends  <= '0;
      skip_pipe  <= '0;
      launched_q <= '0;
      arrived_q  <= '0;
      checked_q  <= 1'b0;
      skipped_q  <= 1'b0;
      last_seq_q <= '0;
    end else begin
      skip_pipe <= {skip_pipe[SKIP_HOLD-2:0], skip_valid};
      skip_cells_pipe[0] <= skip_cells;
      skip_ends_pipe[0] <= skip_ends;
      for (int k = 1; k < SKIP_HOLD; k++) begin
        skip_cells_pipe[k] <= skip_cells_pipe[k-1];
        skip_ends_pipe[k]  <= skip_ends_pipe[k-1];
      end
      next_seq  <= launch_seq + LBS_SEQ_W'(mine);
      next_ends <= launch_ends + (mine ? LBS_ENDS_W'(launch.nends) : '0);
      if (mine) begin
        ref_mslot[launched_q[REF_W-1:0]] <= mslot_t'(launch.mslot);
        ref_seq[launched_q[REF_W-1:0]] <= launch_seq;
        ref_ends[launched_q[REF_W-1:0]] <= launch_ends;
        launched_q <= launched_q + 1'b1;
      end
      if (arrive) begin
        arrived_q  <= arrived_q + 1'b1;
        checked_q  <= 1'b1;
        skipped_q  <= arrived_q != '0 && arrive_cell.seq != last_seq_q + 1'b1;
        last_seq_q <= arrive_cell.seq;
      end
    end
  end

  // What reassembly must report for the cell: a gap exactly when numbers were skipped
  logic [EV_DELAY-1:0] due;
  logic [EV_DELAY-1:0] due_gap;
  logic [LBS_SEQ_W-1:0] due_lost[EV_DELAY];
  logic wrong_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due     <= '0;
      due_gap <= '0;
    end else begin
      due <= {due[EV_DELAY-2:0], arrive};
      due_gap <= {due_gap[EV_DELAY-2:0], arrived_q != '0 && arrive_cell.seq != last_seq_q + 1'b1};
      due_lost[0] <= arrive_cell.seq - last_seq_q - 1'b1;
      for (int k = 1; k < EV_DELAY; k++) due_lost[k] <= due_lost[k-1];
    end
  end

  assign wrong_gap = due[EV_DELAY-1] && ((reasm_ev.gap != due_gap[EV_DELAY-1]) ||
      (due_gap[EV_DELAY-1] && (reasm_ev.lost_cells != due_lost[EV_DELAY-1])));

  a_arrival_order :
  assert property (@(posedge clk) !rst_n || !wrong_cell);
  a_arrival_in_time :
  assert property (@(posedge clk) !rst_n || !late);
  a_gap_only_skipped :
  assert property (@(posedge clk) !rst_n || !wrong_gap);
  a_ref_room :
  assert property (@(posedge clk) !rst_n || !mine || (launched_q - arrived_q) < REF_DEPTH);

endmodule
