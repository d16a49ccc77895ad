// Proof harness of two CIOQ schedulers fed the same inputs: the time base, the steps, the capture
// inputs and the received blocks are free in every cycle, and both copies take the same values
module lbs_cioq_copies_formal
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_N4,
    localparam int unsigned N = CFG.nodes
) (
    input logic clk,

    input lbs_time_t                                          slot_time,
    input logic           [   LBS_NODE_W-1:0]                 node_id,
    input logic                                               cioq_on,
    input logic           [LBS_MAX_NODES-1:0][LBS_CELL_CNT_W-1:0] dst_cells,
    input logic           [LBS_MAX_NODES-1:0]                 dst_down,
    input logic                                               step_valid,
    input lbs_cioq_step_t                                     step,
    input logic                                               rx_valid,
    input lbs_cioq_rx_t                                       rx
);

  localparam int unsigned COPIES = 2;

  // Reset in the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic                                                  pick_valid     [COPIES];
  lbs_cioq_pick_t                                        pick           [COPIES];
  lbs_cioq_tx_t                                          tx_block       [COPIES];
  logic                                                  voter          [COPIES];
  logic                                                  holding        [COPIES];
  lbs_cioq_ev_t                                          ev             [COPIES];
  logic                                                  obs_valid      [COPIES];
  logic           [   LBS_SLOT_W-1:0]                    obs_mslot      [COPIES];
  logic           [LBS_MAX_NODES-1:0][LBS_MAX_NODES-1:0] obs_req        [COPIES];
  logic           [LBS_MAX_NODES-1:0]                    obs_grant_valid[COPIES];
  logic           [LBS_MAX_NODES-1:0][   LBS_NODE_W-1:0] obs_grant_out  [COPIES];

  for (genvar c = 0; c < COPIES; c++) begin : gen_copy
    lbs_cioq_sched #(
        .CFG(CFG)
    ) u_sched (
        .clk            (clk),
        .rst_n          (rst_n),
        .slot_time      (slot_time),
        .node_id        (node_id),
        .cioq_on        (cioq_on),
        .dst_cells      (dst_cells),
        .dst_down       (dst_down),
        .step_valid     (step_valid),
        .step           (step),
        .pick_valid     (pick_valid[c]),
        .pick           (pick[c]),
        .rx_valid       (rx_valid),
        .rx             (rx),
        .tx_block       (tx_block[c]),
        .voter          (voter[c]),
        .holding        (holding[c]),
        .ev             (ev[c]),
        .obs_valid      (obs_valid[c]),
        .obs_mslot      (obs_mslot[c]),
        .obs_req        (obs_req[c]),
        .obs_grant_valid(obs_grant_valid[c]),
        .obs_grant_out  (obs_grant_out[c])
    );
  end

  // The matching of every slot, this node's pick, its block and its voter state
  logic same_matching;
  logic same_pick;
  logic same_block;
  logic same_state;

  assign same_matching = (obs_valid[0] == obs_valid[1]) && (!obs_valid[0] ||
      ((obs_mslot[0] == obs_mslot[1]) && (obs_req[0] == obs_req[1]) &&
       (obs_grant_valid[0] == obs_grant_valid[1]) && (obs_grant_out[0] == obs_grant_out[1])));
  assign same_pick = (pick_valid[0] == pick_valid[1]) && (!pick_valid[0] || (pick[0] == pick[1]));
  assign same_block = tx_block[0] == tx_block[1];
  assign same_state = (voter[0] == voter[1]) && (holding[0] == holding[1]) && (ev[0] == ev[1]);

  a_same_matching :
  assert property (@(posedge clk) !rst_n || same_matching);
  a_same_pick :
  assert property (@(posedge clk) !rst_n || same_pick);
  a_same_block :
  assert property (@(posedge clk) !rst_n || same_block);
  a_same_state :
  assert property (@(posedge clk) !rst_n || same_state);

  // Every register of the two copies. The proof is by induction over this equality, so a
  // register left out here can only make it fail, never pass.
