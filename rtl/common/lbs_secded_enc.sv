// SECDED encoder, an extended Hamming code. The code word keeps the data in its low DATA_W bits,
// the Hamming check bits above them and the overall parity bit on top. Data bit i sits at the
// Hamming position of the i-th number from 3 up that is not a power of two.
module lbs_secded_enc #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CODE_W = DATA_W + lbs_pkg::secded_check_bits(DATA_W)
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code
);

  localparam int unsigned HammingW = lbs_pkg::secded_check_bits(DATA_W) - 1;

  function automatic int unsigned position(int unsigned index);
    int unsigned result;
    result = index + 3;
    for (int unsigned bit_index = 2; bit_index < 32; bit_index++) begin
      if ((32'd1 << bit_index) <= result) begin
        result++;
      end
    end
    return result;
  endfunction

  // Data bits covered by each check bit
  function automatic logic [HammingW-1:0][DATA_W-1:0] check_masks();
    logic [HammingW-1:0][DATA_W-1:0] masks;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      for (int unsigned j = 0; j < HammingW; j++) begin
        masks[j][i] = ((position(i) >> j) & 1) != 0;
      end
    end
    return masks;
  endfunction

  localparam logic [HammingW-1:0][DATA_W-1:0] Masks = check_masks();

  logic [HammingW-1:0] check;

  always_comb begin
    for (int unsigned j = 0; j < HammingW; j++) begin
      check[j] = ^(data & Masks[j]);
    end
  end

  assign code = {^{check, data}, check, data};

endmodule
