// Slice of the round that holds a slot, the round number modulo K, one cycle after the slot is
// given. The round number is split into 4-bit chunks, each chunk's share of the residue comes from
// a constant table, and the sum of the shares is reduced by a second table after the register.
// With bump set we take the round of the next slot, which is the current one a cycle later when
// the slot is given in its odd cycle.
module lbs_cioq_round
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    localparam int unsigned K = cioq_slice_rounds(CFG),
    localparam int unsigned SLICE_W = $clog2(K)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [LBS_SLOT_W-1:0] slot,
    input  logic                  bump,
    output logic [   SLICE_W-1:0] slice
);

  localparam int unsigned N = CFG.nodes;
  localparam int unsigned NODE_BITS = $clog2(CFG.nodes);
  localparam int unsigned ROUND_W = LBS_SLOT_W - NODE_BITS;
  localparam bit POWER_OF_TWO = (K & (K - 1)) == 0;
  localparam int unsigned CHUNK_W = 4;
  localparam int unsigned CHUNKS = (ROUND_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned SUM_W = $clog2(CHUNKS * (K - 1) + 2);

  // Share of chunk j with value v: v * 2^(4j) mod K
  function automatic logic [CHUNKS*16*SLICE_W-1:0] share_table();
    logic [CHUNKS*16*SLICE_W-1:0] table_bits;
    int unsigned weight;
    weight = 1;
    for (int unsigned j = 0; j < CHUNKS; j++) begin
      for (int unsigned v = 0; v < 16; v++) begin
        table_bits[(j*16+v)*SLICE_W+:SLICE_W] = SLICE_W'((v * weight) % K);
      end
      weight = (weight * 16) % K;
    end
    return table_bits;
  endfunction

  localparam logic [CHUNKS*16*SLICE_W-1:0] SHARES = share_table();

  // Residue of a small sum, as a constant table
  function automatic logic [SLICE_W-1:0] reduce(logic [SUM_W-1:0] value);
    logic [SLICE_W-1:0] residue;
    residue = '0;
    for (int unsigned m = 0; m < (1 << SUM_W); m++) begin
      if (value == SUM_W'(m)) residue = SLICE_W'(m % K);
    end
    return residue;
  endfunction

  // With K a power of two only the low bits of the round are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROUND_W-1:0] round;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               carry;

  assign round = slot[LBS_SLOT_W-1:NODE_BITS];
  assign carry = bump && (slot[NODE_BITS-1:0] == NODE_BITS'(N - 1));

  if (POWER_OF_TWO) begin : gen_low_bits
    logic [SLICE_W-1:0] slice_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) slice_q <= '0;
      else slice_q <= round[SLICE_W-1:0] + SLICE_W'(carry);
    end

    assign slice = slice_q;
  end else begin : gen_residue
    logic [CHUNKS*CHUNK_W-1:0] padded;
    logic [         SUM_W-1:0] sum;
    logic [         SUM_W-1:0] sum_q;

    always_comb begin
      padded = (CHUNKS * CHUNK_W)'(round);
      sum = SUM_W'(carry);
      for (int unsigned j = 0; j < CHUNKS; j++) begin
        sum = sum + SUM_W'(SHARES[(j*16+32'(padded[j*CHUNK_W+:CHUNK_W]))*SLICE_W+:SLICE_W]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) sum_q <= '0;
      else sum_q <= sum;
    end

    assign slice = reduce(sum_q);
  end

`ifndef SYNTHESIS
  a_slice_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(slice) < K);
`endif

endmodule
