// Cover points of the CIOQ scheduler: vetoes, frame clears, excluded nodes and the voter states
module lbs_cov_cioq_sched
  import lbs_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         live,
    input lbs_cioq_ev_t ev,

    // Counts cleared at a frame start while some pair still requests
    input logic clear,
    input logic pending,

    // A match slot left empty because its intermediate is excluded
    input logic step_excluded,

    // Decision of a round: a peer's list of 63 in force, excluded rows left out
    input logic decide,
    input logic list_all,
    input logic decide_excluded,

    input logic [1:0] state
);

  localparam logic [1:0] Waiting = 2'd0;
  localparam logic [1:0] Holding = 2'd1;
  localparam logic [1:0] Voter = 2'd2;

  typedef struct packed {
    logic one_row;
    logic all_rows;
  } veto_t;

  typedef struct packed {
    logic clear;
    logic excluded_slot;
    logic excluded_rows;
  } frame_t;

  typedef struct packed {
    logic waiting_to_holding;
    logic holding_to_voter;
    logic holding_to_waiting;
    logic out_of_step;
    logic rejoin_holding;
    logic rejoin_voter;
  } state_t;

  veto_t        vetoes;
  frame_t       frames;
  state_t       states;
  logic   [1:0] state_q;
  logic         stepped_out_q;

  // The flag marks a node that left the voters by the signature vote, until it is a voter again.
  // Leaving service or the mode starts over from waiting by another way, so it clears the flag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= Waiting;
      stepped_out_q <= 1'b0;
    end else begin
      state_q <= state;
      if (!live || (state == Voter)) stepped_out_q <= 1'b0;
      else if (ev.out_of_step) stepped_out_q <= 1'b1;
    end
  end

  always_comb begin
    vetoes.one_row            = ev.vetoed == (LBS_NODE_W + 1)'(1);
    vetoes.all_rows           = live && decide && list_all;

    frames.clear              = live && clear && pending;
    frames.excluded_slot      = live && step_excluded;
    frames.excluded_rows      = live && decide && decide_excluded;

    states.waiting_to_holding = (state_q == Waiting) && (state == Holding);
    states.holding_to_voter   = (state_q == Holding) && (state == Voter);
    states.holding_to_waiting = (state_q == Holding) && (state == Waiting) && live;
    states.out_of_step        = ev.out_of_step;
    states.rejoin_holding     = stepped_out_q && states.waiting_to_holding;
    states.rejoin_voter       = stepped_out_q && states.holding_to_voter;
  end

  covergroup cioq_vetoes with function sample (veto_t vetoes_in);
    one_row: coverpoint vetoes_in.one_row {bins hit = {1};}
    all_rows: coverpoint vetoes_in.all_rows {bins hit = {1};}
  endgroup

  covergroup cioq_frames with function sample (frame_t frames_in);
    clear: coverpoint frames_in.clear {bins hit = {1};}
    excluded_slot: coverpoint frames_in.excluded_slot {bins hit = {1};}
    excluded_rows: coverpoint frames_in.excluded_rows {bins hit = {1};}
  endgroup

  covergroup cioq_states with function sample (state_t states_in);
    waiting_to_holding: coverpoint states_in.waiting_to_holding {bins hit = {1};}
    holding_to_voter: coverpoint states_in.holding_to_voter {bins hit = {1};}
    holding_to_waiting: coverpoint states_in.holding_to_waiting {bins hit = {1};}
    out_of_step: coverpoint states_in.out_of_step {bins hit = {1};}
    rejoin_holding: coverpoint states_in.rejoin_holding {bins hit = {1};}
    rejoin_voter: coverpoint states_in.rejoin_voter {bins hit = {1};}
  endgroup

  cioq_vetoes vetoes_points = new();
  cioq_frames frames_points = new();
  cioq_states states_points = new();

  always @(posedge clk) begin
    if (rst_n) begin
      vetoes_points.sample(vetoes);
      frames_points.sample(frames);
      states_points.sample(states);
    end
  end

endmodule
