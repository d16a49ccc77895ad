// Free list of one egress bank: a ring of free chunk indices in RAM with a short prefetch queue,
// so that one index can be taken and one returned in every cycle
module lbs_egress_free #(
    parameter int unsigned DEPTH = 1024,
    parameter bit SECDED = 1'b1,
    localparam int unsigned IdxW = $clog2(DEPTH),
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              init_done,
    input  logic              push_valid,
    input  logic [  IdxW-1:0] push_idx,
    input  logic              pop,
    output logic              avail,
    output logic [  IdxW-1:0] head_idx,
    output logic [CountW-1:0] free_count,
    output logic              sec,
    output logic              ded
);

  localparam int unsigned CodeW = SECDED ? IdxW + lbs_pkg::secded_check_bits(IdxW) : IdxW;
  localparam int unsigned Prefetch = 3;
  localparam logic [IdxW-1:0] LastIdx = IdxW'(DEPTH - 1);

  logic [IdxW-1:0] write_ptr_q;
  logic [IdxW-1:0] read_ptr_q;
  logic [CountW-1:0] ring_count_q;
  logic init_q;
  logic [IdxW-1:0] init_idx_q;
  logic inflight_q;
  logic [Prefetch-1:0][IdxW-1:0] prefetch_q;
  logic [1:0] prefetch_count_q;

  logic ram_we;
  logic [IdxW-1:0] ram_waddr;
  logic [IdxW-1:0] ram_wdata;
  logic [CodeW-1:0] ram_wcode;
  logic ram_re;
  logic [CodeW-1:0] ram_rcode_ram;
  logic [CodeW-1:0] ram_rcode;
  logic [IdxW-1:0] ram_rdata;
  logic ram_single;
  logic ram_double;
  logic fill;
  logic take;

  // Ring writes: the initial fill, then returned indices
  assign ram_we = init_q || push_valid;
  assign ram_waddr = init_q ? init_idx_q : write_ptr_q;
  assign ram_wdata = init_q ? init_idx_q : push_idx;

  // Prefetch read, only of entries written in earlier cycles
  assign ram_re = !init_q && (ring_count_q != '0) &&
                  (32'(prefetch_count_q) + 32'(inflight_q) < Prefetch);

  lbs_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(CodeW)
  ) u_ring (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (ram_re),
      .raddr(read_ptr_q),
      .rdata(ram_rcode_ram),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wcode)
  );

  assign ram_rcode = ram_rcode_ram;

  if (SECDED) begin : gen_ecc
    lbs_secded_enc #(
        .DATA_W(IdxW)
    ) u_enc (
        .data(ram_wdata),
        .code(ram_wcode)
    );
    lbs_secded_dec #(
        .DATA_W(IdxW)
    ) u_dec (
        .code      (ram_rcode),
        .data      (ram_rdata),
        .single_err(ram_single),
        .double_err(ram_double)
    );
  end else begin : gen_plain
    assign ram_wcode  = ram_wdata;
    assign ram_rdata  = ram_rcode;
    assign ram_single = 1'b0;
    assign ram_double = 1'b0;
  end

  // A returned index with an uncorrectable error is dropped: that chunk is lost to the buffer
  assign fill = inflight_q && !ram_double;
  assign take = pop;
  assign sec  = inflight_q && ram_single;
  assign ded  = inflight_q && ram_double;

  assign avail    = prefetch_count_q != '0;
  assign head_idx = prefetch_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q      <= '0;
      read_ptr_q       <= '0;
      ring_count_q     <= '0;
      init_q           <= 1'b1;
      init_idx_q       <= '0;
      inflight_q       <= 1'b0;
      prefetch_q       <= '0;
      prefetch_count_q <= '0;
      init_done        <= 1'b0;
      free_count       <= '0;
    end else begin
      inflight_q <= ram_re;

      if (init_q) begin
        init_idx_q <= (init_idx_q == LastIdx) ? '0 : init_idx_q + 1'b1;
        if (init_idx_q == LastIdx) begin
          init_q       <= 1'b0;
          ring_count_q <= CountW'(DEPTH);
        end
      end else begin
        if (push_valid) write_ptr_q <= (write_ptr_q == LastIdx) ? '0 : write_ptr_q + 1'b1;
        if (ram_re) read_ptr_q <= (read_ptr_q == LastIdx) ? '0 : read_ptr_q + 1'b1;
        ring_count_q <= ring_count_q + CountW'(push_valid) - CountW'(ram_re);
      end
      init_done <= !init_q;

      // Prefetch queue: take from the head, fill at the tail
      for (int i = 0; i < Prefetch; i++) begin
        if (take) begin
          if (fill && (32'(prefetch_count_q) - 1 == i)) prefetch_q[i] <= ram_rdata;
          else if (i < Prefetch - 1) prefetch_q[i] <= prefetch_q[i+1];
        end else if (fill && (32'(prefetch_count_q) == i)) begin
          prefetch_q[i] <= ram_rdata;
        end
      end
      prefetch_count_q <= prefetch_count_q + 2'(fill) - 2'(take);

      // One cycle behind, to keep the late pop out of the sum
      free_count <= ring_count_q + CountW'(prefetch_count_q) + CountW'(inflight_q);
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !init_q)
  else $error("lbs_egress_free: index returned during initialization");

  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> ring_count_q < CountW'(DEPTH))
  else $error("lbs_egress_free: ring overflow");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> avail)
  else $error("lbs_egress_free: take from an empty prefetch queue");

  assert property (@(posedge clk) disable iff (!rst_n)
      fill && !take |-> prefetch_count_q < 2'(Prefetch))
  else $error("lbs_egress_free: prefetch queue overflow");
`endif

endmodule
