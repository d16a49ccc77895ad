// Signature check of BvN tables between peers. Every good in-service status cell from an up peer
// in our epoch is compared with our own signature when both name one, and the peer's differs
// flag follows the last compare until the next epoch switch. When the up peers that differ are
// more than half of all up peers, we stop our input stage through sig_stop until the epoch
// changes. Peers not heard yet count as agreeing, so the order in which peers are first heard
// never decides a stop.
module lbs_fab_rx_sig
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter type ctrl_t = lbs_ctrl_t,
    parameter type time_t = lbs_time_t,
    parameter type bvn_sig_t = lbs_bvn_sig_t,
    localparam int unsigned NODE_BITS = $clog2(CFG.nodes)
) (
    input logic clk,
    input logic rst_n,

    // Only the node id, and the node state and epoch of the time base are used
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t ctrl,
    input time_t slot_time,
    /* verilator lint_on UNUSEDSIGNAL */

    input bvn_sig_t        bvn_sig,
    input lbs_peer_state_e peer_state[LBS_MAX_NODES],

    // A good in-service status cell naming a signature, with its epoch and the compare against
    // our own signature made a cycle earlier
    input logic                   good_valid,
    input logic [  NODE_BITS-1:0] good_id,
    input logic [LBS_EPOCH_W-1:0] good_epoch,
    input logic                   good_same,

    output logic sig_stop,
    output logic sig_peer
);

  localparam int unsigned N = CFG.nodes;
  localparam int unsigned COUNT_W = NODE_BITS + 1;

  logic     [          N-1:0] differs_q;
  logic     [          N-1:0] differs_next;
  logic     [          N-1:0] up;
  logic     [    COUNT_W-1:0] up_count_q;
  logic     [    COUNT_W-1:0] differ_count_q;
  logic     [    COUNT_W-1:0] up_count;
  logic     [    COUNT_W-1:0] differ_count;
  logic                       stop_q;
  logic                       majority;
  logic                       compare;
  logic                       restart;
  logic                       in_service;
  bvn_sig_t                   sig_q;
  logic     [LBS_EPOCH_W-1:0] epoch_q;
  logic     [ LBS_SLOT_W-1:0] epoch_slot_q;

  // Peers that count, the node itself left out
  always_comb begin
    for (int p = 0; p < N; p++) begin
      up[p] = (peer_state[p] == LBS_PEER_UP) && (ctrl.node_id[NODE_BITS-1:0] != NODE_BITS'(p));
    end
  end

  // The flags start over at every epoch switch, at a reload of our timing, when we leave service
  // and when our own signature changes. A cell in a restart cycle is not compared, because its
  // equality was taken a cycle earlier against sig_q. Otherwise the first cell after our signature
  // becomes valid, at the first frame start after a datapath reset, would be judged against the
  // stale signature and counted.
  always_comb begin
    in_service = slot_time.node_state == LBS_NODE_IN_SERVICE;
    restart = !in_service || (slot_time.epoch != epoch_q) ||
        (slot_time.epoch_slot != epoch_slot_q) || (bvn_sig != sig_q);
    compare = good_valid && !restart && bvn_sig.valid && (bvn_sig.epoch == slot_time.epoch) &&
        (good_epoch == slot_time.epoch) && up[good_id];

    differs_next = differs_q;
    if (compare) differs_next[good_id] = !good_same;
    if (restart) differs_next = '0;
  end

  // Counts of the up peers and of those that differ, a cycle behind the flags
  always_comb begin
    up_count     = '0;
    differ_count = '0;
    for (int p = 0; p < N; p++) begin
      up_count     = up_count + COUNT_W'(up[p]);
      differ_count = differ_count + COUNT_W'(differs_q[p] && up[p]);
    end
    majority = {differ_count_q, 1'b0} > {1'b0, up_count_q};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      differs_q      <= '0;
      up_count_q     <= '0;
      differ_count_q <= '0;
      stop_q         <= 1'b0;
      sig_q          <= '0;
      epoch_q        <= '0;
      epoch_slot_q   <= '0;
    end else begin
      differs_q      <= differs_next;
      up_count_q     <= up_count;
      differ_count_q <= restart ? '0 : differ_count;
      if (restart) stop_q <= 1'b0;
      else if (majority) stop_q <= 1'b1;
      sig_q        <= bvn_sig;
      epoch_q      <= slot_time.epoch;
      epoch_slot_q <= slot_time.epoch_slot;
    end
  end

  assign sig_stop = stop_q && bvn_sig.valid;
  assign sig_peer = compare && !good_same;

`ifndef SYNTHESIS
  // Only up peers other than the node itself count
  assert property (@(posedge clk) disable iff (!rst_n) differ_count_q <= up_count_q);
  assert property (@(posedge clk) disable iff (!rst_n) up_count_q <= COUNT_W'(N - 1));
  // The stop needs a BvN table in force and a majority of the up peers, and ends with the epoch
  assert property (@(posedge clk) disable iff (!rst_n) sig_stop |-> bvn_sig.valid);
  assert property (@(posedge clk) disable iff (!rst_n) stop_q |-> $past(in_service));
  assert property (@(posedge clk) disable iff (!rst_n) !stop_q ##1 stop_q |-> $past(majority));
  assert property (@(posedge clk) disable iff (!rst_n) restart |=> !stop_q && (differs_q == '0));
  // A compare uses an own signature that was valid for the cell's epoch when the equality was
  // taken and is still the one in force
  assert property (@(posedge clk) disable iff (!rst_n)
      compare |-> sig_q.valid && (sig_q.epoch == good_epoch) && (sig_q == bvn_sig));
  // The node itself is never compared
  assert property (@(posedge clk) disable iff (!rst_n)
      compare |-> (good_id != ctrl.node_id[NODE_BITS-1:0]));
`endif

endmodule
