// SECDED decoder for the code of lbs_secded_enc. A single flipped bit anywhere in the word is
// corrected and flagged; two flipped bits, or a syndrome that points past the word, are flagged
// as uncorrectable and the data is passed on as read.
module lbs_secded_dec #(
    parameter  int unsigned DATA_W = 64,
    localparam int unsigned CODE_W = DATA_W + lbs_pkg::secded_check_bits(DATA_W)
) (
    input  logic [CODE_W-1:0] code,
    output logic [DATA_W-1:0] data,
    output logic              single_err,
    output logic              double_err
);

  localparam int unsigned HammingW = lbs_pkg::secded_check_bits(DATA_W) - 1;
  localparam int unsigned LastPosition = DATA_W + HammingW;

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

  // Hamming position of one data bit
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

  logic [  DATA_W-1:0] stored_data;
  logic [HammingW-1:0] stored_check;
  logic [HammingW-1:0] syndrome;
  logic                parity_odd;
  logic                correctable;
  logic [  DATA_W-1:0] flip;

  assign stored_data  = code[DATA_W-1:0];
  assign stored_check = code[DATA_W+:HammingW];

  // Syndrome
  for (genvar j = 0; j < HammingW; j++) begin : gen_syndrome
    localparam logic [PaddedW-1:0] Mask = check_mask(j);
    assign syndrome[j] = stored_check[j] ^ (^(stored_data & Mask[DATA_W-1:0]));
  end

  assign parity_odd  = ^code;
  assign correctable = 32'(syndrome) <= LastPosition;

  // Correction
  for (genvar i = 0; i < DATA_W; i++) begin : gen_flip
    localparam logic [HammingW-1:0] Syndrome = HammingW'(position(i));
    assign flip[i] = parity_odd && (syndrome == Syndrome);
  end

  assign data       = stored_data ^ flip;
  assign single_err = parity_odd && correctable;
  assign double_err = parity_odd ? !correctable : (syndrome != '0);

`ifndef SYNTHESIS
  always_comb begin
    assert final ($isunknown(code) || !(single_err && double_err))
    else $error("SECDED flags both a single and a double error");
  end
`endif

endmodule
