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

  // Hamming position of one data bit
  function automatic int unsigned hamming_position(int unsigned index);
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

  // Syndrome, from the check bits the encoder gives the stored data. The recoded data and parity
  // bits are not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CODE_W-1:0] recoded;
  /* verilator lint_on UNUSEDSIGNAL */

  lbs_secded_enc #(
      .DATA_W(DATA_W)
  ) u_recode (
      .data(stored_data),
      .code(recoded)
  );

  assign syndrome = stored_check ^ recoded[DATA_W+:HammingW];

  assign parity_odd = ^code;
  assign correctable = 32'(syndrome) <= LastPosition;

  // Correction
  for (genvar i = 0; i < DATA_W; i++) begin : gen_flip
    localparam logic [HammingW-1:0] Syndrome = HammingW'(hamming_position(i));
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
