// Gap, lost-cell, lost-packet and purge counts of reassembly, bound to lbs_reasm
// Only some fields of the unit's structs are read
/* verilator lint_off UNUSEDSIGNAL */
module lbs_reasm_props
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter bit TRACK_ALL = 1'b1,
    parameter int unsigned EV_DELAY = 8
) (
    input logic clk,
    input logic rst_n,

    input logic          out_valid,
    input lbs_out_cell_t out_cell,
    input logic          purge_valid,
    input lbs_purge_t    purge,
    input lbs_reasm_ev_t ev,

    input logic [LBS_NODE_W+LBS_CLASS_W-1:0] track_ctx
);

  localparam int unsigned NodeW = $clog2(CFG.nodes);
  localparam int unsigned ClassW = (CFG.classes > 1) ? LBS_CLASS_W : 0;
  localparam int unsigned CtxW = NodeW + ClassW;
  localparam int unsigned Trackers = TRACK_ALL ? CFG.nodes * CFG.classes : 1;

  typedef enum logic [1:0] {
    REF_NO_BASE = 2'd0,
    REF_IDLE    = 2'd1,
    REF_INPKT   = 2'd2,
    REF_HUNT    = 2'd3
  } ref_state_e;

  typedef struct packed {
    logic                  gap;
    logic [LBS_SEQ_W-1:0]  lost_cells;
    logic [LBS_ENDS_W-1:0] lost_pkts;
    logic                  purged;
  } expect_t;

  // Context of the presented cell; class bits past the build's classes are ignored
  logic [CtxW-1:0] cell_ctx;
  logic [     2:0] nends;
  logic            has_tail;

  always_comb begin
    cell_ctx = CtxW'({out_cell.src, out_cell.cls} >> (LBS_CLASS_W - ClassW));
    nends = out_cell.desc.nends;
    has_tail = (nends != '0) && (LBS_BYTE_IDX_W'(out_cell.desc.end_off[2'(nends-3'd1)] + 1'b1) !=
        out_cell.desc.valid_bytes);
  end

  logic [Trackers-1:0] checked_vec;

  for (genvar i = 0; i < Trackers; i++) begin : gen_ctx
    logic [CtxW-1:0] ctx;

    assign ctx = TRACK_ALL ? CtxW'(i) : CtxW'(track_ctx >> (LBS_CLASS_W - ClassW));

    ref_state_e                  state;
    ref_state_e                  state_next;
    logic       [ LBS_SEQ_W-1:0] exp_seq;
    logic       [LBS_ENDS_W-1:0] exp_ends;
    logic                        hit;
    logic                        purge_hit;
    expect_t                     want;
    logic                        gap;
    logic                        hunting;
    logic       [LBS_ENDS_W-1:0] delta;
    logic                        skip;

    always_comb begin
      hit = out_valid && (cell_ctx == ctx);
      purge_hit = purge_valid && (purge.src[NodeW-1:0] == ctx[CtxW-1-:NodeW]);

      gap = (state != REF_NO_BASE) && (out_cell.seq != exp_seq);
      hunting = state == REF_HUNT;
      delta = out_cell.ends - exp_ends;

      // The bytes before the first end are skipped unless they continue the open packet
      skip = !out_cell.desc.starts_pkt && !((state == REF_INPKT) && !gap);

      want = '0;
      want.gap = gap;
      want.lost_cells = gap ? out_cell.seq - exp_seq : '0;
      // A packet that lost bytes counts at its end: lost in the gap, or skipped up to an end here
      want.lost_pkts = gap ? delta : '0;
      case (state)
        REF_NO_BASE: want.purged = !out_cell.desc.starts_pkt && (nends != '0);
        REF_IDLE: want.purged = !out_cell.desc.starts_pkt && (nends != '0);
        REF_INPKT:
        want.purged = gap ? !out_cell.desc.starts_pkt && (nends != '0) : out_cell.desc.starts_pkt;
        default: want.purged = out_cell.desc.starts_pkt ? !gap : (nends != '0);
      endcase

      if (nends != '0) state_next = has_tail ? REF_INPKT : REF_IDLE;
      else state_next = skip ? REF_HUNT : REF_INPKT;
    end

    // Reference state; a purge applies to cells after the one presented with it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state    <= REF_NO_BASE;
        exp_seq  <= '0;
        exp_ends <= '0;
      end else begin
        if (hit) begin
          state    <= state_next;
          exp_seq  <= out_cell.seq + 1'b1;
          exp_ends <= out_cell.ends + LBS_ENDS_W'(nends);
        end
        if (purge_hit) state <= REF_NO_BASE;
      end
    end

    // Expected events, in step with the pipeline
    logic    [EV_DELAY-1:0] due;
    expect_t [EV_DELAY-1:0] due_want;
    logic                   wrong;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        due      <= '0;
        due_want <= '0;
      end else begin
        due      <= {due[EV_DELAY-2:0], hit};
        due_want <= {due_want[EV_DELAY-2:0], want};
      end
    end

    // A double error in the context word sends the context back to no baseline, which the
    // reference does not follow, so the context is no longer checked after one
    logic lost_q;
    logic checked;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) lost_q <= 1'b0;
      else if (due[EV_DELAY-1] && ev.ctx_ded) lost_q <= 1'b1;
    end

    assign checked = due[EV_DELAY-1] && !lost_q && !ev.ctx_ded;

    assign wrong = checked &&
        ((ev.gap != due_want[EV_DELAY-1].gap) ||
         (ev.lost_cells != due_want[EV_DELAY-1].lost_cells) ||
         (ev.lost_pkts != due_want[EV_DELAY-1].lost_pkts) ||
         (ev.purged != due_want[EV_DELAY-1].purged));

`ifdef FORMAL
    a_gap_counts :
    assert property (@(posedge clk) !rst_n || !wrong);
`else
    a_gap_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
        hit && !lost_q |-> ##EV_DELAY lost_q || ev.ctx_ded ||
        ev.gap == $past(
        want.gap, EV_DELAY
    ) && ev.lost_cells == $past(
        want.lost_cells, EV_DELAY
    ) && ev.lost_pkts == $past(
        want.lost_pkts, EV_DELAY
    ) && ev.purged == $past(
        want.purged, EV_DELAY
    ));
`endif

    assign checked_vec[i] = checked;
  end

`ifndef FORMAL
  // Checks made, printed at the end so that a run shows the properties were exercised
  int unsigned checks = 0;

  always_ff @(posedge clk) begin
    if (rst_n && (|checked_vec)) checks <= checks + 1;
  end

  final $display("SVA %m: %0d checks", checks);
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */

`ifndef FORMAL
bind lbs_reasm lbs_reasm_props #(
    .CFG(CFG)
) u_reasm_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .out_valid  (out_valid),
    .out_cell   (out_cell),
    .purge_valid(purge_valid),
    .purge      (purge),
    .ev         (ev),
    .track_ctx  ('0)
);
`endif
