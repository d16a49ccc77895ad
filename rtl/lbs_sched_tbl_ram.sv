// Schedule table RAM of both banks, with SECDED where the build has it and one shared read port.
// The frame-mode lookup has the port first and the selector gets every other cycle. A read's
// word leaves the decode register two cycles after it was granted. The port serves readers in
// both reset domains (the lookup and the selector's fetches in the datapath, the table check in
// the register domain), so its flags are reset only at power-on and each reader follows its own
// reads.
module lbs_sched_tbl_ram
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    localparam int unsigned ADDR_W = $clog2(CFG.max_frame)
) (
    input logic clk,
    input logic por_n,

    // Table writes, already checked against the bank in use
    input logic                      wr_en,
    input logic [          ADDR_W:0] wr_addr,
    input logic [LBS_TBL_WORD_W-1:0] wr_word,

    // Frame-mode lookup
    input  logic            frame_read,
    input  logic [ADDR_W:0] frame_addr,
    output logic            frame_valid,

    // Selector reads, {bank, index}
    input  logic                    sel_req,
    input  logic [LBS_TBL_ADDR_W:0] sel_addr,
    output logic                    sel_gnt,
    output logic                    sel_valid,

    // Decoded word of the read two cycles back
    output logic [LBS_TBL_WORD_W-1:0] rd_data,
    output logic                      rd_sec,
    output logic                      rd_ded
);

  localparam int unsigned DEPTH = CFG.max_frame;
  localparam int unsigned CODE_W = CFG.secded ? LBS_TBL_WORD_W + secded_check_bits(
      LBS_TBL_WORD_W
  ) : LBS_TBL_WORD_W;

  // Port arbitration
  logic            sel_read;
  logic            ram_re;
  logic [ADDR_W:0] ram_raddr;

  assign sel_gnt = !frame_read;
  assign sel_read = sel_req && sel_gnt;
  assign ram_re = frame_read || sel_read;
  assign ram_raddr = frame_read ? frame_addr : {sel_addr[LBS_TBL_ADDR_W], sel_addr[ADDR_W-1:0]};

  // Encode on write, decode on read
  logic [        CODE_W-1:0] ram_wdata;
  logic [        CODE_W-1:0] ram_rdata;
  logic [LBS_TBL_WORD_W-1:0] read_word;
  logic                      read_sec;
  logic                      read_ded;

  if (CFG.secded) begin : g_secded

    lbs_secded_enc #(
        .DATA_W(LBS_TBL_WORD_W)
    ) u_enc (
        .data(wr_word),
        .code(ram_wdata)
    );

    lbs_secded_dec #(
        .DATA_W(LBS_TBL_WORD_W)
    ) u_dec (
        .code      (ram_rdata),
        .data      (read_word),
        .single_err(read_sec),
        .double_err(read_ded)
    );

  end else begin : g_plain

    assign ram_wdata = wr_word;
    assign read_word = ram_rdata;
    assign read_sec  = 1'b0;
    assign read_ded  = 1'b0;

  end

  // The read address is chosen late in the cycle, after the frame lookup's bank pick
  lbs_ram_1r1w #(
      .DEPTH    (2 * DEPTH),
      .WIDTH    (CODE_W),
      .LATE_ADDR(1'b1)
  ) u_table_ram (
      .clk  (clk),
      .rst_n(por_n),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (wr_en),
      .waddr(wr_addr),
      .wdata(ram_wdata)
  );

  // Read owners, then the decode register
  logic frame_read_q;
  logic sel_read_q;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) begin
      frame_read_q <= 1'b0;
      sel_read_q   <= 1'b0;
      frame_valid  <= 1'b0;
      sel_valid    <= 1'b0;
      rd_sec       <= 1'b0;
      rd_ded       <= 1'b0;
    end else begin
      frame_read_q <= frame_read;
      sel_read_q   <= sel_read;
      frame_valid  <= frame_read_q;
      sel_valid    <= sel_read_q;
      rd_sec       <= (frame_read_q || sel_read_q) && read_sec;
      rd_ded       <= (frame_read_q || sel_read_q) && read_ded;
    end
  end

  always_ff @(posedge clk) begin
    if (frame_read_q || sel_read_q) rd_data <= read_word;
  end

`ifndef SYNTHESIS
  a_one_reader :
  assert property (@(posedge clk) disable iff (!por_n) !(frame_read && sel_read));
  a_sel_index :
  assert property (@(posedge clk) disable iff (!por_n)
      sel_read |-> 32'(sel_addr[LBS_TBL_ADDR_W-1:0]) < DEPTH);
  a_read_latency :
  assert property (@(posedge clk) disable iff (!por_n)
      frame_read || sel_read |-> ##2 (frame_valid || sel_valid));
  a_flags_one_hot :
  assert property (@(posedge clk) disable iff (!por_n) !(frame_valid && sel_valid));
  a_errors_one_kind :
  assert property (@(posedge clk) disable iff (!por_n) !(rd_sec && rd_ded));
`endif

endmodule
