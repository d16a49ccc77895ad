// Endpoint of the load-balanced cell fabric: input, intermediate and output roles of one node.
// Two reset domains share clk. The datapath reset covers every unit but the register block, which
// has its own. Each domain is isolated while its reset is sequenced, so the other one never
// samples a value that changes between clock edges, and the configuration seen by the datapath
// holds until the register block is out of reset.
module lbs_top
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic preset_n,

    // host ingress
    input  logic [    LBS_BEAT_W-1:0] s_axis_tdata,
    input  logic [    LBS_KEEP_W-1:0] s_axis_tkeep,
    input  logic                      s_axis_tlast,
    input  logic [LBS_TUSER_IN_W-1:0] s_axis_tuser,
    input  logic                      s_axis_tvalid,
    output logic                      s_axis_tready,

    // host egress
    output logic [     LBS_BEAT_W-1:0] m_axis_tdata,
    output logic [     LBS_KEEP_W-1:0] m_axis_tkeep,
    output logic                       m_axis_tlast,
    output logic [LBS_TUSER_OUT_W-1:0] m_axis_tuser,
    output logic                       m_axis_tvalid,
    input  logic                       m_axis_tready,

    // fabric
    output logic [LBS_CELL_W-1:0] fab_tx_data,
    output logic                  fab_tx_valid,
    output logic                  fab_tx_sos,
    input  logic [LBS_CELL_W-1:0] fab_rx_data,
    input  logic                  fab_rx_valid,
    input  logic                  fab_rx_sos,

    // registers
    input  logic [LBS_APB_ADDR_W-1:0] paddr,
    input  logic                      psel,
    input  logic                      penable,
    input  logic                      pwrite,
    input  logic [LBS_APB_DATA_W-1:0] pwdata,
    input  logic [               3:0] pstrb,
    input  logic [               2:0] pprot,
    output logic [LBS_APB_DATA_W-1:0] prdata,
    output logic                      pready,
    output logic                      pslverr,

    output logic irq
);

  localparam int unsigned Queues = num_queues(CFG);
  localparam int unsigned Lanes = 6;

  // ---------------------------------------------------------------------------------------------
  // Reset domains
  // ---------------------------------------------------------------------------------------------

  logic por_n;
  logic tbl_rst_n;
  logic dp_rst_n;
  logic dp_iso;
  logic reg_rst_n;
  logic reg_iso;

  // Both resets low together is power-on; nothing is running that needs isolating
  assign por_n = rst_n | preset_n;

  lbs_reset_ctrl u_dp_reset (
      .clk      (clk),
      .por_n    (por_n),
      .rst_req_n(rst_n),
      .rst_out_n(dp_rst_n),
      .iso      (dp_iso)
  );

  lbs_reset_ctrl u_reg_reset (
      .clk      (clk),
      .por_n    (por_n),
      .rst_req_n(preset_n),
      .rst_out_n(reg_rst_n),
      .iso      (reg_iso)
  );

  // The schedule table's read port serves both domains, so it is reset only while both are, which
  // is power-on. A lone register reset can begin on the edge where a datapath reset ends, and the
  // OR can then pulse low. At that edge the datapath has issued no read yet and the register
  // domain goes into reset, so no read in flight outlives the pulse.
  assign tbl_rst_n = dp_rst_n | reg_rst_n;

  // ---------------------------------------------------------------------------------------------
  // Configuration into the datapath
  // ---------------------------------------------------------------------------------------------

  lbs_ctrl_t csr_ctrl;
  lbs_ctrl_t ctrl;
  logic tbl_wr_valid_csr;
  lbs_tbl_wr_t tbl_wr;

  // A write whose access ends in the last cycle before isolation reaches us in the first isolated
  // cycle, and the register block goes into reset no sooner than two cycles after that. So we take
  // its outputs through the first isolated cycle and hold them from the second until the lift.
  // reg_iso_q is high through power-on, where there is no last write to take.
  logic reg_iso_q;
  logic reg_hold;

  always_ff @(posedge clk or negedge por_n) begin
    if (!por_n) reg_iso_q <= 1'b1;
    else reg_iso_q <= reg_iso;
  end

  assign reg_hold = reg_iso && reg_iso_q;

  // Command pulses are not held, or a pulse caught at the hold would repeat every cycle
  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      ctrl <= '0;
    end else if (reg_hold) begin
      ctrl.voq_flush   <= 1'b0;
      ctrl.fence_clear <= '0;
      ctrl.fence_set   <= '0;
      ctrl.tbl_check   <= '0;
      ctrl.tbl_clear   <= '0;
    end else begin
      ctrl <= csr_ctrl;
      // After a register reset the node number and the fabric latency follow the cleared
      // CTRL.ENABLE one cycle late, in the first cycle in which the node sends nothing. The cell
      // already on the fabric port and the drain check of that cycle keep the old numbering.
      if (reg_iso_q && !reg_iso) begin
        ctrl.node_id <= ctrl.node_id;
        ctrl.lambda  <= ctrl.lambda;
      end
    end
  end

  // Bank configurations that ctrl takes at the next edge, for the schedule table's early compares
  lbs_tbl_cfg_t [1:0] tbl_cfg_next;

  assign tbl_cfg_next = reg_hold ? ctrl.tbl : csr_ctrl.tbl;

  // ---------------------------------------------------------------------------------------------
  // Unit interconnect
  // ---------------------------------------------------------------------------------------------

  lbs_time_t slot_time;
  lbs_time_t csr_time;
  lbs_peer_state_e peer_state[LBS_MAX_NODES];
  logic [LBS_MAX_NODES-1:0] fence_view[LBS_MAX_NODES];
  logic [LBS_MAX_NODES-1:0] fence_vec;

  logic enq_valid;
  logic enq_ready;
  lbs_enq_req_t enq;
  logic [Queues-1:0] queue_over;
  logic free_low;
  logic [Queues-1:0] queue_nonempty;

  logic match_valid;
  lbs_match_t match;
  logic active_table;
  logic active_valid;
  logic [LBS_BVN_SIG_W-1:0] tbl_sig[2];
  logic [LBS_FLEN_W-1:0] tbl_len[2];

  lbs_tbl_cfg_t tbl_cfg[2];
  logic [1:0] bank_clear;
  logic [1:0] bank_ready;
  logic [1:0] bank_checking;
  lbs_bvn_cause_e bank_cause[2];
  lbs_bvn_plan_t plan[2];
  logic step_valid;
  lbs_bvn_step_t step;
  logic pick_valid;
  lbs_bvn_pick_t pick;
  logic tbl_rd_req;
  logic [LBS_TBL_ADDR_W:0] tbl_rd_addr;
  logic tbl_rd_gnt;
  logic tbl_rd_valid;
  logic [LBS_TBL_WORD_W-1:0] tbl_rd_data;
  logic tbl_rd_sec;
  logic tbl_rd_ded;
  lbs_bvn_ev_t bvn_ev;
  // The check's done and uncorrectable pulses have no counter of their own
  /* verilator lint_off UNUSEDSIGNAL */
  lbs_bvn_ev_t check_ev;
  /* verilator lint_on UNUSEDSIGNAL */
  // Signature of the BvN table in force, to the status cells and their compare, and the input
  // stop of a signature that differs from most peers
  lbs_bvn_sig_t bvn_sig;
  logic sig_stop;

  logic deq_valid;
  lbs_deq_req_t deq;
  logic deq_rsp_valid;
  lbs_deq_rsp_t deq_rsp;
  logic launch_valid;
  lbs_launch_t launch;

  // CIOQ scheduler: steps and grants, request blocks both ways, queue totals and its state
  logic cioq_step_valid;
  lbs_cioq_step_t cioq_step;
  logic cioq_pick_valid;
  lbs_cioq_pick_t cioq_pick;
  logic cioq_rx_valid;
  lbs_cioq_rx_t cioq_rx;
  lbs_cioq_tx_t cioq_block;
  logic [LBS_MAX_NODES-1:0][LBS_CELL_CNT_W-1:0] dst_cells;
  logic [LBS_MAX_NODES-1:0] dst_down;
  logic cioq_voter;
  logic cioq_holding;
  lbs_cioq_ev_t cioq_ev;
  logic cioq_empty;

  logic flush_skip_valid;
  logic [LBS_NODE_W-1:0] flush_skip_dst;
  logic [LBS_MAX_CLASSES-1:0][LBS_SEQ_W-1:0] flush_skip_cells;
  logic [LBS_MAX_CLASSES-1:0][LBS_ENDS_W-1:0] flush_skip_ends;
  logic flush_skip_ready;
  logic trunc_skip_valid;
  logic [LBS_QUEUE_W-1:0] trunc_skip_queue;
  logic [LBS_SEQ_W-1:0] trunc_skip_cells;
  logic [LBS_ENDS_W-1:0] trunc_skip_ends;
  logic trunc_skip_ready;

  logic cbuf_req_valid;
  lbs_cbuf_req_t cbuf_req;
  logic cbuf_rsp_valid;
  lbs_cbuf_rsp_t cbuf_rsp;

  logic mid_wr_valid;
  lbs_mid_wr_t mid_wr;
  logic mid_rd_valid;
  lbs_mid_rd_t mid_rd;

  logic rx_valid;
  logic rx_sos;
  logic out_valid;
  lbs_out_cell_t out_cell;
  logic rx_good_valid;
  lbs_rx_good_t rx_good;
  logic purge_valid;
  lbs_purge_t purge;
  logic misalign;

  logic [Lanes-1:0] chunk_valid;
  lbs_chunk_t [Lanes-1:0] chunk;
  logic src_purge_valid;
  logic [LBS_NODE_W-1:0] src_purge;

  logic tx_valid;
  logic tx_sos;
  logic egress_tvalid;
  logic egress_tready;

  logic voq_init_done;
  logic tx_init_done;
  logic egress_init_done;
  logic init_done;
  logic [LBS_CELL_CNT_W-1:0] voq_free;
  logic [LBS_CHUNK_PTR_W-1:0] egress_free;

  lbs_pack_ev_t pack_ev;
  lbs_voq_ev_t voq_ev;
  lbs_sched_ev_t sched_ev;
  lbs_tx_ev_t tx_ev;
  lbs_rx_ev_t rx_ev;
  lbs_mid_ev_t mid_ev;
  lbs_timer_ev_t timer_ev;
  lbs_reasm_ev_t reasm_ev;
  lbs_egress_ev_t egress_ev;

  // No port takes a transfer while the logic behind it is in reset or initializing
  assign init_done = voq_init_done && tx_init_done && egress_init_done && !dp_iso;

  // ---------------------------------------------------------------------------------------------
  // CIOQ_CTRL.EN in effect
  // ---------------------------------------------------------------------------------------------

  // The bit takes effect once no cell of more than 229 bytes is open in the packer or queued in
  // the VOQs, and leaves it at once with EN or with a LAMBDA above the mode's limit. A long cell
  // dequeued just before the drain can still wait up to 2N slots in the launch table, so both must
  // read clear for 2N + 8 slots in a row before the bit rises.
  localparam int unsigned CioqSettle = 2 * (2 * CFG.nodes + 8);
  localparam int unsigned CioqSettleW = $clog2(CioqSettle + 1);

  logic                      long_open;
  logic [LBS_CELL_CNT_W-1:0] long_cells;
  logic                      cioq_drained;
  logic [   CioqSettleW-1:0] cioq_clear_q;
  logic                      cioq_held_q;
  logic                      cioq_on;

  assign cioq_drained = !long_open && (long_cells == '0);

  always_ff @(posedge clk or negedge dp_rst_n) begin
    if (!dp_rst_n) begin
      cioq_clear_q <= '0;
      cioq_held_q  <= 1'b0;
    end else if (!ctrl.cioq_en || !cioq_drained) begin
      cioq_clear_q <= '0;
      cioq_held_q  <= cioq_held_q && ctrl.cioq_en;
    end else if (cioq_clear_q != CioqSettleW'(CioqSettle)) begin
      cioq_clear_q <= cioq_clear_q + CioqSettleW'(1);
    end else begin
      cioq_held_q <= 1'b1;
    end
  end

  assign cioq_on = ctrl.cioq_en && cioq_held_q && (32'(ctrl.lambda) <= LBS_CIOQ_LAMBDA_MAX);
  assign m_axis_tvalid = egress_tvalid && !dp_iso;
  assign egress_tready = m_axis_tready && !dp_iso;
  assign fab_tx_valid = tx_valid && !dp_iso;
  assign fab_tx_sos = tx_sos && !dp_iso;
  assign rx_valid = fab_rx_valid && !dp_iso;
  assign rx_sos = fab_rx_sos && !dp_iso;

  // ---------------------------------------------------------------------------------------------
  // Input side
  // ---------------------------------------------------------------------------------------------

  lbs_pack #(
      .CFG(CFG)
  ) u_pack (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .ctrl         (ctrl),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .port_open    (init_done),
      .queue_over   (queue_over),
      .free_low     (free_low),
      .enq_valid    (enq_valid),
      .enq_ready    (enq_ready),
      .enq          (enq),
      .ev           (pack_ev),
      .cioq_req     (ctrl.cioq_en),
      .long_open    (long_open)
  );

  lbs_voq #(
      .CFG(CFG)
  ) u_voq (
      .clk             (clk),
      .rst_n           (dp_rst_n),
      .ctrl            (ctrl),
      .init_done       (voq_init_done),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq             (enq),
      .queue_over      (queue_over),
      .free_low        (free_low),
      .queue_nonempty  (queue_nonempty),
      .deq_valid       (deq_valid),
      .deq             (deq),
      .deq_rsp_valid   (deq_rsp_valid),
      .deq_rsp         (deq_rsp),
      .cbuf_req_valid  (cbuf_req_valid),
      .cbuf_req        (cbuf_req),
      .cbuf_rsp_valid  (cbuf_rsp_valid),
      .cbuf_rsp        (cbuf_rsp),
      .free_count      (voq_free),
      .flush_skip_valid(flush_skip_valid),
      .flush_skip_dst  (flush_skip_dst),
      .flush_skip_cells(flush_skip_cells),
      .flush_skip_ends (flush_skip_ends),
      .flush_skip_ready(flush_skip_ready),
      .trunc_skip_valid(trunc_skip_valid),
      .trunc_skip_queue(trunc_skip_queue),
      .trunc_skip_cells(trunc_skip_cells),
      .trunc_skip_ends (trunc_skip_ends),
      .trunc_skip_ready(trunc_skip_ready),
      .ev              (voq_ev),
      .dst_cells       (dst_cells),
      .long_cells      (long_cells)
  );

  lbs_sched_tbl #(
      .CFG(CFG)
  ) u_sched_tbl (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .por_n          (tbl_rst_n),
      .slot_time      (slot_time),
      .ctrl           (ctrl),
      .tbl_cfg_next   (tbl_cfg_next),
      .peer_state     (peer_state),
      .fence_view     (fence_view),
      .tbl_wr_valid   (tbl_wr_valid_csr && !reg_hold),
      .tbl_wr         (tbl_wr),
      .tbl_clear      (reg_hold ? 2'b00 : csr_ctrl.tbl_clear),
      .bank_clear     (bank_clear),
      .bank_ready     (bank_ready),
      .plan           (plan),
      .bvn_ev         (bvn_ev),
      .step_valid     (step_valid),
      .step           (step),
      .pick_valid     (pick_valid),
      .pick           (pick),
      .tbl_rd_req     (tbl_rd_req),
      .tbl_rd_addr    (tbl_rd_addr),
      .tbl_rd_gnt     (tbl_rd_gnt),
      .tbl_rd_valid   (tbl_rd_valid),
      .tbl_rd_data    (tbl_rd_data),
      .tbl_rd_sec     (tbl_rd_sec),
      .tbl_rd_ded     (tbl_rd_ded),
      .sig_stop       (sig_stop),
      .cioq_on        (cioq_on),
      .cioq_step_valid(cioq_step_valid),
      .cioq_step      (cioq_step),
      .cioq_pick_valid(cioq_pick_valid),
      .cioq_pick      (cioq_pick),
      .match_valid    (match_valid),
      .match          (match),
      .active_table   (active_table),
      .active_valid   (active_valid),
      .bvn_sig        (bvn_sig),
      .ev             (sched_ev)
  );

  // The table check and its plans are in the register domain and survive a datapath reset, so
  // the selector takes the bank configuration and the check start straight from the register
  // block, not from the datapath's copy, which a datapath reset clears. Through a register reset
  // the plans are held with the datapath's copy, and so take the register block's last write.
  assign tbl_cfg[0] = csr_ctrl.tbl[0];
  assign tbl_cfg[1] = csr_ctrl.tbl[1];

  lbs_bvn_sel #(
      .CFG(CFG)
  ) u_bvn_sel (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .por_n        (por_n),
      .preset_n     (reg_rst_n),
      .iso          (reg_hold),
      .tbl_cfg      (tbl_cfg),
      .check_start  (csr_ctrl.tbl_check),
      .bank_clear   (bank_clear),
      .bank_ready   (bank_ready),
      .bank_checking(bank_checking),
      .cause        (bank_cause),
      .plan         (plan),
      .step_valid   (step_valid),
      .step         (step),
      .pick_valid   (pick_valid),
      .pick         (pick),
      .tbl_rd_req   (tbl_rd_req),
      .tbl_rd_addr  (tbl_rd_addr),
      .tbl_rd_gnt   (tbl_rd_gnt),
      .tbl_rd_valid (tbl_rd_valid),
      .tbl_rd_data  (tbl_rd_data),
      .tbl_rd_sec   (tbl_rd_sec),
      .tbl_rd_ded   (tbl_rd_ded),
      .ev           (bvn_ev),
      .check_ev     (check_ev)
  );

  // The scheduler's rows hold down only the peers this node holds down
  always_comb begin
    for (int k = 0; k < LBS_MAX_NODES; k++) dst_down[k] = peer_state[k] == LBS_PEER_DOWN;
  end

  // The observation ports serve the testbenches alone
  lbs_cioq_sched #(
      .CFG(CFG)
  ) u_cioq_sched (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .slot_time      (slot_time),
      .node_id        (ctrl.node_id),
      .cioq_on        (cioq_on),
      .dst_cells      (dst_cells),
      .dst_down       (dst_down),
      .step_valid     (cioq_step_valid),
      .step           (cioq_step),
      .pick_valid     (cioq_pick_valid),
      .pick           (cioq_pick),
      .rx_valid       (cioq_rx_valid),
      .rx             (cioq_rx),
      .tx_block       (cioq_block),
      .voter          (cioq_voter),
      .holding        (cioq_holding),
      .ev             (cioq_ev),
      /* verilator lint_off PINCONNECTEMPTY */
      .obs_valid      (),
      .obs_mslot      (),
      .obs_req        (),
      .obs_grant_valid(),
      .obs_grant_out  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  lbs_slot_sel #(
      .CFG(CFG)
  ) u_slot_sel (
      .clk           (clk),
      .rst_n         (dp_rst_n),
      .ctrl          (ctrl),
      .match_valid   (match_valid),
      .match         (match),
      .queue_nonempty(queue_nonempty),
      .deq_valid     (deq_valid),
      .deq           (deq),
      .deq_rsp_valid (deq_rsp_valid),
      .deq_rsp       (deq_rsp),
      .launch_valid  (launch_valid),
      .launch        (launch),
      .cioq_empty    (cioq_empty)
  );

  // ---------------------------------------------------------------------------------------------
  // Fabric side
  // ---------------------------------------------------------------------------------------------

  lbs_slot_timer #(
      .CFG(CFG)
  ) u_slot_timer (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .ctrl         (ctrl),
      .init_done    (init_done),
      .fab_rx_sos   (rx_sos),
      .rx_good_valid(rx_good_valid),
      .rx_good      (rx_good),
      .misalign     (misalign),
      .slot_time    (slot_time),
      .ev           (timer_ev)
  );

  lbs_fab_rx #(
      .CFG(CFG)
  ) u_fab_rx (
      .clk          (clk),
      .rst_n        (dp_rst_n),
      .ctrl         (ctrl),
      .slot_time    (slot_time),
      .bvn_sig      (bvn_sig),
      .fab_rx_data  (fab_rx_data),
      .fab_rx_valid (rx_valid),
      .mid_wr_valid (mid_wr_valid),
      .mid_wr       (mid_wr),
      .out_valid    (out_valid),
      .out_cell     (out_cell),
      .rx_good_valid(rx_good_valid),
      .rx_good      (rx_good),
      .purge_valid  (purge_valid),
      .purge        (purge),
      .misalign     (misalign),
      .sig_stop     (sig_stop),
      .peer_state   (peer_state),
      .fence_view   (fence_view),
      .fence_vec    (fence_vec),
      .ev           (rx_ev),
      .cioq_on      (cioq_on),
      .cioq_rx_valid(cioq_rx_valid),
      .cioq_rx      (cioq_rx)
  );

  lbs_mid #(
      .CFG(CFG)
  ) u_mid (
      .clk         (clk),
      .rst_n       (dp_rst_n),
      .slot_time   (slot_time),
      .ctrl        (ctrl),
      .peer_state  (peer_state),
      .mid_wr_valid(mid_wr_valid),
      .mid_wr      (mid_wr),
      .mid_rd_valid(mid_rd_valid),
      .mid_rd      (mid_rd),
      .ev          (mid_ev)
  );

  lbs_fab_tx #(
      .CFG(CFG)
  ) u_fab_tx (
      .clk             (clk),
      .rst_n           (dp_rst_n),
      .ctrl            (ctrl),
      .slot_time       (slot_time),
      .peer_state      (peer_state),
      .bvn_sig         (bvn_sig),
      .launch_valid    (launch_valid),
      .launch          (launch),
      .cbuf_req_valid  (cbuf_req_valid),
      .cbuf_req        (cbuf_req),
      .cbuf_rsp_valid  (cbuf_rsp_valid),
      .cbuf_rsp        (cbuf_rsp),
      .mid_rd_valid    (mid_rd_valid),
      .mid_rd          (mid_rd),
      .flush_skip_valid(flush_skip_valid),
      .flush_skip_dst  (flush_skip_dst),
      .flush_skip_cells(flush_skip_cells),
      .flush_skip_ends (flush_skip_ends),
      .flush_skip_ready(flush_skip_ready),
      .trunc_skip_valid(trunc_skip_valid),
      .trunc_skip_queue(trunc_skip_queue),
      .trunc_skip_cells(trunc_skip_cells),
      .trunc_skip_ends (trunc_skip_ends),
      .trunc_skip_ready(trunc_skip_ready),
      .fab_tx_data     (fab_tx_data),
      .fab_tx_valid    (tx_valid),
      .fab_tx_sos      (tx_sos),
      .init_done       (tx_init_done),
      .ev              (tx_ev),
      .cioq_block      (cioq_block),
      .cioq_on         (cioq_on)
  );

  // ---------------------------------------------------------------------------------------------
  // Output side
  // ---------------------------------------------------------------------------------------------

  lbs_reasm #(
      .CFG  (CFG),
      .LANES(Lanes)
  ) u_reasm (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .out_valid      (out_valid),
      .out_cell       (out_cell),
      .purge_valid    (purge_valid),
      .purge          (purge),
      .chunk_valid    (chunk_valid),
      .chunk          (chunk),
      .src_purge_valid(src_purge_valid),
      .src_purge      (src_purge),
      .ev             (reasm_ev)
  );

  lbs_egress #(
      .CFG  (CFG),
      .LANES(Lanes)
  ) u_egress (
      .clk            (clk),
      .rst_n          (dp_rst_n),
      .init_done      (egress_init_done),
      .chunk_valid    (chunk_valid),
      .chunk          (chunk),
      .src_purge_valid(src_purge_valid),
      .src_purge      (src_purge),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tkeep   (m_axis_tkeep),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tvalid  (egress_tvalid),
      .m_axis_tready  (egress_tready),
      .free_chunks    (egress_free),
      .ev             (egress_ev)
  );

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------

  // A master that sends syncing status cells before any cell has given it the slot phase stays
  // unlocked at the slot timer, which keeps the receive checks of an unlocked node. Software
  // sees it as syncing, which it is at the ports.
  always_comb begin
    csr_time = slot_time;
    if (slot_time.node_state == LBS_NODE_UNLOCKED && slot_time.tx_enable) begin
      csr_time.node_state = LBS_NODE_SYNCING;
    end
  end

  // Events cross into the register block only while the datapath is not isolated. The table
  // check runs in the register domain and goes on through a datapath reset, so its refusals and
  // corrected words reach the counters without the gate. A corrected word that the check reads
  // also comes through the datapath's events in the same cycle, and the OR counts it once.
  lbs_sched_ev_t csr_sched_ev;

  always_comb begin
    csr_sched_ev = dp_iso ? '0 : sched_ev;
    csr_sched_ev.tbl_refused = check_ev.refused;
    csr_sched_ev.bvn_sec = csr_sched_ev.bvn_sec || check_ev.sec;
  end

  // The BvN check results go to the registers straight from the check, which keeps them through
  // a datapath reset. The datapath's own ready view is built from its copy of the configuration,
  // which reads zero while it is in reset.
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      tbl_sig[b] = plan[b].sig;
      tbl_len[b] = plan[b].tb;
    end
  end

  lbs_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk         (clk),
      .preset_n    (reg_rst_n),
      .iso         (reg_iso),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .ctrl        (csr_ctrl),
      .tbl_wr_valid(tbl_wr_valid_csr),
      .tbl_wr      (tbl_wr),
      .active_table(active_table),
      .active_valid(active_valid),
      .tbl_ready   (bank_ready),
      .tbl_checking(bank_checking),
      .tbl_cause   (bank_cause),
      .tbl_sig     (tbl_sig),
      .tbl_len     (tbl_len),
      .pack_ev     (dp_iso ? '0 : pack_ev),
      .voq_ev      (dp_iso ? '0 : voq_ev),
      .sched_ev    (csr_sched_ev),
      .tx_ev       (dp_iso ? '0 : tx_ev),
      .rx_ev       (dp_iso ? '0 : rx_ev),
      .mid_ev      (dp_iso ? '0 : mid_ev),
      .timer_ev    (dp_iso ? '0 : timer_ev),
      .reasm_ev    (dp_iso ? '0 : reasm_ev),
      .egress_ev   (dp_iso ? '0 : egress_ev),
      .cioq_ev     (dp_iso ? '0 : cioq_ev),
      .cioq_empty  (dp_iso ? 1'b0 : cioq_empty),
      .slot_time   (csr_time),
      .peer_state  (peer_state),
      .fence_vec   (fence_vec),
      .voq_free    (voq_free),
      .egress_free (egress_free),
      .init_done   (init_done),
      .cioq_on     (cioq_on),
      .cioq_voter  (cioq_voter),
      .cioq_holding(cioq_holding),
      .long_cells  (long_cells),
      .irq         (irq)
  );

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------

  // nothing accepted or sent while the datapath is isolated
  assert property (@(posedge clk)
      dp_iso |-> !s_axis_tready && !m_axis_tvalid && !fab_tx_valid && !fab_tx_sos);
  // ingress data held while stalled
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      s_axis_tvalid && !s_axis_tready && !dp_iso |=> s_axis_tvalid || dp_iso);
  // egress beat held until taken
  assert property (@(posedge clk) disable iff (!dp_rst_n || dp_iso)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ));
  // The node number and the fabric latency that a register reset brings never meet a cell on the
  // fabric port
  a_renumber_quiet :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      reg_iso_q && !reg_iso |=> (!fab_tx_valid || ($stable(
      ctrl.node_id
  ) && $stable(
      ctrl.lambda
  ))) [* 2]);
  // The register block is held whenever it is in reset, and no write reaches the hold
  a_reg_reset_held :
  assert property (@(posedge clk) disable iff (!por_n) !reg_rst_n |-> reg_hold);
  a_reg_hold_no_write :
  assert property (@(posedge clk) disable iff (!por_n) reg_hold |-> !tbl_wr_valid_csr && !(|{
      csr_ctrl.voq_flush,
      csr_ctrl.fence_set,
      csr_ctrl.fence_clear,
      csr_ctrl.tbl_check,
      csr_ctrl.tbl_clear
  }));
  // The table read port enters reset at power-on alone, never by a lone reset of either domain
  a_table_reset_power_on :
  assert property (@(posedge clk) disable iff (!por_n) !$fell(tbl_rst_n));
  // slot start only on a first-stage cycle
  assert property (@(posedge clk) disable iff (!dp_rst_n) fab_tx_sos |-> !slot_time.odd);
  // The transmitter takes the next flow skip before the VOQ's spacing has passed, so the
  // handshake never holds a flush or a cut back
  a_flush_skip_back :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      flush_skip_valid |-> ##[1:2 * CFG.classes + 4] flush_skip_ready);
  a_trunc_skip_back :
  assert property (@(posedge clk) disable iff (!dp_rst_n)
      trunc_skip_valid |-> ##[1:2 * CFG.classes + 7] trunc_skip_ready);
`endif

endmodule
