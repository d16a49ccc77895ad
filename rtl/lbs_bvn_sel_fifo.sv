// Visit queue of one BvN stratum, kept as a shift register so that its head is always a flop
module lbs_bvn_sel_fifo #(
    parameter type visit_t = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic   clk,
    input  logic   rst_n,
    // A load sets the head and the count, and a fill the entries behind the head
    input  logic   load,
    input  logic   load_full,
    input  visit_t load_head,
    input  logic   fill,
    input  visit_t fill_visit[1:DEPTH-1],
    input  logic   push,
    input  visit_t push_visit,
    input  logic   pop,
    output visit_t head,
    output logic   empty
);

  localparam logic [CountW-1:0] Full = CountW'(DEPTH);

  visit_t              entries_q   [DEPTH];
  visit_t              entries_next[DEPTH];
  logic   [CountW-1:0] count_q;
  logic   [CountW-1:0] count_next;
  logic   [CountW-1:0] write_slot;

  if (DEPTH < 2) begin : gen_bad_depth
    $error("lbs_bvn_sel_fifo needs a depth of at least two");
  end

  // Shift on a pop, write behind the last kept entry
  always_comb begin
    entries_next = entries_q;
    count_next   = count_q;
    write_slot   = pop ? count_q - 1'b1 : count_q;

    if (pop) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        entries_next[i] = entries_q[i+1];
      end
      count_next = count_next - 1'b1;
    end

    if (push) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (CountW'(i) == write_slot) entries_next[i] = push_visit;
      end
      count_next = count_next + 1'b1;
    end

    if (load) begin
      entries_next[0] = load_head;
      count_next      = load_full ? Full : '0;
    end

    if (fill) begin
      for (int i = 1; i < DEPTH; i++) begin
        entries_next[i] = fill_visit[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    entries_q <= entries_next;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) count_q <= '0;
    else count_q <= count_next;
  end

  assign head  = entries_q[0];
  assign empty = count_q == '0;

`ifndef SYNTHESIS
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !load |-> !empty);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop && !load |-> count_q < Full);
  a_fill_alone :
  assert property (@(posedge clk) disable iff (!rst_n) fill |-> !pop && !push);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= Full);
`endif

endmodule
