// Cover point of a refused register write
module lbs_cov_csr (
    input logic clk,
    input logic preset_n,
    input logic refused
);

  covergroup csr_events @(posedge clk);
    write_refused: coverpoint refused iff (preset_n) {bins hit = {1};}
  endgroup

  csr_events events = new();

endmodule
