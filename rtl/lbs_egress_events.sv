// Event counts of the egress unit for the counter block. Every RAM read with an error counts once,
// so several can land in one cycle. The error flags come late from the decoders and are
// registered before they are added up.
module lbs_egress_events #(
    parameter type ev_t = lbs_pkg::lbs_egress_ev_t,
    parameter int unsigned BANKS = 6,
    parameter int unsigned CNT_W = 7
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [      1:0] drops,
    input  logic [BANKS-1:0] free_sec,
    input  logic [BANKS-1:0] free_ded,
    input  logic [      1:0] queue_sec,
    input  logic [      1:0] queue_ded,
    input  logic             queue_lost,
    input  logic             queue_lost_discard,
    input  logic [CNT_W-1:0] queue_lost_count,
    input  logic [      1:0] read_sec,
    input  logic [      1:0] read_data_ded,
    input  logic             read_link_ded,
    input  logic [CNT_W-1:0] read_leaked,
    input  logic             pkt_sent,
    output ev_t              ev
);

  logic [BANKS-1:0] free_sec_q;
  logic [BANKS-1:0] free_ded_q;
  logic [      1:0] queue_sec_q;
  logic [      1:0] queue_ded_q;
  logic             queue_lost_pkt_q;
  logic [CNT_W-1:0] queue_lost_count_q;
  logic [      1:0] read_sec_q;
  logic             read_link_ded_q;
  logic [CNT_W-1:0] read_leaked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_sec_q         <= '0;
      free_ded_q         <= '0;
      queue_sec_q        <= '0;
      queue_ded_q        <= '0;
      queue_lost_pkt_q   <= 1'b0;
      queue_lost_count_q <= '0;
      read_sec_q         <= '0;
      read_link_ded_q    <= 1'b0;
      read_leaked_q      <= '0;
    end else begin
      free_sec_q         <= free_sec;
      free_ded_q         <= free_ded;
      queue_sec_q        <= queue_sec;
      queue_ded_q        <= queue_ded;
      queue_lost_pkt_q   <= queue_lost && !queue_lost_discard;
      queue_lost_count_q <= queue_lost ? queue_lost_count : '0;
      read_sec_q         <= read_sec;
      read_link_ded_q    <= read_link_ded;
      read_leaked_q      <= read_leaked;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    logic [    $bits(ev.sec)-1:0] sec_sum;
    logic [$bits(ev.ptr_ded)-1:0] ptr_ded_sum;
    logic [ $bits(ev.leaked)-1:0] leaked_sum;
    if (!rst_n) begin
      ev <= '0;
    end else begin
      sec_sum = $bits(sec_sum)'(queue_sec_q) + $bits(sec_sum)'(read_sec_q);
      ptr_ded_sum = $bits(ptr_ded_sum)'(queue_ded_q) + $bits(ptr_ded_sum)'(read_link_ded_q);
      leaked_sum = $bits(leaked_sum)'(read_leaked_q) + $bits(leaked_sum)'(queue_lost_count_q);
      for (int b = 0; b < int'(BANKS); b++) begin
        sec_sum     = sec_sum + $bits(sec_sum)'(free_sec_q[b]);
        ptr_ded_sum = ptr_ded_sum + $bits(ptr_ded_sum)'(free_ded_q[b]);
        leaked_sum  = leaked_sum + $bits(leaked_sum)'(free_ded_q[b]);
      end
      ev.overflow_drop <= 3'(drops);
      ev.sec           <= sec_sum;
      ev.ded           <= read_data_ded;
      ev.ptr_ded       <= ptr_ded_sum;
      ev.leaked        <= leaked_sum;
      ev.lost_pkts     <= queue_lost_pkt_q;
      ev.pkt_sent      <= pkt_sent;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (BANKS + 4 < (1 << $bits(ev.sec)) && BANKS + 3 < (1 << $bits(ev.ptr_ded)))
    else $error("lbs_egress_events: event fields too narrow for %0d banks", BANKS);
  end

  // A lost queue entry says what it held
  assert property (@(posedge clk) disable iff (!rst_n) queue_lost |-> !$isunknown(
      {queue_lost_discard, queue_lost_count}
  ))
  else $error("lbs_egress_events: lost queue entry without its side fields");

  assert property (@(posedge clk) disable iff (!rst_n) read_link_ded |-> read_data_ded != 2'd2)
  else $error("lbs_egress_events: link error alongside two data errors of one read");
`endif

endmodule