`define LBS_SAME(path) (gen_copy[0].u_sched.path == gen_copy[1].u_sched.path)

  logic same_sched;
  logic same_agree;
  logic same_counts;
  logic same_arbiter;
  logic same_rings;

  assign same_sched = `LBS_SAME(ahead_diagonal) &&
      `LBS_SAME(apply_hits_q) &&
      `LBS_SAME(capture_parity) &&
      `LBS_SAME(capture_q) &&
      `LBS_SAME(capture_round) &&
      `LBS_SAME(capture_slice) &&
      `LBS_SAME(capture_vote_index) &&
      `LBS_SAME(col_allow_rotated) &&
      `LBS_SAME(count_clear) &&
      `LBS_SAME(count_differs) &&
      `LBS_SAME(count_index) &&
      `LBS_SAME(diagonal) &&
      `LBS_SAME(expect_odd) &&
      `LBS_SAME(expect_rx_slot) &&
      `LBS_SAME(expect_slot) &&
      `LBS_SAME(fold_rows) &&
      `LBS_SAME(fold_slices) &&
      `LBS_SAME(ge1_rotated) &&
      `LBS_SAME(ge2_rotated) &&
      `LBS_SAME(list_index) &&
      `LBS_SAME(match_mslot) &&
      `LBS_SAME(match_ok) &&
      `LBS_SAME(match_step) &&
      `LBS_SAME(obs_granted_q) &&
      `LBS_SAME(obs_live_q) &&
      `LBS_SAME(obs_mslot_q) &&
      `LBS_SAME(obs_out_q) &&
      `LBS_SAME(obs_req_early) &&
      `LBS_SAME(obs_req_q) &&
      `LBS_SAME(obs_valid_q) &&
      `LBS_SAME(odd_tick_q) &&
      `LBS_SAME(own_parity) &&
      `LBS_SAME(own_rows) &&
      `LBS_SAME(own_slices) &&
      `LBS_SAME(pick_q) &&
      `LBS_SAME(pick_valid_q) &&
      `LBS_SAME(row_allow) &&
      `LBS_SAME(run_ok) &&
      `LBS_SAME(run_q) &&
      `LBS_SAME(rx_count_q) &&
      `LBS_SAME(rx_missed_q) &&
      `LBS_SAME(rx_q_valid) &&
      `LBS_SAME(rx_src_q) &&
      `LBS_SAME(rx_voter_q) &&
      `LBS_SAME(self_id) &&
      `LBS_SAME(sig_state) &&
      `LBS_SAME(slot_q) &&
      `LBS_SAME(start_hits_q) &&
      `LBS_SAME(tick_q) &&
      `LBS_SAME(time_seen) &&
      `LBS_SAME(tx_q);
  assign same_agree = `LBS_SAME(u_agree.close_index) &&
      `LBS_SAME(u_agree.close_q) &&
      `LBS_SAME(u_agree.d_applied) &&
      `LBS_SAME(u_agree.d_differ) &&
      `LBS_SAME(u_agree.d_heard) &&
      `LBS_SAME(u_agree.d_held) &&
      `LBS_SAME(u_agree.d_opened) &&
      `LBS_SAME(u_agree.d_round) &&
      `LBS_SAME(u_agree.d_slice) &&
      `LBS_SAME(u_agree.d_valid) &&
      `LBS_SAME(u_agree.d_vetoed) &&
      `LBS_SAME(u_agree.decide_q) &&
      `LBS_SAME(u_agree.decide_round) &&
      `LBS_SAME(u_agree.ev) &&
      `LBS_SAME(u_agree.found_differ) &&
      `LBS_SAME(u_agree.found_held) &&
      `LBS_SAME(u_agree.found_in_step) &&
      `LBS_SAME(u_agree.found_valid) &&
      `LBS_SAME(u_agree.held_rounds) &&
      `LBS_SAME(u_agree.holding) &&
      `LBS_SAME(u_agree.open_q) &&
      `LBS_SAME(u_agree.open_round) &&
      `LBS_SAME(u_agree.rec_any_all) &&
      `LBS_SAME(u_agree.rec_any_veto) &&
      `LBS_SAME(u_agree.rec_differs) &&
      `LBS_SAME(u_agree.rec_excl) &&
      `LBS_SAME(u_agree.rec_full) &&
      `LBS_SAME(u_agree.rec_opened) &&
      `LBS_SAME(u_agree.rec_received) &&
      `LBS_SAME(u_agree.rec_voter) &&
      `LBS_SAME(u_agree.rec_voter_all) &&
      `LBS_SAME(u_agree.rec_voter_heard) &&
      `LBS_SAME(u_agree.rec_voter_veto) &&
      `LBS_SAME(u_agree.round_excl) &&
      `LBS_SAME(u_agree.sel_any_all) &&
      `LBS_SAME(u_agree.sel_any_veto) &&
      `LBS_SAME(u_agree.sel_differs) &&
      `LBS_SAME(u_agree.sel_excl) &&
      `LBS_SAME(u_agree.sel_full) &&
      `LBS_SAME(u_agree.sel_heard) &&
      `LBS_SAME(u_agree.sel_missing) &&
      `LBS_SAME(u_agree.sel_opened) &&
      `LBS_SAME(u_agree.sel_own_voter) &&
      `LBS_SAME(u_agree.sel_received) &&
      `LBS_SAME(u_agree.sel_round) &&
      `LBS_SAME(u_agree.sel_slice) &&
      `LBS_SAME(u_agree.sel_valid) &&
      `LBS_SAME(u_agree.sel_voter) &&
      `LBS_SAME(u_agree.sel_voter_all) &&
      `LBS_SAME(u_agree.sel_voter_veto) &&
      `LBS_SAME(u_agree.settle_q) &&
      `LBS_SAME(u_agree.state) &&
      `LBS_SAME(u_agree.v_applied) &&
      `LBS_SAME(u_agree.v_differ) &&
      `LBS_SAME(u_agree.v_held) &&
      `LBS_SAME(u_agree.v_opened) &&
      `LBS_SAME(u_agree.v_peers) &&
      `LBS_SAME(u_agree.v_round) &&
      `LBS_SAME(u_agree.v_slice) &&
      `LBS_SAME(u_agree.v_valid) &&
      `LBS_SAME(u_agree.v_vetoed) &&
      `LBS_SAME(u_agree.voter) &&
      `LBS_SAME(u_agree.voter_round);
  assign same_counts = `LBS_SAME(u_counts.applied_one) &&
      `LBS_SAME(u_counts.applied_two) &&
      `LBS_SAME(u_counts.armed) &&
      `LBS_SAME(u_counts.captured_q) &&
      `LBS_SAME(u_counts.count_q) &&
      `LBS_SAME(u_counts.ge1) &&
      `LBS_SAME(u_counts.ge2) &&
      `LBS_SAME(u_counts.granted_q) &&
      `LBS_SAME(u_counts.open);
  assign same_arbiter = `LBS_SAME(u_arb.grant) &&
      `LBS_SAME(u_arb.grant_rotated) &&
      `LBS_SAME(u_arb.grant_valid) &&
      `LBS_SAME(u_arb.half_col_free) &&
      `LBS_SAME(u_arb.half_diagonal) &&
      `LBS_SAME(u_arb.half_grant) &&
      `LBS_SAME(u_arb.half_req) &&
      `LBS_SAME(u_arb.half_row_free) &&
      `LBS_SAME(u_arb.half_valid);
  assign same_rings = `LBS_SAME(u_tx_round.gen_residue.sum_q) &&
      `LBS_SAME(u_rx_round.gen_residue.sum_q) &&
      `LBS_SAME(own_counts[0]) && `LBS_SAME(own_counts[1]) &&
      `LBS_SAME(sig_ring[0]) && `LBS_SAME(sig_ring[1]) && `LBS_SAME(sig_ring[2]) &&
      `LBS_SAME(sig_ring[3]) && `LBS_SAME(sig_ring[4]) && `LBS_SAME(sig_ring[5]) &&
      `LBS_SAME(sig_ring[6]) && `LBS_SAME(sig_ring[7]);

`undef LBS_SAME

  a_same_registers :
  assert property (@(posedge clk) !rst_n ||
      (same_sched && same_agree && same_counts && same_arbiter && same_rings));

  // A matching and a pick compared
  c_matching :
  cover property (@(posedge clk) rst_n && obs_valid[0] && pick_valid[0]);

endmodule
