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

  localparam int unsigned PaddedW = 32 * ((DATA_W + 31) / 32);

  // Data bits covered by check bit j. Data bit i sits at the i-th number from 3 up that is not a
  // power of two. The mask is filled a word at a time, which keeps elaboration fast in tools that
  // copy the whole vector on every write.
  function automatic logic [PaddedW-1:0] check_mask(int unsigned j);
    logic [PaddedW-1:0] mask;
    logic [31:0] mask_word;
    int unsigned position;
    position = 3;
    for (int unsigned i = 0; i < PaddedW; i += 32) begin
      for (int unsigned b = 0; b < 32; b++) begin
        if ((position & (position - 1)) == 0) begin
          position++;
        end
        mask_word[b] = ((position >> j) & 1) != 0;
        position++;
      end
      mask[i+:32] = mask_word;
    end
    return mask;
  endfunction

  logic [HammingW-1:0] check;

  for (genvar j = 0; j < HammingW; j++) begin : gen_check
    localparam logic [PaddedW-1:0] Mask = check_mask(j);
    assign check[j] = ^(data & Mask[DATA_W-1:0]);
  end

  assign code = {^{check, data}, check, data};

endmodule
