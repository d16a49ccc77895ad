// Chunk banks of the egress buffer: each lane's chunk is coded with its link, registered, and
// written to the bank of its address
module lbs_egress_banks #(
    parameter type chunk_t = lbs_pkg::lbs_chunk_t,
    parameter int unsigned LANES = 3,
    parameter int unsigned BANKS = 6,
    parameter int unsigned DEPTH = 1024,
    parameter bit SECDED = 1'b1,
    localparam int unsigned BankW = $clog2(BANKS),
    localparam int unsigned IdxW = $clog2(DEPTH),
    localparam int unsigned PtrW = BankW + IdxW,
    localparam int unsigned MetaW = PtrW + 1,
    localparam int unsigned MetaCodeW = SECDED ? MetaW + lbs_pkg::secded_check_bits(MetaW) : MetaW,
    localparam int unsigned Words = lbs_pkg::LBS_BEAT_W / 128,
    localparam int unsigned WordCodeW = SECDED ? 128 + lbs_pkg::secded_check_bits(128) : 128,
    localparam int unsigned DataCodeW = Words * WordCodeW,
    localparam int unsigned WordW = MetaCodeW + DataCodeW
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic   [LANES-1:0]            wr_valid,
    input  logic   [LANES-1:0][BankW-1:0] wr_bank,
    input  logic   [LANES-1:0][ IdxW-1:0] wr_idx,
    input  logic   [LANES-1:0][ PtrW-1:0] wr_link,
    input  chunk_t [LANES-1:0]            wr_chunk,
    input  logic   [BANKS-1:0]            rd_en,
    input  logic   [ IdxW-1:0]            rd_idx,
    output logic   [BANKS-1:0][WordW-1:0] rd_word
);

  // Chunk data code
  logic [LANES-1:0][DataCodeW-1:0] lane_code;

  for (genvar l = 0; l < LANES; l++) begin : gen_lane_ecc
    if (SECDED) begin : gen_ecc
      for (genvar w = 0; w < Words; w++) begin : gen_word
        lbs_secded_enc #(
            .DATA_W(128)
        ) u_enc (
            .data(wr_chunk[l].data[w*128+:128]),
            .code(lane_code[l][w*WordCodeW+:WordCodeW])
        );
      end
    end else begin : gen_plain
      assign lane_code[l] = wr_chunk[l].data;
    end
  end

  // Chunk writes are registered by lane and steered to their banks after the register, because
  // the lane-to-bank choice comes late from the allocation. A chunk is only read once its packet
  // has been through the completion queue, which takes longer.
  logic [LANES-1:0]                wr_valid_q;
  logic [LANES-1:0][    BankW-1:0] wr_bank_q;
  logic [LANES-1:0][     IdxW-1:0] wr_idx_q;
  logic [LANES-1:0][    MetaW-1:0] wr_meta_q;
  logic [LANES-1:0][DataCodeW-1:0] wr_code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_valid_q <= '0;
    else wr_valid_q <= wr_valid;
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < int'(LANES); l++) begin
      wr_bank_q[l] <= wr_bank[l];
      wr_idx_q[l]  <= wr_idx[l];
      wr_meta_q[l] <= {wr_chunk[l].err, wr_link[l]};
      wr_code_q[l] <= lane_code[l];
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : gen_bank
    logic                 we;
    logic [     IdxW-1:0] waddr;
    logic [    MetaW-1:0] meta;
    logic [MetaCodeW-1:0] meta_code;
    logic [DataCodeW-1:0] data_code;
    always_comb begin
      we        = 1'b0;
      waddr     = '0;
      meta      = '0;
      data_code = '0;
      for (int l = 0; l < int'(LANES); l++) begin
        if (wr_valid_q[l] && (wr_bank_q[l] == BankW'(b))) begin
          we        = 1'b1;
          waddr     = wr_idx_q[l];
          meta      = wr_meta_q[l];
          data_code = wr_code_q[l];
        end
      end
    end
    if (SECDED) begin : gen_meta_ecc
      lbs_secded_enc #(
          .DATA_W(MetaW)
      ) u_meta_enc (
          .data(meta),
          .code(meta_code)
      );
    end else begin : gen_meta_plain
      assign meta_code = meta;
    end
    // A chunk is never read in the cycle after its write, as above, so the bank needs no bypass
    lbs_ram_1r1w #(
        .DEPTH (DEPTH),
        .WIDTH (WordW),
        .BYPASS(1'b0)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (rd_en[b]),
        .raddr(rd_idx),
        .rdata(rd_word[b]),
        .we   (we),
        .waddr(waddr),
        .wdata({meta_code, data_code})
    );
  end

`ifndef SYNTHESIS
  // Lanes of one cycle write different banks
  for (genvar l = 0; l < LANES; l++) begin : gen_write
    for (genvar m = l + 1; m < LANES; m++) begin : gen_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_valid_q[l] && wr_valid_q[m] |-> wr_bank_q[l] != wr_bank_q[m])
      else $error("lbs_egress_banks: lanes %0d and %0d write one bank", l, m);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_en))
  else $error("lbs_egress_banks: more than one bank read in a cycle");
`endif

endmodule
