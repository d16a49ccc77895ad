// Receive side of the fabric port. Every cell is registered with its receive slot while its CRC
// is computed, checked against the cyclic connection, the stage timing and the epoch in the next
// cycle, and steered to the intermediate store, to reassembly and to the slot timer. A round of
// mismatching visits from most peers is this node's own loss of alignment, and only a cell that
// passes every check keeps its sender alive. Good first-stage cells also hand their CIOQ request
// blocks to the scheduler.
module lbs_fab_rx
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter type ctrl_t = lbs_ctrl_t,
    parameter type time_t = lbs_time_t,
    parameter type hdr_t = lbs_hdr_t,
    parameter type status_t = lbs_status_t,
    parameter type mid_wr_t = lbs_mid_wr_t,
    parameter type out_cell_t = lbs_out_cell_t,
    parameter type rx_good_t = lbs_rx_good_t,
    parameter type purge_t = lbs_purge_t,
    parameter type bvn_sig_t = lbs_bvn_sig_t,
    parameter type cioq_rx_t = lbs_cioq_rx_t,
    parameter type ev_t = lbs_rx_ev_t
) (
    input logic clk,
    input logic rst_n,

    input ctrl_t    ctrl,
    input time_t    slot_time,
    input bvn_sig_t bvn_sig,
    input logic     cioq_on,

    input logic [LBS_CELL_W-1:0] fab_rx_data,
    input logic                  fab_rx_valid,

    output logic    mid_wr_valid,
    output mid_wr_t mid_wr,

    output logic      out_valid,
    output out_cell_t out_cell,

    output logic     rx_good_valid,
    output rx_good_t rx_good,

    output logic   purge_valid,
    output purge_t purge,

    output logic     cioq_rx_valid,
    output cioq_rx_t cioq_rx,

    output logic misalign,
    output logic sig_stop,

    output lbs_peer_state_e                     peer_state[LBS_MAX_NODES],
    output logic            [LBS_MAX_NODES-1:0] fence_view[LBS_MAX_NODES],
    output logic            [LBS_MAX_NODES-1:0] fence_vec,

    output ev_t ev
);

  localparam int unsigned N = CFG.nodes;
  localparam int unsigned NODE_BITS = node_bits(CFG);
  localparam int unsigned PAIR_BITS = NODE_BITS - 1;
  localparam int unsigned AGE_W = LBS_MSLOT_W + 1;
  localparam int unsigned VISIT_W = NODE_BITS + 1;
  localparam int unsigned STATUS_W = $bits(status_t);
  localparam logic [LBS_MSLOT_W-1:0] LAUNCH_MIN = LBS_MSLOT_W'(LBS_L_SLOTS);
  localparam logic [LBS_MSLOT_W-1:0] LAUNCH_MAX = LBS_MSLOT_W'(LBS_L_SLOTS + N - 1);

  typedef logic [LBS_SLOT_W-1:0] slot_t;

  // Port register and CRC, cycle c
  logic            [          LBS_CELL_W-1:0] crc_data;
  logic            [                    31:0] crc_calc;
  logic                                       crc_valid;
  logic            [          LBS_CELL_W-1:0] word_q;
  logic                                       valid_q;
  logic                                       odd_q;
  slot_t                                      rx_slot_q;
  logic            [LBS_SLOT_W-1:LBS_MSLOT_W] rx_round_back_q;
  logic            [               AGE_W-1:0] age_q;
  logic                                       age_neg_q;
  logic            [         LBS_EPOCH_W-1:0] epoch_q;
  logic            [         LBS_EPOCH_W-1:0] prev_epoch_q;
  lbs_node_state_e                            state_q;
  logic                                       locked_q;
  logic            [           NODE_BITS-1:0] node_q;
  logic            [           NODE_BITS-1:0] conn_q;
  logic            [         LBS_MSLOT_W-1:0] s1_base_q;
  logic            [         LBS_MSLOT_W-1:0] s2_mslot_q;
  logic            [             LBS_AGE_W:0] age_full;

  always_comb begin
    crc_data         = fab_rx_data;
    crc_data[127:96] = '0;
    age_full         = {1'b0, slot_time.epoch_age} - (LBS_AGE_W + 1)'(ctrl.lambda);
  end

  lbs_crc32 #(
      .DATA_W(LBS_CELL_W),
      .STAGES(1)
  ) u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fab_rx_valid),
      .data     (crc_data),
      .out_valid(crc_valid),
      .crc      (crc_calc)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q         <= 1'b0;
      odd_q           <= 1'b0;
      rx_slot_q       <= '0;
      rx_round_back_q <= '0;
      age_q           <= '0;
      age_neg_q       <= 1'b0;
      epoch_q         <= '0;
      prev_epoch_q    <= '0;
      state_q         <= LBS_NODE_UNLOCKED;
      locked_q        <= 1'b0;
      node_q          <= '0;
      conn_q          <= '0;
      s1_base_q       <= '0;
      s2_mslot_q      <= '0;
    end else begin
      valid_q <= fab_rx_valid;
      odd_q <= slot_time.odd;
      rx_slot_q <= slot_time.rx_slot;
      rx_round_back_q <= slot_time.rx_slot[LBS_SLOT_W-1:LBS_MSLOT_W] - 1'b1;
      age_neg_q <= age_full[LBS_AGE_W];
      age_q        <= (age_full[LBS_AGE_W-1:LBS_MSLOT_W] != '0) ? AGE_W'(1 << LBS_MSLOT_W) :
                                                               AGE_W'(age_full[LBS_MSLOT_W-1:0]);
      epoch_q <= slot_time.epoch;
      prev_epoch_q <= slot_time.prev_epoch;
      // A node being disabled is treated as unlocked from the cycle its node id may change
      state_q <= ctrl.enable ? slot_time.node_state : LBS_NODE_UNLOCKED;
      locked_q <= slot_time.locked;
      node_q <= ctrl.node_id[NODE_BITS-1:0];
      // Stamp checks against the receive slot, prepared a cycle ahead
      conn_q <= ctrl.node_id[NODE_BITS-1:0] - slot_time.rx_slot[NODE_BITS-1:0];
      s1_base_q <= slot_time.rx_slot[LBS_MSLOT_W-1:0] - LAUNCH_MIN;
      s2_mslot_q <= slot_time.rx_slot[LBS_MSLOT_W-1:0] - offset_d(CFG, ctrl.lambda, ctrl.node_id);
    end
  end

  // The word itself carries no control state
  always_ff @(posedge clk) begin
    if (fab_rx_valid) word_q <= fab_rx_data;
  end

  // Checks, cycle c + 1, in the order CRC, connection, stamp, destination, service, epoch
  hdr_t                      hdr;
  status_t                   status;
  logic                      crc_ok;
  logic    [  NODE_BITS-1:0] sender;
  logic    [  NODE_BITS-1:0] mid_of_t;
  logic    [LBS_MSLOT_W-1:0] age_slots;
  logic    [LBS_MSLOT_W-1:0] launch_age;
  slot_t                     t_full;
  logic                      src_in_range;
  logic                      conn_ok;
  logic                      status_in_service;
  logic                      stamp_ok;
  logic                      epoch_ok;
  logic                      dst_ok;
  logic    [LBS_EPOCH_W-1:0] epoch_expected;
  logic                      in_service;
  logic                      syncing;
  logic                      unlocked_locked;
  logic                      good_any;
  logic                      good_conn;
  logic                      good_full;
  logic                      good_sync;
  logic                      is_s1;
  logic                      is_s2;
  logic                      is_status;

  always_comb begin
    hdr = hdr_t'(word_q[LBS_HDR_W-1:0]);
    status = status_t'(word_q[LBS_HDR_W+:STATUS_W]);
    crc_ok = (crc_calc == hdr.crc);
    is_status = !hdr.is_data;
    is_s1 = hdr.is_data && !odd_q;
    is_s2 = hdr.is_data && odd_q;

    age_slots = rx_slot_q[LBS_MSLOT_W-1:0] - hdr.mslot;
    launch_age = s1_base_q - hdr.mslot;
    // The match slot is the latest slot with these low bits, not after the receive slot
    t_full = {
      (hdr.mslot > rx_slot_q[LBS_MSLOT_W-1:0]) ? rx_round_back_q : rx_slot_q[LBS_SLOT_W-1:LBS_MSLOT_W],
      hdr.mslot
    };
    mid_of_t = NODE_BITS'(0) - hdr.mslot[NODE_BITS-1:0];
    src_in_range = (hdr.src & ~LBS_NODE_W'(N - 1)) == '0;
    sender = is_s2 ? mid_of_t : hdr.src[NODE_BITS-1:0];
    conn_ok = (sender == conn_q) && (is_s2 || src_in_range);
    status_in_service = status.node_state == LBS_NODE_IN_SERVICE;

    // Epoch in force for the match slot's frame
    epoch_expected = (!age_neg_q && (age_q >= AGE_W'(age_slots))) ? epoch_q : prev_epoch_q;

    if (is_status) begin
      stamp_ok = !status_in_service || (hdr.mslot == rx_slot_q[LBS_MSLOT_W-1:0]);
      dst_ok   = (hdr.dst == LBS_NODE_W'(node_q));
      epoch_ok = !status_in_service || (hdr.epoch == epoch_expected);
    end else if (is_s1) begin
      stamp_ok = (mid_of_t == node_q) && (launch_age <= LAUNCH_MAX - LAUNCH_MIN);
      dst_ok   = (hdr.dst & ~LBS_NODE_W'(N - 1)) == '0;
      epoch_ok = (hdr.epoch == epoch_expected);
    end else begin
      stamp_ok = (hdr.mslot == s2_mslot_q);
      dst_ok   = (hdr.dst == LBS_NODE_W'(node_q));
      epoch_ok = (hdr.epoch == epoch_expected);
    end

    in_service      = state_q == LBS_NODE_IN_SERVICE;
    syncing         = state_q == LBS_NODE_SYNCING;
    unlocked_locked = (state_q == LBS_NODE_UNLOCKED) && locked_q;
    good_any        = valid_q && crc_ok;
    good_conn       = good_any && conn_ok;
    good_full       = good_conn && stamp_ok && dst_ok && epoch_ok;
    good_sync       = good_conn && dst_ok;
  end

  // Own alignment: at least N/2 of the last N receive slots had a good-CRC cell failing its
  // connection or stamp. A slot counts from its even cell on, so a slip is declared as soon as
  // the even cell that completes the count has been checked.
  logic [      N-1:0] visit_bad_q;
  logic [VISIT_W-1:0] bad_count_q;
  logic               acc_bad_q;
  logic               cell_bad;
  logic               slot_bad;
  logic [VISIT_W-1:0] count_now;
  logic               misalign_now;

  always_comb begin
    cell_bad = in_service && good_any && !(conn_ok && stamp_ok);
    slot_bad = cell_bad || (odd_q && acc_bad_q);
    count_now = bad_count_q - VISIT_W'(visit_bad_q[rx_slot_q[NODE_BITS-1:0]]) + VISIT_W'(slot_bad);
    misalign_now = in_service && !misalign && (count_now >= VISIT_W'(N / 2));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) misalign <= 1'b0;
    else misalign <= misalign_now;
  end

  // The visits are cleared in the cycle after a slip rather than in the slip cycle, which keeps
  // the count compare off their enables. misalign_now is held low in that cycle, so nothing reads
  // the stale visits.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_bad_q <= '0;
      bad_count_q <= '0;
      acc_bad_q   <= 1'b0;
    end else if (!in_service || misalign) begin
      visit_bad_q <= '0;
      bad_count_q <= '0;
      acc_bad_q   <= 1'b0;
    end else if (!odd_q) begin
      acc_bad_q <= cell_bad;
    end else begin
      visit_bad_q[rx_slot_q[NODE_BITS-1:0]] <= slot_bad;
      bad_count_q <= count_now;
    end
  end

  // Request blocks of good first-stage cells, and status cells whose CIOQ bit differs from ours
  localparam int unsigned BlockW = $bits(lbs_cioq_block_t);
  localparam int unsigned BlockLsb = LBS_HDR_W + 8 * LBS_CIOQ_PAYLOAD_BYTES;

  lbs_cioq_block_t block;
  logic            block_valid;
  logic            cioq_differs;

  always_comb begin
    block = lbs_cioq_block_t'(word_q[BlockLsb+:BlockW]);
    block_valid = in_service && good_full && !odd_q && block.present &&
        (hdr.valid_bytes <= LBS_BYTE_IDX_W'(LBS_CIOQ_PAYLOAD_BYTES));
    // Like every counter of the mode, this one counts only while our own bit is in effect
    cioq_differs = cioq_on && in_service && good_full && is_status && status_in_service &&
        (sender != node_q) && (peer_state[sender] == LBS_PEER_UP) && (status.cioq_on != cioq_on);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cioq_rx_valid <= 1'b0;
    else cioq_rx_valid <= block_valid;
  end

  always_ff @(posedge clk) begin
    if (!odd_q) begin
      cioq_rx.slot  <= rx_slot_q;
      cioq_rx.src   <= LBS_NODE_W'(sender);
      cioq_rx.block <= block;
    end
  end

  // Outputs, cycle c + 2
  logic                                  good_q;
  logic            [      NODE_BITS-1:0] good_id_q;
  logic                                  good_status_q;
  lbs_node_state_e                       good_state_q;
  logic                                  good_reset_flag_q;
  logic                                  good_rejoin_valid_q;
  logic            [LBS_REJOIN_WAIT_W:0] rejoin_lead;
  logic                                  rejoin_close;
  logic            [    LBS_FRAME_W-1:0] rejoin_frame;
  logic            [    LBS_FRAME_W-1:0] frame_now;
  logic                                  good_rejoin_close_q;
  logic            [LBS_REJOIN_WAIT_W:0] good_rejoin_lead_q;
  logic                                  pair_valid_q;
  logic            [      PAIR_BITS-1:0] pair_index_q;
  logic            [                1:0] pair_bits_q;
  logic                                  vector_valid_q;
  logic            [  LBS_MAX_NODES-1:0] vector_q;
  lbs_desc_t                             desc;
  logic                                  peer_down;
  logic                                  peer_up;
  logic                                  good_bvn_q;
  logic            [    LBS_EPOCH_W-1:0] good_epoch_q;
  logic                                  good_same_q;
  logic                                  sig_peer;

  always_comb begin
    desc             = '0;
    desc.end_off     = hdr.end_off;
    desc.aborted     = hdr.aborted;
    desc.starts_pkt  = hdr.starts_pkt;
    desc.valid_bytes = hdr.valid_bytes;
    for (int e = 0; e < LBS_MAX_ENDS; e++) begin
      if (hdr.end_off[e] != LBS_NO_END) desc.nends = desc.nends + 3'd1;
    end

    // Frames to an announced rejoin, taken here and corrected for a frame start in the next cycle.
    // Only the low bits are subtracted. The high bits are compared for equality, with the borrow
    // of the low bits taken off the received frame, because the frame count arrives late.
    rejoin_frame = status.rejoin_frame;
    frame_now = slot_time.frame;
    rejoin_lead = rejoin_frame[LBS_REJOIN_WAIT_W:0] - frame_now[LBS_REJOIN_WAIT_W:0];
    if (rejoin_frame[LBS_REJOIN_WAIT_W:0] < frame_now[LBS_REJOIN_WAIT_W:0]) begin
      rejoin_close = rejoin_frame[LBS_FRAME_W-1:LBS_REJOIN_WAIT_W+1] - 1'b1 ==
          frame_now[LBS_FRAME_W-1:LBS_REJOIN_WAIT_W+1];
    end else begin
      rejoin_close = rejoin_frame[LBS_FRAME_W-1:LBS_REJOIN_WAIT_W+1] ==
          frame_now[LBS_FRAME_W-1:LBS_REJOIN_WAIT_W+1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_wr_valid        <= 1'b0;
      out_valid           <= 1'b0;
      rx_good_valid       <= 1'b0;
      ev                  <= '0;
      good_q              <= 1'b0;
      good_id_q           <= '0;
      good_status_q       <= 1'b0;
      good_state_q        <= LBS_NODE_UNLOCKED;
      good_reset_flag_q   <= 1'b0;
      good_rejoin_valid_q <= 1'b0;
      good_rejoin_close_q <= 1'b0;
      good_rejoin_lead_q  <= '0;
      pair_valid_q        <= 1'b0;
      pair_index_q        <= '0;
      pair_bits_q         <= '0;
      vector_valid_q      <= 1'b0;
      vector_q            <= '0;
      good_bvn_q          <= 1'b0;
      good_epoch_q        <= '0;
      good_same_q         <= 1'b0;
    end else begin
      mid_wr_valid <= in_service && good_full && is_s1;
      out_valid <= in_service && good_full && is_s2;
      rx_good_valid <= (in_service && good_full) || (syncing && good_sync) ||
          (unlocked_locked && good_any && !is_s2);

      ev.crc_err_s1 <= locked_q && valid_q && !crc_ok && !odd_q;
      ev.crc_err_s2 <= locked_q && valid_q && !crc_ok && odd_q;
      ev.stamp_err      <= (in_service && good_any && !(conn_ok && stamp_ok)) ||
          (syncing && good_any && !conn_ok);
      ev.dst_err <= (in_service || syncing) && good_conn && (stamp_ok || syncing) && !dst_ok;
      ev.not_in_service <= hdr.is_data && ((syncing && good_sync) || (unlocked_locked && good_any));
      ev.epoch_err <= in_service && good_conn && stamp_ok && dst_ok && !epoch_ok;
      ev.data_s1 <= in_service && good_full && is_s1;
      ev.data_s2 <= in_service && good_full && is_s2;
      ev.misalign <= misalign_now;
      ev.peer_down <= peer_down;
      ev.peer_up <= peer_up;
      ev.sig_peer <= sig_peer;
      ev.cioq_on_peer <= cioq_differs;

      good_q <= in_service && good_full;
      good_id_q <= sender;
      good_status_q <= is_status;
      good_state_q <= status.node_state;
      good_reset_flag_q <= status.reset_flag;
      good_rejoin_valid_q <= status.rejoin_valid;
      good_rejoin_close_q <= rejoin_close;
      good_rejoin_lead_q <= rejoin_lead;
      pair_valid_q <= in_service && good_full && !is_s2;
      pair_index_q <= hdr.fence_pair[PAIR_BITS-1:0];
      pair_bits_q <= hdr.fence_bits;
      vector_valid_q <= in_service && good_full && is_status && status_in_service;
      vector_q <= status.fence_vec;
      good_bvn_q <= is_status && status_in_service && status.bvn_valid;
      good_epoch_q <= status.epoch;
      good_same_q <= status.bvn_sig == bvn_sig.sig;
    end
  end

  // Steered cells carry no control state
  always_ff @(posedge clk) begin
    if (is_s1) begin
      mid_wr.mslot <= t_full;
      mid_wr.dst   <= hdr.dst;
      mid_wr.word  <= word_q;
    end
    if (is_s2) begin
      out_cell.mslot   <= t_full;
      out_cell.src     <= hdr.src;
      out_cell.cls     <= hdr.cls;
      out_cell.seq     <= hdr.seq;
      out_cell.ends    <= hdr.ends;
      out_cell.desc    <= desc;
      out_cell.payload <= word_q[LBS_CELL_W-1:LBS_HDR_W];
    end
    rx_good.odd       <= odd_q;
    rx_good.is_status <= is_status;
    rx_good.src       <= LBS_NODE_W'(sender);
    rx_good.mslot     <= hdr.mslot;
    rx_good.status    <= status;
  end

  // Peer states
  lbs_fab_rx_peer #(
      .CFG    (CFG),
      .ctrl_t (ctrl_t),
      .time_t (time_t),
      .purge_t(purge_t)
  ) u_peer (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctrl             (ctrl),
      .slot_time        (slot_time),
      .check_even       (!odd_q),
      .conn_fail        (in_service && good_any && !conn_ok),
      .alive_valid      (in_service && good_full),
      .alive_id         (sender),
      .good_valid       (good_q),
      .good_id          (good_id_q),
      .good_status      (good_status_q),
      .good_state       (good_state_q),
      .good_reset_flag  (good_reset_flag_q),
      .good_rejoin_valid(good_rejoin_valid_q),
      .good_rejoin_close(good_rejoin_close_q),
      .good_rejoin_lead (good_rejoin_lead_q),
      .pair_valid       (pair_valid_q),
      .pair_src         (good_id_q),
      .pair_index       (pair_index_q),
      .pair_bits        (pair_bits_q),
      .vector_valid     (vector_valid_q),
      .vector           (vector_q),
      .peer_state       (peer_state),
      .fence_view       (fence_view),
      .fence_vec        (fence_vec),
      .purge_valid      (purge_valid),
      .purge            (purge),
      .peer_down        (peer_down),
      .peer_up          (peer_up)
  );

  // BvN signatures of the peers
  lbs_fab_rx_sig #(
      .CFG      (CFG),
      .ctrl_t   (ctrl_t),
      .time_t   (time_t),
      .bvn_sig_t(bvn_sig_t)
  ) u_sig (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctrl      (ctrl),
      .slot_time (slot_time),
      .bvn_sig   (bvn_sig),
      .peer_state(peer_state),
      .good_valid(good_q && good_status_q && good_bvn_q),
      .good_id   (good_id_q),
      .good_epoch(good_epoch_q),
      .good_same (good_same_q),
      .sig_stop  (sig_stop),
      .sig_peer  (sig_peer)
  );

`ifndef SYNTHESIS
  // Every registered cell has its CRC
  assert property (@(posedge clk) disable iff (!rst_n) crc_valid == valid_q);
  // Stage steering follows the cycle parity
  assert property (@(posedge clk) disable iff (!rst_n) !(mid_wr_valid && out_valid));
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |=> !out_valid);
  assert property (@(posedge clk) disable iff (!rst_n) mid_wr_valid |=> !mid_wr_valid);
  // Steered cells only in service
  assert property (@(posedge clk) disable iff (!rst_n) (mid_wr_valid || out_valid) |-> $past(
      state_q == LBS_NODE_IN_SERVICE
  ));
  assert property (@(posedge clk) disable iff (!rst_n) misalign |=> !misalign);
  assert property (@(posedge clk) disable iff (!rst_n) (bad_count_q <= VISIT_W'(N)));
  assert property (@(posedge clk) disable iff (!rst_n) 32'(bad_count_q) == $countones(visit_bad_q));
  // Stamp checks prepared a cycle ahead agree with the receive slot
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q |-> conn_q == NODE_BITS'(node_q - rx_slot_q[NODE_BITS-1:0]));
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q |-> launch_age == age_slots - LAUNCH_MIN);
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q |-> s2_mslot_q == rx_slot_q[LBS_MSLOT_W-1:0] - $past(
      offset_d(CFG, ctrl.lambda, ctrl.node_id)
  ));
  // Request blocks come from even-cycle cells only
  assert property (@(posedge clk) disable iff (!rst_n) cioq_rx_valid |=> !cioq_rx_valid);
  assert property (@(posedge clk) disable iff (!rst_n) cioq_rx_valid |-> cioq_rx.block.present);
  assert property (@(posedge clk) disable iff (!rst_n) cioq_rx_valid |-> good_q);
  // A differing CIOQ bit is reported only while our own bit is in effect
  assert property (@(posedge clk) disable iff (!rst_n) ev.cioq_on_peer |-> $past(cioq_on));
  // Rejoin window against the whole subtraction
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_q |-> rejoin_close == ((status.rejoin_frame - slot_time.frame) >> (LBS_REJOIN_WAIT_W + 1) == '0));
`endif

endmodule
