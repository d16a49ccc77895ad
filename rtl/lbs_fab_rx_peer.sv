// Peer states (down, joining, up) with the liveness timers, rejoin frames, purge requests and
// the fence reports heard from each peer. Liveness comes straight from the receive checks so a
// silent peer is down by the end of its timeout slot; announcements come one cycle later.
module lbs_fab_rx_peer
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter type ctrl_t = lbs_ctrl_t,
    parameter type time_t = lbs_time_t,
    parameter type purge_t = lbs_purge_t,
    localparam int unsigned NODE_BITS = $clog2(CFG.nodes),
    localparam int unsigned PAIR_BITS = $clog2(CFG.nodes) - 1,
    localparam int unsigned WAIT_W = LBS_REJOIN_WAIT_W
) (
    input logic clk,
    input logic rst_n,

    // Only the node id, the fence commands, and the frame start, parity and node state are used
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t ctrl,
    input time_t slot_time,
    /* verilator lint_on UNUSEDSIGNAL */

    // Checked cell is from an even cycle; a good-CRC cell failed its connection check
    input logic check_even,
    input logic conn_fail,

    // Cell from the connected peer that passed every check, this cycle
    input logic                 alive_valid,
    input logic [NODE_BITS-1:0] alive_id,

    // The same cell a cycle later, with its status fields
    input logic                            good_valid,
    input logic            [NODE_BITS-1:0] good_id,
    input logic                            good_status,
    input lbs_node_state_e                 good_state,
    input logic                            good_reset_flag,
    input logic                            good_rejoin_valid,
    // Rejoin frame less the frame a cycle earlier, when it is below 2^(WAIT_W + 1)
    input logic                            good_rejoin_close,
    input logic            [     WAIT_W:0] good_rejoin_lead,

    // Fence reports
    input logic                     pair_valid,
    input logic [    NODE_BITS-1:0] pair_src,
    input logic [    PAIR_BITS-1:0] pair_index,
    input logic [              1:0] pair_bits,
    input logic                     vector_valid,
    input logic [LBS_MAX_NODES-1:0] vector,

    output lbs_peer_state_e                     peer_state[LBS_MAX_NODES],
    output logic            [LBS_MAX_NODES-1:0] fence_view[LBS_MAX_NODES],
    output logic            [LBS_MAX_NODES-1:0] fence_vec,

    output logic   purge_valid,
    output purge_t purge,

    output logic peer_down,
    output logic peer_up
);

  localparam int unsigned N = CFG.nodes;
  localparam int unsigned COUNT_W = NODE_BITS + 2;
  localparam logic [COUNT_W-1:0] TIMEOUT = COUNT_W'(2 * N);
  localparam int unsigned EVENT_W = NODE_BITS + 2;

  lbs_peer_state_e                     state_q         [N];
  lbs_peer_state_e                     state_next      [N];
  logic            [      COUNT_W-1:0] count_q         [N];
  logic            [      COUNT_W-1:0] count_next      [N];
  logic            [       WAIT_W-1:0] wait_q          [N];
  logic            [       WAIT_W-1:0] wait_next       [N];
  logic            [            N-1:0] heard_q;
  logic            [            N-1:0] heard_next;
  logic            [            N-1:0] flagged_q;
  logic            [            N-1:0] flagged_next;
  logic            [            N-1:0] purge_req;
  logic            [            N-1:0] purge_pend_q;
  logic            [            N-1:0] purge_pend_next;
  logic            [            N-1:0] went_down;
  logic            [            N-1:0] went_up;
  logic            [            N-1:0] went_down_q;
  logic            [            N-1:0] went_up_q;
  logic            [LBS_MAX_NODES-1:0] view_q          [N];

  logic            [            N-1:0] self;
  logic                                in_service;
  logic                                frame_tick;
  logic            [         WAIT_W:0] rejoin_ahead;
  logic                                rejoin_near;
  logic            [      EVENT_W-1:0] down_pend_q;
  logic            [      EVENT_W-1:0] up_pend_q;
  logic            [      EVENT_W-1:0] down_new;
  logic            [      EVENT_W-1:0] up_new;
  logic                                purge_any;
  logic            [    NODE_BITS-1:0] purge_pick;

  always_comb begin
    in_service   = slot_time.node_state == LBS_NODE_IN_SERVICE;
    frame_tick   = slot_time.frame_start && !slot_time.odd;
    rejoin_ahead = good_rejoin_lead - (WAIT_W + 1)'(frame_tick);
    rejoin_near  = good_rejoin_close && !rejoin_ahead[WAIT_W] && (rejoin_ahead[WAIT_W-1:0] != '0);
    for (int p = 0; p < N; p++) self[p] = ctrl.node_id[NODE_BITS-1:0] == NODE_BITS'(p);
  end

  // Per-peer state
  always_comb begin
    for (int p = 0; p < N; p++) begin
      logic alive;
      logic good;
      alive           = alive_valid && (alive_id == NODE_BITS'(p));
      good            = good_valid && (good_id == NODE_BITS'(p));

      state_next[p]   = state_q[p];
      count_next[p]   = count_q[p];
      wait_next[p]    = wait_q[p];
      heard_next[p]   = heard_q[p];
      flagged_next[p] = flagged_q[p];
      purge_req[p]    = 1'b0;
      went_down[p]    = 1'b0;
      went_up[p]      = 1'b0;

      if (!in_service) begin
        // Our own time base is gone: freeze, and make up peers earn their state again
        count_next[p] = '0;
        wait_next[p]  = '0;
        if (state_q[p] == LBS_PEER_UP) state_next[p] = LBS_PEER_JOINING;
      end else begin
        // Liveness. The count rises at every even-cycle check, and a peer still silent at the
        // odd-cycle check of the slot where it reached 2N is down. A cell failing its connection
        // check means our own count is off, so that half-slot neither counts nor times out.
        if (alive) begin
          count_next[p] = '0;
          heard_next[p] = 1'b1;
        end else if (check_even && !conn_fail && (state_q[p] != LBS_PEER_DOWN) &&
                     (heard_q[p] || (state_q[p] == LBS_PEER_UP)) && (count_q[p] != TIMEOUT)) begin
          count_next[p] = count_q[p] + 1'b1;
        end

        // Rejoin frame reached
        if (frame_tick && (state_q[p] == LBS_PEER_JOINING) && (wait_q[p] != '0)) begin
          wait_next[p] = wait_q[p] - 1'b1;
          if (wait_q[p] == WAIT_W'(1)) begin
            state_next[p] = LBS_PEER_UP;
            went_up[p]    = 1'b1;
          end
        end

        // Announcements
        if (good && (state_q[p] != LBS_PEER_DOWN)) begin
          if (good_status && (good_state != LBS_NODE_IN_SERVICE)) begin
            state_next[p] = LBS_PEER_JOINING;
            went_up[p]    = 1'b0;
            wait_next[p]  = '0;
          end else if (good_status && good_rejoin_valid && rejoin_near) begin
            state_next[p] = LBS_PEER_JOINING;
            went_up[p]    = 1'b0;
            wait_next[p]  = rejoin_ahead[WAIT_W-1:0];
          end else if ((state_next[p] == LBS_PEER_JOINING) && (wait_next[p] == '0)) begin
            wait_next[p] = WAIT_W'(1);
          end
        end

        // Reset of one end of a flow
        if (good && good_status) begin
          flagged_next[p] = good_reset_flag;
          purge_req[p]    = good_reset_flag && !flagged_q[p];
        end

        if (!check_even && !alive && !conn_fail && (state_next[p] != LBS_PEER_DOWN) &&
            (count_q[p] == TIMEOUT)) begin
          state_next[p] = LBS_PEER_DOWN;
          went_up[p]    = 1'b0;
        end
      end

      // Software fence, which wins over a timeout or a good cell
      if (ctrl.fence_set[p]) begin
        state_next[p] = LBS_PEER_DOWN;
        went_up[p]    = 1'b0;
      end else if (ctrl.fence_clear[p] && (state_q[p] == LBS_PEER_DOWN)) begin
        state_next[p] = LBS_PEER_JOINING;
        heard_next[p] = 1'b0;
        count_next[p] = '0;
        wait_next[p]  = '0;
      end

      if ((state_next[p] == LBS_PEER_DOWN) && (state_q[p] != LBS_PEER_DOWN)) begin
        went_down[p] = 1'b1;
        wait_next[p] = '0;
      end

      // The node itself is always up, so its own entry idles and the outputs show it up. Its
      // loopback cells fail the stamp check when the fabric corrupts what it sends, and a
      // timeout there would silence its own slot for good.
      if (self[p]) begin
        state_next[p] = LBS_PEER_JOINING;
        count_next[p] = '0;
        wait_next[p]  = '0;
        heard_next[p] = 1'b0;
        went_down[p]  = 1'b0;
        went_up[p]    = 1'b0;
      end
    end
  end

  // Purges, one a cycle
  always_comb begin
    purge_pend_next = purge_pend_q;
    purge_any       = 1'b0;
    purge_pick      = '0;
    for (int p = N - 1; p >= 0; p--) begin
      if (purge_pend_q[p]) begin
        purge_any  = 1'b1;
        purge_pick = NODE_BITS'(p);
      end
    end
    if (purge_any) purge_pend_next[purge_pick] = 1'b0;
    purge_pend_next = purge_pend_next | purge_req;
  end

  // Event counts, one a cycle, from the registered state changes
  always_comb begin
    down_new = '0;
    up_new   = '0;
    for (int p = 0; p < N; p++) begin
      down_new = down_new + EVENT_W'(went_down_q[p]);
      up_new   = up_new + EVENT_W'(went_up_q[p]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < N; p++) begin
        state_q[p] <= LBS_PEER_JOINING;
        count_q[p] <= '0;
        wait_q[p]  <= '0;
        view_q[p]  <= '0;
      end
      heard_q      <= '0;
      flagged_q    <= '0;
      purge_pend_q <= '0;
      went_down_q  <= '0;
      went_up_q    <= '0;
      down_pend_q  <= '0;
      up_pend_q    <= '0;
      peer_down    <= 1'b0;
      peer_up      <= 1'b0;
      purge_valid  <= 1'b0;
      purge        <= '0;
    end else begin
      for (int p = 0; p < N; p++) begin
        state_q[p] <= state_next[p];
        count_q[p] <= count_next[p];
        wait_q[p]  <= wait_next[p];
      end
      heard_q      <= heard_next;
      flagged_q    <= flagged_next;
      purge_pend_q <= purge_pend_next;

      // Fence reports
      if (vector_valid) view_q[pair_src] <= vector;
      else if (pair_valid) begin
        view_q[pair_src][{pair_index, 1'b0}] <= pair_bits[0];
        view_q[pair_src][{pair_index, 1'b1}] <= pair_bits[1];
      end

      went_down_q <= went_down;
      went_up_q   <= went_up;
      down_pend_q <= down_pend_q + down_new - EVENT_W'(down_pend_q != '0);
      up_pend_q   <= up_pend_q + up_new - EVENT_W'(up_pend_q != '0);
      peer_down   <= (down_pend_q != '0);
      peer_up     <= (up_pend_q != '0);

      purge_valid <= purge_any;
      purge       <= '0;
      purge.src   <= LBS_NODE_W'(purge_pick);
    end
  end

  // Outputs, the node itself up, and absent nodes shown down and not fenced
  always_comb begin
    for (int p = 0; p < LBS_MAX_NODES; p++) begin
      if (p < N) begin
        peer_state[p] = self[p] ? LBS_PEER_UP : state_q[p];
        fence_view[p] = view_q[p];
        fence_vec[p]  = !self[p] && (state_q[p] == LBS_PEER_DOWN);
      end else begin
        peer_state[p] = LBS_PEER_DOWN;
        fence_view[p] = '0;
        fence_vec[p]  = 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // No wait while down, and no up peer while this node is out of service
  for (genvar p = 0; p < N; p++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_n)
        (state_q[p] == LBS_PEER_DOWN) |-> (wait_q[p] == '0));
    assert property (@(posedge clk) disable iff (!rst_n)
        (state_q[p] == LBS_PEER_UP) && !in_service |-> $past(
        in_service
    ));
    // The timeout runs only for a peer heard from, joining or up, and fires at its bound
    assert property (@(posedge clk) disable iff (!rst_n) count_q[p] <= TIMEOUT);
    assert property (@(posedge clk) disable iff (!rst_n) !heard_q[p] |-> (count_q[p] == '0));
    assert property (@(posedge clk) disable iff (!rst_n) (state_q[p] == LBS_PEER_UP) |-> heard_q[p]);
    assert property (@(posedge clk) disable iff (!rst_n)
        in_service && !self[p] && (state_q[p] != LBS_PEER_DOWN) && (count_q[p] == TIMEOUT) &&
        !check_even && !conn_fail && !(alive_valid && (alive_id == NODE_BITS'(p)))
        |=> (state_q[p] == LBS_PEER_DOWN) && (wait_q[p] == '0));
  end
  assert property (@(posedge clk) disable iff (!rst_n) (down_pend_q <= EVENT_W'(2 * N)));
  assert property (@(posedge clk) disable iff (!rst_n) (up_pend_q <= EVENT_W'(2 * N)));
`endif

endmodule
