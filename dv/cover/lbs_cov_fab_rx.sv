// Cover points of the receive checks and of every peer-state transition
module lbs_cov_fab_rx
  import lbs_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input lbs_rx_ev_t      ev,
    input lbs_peer_state_e peer_state[LBS_MAX_NODES]
);

  covergroup rx_events @(posedge clk);
    crc_err_s1: coverpoint ev.crc_err_s1 iff (rst_n) {bins hit = {1};}
    crc_err_s2: coverpoint ev.crc_err_s2 iff (rst_n) {bins hit = {1};}
    stamp_err: coverpoint ev.stamp_err iff (rst_n) {bins hit = {1};}
    dst_err: coverpoint ev.dst_err iff (rst_n) {bins hit = {1};}
    not_in_service: coverpoint ev.not_in_service iff (rst_n) {bins hit = {1};}
    epoch_err: coverpoint ev.epoch_err iff (rst_n) {bins hit = {1};}
    peer_down: coverpoint ev.peer_down iff (rst_n) {bins hit = {1};}
    misalign: coverpoint ev.misalign iff (rst_n) {bins hit = {1};}
  endgroup

  rx_events events = new();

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

  covergroup peer_states @(posedge clk);
    up_to_joining: coverpoint moves.up_to_joining iff (rst_n) {bins hit = {1};}
    joining_to_up: coverpoint moves.joining_to_up iff (rst_n) {bins hit = {1};}
    up_to_down: coverpoint moves.up_to_down iff (rst_n) {bins hit = {1};}
    joining_to_down: coverpoint moves.joining_to_down iff (rst_n) {bins hit = {1};}
    down_to_joining: coverpoint moves.down_to_joining iff (rst_n) {bins hit = {1};}
  endgroup

  peer_states states = new();

endmodule
