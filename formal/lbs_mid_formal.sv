// Proof harness of the intermediate store
module lbs_mid_formal
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_N4_MIN
) (
    input logic clk,

    // Held constant after the first cycle
    input logic [  LBS_NODE_W-1:0] node_id,
    input logic [LBS_LAMBDA_W-1:0] lambda,
    input logic [    LBS_NODE_W:0] track_sel,

    input lbs_node_state_e                       state_in,
    input logic                                  jump_in,
    input logic            [     LBS_SLOT_W-1:0] jump_slot_in,
    input logic            [2*LBS_MAX_NODES-1:0] peer_in,
    input logic                                  wr_valid_in,
    input logic            [     LBS_NODE_W-1:0] wr_dst_in,
    input logic            [     LBS_NODE_W-1:0] wr_delta_in,
    input logic            [               15:0] wr_tag_in
);

  localparam int unsigned N = CFG.nodes;
  localparam int unsigned NODE_BITS = $clog2(N);
  localparam int unsigned L_SLOTS = 6;
  localparam int unsigned REJOIN_CYCLES = 2 * (N + 2);
  localparam int unsigned START_CYCLES = 6;

  typedef logic [LBS_SLOT_W-1:0] slot_t;

  // Reset in the first cycle, free constants from then on
  logic                    rst_n = 1'b0;
  logic                    warm = 1'b0;
  logic [  LBS_NODE_W-1:0] node_id_q;
  logic [LBS_LAMBDA_W-1:0] lambda_q;
  logic [    LBS_NODE_W:0] track_sel_q;

  always_ff @(posedge clk) begin
    rst_n       <= 1'b1;
    warm        <= rst_n;
    node_id_q   <= node_id;
    lambda_q    <= lambda;
    track_sel_q <= track_sel;
  end

  always_comb begin
    assume (32'(node_id) < N);
    assume (lambda != '0);
`ifdef LBS_FORMAL_PIN
    assume (node_id == '0 && lambda == 4'd1);
`endif
    if (rst_n) begin
      assume (node_id == node_id_q);
      assume (lambda == lambda_q);
      assume (track_sel == track_sel_q);
    end
  end

  // Slot count from a free start; no reset, so its first value is free
  slot_t       slot_q;
  logic        odd_q;
  logic        jumped = 1'b0;
  slot_t [1:0] slot_hist;

  always_ff @(posedge clk) begin
    odd_q  <= !odd_q;
    jumped <= odd_q && jump_in && (state_in != LBS_NODE_IN_SERVICE);
    if (odd_q)
      slot_q <= (jump_in && (state_in != LBS_NODE_IN_SERVICE)) ? jump_slot_in : slot_q + 1'b1;
    slot_hist <= {slot_hist[0], slot_q};
  end

  // Node state, with the time out of service before a return
  logic [3:0] out_cycles = 4'(REJOIN_CYCLES - START_CYCLES);
  logic [1:0] service_hist = '0;
  logic       in_service;

  assign in_service = state_in == LBS_NODE_IN_SERVICE;

  // A jump that moves the slot phase modulo N restarts the syncing time, because the learned
  // timing of a node returning to service agrees with the phase it synced to
  logic phase_jump;

  assign phase_jump = odd_q && jump_in && !in_service &&
      (jump_slot_in[NODE_BITS-1:0] != NODE_BITS'(slot_q + 1'b1));

  always_ff @(posedge clk) begin
    service_hist <= {service_hist[0], in_service};
    if (in_service || phase_jump) out_cycles <= '0;
    else if (out_cycles != '1) out_cycles <= out_cycles + 1'b1;
  end

  always_comb begin
    assume (state_in != lbs_node_state_e'(2'd3));
    assume (!in_service || service_hist[0] || (!jumped && (32'(out_cycles) >= REJOIN_CYCLES)));
`ifdef LBS_FORMAL_STEADY
    assume (!jump_in && (in_service || !service_hist[0]));
`endif
  end

  // Unit inputs
  lbs_time_t       slot_time;
  lbs_ctrl_t       ctrl;
  lbs_peer_state_e peer_state[LBS_MAX_NODES];
  lbs_mid_wr_t     mid_wr;
  slot_t           port_slot;

  always_comb begin
    slot_time            = '0;
    slot_time.slot       = slot_q;
    slot_time.odd        = odd_q;
    slot_time.node_state = state_in;

    ctrl                 = '0;
    ctrl.node_id         = node_id;
    ctrl.lambda          = lambda;

    for (int p = 0; p < LBS_MAX_NODES; p++) begin
      peer_state[p] = lbs_peer_state_e'(peer_in[2*p+:2]);
      assume (peer_in[2*p+:2] != 2'd3);
    end

    // The cell was on the port two cycles ago, in receive slot port_slot
    port_slot = slot_hist[1] - slot_t'(lambda);
    mid_wr = '0;
    mid_wr.dst = wr_dst_in;
    mid_wr.mslot = port_slot - slot_t'(L_SLOTS) - slot_t'(wr_delta_in);
    mid_wr.word = LBS_CELL_W'(wr_tag_in);

    if (wr_valid_in) begin
      assume (!odd_q);
      assume (service_hist[1] && warm);
      assume (32'(wr_dst_in) < N);
      assume (32'(wr_delta_in) < N);
      assume (NODE_BITS'(mid_wr.mslot + slot_t'(node_id)) == '0);
    end
  end

  logic        mid_rd_valid;
  lbs_mid_rd_t mid_rd;
  lbs_mid_ev_t ev;

  lbs_mid #(
      .CFG(CFG)
  ) u_mid (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot_time   (slot_time),
      .ctrl        (ctrl),
      .peer_state  (peer_state),
      .mid_wr_valid(wr_valid_in),
      .mid_wr      (mid_wr),
      .mid_rd_valid(mid_rd_valid),
      .mid_rd      (mid_rd),
      .ev          (ev)
  );

  lbs_mid_props #(
      .CFG      (CFG),
      .TRACK_ALL(1'b0)
  ) u_props (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot_time   (slot_time),
      .ctrl        (ctrl),
      .mid_wr_valid(wr_valid_in),
      .mid_wr      (mid_wr),
      .mid_rd_valid(mid_rd_valid),
      .mid_rd      (mid_rd),
      .ev          (ev),
      .track_sel   (track_sel)
  );

  // Reachability of the cases the properties speak about
  c_delivered_stored :
  cover property (@(posedge clk) (u_props.shown_vec != '0) && !u_mid.wr_bypass && !u_mid.cut_take);
  c_second_arrival :
  cover property (@(posedge clk) u_props.second_vec != '0);
  c_check_drop :
  cover property (@(posedge clk) u_props.check_vec != '0);
`ifndef LBS_FORMAL_STEADY
  c_late_drop :
  cover property (@(posedge clk) u_props.late_drop);
`endif

endmodule
