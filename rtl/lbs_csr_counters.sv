// Event counters and interrupt causes of the register block. Every event input is registered,
// then added to its 32-bit saturating counter one cycle later, and the same registered events
// raise the interrupt causes. A clear loads each counter with the amount being added, so an
// event that meets the clear is counted after it.
module lbs_csr_counters
  import lbs_pkg::*;
  import lbs_reg_pkg::*;
#(
    parameter  type         pack_ev_t   = lbs_pack_ev_t,
    parameter  type         voq_ev_t    = lbs_voq_ev_t,
    parameter  type         sched_ev_t  = lbs_sched_ev_t,
    parameter  type         tx_ev_t     = lbs_tx_ev_t,
    parameter  type         rx_ev_t     = lbs_rx_ev_t,
    parameter  type         mid_ev_t    = lbs_mid_ev_t,
    parameter  type         timer_ev_t  = lbs_timer_ev_t,
    parameter  type         reasm_ev_t  = lbs_reasm_ev_t,
    parameter  type         egress_ev_t = lbs_egress_ev_t,
    parameter  type         cioq_ev_t   = lbs_cioq_ev_t,
    localparam int unsigned IndexW      = $clog2(LBS_NUM_COUNTERS)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  pack_ev_t                        pack_ev,
    input  voq_ev_t                         voq_ev,
    input  sched_ev_t                       sched_ev,
    input  tx_ev_t                          tx_ev,
    input  rx_ev_t                          rx_ev,
    input  mid_ev_t                         mid_ev,
    input  timer_ev_t                       timer_ev,
    input  reasm_ev_t                       reasm_ev,
    input  egress_ev_t                      egress_ev,
    input  cioq_ev_t                        cioq_ev,
    input  logic                            cioq_empty,
    input  logic                            write_refused,
    input  logic                            clear,
    input  logic       [        IndexW-1:0] read_index,
    output logic       [              31:0] read_value,
    output logic       [LBS_NUM_CAUSES-1:0] cause
);

  typedef logic [31:0] count_t;

  pack_ev_t                          pack_q;
  voq_ev_t                           voq_q;
  sched_ev_t                         sched_q;
  tx_ev_t                            tx_q;
  rx_ev_t                            rx_q;
  mid_ev_t                           mid_q;
  timer_ev_t                         timer_q;
  reasm_ev_t                         reasm_q;
  egress_ev_t                        egress_q;
  cioq_ev_t                          cioq_q;
  logic                              empty_q;
  logic                              refused_q;
  logic                              clear_q;
  count_t     [LBS_NUM_COUNTERS-1:0] amount;
  count_t                            count_q   [LBS_NUM_COUNTERS];

  // Event registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_q    <= '0;
      voq_q     <= '0;
      sched_q   <= '0;
      tx_q      <= '0;
      rx_q      <= '0;
      mid_q     <= '0;
      timer_q   <= '0;
      reasm_q   <= '0;
      egress_q  <= '0;
      cioq_q    <= '0;
      empty_q   <= 1'b0;
      refused_q <= 1'b0;
      clear_q   <= 1'b0;
    end else begin
      pack_q    <= pack_ev;
      voq_q     <= voq_ev;
      sched_q   <= sched_ev;
      tx_q      <= tx_ev;
      rx_q      <= rx_ev;
      mid_q     <= mid_ev;
      timer_q   <= timer_ev;
      reasm_q   <= reasm_ev;
      egress_q  <= egress_ev;
      cioq_q    <= cioq_ev;
      empty_q   <= cioq_empty;
      refused_q <= write_refused;
      clear_q   <= clear;
    end
  end

  // Amount added to each counter
  always_comb begin
    amount[LBS_CNT_PKT_ACCEPTED]     = count_t'(pack_q.pkt_accepted);
    amount[LBS_CNT_DROP_THRESH]      = count_t'(pack_q.drop_thresh);
    amount[LBS_CNT_DROP_RESERVE]     = count_t'(pack_q.drop_reserve);
    amount[LBS_CNT_OVERSIZE]         = count_t'(pack_q.oversize);
    amount[LBS_CNT_MALFORMED]        = count_t'(pack_q.malformed);
    amount[LBS_CNT_CELL_FLUSHED]     = count_t'(pack_q.cell_flushed);
    amount[LBS_CNT_CELL_CLOSED]      = count_t'(pack_q.cell_closed);
    amount[LBS_CNT_PACK_SEC]         = count_t'(pack_q.sec);
    amount[LBS_CNT_PACK_DED]         = count_t'(pack_q.ded);
    amount[LBS_CNT_CBUF_SEC]         = count_t'(voq_q.cbuf_sec);
    amount[LBS_CNT_CBUF_DED]         = count_t'(voq_q.cbuf_ded);
    amount[LBS_CNT_LINK_SEC]         = count_t'(voq_q.link_sec);
    amount[LBS_CNT_LINK_DED]         = count_t'(voq_q.link_ded);
    amount[LBS_CNT_FREE_SEC]         = count_t'(voq_q.free_sec);
    amount[LBS_CNT_FREE_DED]         = count_t'(voq_q.free_ded);
    amount[LBS_CNT_LEAKED]           = count_t'(voq_q.leaked);
    amount[LBS_CNT_FLUSHED]          = count_t'(voq_q.flushed);
    amount[LBS_CNT_FLUSHED_PKTS]     = count_t'(voq_q.flushed_pkts);
    amount[LBS_CNT_TABLE_MISS]       = count_t'(sched_q.table_miss);
    amount[LBS_CNT_EPOCH_SWITCH]     = count_t'(sched_q.epoch_switch);
    amount[LBS_CNT_DATA_SENT]        = count_t'(tx_q.data_sent);
    amount[LBS_CNT_MID_SENT]         = count_t'(tx_q.mid_sent);
    amount[LBS_CNT_STATUS_SENT]      = count_t'(tx_q.status_sent);
    amount[LBS_CNT_TX_FENCED_DROP]   = count_t'(tx_q.fenced_drop);
    amount[LBS_CNT_CBUF_DED_DROP]    = count_t'(tx_q.cbuf_ded_drop);
    amount[LBS_CNT_CRC_ERR_S1]       = count_t'(rx_q.crc_err_s1);
    amount[LBS_CNT_CRC_ERR_S2]       = count_t'(rx_q.crc_err_s2);
    amount[LBS_CNT_STAMP_ERR]        = count_t'(rx_q.stamp_err);
    amount[LBS_CNT_EPOCH_ERR]        = count_t'(rx_q.epoch_err);
    amount[LBS_CNT_DST_ERR]          = count_t'(rx_q.dst_err);
    amount[LBS_CNT_PEER_DOWN]        = count_t'(rx_q.peer_down);
    amount[LBS_CNT_PEER_UP]          = count_t'(rx_q.peer_up);
    amount[LBS_CNT_MISALIGN]         = count_t'(rx_q.misalign);
    amount[LBS_CNT_DATA_S1]          = count_t'(rx_q.data_s1);
    amount[LBS_CNT_DATA_S2]          = count_t'(rx_q.data_s2);
    amount[LBS_CNT_NOT_IN_SERVICE]   = count_t'(rx_q.not_in_service);
    amount[LBS_CNT_CONFLICT]         = count_t'(mid_q.conflict);
    amount[LBS_CNT_MID_SEC]          = count_t'(mid_q.sec);
    amount[LBS_CNT_MID_DED]          = count_t'(mid_q.ded);
    amount[LBS_CNT_MID_FENCED_DROP]  = count_t'(mid_q.fenced_drop);
    amount[LBS_CNT_STALE_DROP]       = count_t'(mid_q.stale_drop);
    amount[LBS_CNT_DRIFT]            = count_t'(timer_q.drift);
    amount[LBS_CNT_LOCK_LOST]        = count_t'(timer_q.lock_lost);
    amount[LBS_CNT_RELOCKED]         = count_t'(timer_q.relocked);
    amount[LBS_CNT_IN_SERVICE]       = count_t'(timer_q.in_service);
    amount[LBS_CNT_SWITCH_SKIPPED]   = count_t'(timer_q.switch_skipped);
    amount[LBS_CNT_GAP]              = count_t'(reasm_q.gap);
    amount[LBS_CNT_LOST_CELLS]       = count_t'(reasm_q.lost_cells);
    amount[LBS_CNT_LOST_PKTS]        = count_t'(reasm_q.lost_pkts);
    amount[LBS_CNT_ABORTED]          = count_t'(reasm_q.aborted);
    amount[LBS_CNT_PKT_DONE]         = count_t'(reasm_q.pkt_done);
    amount[LBS_CNT_CTX_SEC]          = count_t'(reasm_q.ctx_sec);
    amount[LBS_CNT_CTX_DED]          = count_t'(reasm_q.ctx_ded);
    amount[LBS_CNT_PURGED]           = count_t'(reasm_q.purged);
    amount[LBS_CNT_OVERFLOW_DROP]    = count_t'(egress_q.overflow_drop);
    amount[LBS_CNT_EGRESS_SEC]       = count_t'(egress_q.sec);
    amount[LBS_CNT_EGRESS_DED]       = count_t'(egress_q.ded);
    amount[LBS_CNT_EGRESS_PTR_DED]   = count_t'(egress_q.ptr_ded);
    amount[LBS_CNT_EGRESS_LEAKED]    = count_t'(egress_q.leaked);
    amount[LBS_CNT_EGRESS_LOST]      = count_t'(egress_q.lost_pkts);
    amount[LBS_CNT_PKT_SENT]         = count_t'(egress_q.pkt_sent);
    amount[LBS_CNT_WRITE_REFUSED]    = count_t'(refused_q) + count_t'(sched_q.write_refused);
    amount[LBS_CNT_TABLE_REFUSED]    = count_t'(sched_q.tbl_refused);
    amount[LBS_CNT_TABLE_SEC]        = count_t'(sched_q.bvn_sec);
    amount[LBS_CNT_TABLE_DED]        = count_t'(sched_q.bvn_ded);
    amount[LBS_CNT_SIG_PEER]         = count_t'(rx_q.sig_peer);
    amount[LBS_CNT_SIG_STOP]         = count_t'(sched_q.sig_stop);
    amount[LBS_CNT_CIOQ_MISSED]      = count_t'(cioq_q.missed);
    amount[LBS_CNT_CIOQ_VETOED]      = count_t'(cioq_q.vetoed);
    amount[LBS_CNT_CIOQ_OUT_OF_STEP] = count_t'(cioq_q.out_of_step);
    amount[LBS_CNT_CIOQ_SIG]         = count_t'(cioq_q.sig) + count_t'(rx_q.cioq_on_peer);
    amount[LBS_CNT_CIOQ_EMPTY_GRANT] = count_t'(empty_q);
  end

  // Saturating counters
  for (genvar i = 0; i < LBS_NUM_COUNTERS; i++) begin : gen_counter
    logic [32:0] sum;

    assign sum = {1'b0, count_q[i]} + {1'b0, amount[i]};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[i] <= '0;
      end else if (clear_q) begin
        count_q[i] <= amount[i];
      end else begin
        count_q[i] <= sum[32] ? '1 : sum[31:0];
      end
    end
  end

  assign read_value = (32'(read_index) < LBS_NUM_COUNTERS) ? count_q[read_index] : '0;

  // Interrupt causes
  always_comb begin
    cause = '0;
    cause[LBS_IRQ_PEER_DOWN] = rx_q.peer_down;
    cause[LBS_IRQ_PEER_UP] = rx_q.peer_up;
    cause[LBS_IRQ_LOCK_LOST] = timer_q.lock_lost || rx_q.misalign;
    cause[LBS_IRQ_IN_SERVICE] = timer_q.in_service;
    cause[LBS_IRQ_TABLE_MISS] = sched_q.table_miss;
    cause[LBS_IRQ_EPOCH_SWITCH] = sched_q.epoch_switch;
    cause[LBS_IRQ_ECC_FATAL] = voq_q.link_ded || voq_q.free_ded || (reasm_q.ctx_ded != '0) ||
        (egress_q.ptr_ded != '0);
    cause[LBS_IRQ_ECC_DATA] = pack_q.ded || voq_q.cbuf_ded || tx_q.cbuf_ded_drop || mid_q.ded ||
        (egress_q.ded != '0);
    cause[LBS_IRQ_ECC_CORRECTED] = pack_q.sec || voq_q.cbuf_sec || voq_q.link_sec || voq_q.free_sec ||
        mid_q.sec || (reasm_q.ctx_sec != '0) || (egress_q.sec != '0) || sched_q.bvn_sec;
    cause[LBS_IRQ_CRC] = rx_q.crc_err_s1 || rx_q.crc_err_s2;
    cause[LBS_IRQ_STAMP_EPOCH] = rx_q.stamp_err || rx_q.epoch_err || rx_q.dst_err;
    cause[LBS_IRQ_GAP] = reasm_q.gap;
    cause[LBS_IRQ_EGRESS_OVERFLOW] = egress_q.overflow_drop != '0;
    cause[LBS_IRQ_TAIL_DROP] = pack_q.drop_thresh || pack_q.drop_reserve || pack_q.oversize ||
        pack_q.malformed;
    cause[LBS_IRQ_CONFLICT] = mid_q.conflict;
    cause[LBS_IRQ_WRITE_REFUSED] = refused_q || sched_q.write_refused;
    cause[LBS_IRQ_TABLE_REFUSED] = sched_q.tbl_refused;
    cause[LBS_IRQ_BVN_STOP] = sched_q.bvn_ded || sched_q.sig_stop;
    cause[LBS_IRQ_CIOQ_MISSED] = cioq_q.missed != '0;
    cause[LBS_IRQ_CIOQ_VETOED] = cioq_q.vetoed != '0;
    cause[LBS_IRQ_CIOQ_OUT_OF_STEP] = cioq_q.out_of_step;
    cause[LBS_IRQ_CIOQ_SIG] = (cioq_q.sig != '0) || rx_q.cioq_on_peer;
    cause[LBS_IRQ_CIOQ_EMPTY_GRANT] = empty_q;
  end

`ifndef SYNTHESIS
  for (genvar i = 0; i < LBS_NUM_COUNTERS; i++) begin : gen_check
    assert property (@(posedge clk) disable iff (!rst_n)
        !clear_q && (count_q[i] == '1) |=> count_q[i] == '1)
    else $error("counter %0d left saturation without a clear", i);

    assert property (@(posedge clk) disable iff (!rst_n) rst_n && clear_q |=> count_q[i] == $past(
        amount[i]
    ))
    else $error("counter %0d not loaded with the event amount at a clear", i);
  end

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cause))
  else $error("interrupt cause unknown");
`endif

endmodule
