// Register block and its mutant side by side, reset together in the first cycle
module lbs_csr_reset
  import lbs_pkg::*;
  import lbs_reg_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT
) (
    input logic                                  clk,
    input logic                                  preset_in,
    input logic                                  iso,
    input logic            [ LBS_APB_ADDR_W-1:0] paddr,
    input logic                                  psel,
    input logic                                  penable,
    input logic                                  pwrite,
    input logic            [ LBS_APB_DATA_W-1:0] pwdata,
    input logic            [                3:0] pstrb,
    input logic            [                2:0] pprot,
    input logic                                  active_table,
    input logic                                  active_valid,
    input logic            [                1:0] tbl_ready,
    input logic            [                1:0] tbl_checking,
    input lbs_bvn_cause_e                        tbl_cause   [            2],
    input logic            [  LBS_BVN_SIG_W-1:0] tbl_sig     [            2],
    input logic            [     LBS_FLEN_W-1:0] tbl_len     [            2],
    input lbs_pack_ev_t                          pack_ev,
    input lbs_voq_ev_t                           voq_ev,
    input lbs_sched_ev_t                         sched_ev,
    input lbs_tx_ev_t                            tx_ev,
    input lbs_rx_ev_t                            rx_ev,
    input lbs_mid_ev_t                           mid_ev,
    input lbs_timer_ev_t                         timer_ev,
    input lbs_reasm_ev_t                         reasm_ev,
    input lbs_egress_ev_t                        egress_ev,
    input lbs_time_t                             slot_time,
    input lbs_peer_state_e                       peer_state  [LBS_MAX_NODES],
    input logic            [  LBS_MAX_NODES-1:0] fence_vec,
    input logic            [ LBS_CELL_CNT_W-1:0] voq_free,
    input logic            [LBS_CHUNK_PTR_W-1:0] egress_free,
    input logic                                  init_done,
    input lbs_cioq_ev_t                          cioq_ev,
    input logic                                  cioq_empty,
    input logic                                  cioq_on,
    input logic                                  cioq_voter,
    input logic                                  cioq_holding,
    input logic            [ LBS_CELL_CNT_W-1:0] long_cells
);

  // Both copies start from a register reset, and take any reset after it
  logic started = 1'b0;
  logic preset_n;

  always_ff @(posedge clk) started <= 1'b1;

  assign preset_n = started && preset_in;

  // Outputs of each copy
  typedef struct packed {
    logic [LBS_APB_DATA_W-1:0] prdata;
    logic                      pready;
    logic                      pslverr;
    lbs_ctrl_t                 ctrl;
    logic                      tbl_wr_valid;
    lbs_tbl_wr_t               tbl_wr;
    logic                      irq;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;

  lbs_csr #(
      .CFG(CFG)
  ) u_original (
      .clk         (clk),
      .preset_n    (preset_n),
      .iso         (iso),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (original.prdata),
      .pready      (original.pready),
      .pslverr     (original.pslverr),
      .ctrl        (original.ctrl),
      .tbl_wr_valid(original.tbl_wr_valid),
      .tbl_wr      (original.tbl_wr),
      .active_table(active_table),
      .active_valid(active_valid),
      .tbl_ready   (tbl_ready),
      .tbl_checking(tbl_checking),
      .tbl_cause   (tbl_cause),
      .tbl_sig     (tbl_sig),
      .tbl_len     (tbl_len),
      .pack_ev     (pack_ev),
      .voq_ev      (voq_ev),
      .sched_ev    (sched_ev),
      .tx_ev       (tx_ev),
      .rx_ev       (rx_ev),
      .mid_ev      (mid_ev),
      .timer_ev    (timer_ev),
      .reasm_ev    (reasm_ev),
      .egress_ev   (egress_ev),
      .slot_time   (slot_time),
      .peer_state  (peer_state),
      .fence_vec   (fence_vec),
      .voq_free    (voq_free),
      .egress_free (egress_free),
      .init_done   (init_done),
      .cioq_ev     (cioq_ev),
      .cioq_empty  (cioq_empty),
      .cioq_on     (cioq_on),
      .cioq_voter  (cioq_voter),
      .cioq_holding(cioq_holding),
      .long_cells  (long_cells),
      .irq         (original.irq)
  );

  lbs_csr_mutant #(
      .CFG(CFG)
  ) u_mutant (
      .clk         (clk),
      .preset_n    (preset_n),
      .iso         (iso),
      .paddr       (paddr),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (mutant.prdata),
      .pready      (mutant.pready),
      .pslverr     (mutant.pslverr),
      .ctrl        (mutant.ctrl),
      .tbl_wr_valid(mutant.tbl_wr_valid),
      .tbl_wr      (mutant.tbl_wr),
      .active_table(active_table),
      .active_valid(active_valid),
      .tbl_ready   (tbl_ready),
      .tbl_checking(tbl_checking),
      .tbl_cause   (tbl_cause),
      .tbl_sig     (tbl_sig),
      .tbl_len     (tbl_len),
      .pack_ev     (pack_ev),
      .voq_ev      (voq_ev),
      .sched_ev    (sched_ev),
      .tx_ev       (tx_ev),
      .rx_ev       (rx_ev),
      .mid_ev      (mid_ev),
      .timer_ev    (timer_ev),
      .reasm_ev    (reasm_ev),
      .egress_ev   (egress_ev),
      .slot_time   (slot_time),
      .peer_state  (peer_state),
      .fence_vec   (fence_vec),
      .voq_free    (voq_free),
      .egress_free (egress_free),
      .init_done   (init_done),
      .cioq_ev     (cioq_ev),
      .cioq_empty  (cioq_empty),
      .cioq_on     (cioq_on),
      .cioq_voter  (cioq_voter),
      .cioq_holding(cioq_holding),
      .long_cells  (long_cells),
      .irq         (mutant.irq)
  );

  always_comb begin
    if (started) assert (mutant == original);
  end

endmodule
