// Cover point of a refused register write
module lbs_cov_csr (
    input logic clk,
    input logic preset_n,
    input logic refused,
    input logic write_done
);

  covergroup csr_events with function sample (logic refused_in);
    write_refused: coverpoint refused_in {bins hit = {1};}
  endgroup

  csr_events events = new();

  // The refusal term stays high between accesses, so it only counts in the cycle a write ends
  always @(posedge clk) if (preset_n) events.sample(refused && write_done);

endmodule
