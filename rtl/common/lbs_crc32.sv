// Pipelined CRC-32 of a whole word: polynomial 04C11DB7, not reflected, start value and final
// XOR FFFFFFFF, bit DATA_W-1 entering first. The CRC is linear in the data, so each result bit
// is the parity of the data bits under a constant mask, computed at elaboration, plus a constant
// for the start value. Each parity is split into a tree of STAGES registered levels.
module lbs_crc32 #(
    parameter int unsigned DATA_W = 2048,
    parameter int unsigned STAGES = 2
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic [DATA_W-1:0] data,
    output logic              out_valid,
    output logic [      31:0] crc
);

  localparam logic [31:0] Polynomial = 32'h04c1_1db7;
  localparam logic [31:0] StartValue = 32'hffff_ffff;
  localparam logic [31:0] FinalXor = 32'hffff_ffff;
  localparam int unsigned PaddedW = 32 * ((DATA_W + 31) / 32);

  // One shift of the serial CRC with a zero data bit
  function automatic logic [31:0] shift_zero(logic [31:0] state);
    return {state[30:0], 1'b0} ^ (state[31] ? Polynomial : 32'h0);
  endfunction

  // Mask of the data bits that reach CRC bit k. Data bit i leaves i more shifts after it enters,
  // and a lone 1 entering a zero register leaves the polynomial there. The mask is filled a word
  // at a time, which keeps elaboration fast in tools that copy the whole vector on every write.
  function automatic logic [PaddedW-1:0] data_mask(logic [4:0] k);
    logic [PaddedW-1:0] mask;
    logic [31:0] mask_word;
    logic [31:0] term;
    term = Polynomial;
    for (int unsigned i = 0; i < PaddedW; i += 32) begin
      for (int unsigned b = 0; b < 32; b++) begin
        mask_word[b] = term[k];
        term = shift_zero(term);
      end
      mask[i+:32] = mask_word;
    end
    return mask;
  endfunction

  // Start value shifted through a zero word, and the final XOR
  function automatic logic [31:0] constant_term();
    logic [31:0] state;
    state = StartValue;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      state = shift_zero(state);
    end
    return state ^ FinalXor;
  endfunction

  // Smallest fan-in whose STAGES-th power covers the word
  function automatic int unsigned stage_fanin();
    int unsigned fanin;
    longint unsigned reach;
    fanin = 1;
    reach = 1;
    while (reach < longint'(DATA_W)) begin
      fanin++;
      reach = 1;
      for (int unsigned s = 0; s < STAGES; s++) begin
        reach = reach * fanin;
      end
    end
    return fanin;
  endfunction

  localparam int unsigned Fanin = (DATA_W > 1) ? stage_fanin() : 2;

  // Partial sums left after the given number of stages
  function automatic int unsigned stage_width(int unsigned stage);
    int unsigned width;
    width = DATA_W;
    for (int unsigned s = 0; s < stage; s++) begin
      width = (width + Fanin - 1) / Fanin;
    end
    return width;
  endfunction

  localparam logic [31:0] Constant = constant_term();

  if (STAGES < 1) begin : gen_bad_stages
    $error("lbs_crc32 needs at least one stage");
  end

  logic [STAGES-1:0] valid_q;

  for (genvar s = 0; s < STAGES; s++) begin : gen_stage
    localparam int unsigned InW = stage_width(s);
    localparam int unsigned OutW = stage_width(s + 1);

    logic [31:0][       InW-1:0] stage_in;
    logic [31:0][      OutW-1:0] sums;
    logic [31:0][      OutW-1:0] sums_q;
    logic [31:0][OutW*Fanin-1:0] padded;

    // Stage input: the masked data, or the previous stage's sums
    for (genvar k = 0; k < 32; k++) begin : gen_bit
      if (s == 0) begin : gen_first
        localparam logic [PaddedW-1:0] Mask = data_mask(5'(k));
        assign stage_in[k] = data & Mask[DATA_W-1:0];
      end else begin : gen_later
        assign stage_in[k] = gen_stage[s-1].sums_q[k];
      end

      assign padded[k] = (OutW * Fanin)'(stage_in[k]);

      for (genvar g = 0; g < OutW; g++) begin : gen_group
        assign sums[k][g] = ^padded[k][g*Fanin+:Fanin];
      end
    end

    always_ff @(posedge clk) begin
      sums_q <= sums;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= STAGES'({valid_q, in_valid});
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < 32; k++) begin
      crc[k] = gen_stage[STAGES-1].sums_q[k][0] ^ Constant[k];
    end
  end

  assign out_valid = valid_q[STAGES-1];

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(crc))
  else $error("CRC unknown on a valid output");

  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(data))
  else $error("CRC input unknown on a valid input");
`endif

endmodule
