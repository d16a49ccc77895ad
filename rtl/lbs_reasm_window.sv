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
  localparam int unsigned Steps = ExtBytes / CoarseBytes;
  localparam int unsigned PadSteps = PadBytes / CoarseBytes;

  // The payload sits above 128 zero bytes, so a negative offset (a partial beat in front) and an
  // offset past the payload both read zeros.
  logic [8*ExtBytes-1:0] extended;
  logic [     Steps-1:0] step_hit;
  logic [8*MidBytes-1:0] coarse;
  logic [8*MidBytes-1:0] coarse_q;
  logic [           3:0] fine_q;
  logic [           7:0] nbytes_q;
  logic [LBS_BEAT_W-1:0] fine;
  logic [LBS_BEAT_W-1:0] keep_mask;

  assign extended = {
    {(8 * (ExtBytes - PadBytes) - LBS_PAYLOAD_W) {1'b0}}, payload, {(8 * PadBytes) {1'b0}}
  };

  // Coarse shift by 16-byte steps, as a one-hot select. The step is decoded from the offset
  // without adding the pad first (the pad is a whole number of steps), which keeps the adder
  // carry out of the select's fan-out.
  always_comb begin
    for (int k = 0; k < int'(Steps); k++) begin
      step_hit[k] = offset[9:4] == 6'(k - int'(PadSteps));
    end
    coarse = '0;
    for (int k = 0; k < int'(Steps); k++) begin
      coarse = coarse | ({(8 * MidBytes) {step_hit[k]}} &
                         (8 * MidBytes)'(extended >> (k * 8 * CoarseBytes)));
    end
  end

  always_ff @(posedge clk) begin
    coarse_q <= coarse;
    fine_q   <= offset[3:0];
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
