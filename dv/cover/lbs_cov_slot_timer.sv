// Cover points of the marker faults and of every node-state transition
module lbs_cov_slot_timer
  import lbs_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input lbs_ctrl_t     ctrl,
    input lbs_time_t     slot_time,
    input lbs_timer_ev_t ev
);

  covergroup timer_events with function sample (lbs_timer_ev_t event_in);
    drift: coverpoint event_in.drift {bins hit = {1};}
    lock_lost: coverpoint event_in.lock_lost {bins hit = {1};}
  endgroup

  timer_events events = new();

  always @(posedge clk) if (rst_n) events.sample(ev);

  typedef struct packed {
    logic unlocked_to_syncing;
    logic syncing_to_in_service;
    logic master_to_in_service;
    logic syncing_to_unlocked;
    logic in_service_to_unlocked;
  } moves_t;

  lbs_node_state_e previous;
  logic            master_q;
  moves_t          moves;

  // A datapath reset counts as a move to unlocked, so the previous state is kept through it
  always_ff @(posedge clk) begin
    previous <= slot_time.node_state;
    master_q <= ctrl.master_start;
  end

  always_comb begin
    moves = '0;
    case ({
      previous, slot_time.node_state
    })
      {LBS_NODE_UNLOCKED, LBS_NODE_SYNCING} : moves.unlocked_to_syncing = 1'b1;
      {
        LBS_NODE_SYNCING, LBS_NODE_IN_SERVICE
      } : begin
        moves.syncing_to_in_service = !master_q;
        moves.master_to_in_service  = master_q;
      end
      {LBS_NODE_SYNCING, LBS_NODE_UNLOCKED} : moves.syncing_to_unlocked = 1'b1;
      {LBS_NODE_IN_SERVICE, LBS_NODE_UNLOCKED} : moves.in_service_to_unlocked = 1'b1;
      default: ;
    endcase
  end

  covergroup node_states with function sample (moves_t moves_in);
    unlocked_to_syncing: coverpoint moves_in.unlocked_to_syncing {bins hit = {1};}
    syncing_to_in_service: coverpoint moves_in.syncing_to_in_service {bins hit = {1};}
    master_to_in_service: coverpoint moves_in.master_to_in_service {bins hit = {1};}
    syncing_to_unlocked: coverpoint moves_in.syncing_to_unlocked {bins hit = {1};}
    in_service_to_unlocked: coverpoint moves_in.in_service_to_unlocked {bins hit = {1};}
  endgroup

  node_states states = new();

  always @(posedge clk) states.sample(moves);

endmodule
