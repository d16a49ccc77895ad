// Reclaim chain of the VOQ: flushed queues are spliced onto it whole and its cells are walked
// back to the free rings.
//
// A splice costs one link write (the old tail of the chain points to the new segment's head), or
// none when the chain is empty, so a flushed queue is disposed of in one cycle whatever its
// length. The walker then follows the chain through the link RAM in cycles the dequeue path
// leaves the read port idle, and hands each cell to its bank's free ring. A double error in a
// chain entry drops the rest of the chain, and those cells are reported as leaked.
module lbs_voq_reclaim #(
    parameter lbs_pkg::lbs_cfg_t CFG = lbs_pkg::LBS_CFG_DEFAULT,
    localparam int unsigned PtrW = lbs_pkg::cell_ptr_bits(CFG),
    localparam int unsigned CountW = PtrW + 1
) (
    input logic clk,
    input logic rst_n,

    // Segment to splice
    input  logic              splice_valid,
    input  logic [  PtrW-1:0] splice_head,
    input  logic [  PtrW-1:0] splice_tail,
    input  logic [CountW-1:0] splice_count,
    output logic              splice_ready,

    // Link RAM write, granted when the append path leaves the port idle
    output logic            link_wr_req,
    output logic [PtrW-1:0] link_wr_addr,
    output logic [PtrW-1:0] link_wr_ptr,
    input  logic            link_wr_gnt,

    // Link RAM read, granted when the dequeue path leaves the port idle
    output logic            link_rd_req,
    output logic [PtrW-1:0] link_rd_addr,
    input  logic            link_rd_gnt,
    input  logic [PtrW-1:0] link_rd_ptr,
    input  logic            link_rd_ded,

    // Cells back to the free rings
    output logic            push_valid,
    output logic [PtrW-1:0] push_ptr,
    input  logic            push_ready,

    output logic [CountW-1:0] leaked
);

  logic [  PtrW-1:0] head_q;
  logic [  PtrW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic [       1:0] inflight_q;

  // Walker: one link read at a time, the next one issued as the previous word arrives. Cells go
  // to the free rings through a two-entry FIFO; a read is issued only if its cell will find room.
  logic              arrive;
  logic              truncate;
  logic              room;
  logic              take_last;
  logic              consume;
  logic [       1:0] push_count;
  logic              push_in_ready;
  logic [CountW-1:0] after_arrive;

  assign arrive       = inflight_q[1];
  assign truncate     = arrive && link_rd_ded;
  assign after_arrive = count_q - CountW'(arrive);
  assign room         = (push_count == 2'd0) || (push_count == 2'd1 && !arrive);

  assign link_rd_req  = !inflight_q[0] && room && !truncate && (after_arrive > CountW'(1));
  assign link_rd_addr = arrive ? link_rd_ptr : head_q;
  assign take_last    = !(|inflight_q) && room && (count_q == CountW'(1));
  assign consume      = arrive || take_last;

  lbs_fifo #(
      .T    (logic [PtrW-1:0]),
      .DEPTH(2)
  ) u_push (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (consume),
      .in_ready (push_in_ready),
      .in_data  (head_q),
      .out_valid(push_valid),
      .out_ready(push_ready),
      .out_data (push_ptr),
      .count    (push_count)
  );

  // Splice
  logic [CountW-1:0] remaining;
  logic              drained;
  logic              empty_after;
  logic              kept_take;

  assign remaining    = count_q - CountW'(consume);
  assign drained      = remaining == '0;
  assign empty_after  = drained || truncate;
  assign link_wr_req  = splice_valid && !empty_after;
  assign link_wr_addr = tail_q;
  assign link_wr_ptr  = splice_head;
  assign splice_ready = empty_after || link_wr_gnt;
  assign kept_take    = splice_valid && (drained || link_wr_gnt);

  // Chain state with and without a truncation in this cycle. The link word's double error
  // comes straight from a register and only picks between the two, so that no adder follows it.
  logic [  PtrW-1:0] head_kept;
  logic [  PtrW-1:0] tail_kept;
  logic [CountW-1:0] count_kept;
  logic [  PtrW-1:0] head_cut;
  logic [  PtrW-1:0] tail_cut;
  logic [CountW-1:0] count_cut;

  always_comb begin
    head_kept  = arrive ? link_rd_ptr : head_q;
    tail_kept  = tail_q;
    count_kept = remaining;
    if (kept_take) begin
      tail_kept  = splice_tail;
      count_kept = remaining + splice_count;
      if (drained) begin
        head_kept = splice_head;
      end
    end

    head_cut  = splice_valid ? splice_head : link_rd_ptr;
    tail_cut  = splice_valid ? splice_tail : tail_q;
    count_cut = splice_valid ? splice_count : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q     <= '0;
      tail_q     <= '0;
      count_q    <= '0;
      inflight_q <= '0;
    end else begin
      inflight_q <= {inflight_q[0], link_rd_req && link_rd_gnt};
      head_q     <= truncate ? head_cut : head_kept;
      tail_q     <= truncate ? tail_cut : tail_kept;
      count_q    <= truncate ? count_cut : count_kept;
    end
  end

  assign leaked = truncate ? count_q - 1'b1 : '0;

`ifndef SYNTHESIS
  a_splice_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) splice_valid |-> splice_count != '0);
  a_consume_room :
  assert property (@(posedge clk) disable iff (!rst_n) consume |-> push_in_ready);
  a_inflight_count :
  assert property (@(posedge clk) disable iff (!rst_n) |inflight_q |-> count_q > CountW'(1));
  a_one_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) !(inflight_q[0] && inflight_q[1]));
`endif

endmodule
