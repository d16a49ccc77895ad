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

  // Syndrome of each data bit
  function automatic logic [DATA_W-1:0][HammingW-1:0] data_syndromes();
    logic [DATA_W-1:0][HammingW-1:0] syndromes;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      syndromes[i] = HammingW'(position(i));
    end
    return syndromes;
  endfunction

  localparam logic [HammingW-1:0][DATA_W-1:0] Masks = check_masks();
  localparam logic [DATA_W-1:0][HammingW-1:0] Syndromes = data_syndromes();

  logic [  DATA_W-1:0] stored_data;
  logic [HammingW-1:0] stored_check;
  logic [HammingW-1:0] syndrome;
  logic                parity_odd;
  logic                correctable;
  logic [  DATA_W-1:0] flip;

  assign stored_data  = code[DATA_W-1:0];
  assign stored_check = code[DATA_W+:HammingW];

  // Syndrome
  always_comb begin
    for (int unsigned j = 0; j < HammingW; j++) begin
      syndrome[j] = stored_check[j] ^ (^(stored_data & Masks[j]));
    end
  end

  assign parity_odd  = ^code;
  assign correctable = 32'(syndrome) <= LastPosition;

  // Correction
  always_comb begin
    for (int unsigned i = 0; i < DATA_W; i++) begin
      flip[i] = parity_odd && (syndrome == Syndromes[i]);
    end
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
