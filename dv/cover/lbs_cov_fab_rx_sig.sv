// Cover points of the BvN signature compare between peers
module lbs_cov_fab_rx_sig (
    input logic clk,
    input logic rst_n,
    input logic sig_stop,
    input logic sig_peer,
    input logic majority
);

  typedef struct packed {
    logic stop;
    logic one_peer;
  } sig_t;

  sig_t events;
  logic stop_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stop_q <= 1'b0;
    else stop_q <= sig_stop;
  end

  // A difference counted against one peer leaves this node running
  always_comb begin
    events.stop     = sig_stop && !stop_q;
    events.one_peer = sig_peer && !sig_stop && !majority;
  end

  covergroup signature_events with function sample (sig_t events_in);
    stop: coverpoint events_in.stop {bins hit = {1};}
    one_peer: coverpoint events_in.one_peer {bins hit = {1};}
  endgroup

  signature_events signature = new();

  always @(posedge clk) if (rst_n) signature.sample(events);

endmodule
