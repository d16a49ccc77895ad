// Flop-based FIFO with valid/ready on both sides
module lbs_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    output logic              in_ready,
    input  T                  in_data,
    output logic              out_valid,
    input  logic              out_ready,
    output T                  out_data,
    output logic [CountW-1:0] count
);

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(DEPTH - 1);
  localparam logic [CountW-1:0] Full = CountW'(DEPTH);

  T                  entries_q   [DEPTH];
  logic [  PtrW-1:0] write_ptr_q;
  logic [  PtrW-1:0] read_ptr_q;
  logic [CountW-1:0] count_q;
  logic              active_q;
  logic              push;
  logic              pop;

  if (DEPTH < 1) begin : gen_bad_depth
    $error("lbs_fifo needs a depth of at least one");
  end

  // Input stays closed in reset and for the first cycle after it
  assign in_ready  = active_q && (count_q != Full);
  assign out_valid = count_q != '0;
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;
  assign out_data  = entries_q[read_ptr_q];
  assign count     = count_q;

  // Storage
  always_ff @(posedge clk) begin
    if (push) begin
      entries_q[write_ptr_q] <= in_data;
    end
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      active_q    <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count_q < Full)
  else $error("FIFO overflow");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_q != '0)
  else $error("FIFO underflow");

  assert property (@(posedge clk) disable iff (!rst_n) count_q <= Full)
  else $error("FIFO count %0d past its depth", count_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      (count_q == Full) || (count_q == '0) || (write_ptr_q != read_ptr_q))
  else $error("FIFO pointers disagree with the count");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("FIFO output changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && active_q && in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ))
  else $error("FIFO input withdrawn or changed while stalled");
`endif

endmodule
