// Two-stage byte window over a cell payload, with the bytes past the count cleared
module lbs_reasm_window (
    input  logic                              clk,
    input  logic [lbs_pkg::LBS_PAYLOAD_W-1:0] payload,
    input  logic [                       9:0] offset,
    input  logic [                       7:0] nbytes,
    output logic [   lbs_pkg::LBS_BEAT_W-1:0] data
);

  import lbs_pkg::*;

  localparam int unsigned PadBytes = LBS_BEAT_BYTES;
  localparam int unsigned ExtBytes = 3 * LBS_BEAT_BYTES;
  localparam int unsigned CoarseBytes = 16;
  localparam int unsigned MidBytes = LBS_BEAT_BYTES + CoarseBytes;

  // The payload sits above 128 zero bytes, so a negative offset (a partial beat in front) and an
  // offset past the payload both read zeros.
  logic [8*ExtBytes-1:0] extended;
  logic [           9:0] start;
  logic [8*MidBytes-1:0] coarse;
  logic [8*MidBytes-1:0] coarse_q;
  logic [           3:0] fine_q;
  logic [           7:0] nbytes_q;
  logic [LBS_BEAT_W-1:0] fine;
  logic [LBS_BEAT_W-1:0] keep_mask;

  assign extended = {
    {(8 * (ExtBytes - PadBytes) - LBS_PAYLOAD_W) {1'b0}}, payload, {(8 * PadBytes) {1'b0}}
  };
  assign start = offset + 10'(PadBytes);

  // Coarse shift by 16-byte steps
  assign coarse = (8 * MidBytes)'(extended >> (32'(start[9:4]) * 8 * CoarseBytes));

  always_ff @(posedge clk) begin
    coarse_q <= coarse;
    fine_q   <= start[3:0];
    nbytes_q <= nbytes;
  end

  // Fine shift and byte mask
  assign fine = LBS_BEAT_W'(coarse_q >> (32'(fine_q) * 8));

  always_comb begin
    for (int b = 0; b < LBS_BEAT_BYTES; b++) begin
      keep_mask[8*b+:8] = (8'(b) < nbytes_q) ? 8'hff : 8'h00;
    end
  end

  always_ff @(posedge clk) begin
    data <= fine & keep_mask;
  end

endmodule
