// Cell buffer of the VOQ: two single-port banks, the bank choice and the write buffer.
//
// Every new cell is encoded and parked in a two-entry write buffer, and each bank writes its
// buffered cell in any cycle it is not read. The cell's bank is chosen at the handshake: a bank
// with a free index that is left with no buffered cell after this cycle's writes (so not the
// bank read in this cycle if it has one waiting), the emptier one when both qualify. Cells are
// protected by SECDED in several words, and reads come back three cycles after the request:
// capture in the first cycle, decode in the second.
module lbs_voq_cbuf #(
    parameter lbs_pkg::lbs_cfg_t CFG = lbs_pkg::LBS_CFG_DEFAULT,
    localparam int unsigned PtrW = lbs_pkg::cell_ptr_bits(CFG),
    localparam int unsigned IdxW = PtrW - 1,
    localparam int unsigned DataW = lbs_pkg::LBS_PAYLOAD_W + $bits(lbs_pkg::lbs_desc_t)
) (
    input logic clk,
    input logic rst_n,

    // Write side
    input  logic                       wr_valid,
    input  logic [DataW-1:0]           wr_data,
    input  logic [      1:0]           avail,
    input  logic [      1:0][IdxW-1:0] head_idx,
    input  logic                       bank1_emptier,
    output logic                       alloc_bank,
    output logic                       wbuf_full,

    // Read side
    input  logic             rd_valid,
    input  logic [ PtrW-1:0] rd_ptr,
    output logic             rsp_valid,
    output logic [DataW-1:0] rsp_data,
    output logic             rsp_ded,

    // Events
    output logic ev_sec,
    output logic ev_ded
);

  localparam int unsigned BankCells = CFG.voq_cells / 2;

  // Eight SECDED words of 246 data bits each cover the 1,965-bit cell in 2,040 bits
  localparam int unsigned Words = CFG.secded ? 8 : 1;
  localparam int unsigned WordDataW = (DataW + Words - 1) / Words;
  localparam int unsigned PadW = Words * WordDataW;
  localparam int unsigned WordCodeW = WordDataW + (CFG.secded ? lbs_pkg::secded_check_bits(
      WordDataW
  ) : 0);
  localparam int unsigned CodeW = Words * WordCodeW;

  typedef logic [CodeW-1:0] code_t;

  // Encode
  logic  [PadW-1:0] wr_pad;
  code_t            wr_code;

  assign wr_pad = PadW'(wr_data);

  for (genvar w = 0; w < Words; w++) begin : gen_enc
    if (CFG.secded) begin : gen_secded
      lbs_secded_enc #(
          .DATA_W(WordDataW)
      ) u_enc (
          .data(wr_pad[w*WordDataW+:WordDataW]),
          .code(wr_code[w*WordCodeW+:WordCodeW])
      );
    end else begin : gen_plain
      assign wr_code[w*WordCodeW+:WordCodeW] = wr_pad[w*WordDataW+:WordDataW];
    end
  end

  // Write buffer
  logic  [1:0]           wbuf_valid_q;
  logic  [1:0]           wbuf_bank_q;
  logic  [1:0][IdxW-1:0] wbuf_idx_q;
  code_t [1:0]           wbuf_code_q;

  // Bank ports this cycle: a read wins, else the bank writes its buffered cell (slot 0 first)
  logic  [1:0]           read_hit;
  logic  [1:0]           wbuf_hit;
  logic  [1:0]           wbuf_slot;
  logic  [1:0]           remain;
  logic  [1:0]           prefer;
  logic                  choice;
  logic  [1:0]           wbuf_write;
  logic  [1:0]           slot_free;

  for (genvar b = 0; b < 2; b++) begin : gen_port
    logic [1:0] match;

    assign read_hit[b] = rd_valid && (rd_ptr[PtrW-1] == 1'(b));
    assign match[0] = wbuf_valid_q[0] && (wbuf_bank_q[0] == 1'(b));
    assign match[1] = wbuf_valid_q[1] && (wbuf_bank_q[1] == 1'(b));
    assign wbuf_hit[b] = |match;
    assign wbuf_slot[b] = !match[0];
    assign remain[b] = read_hit[b] ? wbuf_hit[b] : &match;
    assign prefer[b] = avail[b] && !remain[b];
  end

  for (genvar s = 0; s < 2; s++) begin : gen_drain
    assign wbuf_write[s] = wbuf_valid_q[s] && !read_hit[wbuf_bank_q[s]]
        && (wbuf_slot[wbuf_bank_q[s]] == 1'(s));
    assign slot_free[s] = !wbuf_valid_q[s] || wbuf_write[s];
  end

  // Bank choice
  always_comb begin
    if (prefer[0] && prefer[1]) begin
      choice = bank1_emptier;
    end else if (prefer[0] || prefer[1]) begin
      choice = prefer[1];
    end else if (avail[0] && avail[1]) begin
      choice = bank1_emptier;
    end else begin
      choice = avail[1];
    end
  end

  // Two cells for different banks always let one drain, so the buffer takes a new cell then too
  assign alloc_bank = choice;
  assign wbuf_full  = (&wbuf_valid_q) && (wbuf_bank_q[0] == wbuf_bank_q[1]);

  // Banks
  code_t [1:0] bank_rdata;

  for (genvar b = 0; b < 2; b++) begin : gen_bank
    logic            write;
    logic [IdxW-1:0] addr;

    assign write = !read_hit[b] && wbuf_hit[b];
    assign addr  = read_hit[b] ? rd_ptr[IdxW-1:0] : wbuf_idx_q[wbuf_slot[b]];

    lbs_ram_1p #(
        .DEPTH(BankCells),
        .WIDTH(CodeW)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (read_hit[b] || write),
        .we   (!read_hit[b]),
        .addr (addr),
        .wdata(wbuf_code_q[wbuf_slot[b]]),
        .rdata(bank_rdata[b])
    );
  end

  // Write buffer update
  logic enter_slot;

  assign enter_slot = !slot_free[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbuf_valid_q <= '0;
      wbuf_bank_q  <= '0;
      wbuf_idx_q   <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (wbuf_write[s]) begin
          wbuf_valid_q[s] <= 1'b0;
        end
        if (wr_valid && (enter_slot == 1'(s))) begin
          wbuf_valid_q[s] <= 1'b1;
          wbuf_bank_q[s]  <= choice;
          wbuf_idx_q[s]   <= head_idx[choice];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < 2; s++) begin
      if (wr_valid && (enter_slot == 1'(s))) begin
        wbuf_code_q[s] <= wr_code;
      end
    end
  end

  // Read pipeline
  logic  read_q;
  logic  read_bank_q;
  logic  capture_q;
  code_t capture_code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q      <= 1'b0;
      read_bank_q <= 1'b0;
      capture_q   <= 1'b0;
    end else begin
      read_q      <= rd_valid;
      read_bank_q <= rd_ptr[PtrW-1];
      capture_q   <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      capture_code_q <= bank_rdata[read_bank_q];
    end
  end

  // Decode
  logic [ PadW-1:0] fixed_pad;
  logic [Words-1:0] word_sec;
  logic [Words-1:0] word_ded;

  for (genvar w = 0; w < Words; w++) begin : gen_dec
    if (CFG.secded) begin : gen_secded
      lbs_secded_dec #(
          .DATA_W(WordDataW)
      ) u_dec (
          .code      (capture_code_q[w*WordCodeW+:WordCodeW]),
          .data      (fixed_pad[w*WordDataW+:WordDataW]),
          .single_err(word_sec[w]),
          .double_err(word_ded[w])
      );
    end else begin : gen_plain
      assign fixed_pad[w*WordDataW+:WordDataW] = capture_code_q[w*WordCodeW+:WordCodeW];
      assign word_sec[w] = 1'b0;
      assign word_ded[w] = 1'b0;
    end
  end

  logic             rsp_valid_q;
  logic             rsp_ded_q;
  logic             rsp_sec_q;
  logic [DataW-1:0] rsp_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_ded_q   <= 1'b0;
      rsp_sec_q   <= 1'b0;
    end else begin
      rsp_valid_q <= capture_q;
      rsp_ded_q   <= capture_q && (|word_ded);
      rsp_sec_q   <= capture_q && (|word_sec) && !(|word_ded);
    end
  end

  always_ff @(posedge clk) begin
    if (capture_q) begin
      rsp_data_q <= fixed_pad[DataW-1:0];
    end
  end

  // Padding bits of the last word
  if (PadW > DataW) begin : gen_pad
    logic unused_pad;

    assign unused_pad = ^fixed_pad[PadW-1:DataW];
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp_data  = rsp_data_q;
  assign rsp_ded   = rsp_ded_q;
  assign ev_sec    = rsp_valid_q && rsp_sec_q;
  assign ev_ded    = rsp_valid_q && rsp_ded_q;

`ifndef SYNTHESIS
  // A cell is never read while its write is still buffered
  for (genvar s = 0; s < 2; s++) begin : gen_assert
    a_no_read_of_buffered :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_valid && wbuf_valid_q[s] |-> rd_ptr != {wbuf_bank_q[s], wbuf_idx_q[s]});
  end
  a_room_for_new :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !wbuf_full && (|slot_free));
  a_alloc_avail :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> avail[choice]);
  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |=> !rd_valid);
`endif

endmodule
