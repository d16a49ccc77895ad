// Queue of completed packets, in completion order: four RAM lanes by entry number take up to four
// entries per cycle, and a short prefetch queue hands them to the reader one per cycle
module lbs_egress_queue #(
    parameter type entry_t = logic [31:0],
    parameter int unsigned ENTRIES = 6144,
    parameter bit SECDED = 1'b1,
    localparam int unsigned Pushes = 4
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic   [Pushes-1:0] push_valid,
    input  entry_t [Pushes-1:0] push_entry,
    output logic                out_valid,
    input  logic                out_ready,
    output entry_t              out_entry,
    output logic                sec,
    output logic                ded
);

  localparam int unsigned RowW = $clog2((ENTRIES + Pushes - 1) / Pushes);
  localparam int unsigned Rows = 1 << RowW;
  localparam int unsigned PosW = RowW + 2;
  localparam int unsigned CountW = PosW + 1;
  localparam int unsigned EntryW = $bits(entry_t);
  localparam int unsigned CodeW = SECDED ? EntryW + lbs_pkg::secded_check_bits(EntryW) : EntryW;
  localparam int unsigned Prefetch = 4;

  logic [PosW-1:0] write_pos_q;
  logic [PosW-1:0] read_pos_q;
  logic [CountW-1:0] count_q;
  logic inflight_q;
  logic [1:0] inflight_lane_q;
  logic [$clog2(Prefetch+1)-1:0] buffered;

  logic [Pushes-1:0] slot_valid;
  entry_t [Pushes-1:0] slot_entry;
  logic [2:0] push_count;

  // Compact the pushes in order, then spread them over the lanes from the write position
  always_comb begin
    int unsigned n;
    slot_valid = '0;
    slot_entry = '0;
    n = 0;
    for (int k = 0; k < int'(Pushes); k++) begin
      if (push_valid[k]) begin
        for (int r = 0; r < int'(Pushes); r++) begin
          if (2'(32'(write_pos_q[1:0]) + n) == 2'(r)) begin
            slot_valid[r] = 1'b1;
            slot_entry[r] = push_entry[k];
          end
        end
        n++;
      end
    end
    push_count = 3'(n);
  end

  logic read_issue;
  logic [Pushes-1:0][CodeW-1:0] lane_rcode_ram;
  logic [CodeW-1:0] rcode;
  entry_t rentry;
  logic rsingle;
  logic rdouble;

  for (genvar r = 0; r < Pushes; r++) begin : gen_lane
    logic [ RowW-1:0] row;
    logic [CodeW-1:0] wcode;
    // Row of the push that lands in this lane
    assign row = RowW'((write_pos_q + PosW'(2'(r - write_pos_q[1:0]))) >> 2);
    if (SECDED) begin : gen_ecc
      lbs_secded_enc #(
          .DATA_W(EntryW)
      ) u_enc (
          .data(slot_entry[r]),
          .code(wcode)
      );
    end else begin : gen_plain
      assign wcode = slot_entry[r];
    end
    lbs_ram_1r1w #(
        .DEPTH(Rows),
        .WIDTH(CodeW)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (read_issue && (read_pos_q[1:0] == 2'(r))),
        .raddr(read_pos_q[PosW-1:2]),
        .rdata(lane_rcode_ram[r]),
        .we   (slot_valid[r]),
        .waddr(row),
        .wdata(wcode)
    );
  end

  assign rcode = lane_rcode_ram[inflight_lane_q];

  if (SECDED) begin : gen_dec
    lbs_secded_dec #(
        .DATA_W(EntryW)
    ) u_dec (
        .code      (rcode),
        .data      (rentry),
        .single_err(rsingle),
        .double_err(rdouble)
    );
  end else begin : gen_nodec
    assign rentry  = rcode;
    assign rsingle = 1'b0;
    assign rdouble = 1'b0;
  end

  // An entry with an uncorrectable error is dropped; its chunks are lost to the buffer
  logic [$clog2(Prefetch+1)-1:0] prefetch_count;
  logic prefetch_in_ready;

  lbs_fifo #(
      .T    (entry_t),
      .DEPTH(Prefetch)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (inflight_q && !rdouble),
      .in_ready (prefetch_in_ready),
      .in_data  (rentry),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_entry),
      .count    (prefetch_count)
  );

  assign buffered   = prefetch_count + $bits(buffered)'(inflight_q);
  assign read_issue = (count_q != '0) && (32'(buffered) < Prefetch) && prefetch_in_ready;
  assign sec        = inflight_q && rsingle;
  assign ded        = inflight_q && rdouble;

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

  assert property (@(posedge clk) disable iff (!rst_n) inflight_q |-> prefetch_in_ready)
  else $error("lbs_egress_queue: prefetch overrun");
`endif

endmodule
