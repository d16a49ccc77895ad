// Queue of completed packets, in completion order: four RAM lanes by entry number take up to four
// entries per cycle, and a short prefetch queue hands them to the reader one per cycle. With
// SECDED each entry also keeps a second, separately coded copy of its side fields (the discard
// flag and chunk count), so an entry lost to a double error is still accounted for exactly.
module lbs_egress_queue #(
    parameter type entry_t = logic [31:0],
    parameter type side_t = logic [7:0],
    parameter int unsigned ENTRIES = 6144,
    parameter bit SECDED = 1'b1,
    localparam int unsigned Pushes = 4
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic   [Pushes-1:0] push_valid,
    input  entry_t [Pushes-1:0] push_entry,
    // Only the SECDED build stores the side copy
    // verilator lint_off UNUSEDSIGNAL
    input  side_t  [Pushes-1:0] push_side,
    // verilator lint_on UNUSEDSIGNAL
    output logic                out_valid,
    input  logic                out_ready,
    output entry_t              out_entry,
    output logic                lost_valid,
    output side_t               lost_side,
    output logic   [       1:0] sec,
    output logic   [       1:0] ded
);

  localparam int unsigned RowW = $clog2((ENTRIES + Pushes - 1) / Pushes);
  localparam int unsigned Rows = 1 << RowW;
  localparam int unsigned PosW = RowW + 2;
  localparam int unsigned CountW = PosW + 1;
  localparam int unsigned EntryW = $bits(entry_t);
  localparam int unsigned CodeW = SECDED ? EntryW + lbs_pkg::secded_check_bits(EntryW) : EntryW;
  localparam int unsigned SideW = $bits(side_t);
  localparam int unsigned SideCodeW = SideW + lbs_pkg::secded_check_bits(SideW);
  localparam int unsigned StoreW = SECDED ? CodeW + SideCodeW : CodeW;
  localparam int unsigned Prefetch = 4;

  logic [PosW-1:0] write_pos_q;
  logic [PosW-1:0] read_pos_q;
  logic [CountW-1:0] count_q;
  logic inflight_q;
  logic [1:0] inflight_lane_q;
  logic [$clog2(Prefetch+1)-1:0] buffered;

  // Pushes are coded before they are steered to their lanes, which keeps the encoder off the
  // path from the push flags
  logic [Pushes-1:0][StoreW-1:0] push_code;

  for (genvar k = 0; k < Pushes; k++) begin : gen_push_code
    if (SECDED) begin : gen_ecc
      logic [CodeW-1:0] entry_code;
      logic [SideCodeW-1:0] side_code;
      lbs_secded_enc #(
          .DATA_W(EntryW)
      ) u_enc (
          .data(push_entry[k]),
          .code(entry_code)
      );
      lbs_secded_enc #(
          .DATA_W(SideW)
      ) u_side_enc (
          .data(push_side[k]),
          .code(side_code)
      );
      assign push_code[k] = {side_code, entry_code};
    end else begin : gen_plain
      assign push_code[k] = push_entry[k];
    end
  end

  logic [Pushes-1:0] slot_valid;
  logic [Pushes-1:0][StoreW-1:0] slot_code;
  logic [2:0] push_count;

  // Compact the pushes in order, then spread them over the lanes from the write position
  always_comb begin
    int unsigned n;
    slot_valid = '0;
    slot_code = '0;
    n = 0;
    for (int k = 0; k < int'(Pushes); k++) begin
      if (push_valid[k]) begin
        for (int r = 0; r < int'(Pushes); r++) begin
          if (2'(32'(write_pos_q[1:0]) + n) == 2'(r)) begin
            slot_valid[r] = 1'b1;
            slot_code[r]  = push_code[k];
          end
        end
        n++;
      end
    end
    push_count = 3'(n);
  end

  logic read_issue;
  logic [Pushes-1:0][StoreW-1:0] lane_rcode_ram;
  logic [StoreW-1:0] rcode;
  entry_t rentry;
  logic rsingle;
  logic rdouble;
  side_t rside;
  logic side_single;
  logic side_double;

  for (genvar r = 0; r < Pushes; r++) begin : gen_lane
    logic [RowW-1:0] row;
    // Row of the push that lands in this lane
    assign row = RowW'((write_pos_q + PosW'(2'(r - write_pos_q[1:0]))) >> 2);
    lbs_ram_1r1w #(
        .DEPTH(Rows),
        .WIDTH(StoreW)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (read_issue && (read_pos_q[1:0] == 2'(r))),
        .raddr(read_pos_q[PosW-1:2]),
        .rdata(lane_rcode_ram[r]),
        .we   (slot_valid[r]),
        .waddr(row),
        .wdata(slot_code[r])
    );
  end

  // The word is registered before it is checked, to keep the macro read and the decoder in
  // separate cycles
  logic code_valid_q;
  logic [StoreW-1:0] code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) code_valid_q <= 1'b0;
    else code_valid_q <= inflight_q;
  end

  always_ff @(posedge clk) begin
    if (inflight_q) code_q <= lane_rcode_ram[inflight_lane_q];
  end

  assign rcode = code_q;

  if (SECDED) begin : gen_dec
    lbs_secded_dec #(
        .DATA_W(EntryW)
    ) u_dec (
        .code      (rcode[CodeW-1:0]),
        .data      (rentry),
        .single_err(rsingle),
        .double_err(rdouble)
    );
    lbs_secded_dec #(
        .DATA_W(SideW)
    ) u_side_dec (
        .code      (rcode[StoreW-1:CodeW]),
        .data      (rside),
        .single_err(side_single),
        .double_err(side_double)
    );
  end else begin : gen_nodec
    assign rentry      = rcode;
    assign rsingle     = 1'b0;
    assign rdouble     = 1'b0;
    assign rside       = '0;
    assign side_single = 1'b0;
    assign side_double = 1'b0;
  end

  // An entry with an uncorrectable error is dropped, and its side fields from the second copy
  // tell what was lost. Its chunks stay out of the free lists until a datapath reset.
  logic [$clog2(Prefetch+1)-1:0] prefetch_count;
  logic prefetch_in_ready;

  lbs_fifo #(
      .T    (entry_t),
      .DEPTH(Prefetch)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (code_valid_q && !rdouble),
      .in_ready (prefetch_in_ready),
      .in_data  (rentry),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_entry),
      .count    (prefetch_count)
  );

  assign buffered = prefetch_count + $bits(buffered)'(inflight_q) + $bits(buffered)'(code_valid_q);
  assign read_issue = (count_q != '0) && (32'(buffered) < Prefetch) && prefetch_in_ready;
  assign sec = code_valid_q ? 2'(rsingle) + 2'(side_single) : '0;
  assign ded = code_valid_q ? 2'(rdouble) + 2'(side_double) : '0;
  assign lost_valid = code_valid_q && rdouble;
  assign lost_side = rside;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pos_q     <= '0;
      read_pos_q      <= '0;
      count_q         <= '0;
      inflight_q      <= 1'b0;
      inflight_lane_q <= '0;
    end else begin
      write_pos_q     <= write_pos_q + PosW'(push_count);
      read_pos_q      <= read_pos_q + PosW'(read_issue);
      count_q         <= count_q + CountW'(push_count) - CountW'(read_issue);
      inflight_q      <= read_issue;
      inflight_lane_q <= read_pos_q[1:0];
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
      count_q + CountW'(push_count) <= CountW'(Pushes * Rows))
  else $error("lbs_egress_queue: overflow");

  assert property (@(posedge clk) disable iff (!rst_n) code_valid_q |-> prefetch_in_ready)
  else $error("lbs_egress_queue: prefetch overrun");
`endif

endmodule
