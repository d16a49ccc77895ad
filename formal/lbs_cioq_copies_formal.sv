// Proof harness of two CIOQ schedulers fed the same free inputs in every cycle
module lbs_cioq_copies_formal
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_N4,
    localparam int unsigned N = CFG.nodes
) (
    input logic clk,

    input lbs_time_t                                              slot_time,
    input logic           [   LBS_NODE_W-1:0]                     node_id,
    input logic                                                   cioq_on,
    input logic           [LBS_MAX_NODES-1:0][LBS_CELL_CNT_W-1:0] dst_cells,
    input logic           [LBS_MAX_NODES-1:0]                     dst_down,
    input logic                                                   step_valid,
    input lbs_cioq_step_t                                         step,
    input logic                                                   rx_valid,
    input lbs_cioq_rx_t                                           rx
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
  logic same_sched;
  logic same_agree;
  logic same_counts;
  logic same_arbiter;
  logic same_rings;

  assign same_sched =
      (gen_copy[0].u_sched.ahead_diagonal == gen_copy[1].u_sched.ahead_diagonal) &&
      (gen_copy[0].u_sched.apply_hits_q == gen_copy[1].u_sched.apply_hits_q) &&
      (gen_copy[0].u_sched.capture_parity == gen_copy[1].u_sched.capture_parity) &&
      (gen_copy[0].u_sched.capture_q == gen_copy[1].u_sched.capture_q) &&
      (gen_copy[0].u_sched.capture_round == gen_copy[1].u_sched.capture_round) &&
      (gen_copy[0].u_sched.capture_slice == gen_copy[1].u_sched.capture_slice) &&
      (gen_copy[0].u_sched.capture_vote_index == gen_copy[1].u_sched.capture_vote_index) &&
      (gen_copy[0].u_sched.col_allow_rotated == gen_copy[1].u_sched.col_allow_rotated) &&
      (gen_copy[0].u_sched.count_clear == gen_copy[1].u_sched.count_clear) &&
      (gen_copy[0].u_sched.count_differs == gen_copy[1].u_sched.count_differs) &&
      (gen_copy[0].u_sched.count_index == gen_copy[1].u_sched.count_index) &&
      (gen_copy[0].u_sched.diagonal == gen_copy[1].u_sched.diagonal) &&
      (gen_copy[0].u_sched.expect_odd == gen_copy[1].u_sched.expect_odd) &&
      (gen_copy[0].u_sched.expect_rx_slot == gen_copy[1].u_sched.expect_rx_slot) &&
      (gen_copy[0].u_sched.expect_slot == gen_copy[1].u_sched.expect_slot) &&
      (gen_copy[0].u_sched.fold_rows == gen_copy[1].u_sched.fold_rows) &&
      (gen_copy[0].u_sched.fold_slices == gen_copy[1].u_sched.fold_slices) &&
      (gen_copy[0].u_sched.ge1_rotated == gen_copy[1].u_sched.ge1_rotated) &&
      (gen_copy[0].u_sched.ge2_rotated == gen_copy[1].u_sched.ge2_rotated) &&
      (gen_copy[0].u_sched.list_index == gen_copy[1].u_sched.list_index) &&
      (gen_copy[0].u_sched.match_mslot == gen_copy[1].u_sched.match_mslot) &&
      (gen_copy[0].u_sched.match_ok == gen_copy[1].u_sched.match_ok) &&
      (gen_copy[0].u_sched.match_step == gen_copy[1].u_sched.match_step) &&
      (gen_copy[0].u_sched.obs_granted_q == gen_copy[1].u_sched.obs_granted_q) &&
      (gen_copy[0].u_sched.obs_live_q == gen_copy[1].u_sched.obs_live_q) &&
      (gen_copy[0].u_sched.obs_mslot_q == gen_copy[1].u_sched.obs_mslot_q) &&
      (gen_copy[0].u_sched.obs_out_q == gen_copy[1].u_sched.obs_out_q) &&
      (gen_copy[0].u_sched.obs_req_early == gen_copy[1].u_sched.obs_req_early) &&
      (gen_copy[0].u_sched.obs_req_q == gen_copy[1].u_sched.obs_req_q) &&
      (gen_copy[0].u_sched.obs_valid_q == gen_copy[1].u_sched.obs_valid_q) &&
      (gen_copy[0].u_sched.odd_tick_q == gen_copy[1].u_sched.odd_tick_q) &&
      (gen_copy[0].u_sched.own_parity == gen_copy[1].u_sched.own_parity) &&
      (gen_copy[0].u_sched.own_rows == gen_copy[1].u_sched.own_rows) &&
      (gen_copy[0].u_sched.own_slices == gen_copy[1].u_sched.own_slices) &&
      (gen_copy[0].u_sched.parts_fresh == gen_copy[1].u_sched.parts_fresh) &&
      (gen_copy[0].u_sched.parts_q == gen_copy[1].u_sched.parts_q) &&
      (gen_copy[0].u_sched.pick_q == gen_copy[1].u_sched.pick_q) &&
      (gen_copy[0].u_sched.pick_valid_q == gen_copy[1].u_sched.pick_valid_q) &&
      (gen_copy[0].u_sched.row_allow == gen_copy[1].u_sched.row_allow) &&
      (gen_copy[0].u_sched.run_ok == gen_copy[1].u_sched.run_ok) &&
      (gen_copy[0].u_sched.run_q == gen_copy[1].u_sched.run_q) &&
      (gen_copy[0].u_sched.rx_count_q == gen_copy[1].u_sched.rx_count_q) &&
      (gen_copy[0].u_sched.rx_missed_q == gen_copy[1].u_sched.rx_missed_q) &&
      (gen_copy[0].u_sched.rx_q_valid == gen_copy[1].u_sched.rx_q_valid) &&
      (gen_copy[0].u_sched.rx_src_q == gen_copy[1].u_sched.rx_src_q) &&
      (gen_copy[0].u_sched.rx_voter_q == gen_copy[1].u_sched.rx_voter_q) &&
      (gen_copy[0].u_sched.self_id == gen_copy[1].u_sched.self_id) &&
      (gen_copy[0].u_sched.sig_state == gen_copy[1].u_sched.sig_state) &&
      (gen_copy[0].u_sched.start_hits_q == gen_copy[1].u_sched.start_hits_q) &&
      (gen_copy[0].u_sched.tick_q == gen_copy[1].u_sched.tick_q) &&
      (gen_copy[0].u_sched.time_seen == gen_copy[1].u_sched.time_seen) &&
      (gen_copy[0].u_sched.time_ok_q == gen_copy[1].u_sched.time_ok_q) &&
      (gen_copy[0].u_sched.tx_count_round == gen_copy[1].u_sched.tx_count_round) &&
      (gen_copy[0].u_sched.tx_list_round == gen_copy[1].u_sched.tx_list_round) &&
      (gen_copy[0].u_sched.tx_q == gen_copy[1].u_sched.tx_q);
  assign same_agree =
      (gen_copy[0].u_sched.u_agree.close_index == gen_copy[1].u_sched.u_agree.close_index) &&
      (gen_copy[0].u_sched.u_agree.close_q == gen_copy[1].u_sched.u_agree.close_q) &&
      (gen_copy[0].u_sched.u_agree.d_applied == gen_copy[1].u_sched.u_agree.d_applied) &&
      (gen_copy[0].u_sched.u_agree.d_differ == gen_copy[1].u_sched.u_agree.d_differ) &&
      (gen_copy[0].u_sched.u_agree.d_heard == gen_copy[1].u_sched.u_agree.d_heard) &&
      (gen_copy[0].u_sched.u_agree.d_held == gen_copy[1].u_sched.u_agree.d_held) &&
      (gen_copy[0].u_sched.u_agree.d_opened == gen_copy[1].u_sched.u_agree.d_opened) &&
      (gen_copy[0].u_sched.u_agree.d_round == gen_copy[1].u_sched.u_agree.d_round) &&
      (gen_copy[0].u_sched.u_agree.d_slice == gen_copy[1].u_sched.u_agree.d_slice) &&
      (gen_copy[0].u_sched.u_agree.d_valid == gen_copy[1].u_sched.u_agree.d_valid) &&
      (gen_copy[0].u_sched.u_agree.d_vetoed == gen_copy[1].u_sched.u_agree.d_vetoed) &&
      (gen_copy[0].u_sched.u_agree.decide_q == gen_copy[1].u_sched.u_agree.decide_q) &&
      (gen_copy[0].u_sched.u_agree.decide_round == gen_copy[1].u_sched.u_agree.decide_round) &&
      (gen_copy[0].u_sched.u_agree.ev == gen_copy[1].u_sched.u_agree.ev) &&
      (gen_copy[0].u_sched.u_agree.found_differ == gen_copy[1].u_sched.u_agree.found_differ) &&
      (gen_copy[0].u_sched.u_agree.found_held == gen_copy[1].u_sched.u_agree.found_held) &&
      (gen_copy[0].u_sched.u_agree.found_in_step == gen_copy[1].u_sched.u_agree.found_in_step) &&
      (gen_copy[0].u_sched.u_agree.found_valid == gen_copy[1].u_sched.u_agree.found_valid) &&
      (gen_copy[0].u_sched.u_agree.held_rounds == gen_copy[1].u_sched.u_agree.held_rounds) &&
      (gen_copy[0].u_sched.u_agree.holding == gen_copy[1].u_sched.u_agree.holding) &&
      (gen_copy[0].u_sched.u_agree.open_q == gen_copy[1].u_sched.u_agree.open_q) &&
      (gen_copy[0].u_sched.u_agree.open_round == gen_copy[1].u_sched.u_agree.open_round) &&
      (gen_copy[0].u_sched.u_agree.rec_any_all == gen_copy[1].u_sched.u_agree.rec_any_all) &&
      (gen_copy[0].u_sched.u_agree.rec_any_veto == gen_copy[1].u_sched.u_agree.rec_any_veto) &&
      (gen_copy[0].u_sched.u_agree.rec_differs == gen_copy[1].u_sched.u_agree.rec_differs) &&
      (gen_copy[0].u_sched.u_agree.rec_excl == gen_copy[1].u_sched.u_agree.rec_excl) &&
      (gen_copy[0].u_sched.u_agree.rec_full == gen_copy[1].u_sched.u_agree.rec_full) &&
      (gen_copy[0].u_sched.u_agree.rec_listed == gen_copy[1].u_sched.u_agree.rec_listed) &&
      (gen_copy[0].u_sched.u_agree.rec_opened == gen_copy[1].u_sched.u_agree.rec_opened) &&
      (gen_copy[0].u_sched.u_agree.rec_received == gen_copy[1].u_sched.u_agree.rec_received) &&
      (gen_copy[0].u_sched.u_agree.rec_voter == gen_copy[1].u_sched.u_agree.rec_voter) &&
      (gen_copy[0].u_sched.u_agree.rec_voter_all == gen_copy[1].u_sched.u_agree.rec_voter_all) &&
      (gen_copy[0].u_sched.u_agree.rec_voter_heard == gen_copy[1].u_sched.u_agree.rec_voter_heard) &&
      (gen_copy[0].u_sched.u_agree.rec_voter_veto == gen_copy[1].u_sched.u_agree.rec_voter_veto) &&
      (gen_copy[0].u_sched.u_agree.round_excl == gen_copy[1].u_sched.u_agree.round_excl) &&
      (gen_copy[0].u_sched.u_agree.sel_any_all == gen_copy[1].u_sched.u_agree.sel_any_all) &&
      (gen_copy[0].u_sched.u_agree.sel_any_veto == gen_copy[1].u_sched.u_agree.sel_any_veto) &&
      (gen_copy[0].u_sched.u_agree.sel_differs == gen_copy[1].u_sched.u_agree.sel_differs) &&
      (gen_copy[0].u_sched.u_agree.sel_excl == gen_copy[1].u_sched.u_agree.sel_excl) &&
      (gen_copy[0].u_sched.u_agree.sel_full == gen_copy[1].u_sched.u_agree.sel_full) &&
      (gen_copy[0].u_sched.u_agree.sel_heard == gen_copy[1].u_sched.u_agree.sel_heard) &&
      (gen_copy[0].u_sched.u_agree.sel_missing == gen_copy[1].u_sched.u_agree.sel_missing) &&
      (gen_copy[0].u_sched.u_agree.sel_opened == gen_copy[1].u_sched.u_agree.sel_opened) &&
      (gen_copy[0].u_sched.u_agree.sel_own_voter == gen_copy[1].u_sched.u_agree.sel_own_voter) &&
      (gen_copy[0].u_sched.u_agree.sel_received == gen_copy[1].u_sched.u_agree.sel_received) &&
      (gen_copy[0].u_sched.u_agree.sel_round == gen_copy[1].u_sched.u_agree.sel_round) &&
      (gen_copy[0].u_sched.u_agree.sel_slice == gen_copy[1].u_sched.u_agree.sel_slice) &&
      (gen_copy[0].u_sched.u_agree.sel_valid == gen_copy[1].u_sched.u_agree.sel_valid) &&
      (gen_copy[0].u_sched.u_agree.sel_voter == gen_copy[1].u_sched.u_agree.sel_voter) &&
      (gen_copy[0].u_sched.u_agree.sel_voter_all == gen_copy[1].u_sched.u_agree.sel_voter_all) &&
      (gen_copy[0].u_sched.u_agree.sel_voter_veto == gen_copy[1].u_sched.u_agree.sel_voter_veto) &&
      (gen_copy[0].u_sched.u_agree.settle_q == gen_copy[1].u_sched.u_agree.settle_q) &&
      (gen_copy[0].u_sched.u_agree.state == gen_copy[1].u_sched.u_agree.state) &&
      (gen_copy[0].u_sched.u_agree.v_applied == gen_copy[1].u_sched.u_agree.v_applied) &&
      (gen_copy[0].u_sched.u_agree.v_differ == gen_copy[1].u_sched.u_agree.v_differ) &&
      (gen_copy[0].u_sched.u_agree.v_held == gen_copy[1].u_sched.u_agree.v_held) &&
      (gen_copy[0].u_sched.u_agree.v_opened == gen_copy[1].u_sched.u_agree.v_opened) &&
      (gen_copy[0].u_sched.u_agree.v_peers == gen_copy[1].u_sched.u_agree.v_peers) &&
      (gen_copy[0].u_sched.u_agree.v_round == gen_copy[1].u_sched.u_agree.v_round) &&
      (gen_copy[0].u_sched.u_agree.v_slice == gen_copy[1].u_sched.u_agree.v_slice) &&
      (gen_copy[0].u_sched.u_agree.v_valid == gen_copy[1].u_sched.u_agree.v_valid) &&
      (gen_copy[0].u_sched.u_agree.v_vetoed == gen_copy[1].u_sched.u_agree.v_vetoed) &&
      (gen_copy[0].u_sched.u_agree.voter == gen_copy[1].u_sched.u_agree.voter) &&
      (gen_copy[0].u_sched.u_agree.voter_round == gen_copy[1].u_sched.u_agree.voter_round);
  assign same_counts =
      (gen_copy[0].u_sched.u_counts.applied_one == gen_copy[1].u_sched.u_counts.applied_one) &&
      (gen_copy[0].u_sched.u_counts.applied_two == gen_copy[1].u_sched.u_counts.applied_two) &&
      (gen_copy[0].u_sched.u_counts.armed == gen_copy[1].u_sched.u_counts.armed) &&
      (gen_copy[0].u_sched.u_counts.captured_q == gen_copy[1].u_sched.u_counts.captured_q) &&
      (gen_copy[0].u_sched.u_counts.count_q == gen_copy[1].u_sched.u_counts.count_q) &&
      (gen_copy[0].u_sched.u_counts.ge1 == gen_copy[1].u_sched.u_counts.ge1) &&
      (gen_copy[0].u_sched.u_counts.ge2 == gen_copy[1].u_sched.u_counts.ge2) &&
      (gen_copy[0].u_sched.u_counts.granted_q == gen_copy[1].u_sched.u_counts.granted_q) &&
      (gen_copy[0].u_sched.u_counts.open == gen_copy[1].u_sched.u_counts.open);
  assign same_arbiter =
      (gen_copy[0].u_sched.u_arb.grant == gen_copy[1].u_sched.u_arb.grant) &&
      (gen_copy[0].u_sched.u_arb.grant_rotated == gen_copy[1].u_sched.u_arb.grant_rotated) &&
      (gen_copy[0].u_sched.u_arb.grant_valid == gen_copy[1].u_sched.u_arb.grant_valid) &&
      (gen_copy[0].u_sched.u_arb.half_col_free == gen_copy[1].u_sched.u_arb.half_col_free) &&
      (gen_copy[0].u_sched.u_arb.half_diagonal == gen_copy[1].u_sched.u_arb.half_diagonal) &&
      (gen_copy[0].u_sched.u_arb.half_grant == gen_copy[1].u_sched.u_arb.half_grant) &&
      (gen_copy[0].u_sched.u_arb.half_req == gen_copy[1].u_sched.u_arb.half_req) &&
      (gen_copy[0].u_sched.u_arb.half_row_free == gen_copy[1].u_sched.u_arb.half_row_free) &&
      (gen_copy[0].u_sched.u_arb.half_valid == gen_copy[1].u_sched.u_arb.half_valid);
  assign same_rings =
      (gen_copy[0].u_sched.u_tx_round.gen_residue.sum_q == gen_copy[1].u_sched.u_tx_round.gen_residue.sum_q) &&
      (gen_copy[0].u_sched.u_rx_round.gen_residue.sum_q == gen_copy[1].u_sched.u_rx_round.gen_residue.sum_q) &&
      (gen_copy[0].u_sched.own_counts[0] == gen_copy[1].u_sched.own_counts[0]) &&
      (gen_copy[0].u_sched.own_counts[1] == gen_copy[1].u_sched.own_counts[1]) &&
      (gen_copy[0].u_sched.sig_ring[0] == gen_copy[1].u_sched.sig_ring[0]) &&
      (gen_copy[0].u_sched.sig_ring[1] == gen_copy[1].u_sched.sig_ring[1]) &&
      (gen_copy[0].u_sched.sig_ring[2] == gen_copy[1].u_sched.sig_ring[2]) &&
      (gen_copy[0].u_sched.sig_ring[3] == gen_copy[1].u_sched.sig_ring[3]) &&
      (gen_copy[0].u_sched.sig_ring[4] == gen_copy[1].u_sched.sig_ring[4]) &&
      (gen_copy[0].u_sched.sig_ring[5] == gen_copy[1].u_sched.sig_ring[5]) &&
      (gen_copy[0].u_sched.sig_ring[6] == gen_copy[1].u_sched.sig_ring[6]) &&
      (gen_copy[0].u_sched.sig_ring[7] == gen_copy[1].u_sched.sig_ring[7]);

  a_same_registers :
  assert property (@(posedge clk) !rst_n ||
      (same_sched && same_agree && same_counts && same_arbiter && same_rings));

  // A matching and a pick compared
  c_matching :
  cover property (@(posedge clk) rst_n && obs_valid[0] && pick_valid[0]);

endmodule
