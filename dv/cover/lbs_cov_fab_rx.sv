// Cover points of the receive checks and of every peer-state transition
module lbs_cov_fab_rx
  import lbs_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input lbs_rx_ev_t      ev,
    input lbs_peer_state_e peer_state[LBS_MAX_NODES]
);

  covergroup rx_events with function sample (lbs_rx_ev_t event_in);
    crc_err_s1: coverpoint event_in.crc_err_s1 {bins hit = {1};}
    crc_err_s2: coverpoint event_in.crc_err_s2 {bins hit = {1};}
    stamp_err: coverpoint event_in.stamp_err {bins hit = {1};}
    dst_err: coverpoint event_in.dst_err {bins hit = {1};}
    not_in_service: coverpoint event_in.not_in_service {bins hit = {1};}
    epoch_err: coverpoint event_in.epoch_err {bins hit = {1};}
    peer_down: coverpoint event_in.peer_down {bins hit = {1};}
    misalign: coverpoint event_in.misalign {bins hit = {1};}
  endgroup

  rx_events events = new();

  always @(posedge clk) if (rst_n) events.sample(ev);

  // Peer-state moves of any peer in this cycle
  typedef struct packed {
    logic up_to_joining;
    logic joining_to_up;
    logic up_to_down;
    logic joining_to_down;
    logic down_to_joining;
  } moves_t;

  lbs_peer_state_e previous[LBS_MAX_NODES];
  moves_t          moves;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < LBS_MAX_NODES; p++) previous[p] <= LBS_PEER_JOINING;
    end else begin
      previous <= peer_state;
    end
  end

  always_comb begin
    moves = '0;
    for (int p = 0; p < LBS_MAX_NODES; p++) begin
      case ({
        previous[p], peer_state[p]
      })
        {LBS_PEER_UP, LBS_PEER_JOINING} :   moves.up_to_joining = 1'b1;
        {LBS_PEER_JOINING, LBS_PEER_UP} :   moves.joining_to_up = 1'b1;
        {LBS_PEER_UP, LBS_PEER_DOWN} :      moves.up_to_down = 1'b1;
        {LBS_PEER_JOINING, LBS_PEER_DOWN} : moves.joining_to_down = 1'b1;
        {LBS_PEER_DOWN, LBS_PEER_JOINING} : moves.down_to_joining = 1'b1;
        default:                            ;
      endcase
    end
  end

  covergroup peer_states with function sample (moves_t moves_in);
    up_to_joining: coverpoint moves_in.up_to_joining {bins hit = {1};}
    joining_to_up: coverpoint moves_in.joining_to_up {bins hit = {1};}
    up_to_down: coverpoint moves_in.up_to_down {bins hit = {1};}
    joining_to_down: coverpoint moves_in.joining_to_down {bins hit = {1};}
    down_to_joining: coverpoint moves_in.down_to_joining {bins hit = {1};}
  endgroup

  peer_states states = new();

  always @(posedge clk) if (rst_n) states.sample(moves);

endmodule
