// lbs_csr against a register model built from the generated register table: reset values,
// write masks and byte lanes, commands, refusals, table loading and BvN table checks, counters
// with events at random times, interrupts, and register resets with isolation
module tb_lbs_csr;
  import lbs_pkg::*;
  import lbs_reg_pkg::*;

`ifndef LBS_TB_CFG
  `define LBS_TB_CFG LBS_CFG_N4
`endif

  localparam lbs_cfg_t CFG = lbs_pkg::`LBS_TB_CFG;
  localparam int unsigned History = 8;
  localparam longint unsigned CountMax = 64'hffff_ffff;

  typedef logic [31:0] word_t;

  string test_name;
  int unsigned errors;
  int unsigned checks;
  int cycle;

  // DUT ports
  logic clk;
  logic preset_n;
  logic iso;
  logic [15:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  word_t pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  word_t prdata;
  logic pready;
  logic pslverr;
  lbs_ctrl_t ctrl;
  logic tbl_wr_valid;
  lbs_tbl_wr_t tbl_wr;
  logic active_table;
  logic active_valid;
  logic [1:0] tbl_ready;
  logic [1:0] tbl_checking;
  lbs_bvn_cause_e tbl_cause[2];
  logic [LBS_BVN_SIG_W-1:0] tbl_sig[2];
  logic [LBS_FLEN_W-1:0] tbl_len[2];
  lbs_pack_ev_t pack_ev;
  lbs_voq_ev_t voq_ev;
  lbs_sched_ev_t sched_ev;
  lbs_tx_ev_t tx_ev;
  lbs_rx_ev_t rx_ev;
  lbs_mid_ev_t mid_ev;
  lbs_timer_ev_t timer_ev;
  lbs_reasm_ev_t reasm_ev;
  lbs_egress_ev_t egress_ev;
  lbs_time_t slot_time;
  lbs_peer_state_e peer_state[LBS_MAX_NODES];
  logic [LBS_MAX_NODES-1:0] fence_vec;
  logic [LBS_CELL_CNT_W-1:0] voq_free;
  logic [LBS_CHUNK_PTR_W-1:0] egress_free;
  logic init_done;
  logic irq;
  lbs_cioq_ev_t cioq_ev;
  logic cioq_empty;
  logic cioq_on;
  logic cioq_voter;
  logic cioq_holding;
  logic [LBS_CELL_CNT_W-1:0] long_cells;

  lbs_csr #(
      .CFG(CFG)
  ) dut (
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
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .ctrl        (ctrl),
      .tbl_wr_valid(tbl_wr_valid),
      .tbl_wr      (tbl_wr),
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
      .cioq_ev     (cioq_ev),
      .cioq_empty  (cioq_empty),
      .slot_time   (slot_time),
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

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    #20_000_000;
    $fatal(1, "watchdog: test did not finish");
  end

  task automatic fail(string message);
    $error("%s", message);
    errors++;
  endtask

  // -----------------------------------------------------------------------------------------------
  // Register model
  // -----------------------------------------------------------------------------------------------

  word_t model_rw[int];  // RW registers by address
  longint unsigned ring[History][LBS_NUM_COUNTERS];
  logic [LBS_NUM_CAUSES-1:0] cause_ring[History];
  longint unsigned settled[LBS_NUM_COUNTERS];
  logic [LBS_NUM_CAUSES-1:0] status_settled;

  function automatic word_t field(int unsigned lsb, int unsigned width, longint unsigned value);
    word_t mask;
    mask = (width >= 32) ? '1 : word_t'((64'd1 << width) - 1);
    return (word_t'(value) & mask) << lsb;
  endfunction

  function automatic int reg_index(logic [15:0] address);
    for (int i = 0; i < LBS_NUM_REGS; i++) begin
      if (LBS_REG_ADDRS[i] == address) return i;
    end
    return -1;
  endfunction

  function automatic word_t reset_of(int index);
    if (LBS_REG_ADDRS[index] == LBS_REG_MAX_PKT) begin
      return field(LBS_MAX_PKT_BYTES_LSB, LBS_MAX_PKT_BYTES_W, CFG.max_packet);
    end
    return LBS_REG_RESETS[index];
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < LBS_NUM_REGS; i++) begin
      if (LBS_REG_KINDS[i] == 1) model_rw[int'(LBS_REG_ADDRS[i])] = reset_of(i);
    end
  endfunction

  function automatic word_t peer_vector(lbs_peer_state_e state);
    word_t vector;
    vector = '0;
    for (int p = 0; p < int'(CFG.nodes); p++) vector[p] = (peer_state[p] == state);
    return vector;
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Table checks. The selector stand-in answers a clear or a check start 1 to 3 cycles after the
  // pulse, as the selector does behind the register of the configuration in lbs_top, and a check
  // takes 4 to 30 cycles more. What software must see is kept apart from it: a write that clears
  // a table shows the cleared (or started) check from the cycle after its access, and the check's
  // result shows from the cycle in which the selector gives it.
  // -----------------------------------------------------------------------------------------------

  typedef struct {
    bit ready;
    bit checking;
    int unsigned cause;
    bit [31:0] sig;
  } check_state_t;

  localparam int unsigned SeenHistory = 64;

  check_state_t check_now[2];
  check_state_t check_hist[SeenHistory][2];
  check_state_t check_seen[2];
  int clear_at[2];
  int result_at[2];
  bit started[2];
  bit clear_pending[2];
  check_state_t result[2];
  logic [LBS_FLEN_W-1:0] result_len[2];
  int unsigned refuse_percent;
  int unsigned check_results;
  int last_access;

  function automatic int mode_of(int b);
    return int'(model_rw[int'(b?LBS_REG_TABLE1_CFG : LBS_REG_TABLE0_CFG)] >>
                LBS_TABLE0_CFG_MODE_LSB) % (1 << LBS_TABLE0_CFG_MODE_W);
  endfunction

  // A BvN table, whose ready bit, cause and signature come from its check
  function automatic bit table_mode(int b);
    return mode_of(b) == 1;
  endfunction

  // A CIOQ bank is ready with READY set, the mode in effect and a frame of 64 N to 65,536 slots
  // in steps of N
  function automatic bit cioq_ready_view(int b);
    longint len;
    len = model_rw[int'(b?LBS_REG_TABLE1_BVN : LBS_REG_TABLE0_BVN)] % (1 << LBS_TABLE0_BVN_FRAME_W);
    return model_rw[int'(b?LBS_REG_TABLE1_CFG : LBS_REG_TABLE0_CFG)][LBS_TABLE0_CFG_READY_LSB] &&
        model_rw[int'(LBS_REG_CIOQ_CTRL)][LBS_CIOQ_CTRL_EN_LSB] && cioq_on &&
        len % CFG.nodes == 0 && len >= 64 * CFG.nodes && len <= 65536;
  endfunction

  function automatic bit table_ready_view(int b);
    if (mode_of(b) == 1) return check_seen[b].ready;
    if (mode_of(b) == 2) return cioq_ready_view(b);
    if (mode_of(b) == 3) return 0;
    return model_rw[int'(b?LBS_REG_TABLE1_CFG : LBS_REG_TABLE0_CFG)][LBS_TABLE0_CFG_READY_LSB];
  endfunction

  function automatic void check_reset();
    for (int b = 0; b < 2; b++) begin
      check_now[b] = '{0, 0, 0, '0};
      clear_at[b]  = -1;
      result_at[b] = -1;
      clear_pending[b] = 0;
      tbl_ready[b] <= 1'b0;
      tbl_checking[b] <= 1'b0;
      tbl_cause[b] <= LBS_BVN_OK;
      tbl_sig[b] <= '0;
      tbl_len[b] <= '0;
    end
  endfunction

  // Which table an accepted write clears, and whether it starts a check, by the spec's rules
  function automatic int cleared_table(logic [15:0] address);
    if (address == LBS_REG_TABLE0_CFG || address == LBS_REG_TABLE0_BVN ||
        address == LBS_REG_TABLE0_EXCL)
      return 0;
    if (address == LBS_REG_TABLE1_CFG || address == LBS_REG_TABLE1_BVN ||
        address == LBS_REG_TABLE1_EXCL)
      return 1;
    if (address >= LBS_TABLE0_BASE && address < LBS_TABLE0_BASE + 16'(4 * CFG.max_frame)) return 0;
    if (address >= LBS_TABLE1_BASE && address < LBS_TABLE1_BASE + 16'(4 * CFG.max_frame)) return 1;
    return -1;
  endfunction

  function automatic void check_step(int now, logic access_ok);
    // Software's view after an accepted write that clears a table
    if (access_ok && cleared_table(paddr) >= 0) begin
      int b;
      word_t merged;
      b = cleared_table(paddr);
      merged = '0;
      if (paddr == LBS_REG_TABLE0_CFG || paddr == LBS_REG_TABLE1_CFG) begin
        merged = model_rw[int'(paddr)];
        for (int k = 0; k < 4; k++) if (pstrb[k]) merged[8*k+:8] = pwdata[8*k+:8];
      end
      check_now[b] = '{
          0,
          merged[LBS_TABLE0_CFG_READY_LSB] &&
              merged[LBS_TABLE0_CFG_MODE_LSB+:LBS_TABLE0_CFG_MODE_W] == 1,
          0,
          '0
      };
      clear_pending[b] = 1;
    end

    // Selector stand-in: pulses of the cycle that ended
    for (int b = 0; b < 2; b++) begin
      if (ctrl.tbl_clear[b]) begin
        clear_pending[b] = 0;
        clear_at[b] = now + $urandom_range(2, 0);
        started[b] = ctrl.tbl_check[b];
        result_at[b] = ctrl.tbl_check[b] ? clear_at[b] + $urandom_range(30, 4) : -1;
        result_len[b] = ctrl.tbl[b].bvn_len;
        if ($urandom_range(99) < refuse_percent) begin
          result[b] = '{0, 0, $urandom_range(4, 1), '0};
        end else begin
          result[b] = '{1, 0, 0, $urandom};
        end
      end else if (ctrl.tbl_check[b]) begin
        $error("check started without a clear");
        errors++;
      end
      if (clear_at[b] == now) begin
        tbl_ready[b] <= 1'b0;
        tbl_checking[b] <= started[b];
        tbl_cause[b] <= LBS_BVN_OK;
        tbl_sig[b] <= '0;
        clear_at[b] = -1;
      end
      if (result_at[b] == now) begin
        tbl_ready[b] <= result[b].ready;
        tbl_checking[b] <= 1'b0;
        tbl_cause[b] <= lbs_bvn_cause_e'(result[b].cause);
        tbl_sig[b] <= result[b].sig;
        tbl_len[b] <= result_len[b];
        // A check that ends as a write clears its table gives software no result
        if (!clear_pending[b]) check_now[b] = result[b];
        result_at[b] = -1;
        check_results++;
      end
    end
    check_hist[now%SeenHistory] = check_now;
  endfunction

  // Expected read value of a register from the model and the status inputs
  function automatic word_t expected_read(logic [15:0] address, word_t slot_high);
    int index;
    index = reg_index(address);
    if (index < 0) return '0;
    case (address)
      LBS_REG_BUILD:
      return field(
          LBS_BUILD_NODES_LSB, LBS_BUILD_NODES_W, CFG.nodes
      ) | field(
          LBS_BUILD_CLASSES_LSB, LBS_BUILD_CLASSES_W, CFG.classes
      ) | field(
          LBS_BUILD_SECDED_LSB, LBS_BUILD_SECDED_W, CFG.secded
      ) | field(
          LBS_BUILD_PACKING_LSB, LBS_BUILD_PACKING_W, CFG.packing
      ) | field(
          LBS_BUILD_BVN_ENTRIES_LSB, LBS_BUILD_BVN_ENTRIES_W, CFG.bvn_entries
      );
      LBS_REG_BUILD_VOQ:
      return field(LBS_BUILD_VOQ_CELLS_LSB, LBS_BUILD_VOQ_CELLS_W, CFG.voq_cells);
      LBS_REG_BUILD_FRAME:
      return field(LBS_BUILD_FRAME_SLOTS_LSB, LBS_BUILD_FRAME_SLOTS_W, CFG.max_frame);
      LBS_REG_BUILD_EGRESS:
      return field(LBS_BUILD_EGRESS_CHUNKS_LSB, LBS_BUILD_EGRESS_CHUNKS_W, CFG.egress_chunks);
      LBS_REG_SWITCH_CFG:
      return model_rw[int'(address)] & ~field(
          LBS_SWITCH_CFG_ARMED_LSB, 1, 1
      ) | field(
          LBS_SWITCH_CFG_ARMED_LSB, 1, slot_time.switch_armed
      );
      LBS_REG_TABLE_STATUS:
      return field(
          LBS_TABLE_STATUS_ACTIVE_LSB, 1, active_table
      ) | field(
          LBS_TABLE_STATUS_ACTIVE_VALID_LSB, 1, active_valid
      ) | field(
          LBS_TABLE_STATUS_MODE_LSB, 2, active_valid ? mode_of(active_table) : 0
      ) | field(
          LBS_TABLE_STATUS_READY_LSB, 2, {table_ready_view(1), table_ready_view(0)}
      ) | field(
          LBS_TABLE_STATUS_CHECKING_LSB,
          2,
          {table_mode(
              1
          ) && check_seen[1].checking, table_mode(
              0) && check_seen[0].checking}
      ) | field(
          LBS_TABLE_STATUS_EPOCH_LSB, LBS_TABLE_STATUS_EPOCH_W, slot_time.epoch
      ) | field(
          LBS_TABLE_STATUS_FRAME_LEN_LSB, LBS_TABLE_STATUS_FRAME_LEN_W, slot_time.frame_len
      );
      LBS_REG_TABLE_CAUSE:
      return field(
          LBS_TABLE_CAUSE_CAUSE0_LSB, 3, table_mode(0) ? check_seen[0].cause : 0
      ) | field(
          LBS_TABLE_CAUSE_CAUSE1_LSB, 3, table_mode(1) ? check_seen[1].cause : 0
      );
      LBS_REG_TABLE0_SIG: return table_mode(0) && check_seen[0].ready ? check_seen[0].sig : '0;
      LBS_REG_TABLE1_SIG: return table_mode(1) && check_seen[1].ready ? check_seen[1].sig : '0;
      LBS_REG_IRQ_STATUS: return field(0, LBS_NUM_CAUSES, status_settled);
      LBS_REG_NODE_STATUS:
      return field(
          LBS_NODE_STATUS_STATE_LSB, LBS_NODE_STATUS_STATE_W, slot_time.node_state
      ) | field(
          LBS_NODE_STATUS_LOCKED_LSB, 1, slot_time.locked
      ) | field(
          LBS_NODE_STATUS_TX_ENABLE_LSB, 1, slot_time.tx_enable
      ) | field(
          LBS_NODE_STATUS_INPUT_ENABLE_LSB, 1, slot_time.input_enable
      ) | field(
          LBS_NODE_STATUS_INIT_DONE_LSB, 1, init_done
      );
      LBS_REG_SLOT_LO: return slot_time.slot[31:0];
      LBS_REG_SLOT_HI: return slot_high;
      LBS_REG_FRAME: return slot_time.frame;
      LBS_REG_POS_EPOCH:
      return field(
          LBS_POS_EPOCH_POS_LSB, LBS_POS_EPOCH_POS_W, slot_time.pos
      ) | field(
          LBS_POS_EPOCH_EPOCH_LSB, LBS_POS_EPOCH_EPOCH_W, slot_time.epoch
      ) | field(
          LBS_POS_EPOCH_PREV_EPOCH_LSB, LBS_POS_EPOCH_PREV_EPOCH_W, slot_time.prev_epoch
      );
      LBS_REG_PEER_UP: return peer_vector(LBS_PEER_UP);
      LBS_REG_PEER_JOINING: return peer_vector(LBS_PEER_JOINING);
      LBS_REG_PEER_DOWN: return peer_vector(LBS_PEER_DOWN);
      LBS_REG_FENCE_VEC: return fence_vec & field(0, CFG.nodes, 64'hffff_ffff);
      LBS_REG_VOQ_FREE: return field(0, LBS_VOQ_FREE_CELLS_W, voq_free);
      LBS_REG_EGRESS_FREE: return field(0, LBS_EGRESS_FREE_CHUNKS_W, egress_free);
      LBS_REG_CIOQ_STATUS:
      return field(
          LBS_CIOQ_STATUS_ACTIVE_LSB, 1, cioq_on && model_rw[int'(LBS_REG_CIOQ_CTRL)][0]
      ) | field(
          LBS_CIOQ_STATUS_VOTER_LSB, 1, cioq_voter
      ) | field(
          LBS_CIOQ_STATUS_HOLDING_LSB, 1, cioq_holding
      ) | field(
          LBS_CIOQ_STATUS_LONG_CELLS_LSB, LBS_CIOQ_STATUS_LONG_CELLS_W, long_cells
      );
      default: ;
    endcase
    case (LBS_REG_KINDS[index])
      0: return LBS_REG_RESETS[index];
      1: return model_rw[int'(address)];
      default: return '0;
    endcase
  endfunction

  // -----------------------------------------------------------------------------------------------
  // Event and counter model. An event presented in cycle e is in every read whose access phase
  // is in cycle e + 3 or later; a clear in access cycle c removes events before cycle c.
  // -----------------------------------------------------------------------------------------------

  int unsigned event_percent;
  bit saturate_leaked;
  bit expect_refusal;

  function automatic logic [LBS_NUM_CAUSES-1:0] causes_of(
      longint unsigned amounts[LBS_NUM_COUNTERS]);
    logic [LBS_NUM_CAUSES-1:0] causes;
    causes = '0;
    causes[LBS_IRQ_PEER_DOWN] = amounts[LBS_CNT_PEER_DOWN] != 0;
    causes[LBS_IRQ_PEER_UP] = amounts[LBS_CNT_PEER_UP] != 0;
    causes[LBS_IRQ_LOCK_LOST] = amounts[LBS_CNT_LOCK_LOST] + amounts[LBS_CNT_MISALIGN] != 0;
    causes[LBS_IRQ_IN_SERVICE] = amounts[LBS_CNT_IN_SERVICE] != 0;
    causes[LBS_IRQ_TABLE_MISS] = amounts[LBS_CNT_TABLE_MISS] != 0;
    causes[LBS_IRQ_EPOCH_SWITCH] = amounts[LBS_CNT_EPOCH_SWITCH] != 0;
    causes[LBS_IRQ_ECC_FATAL] =
        amounts[LBS_CNT_LINK_DED] + amounts[LBS_CNT_FREE_DED] + amounts[LBS_CNT_CTX_DED] +
        amounts[LBS_CNT_EGRESS_PTR_DED] != 0;
    causes[LBS_IRQ_ECC_DATA] = amounts[LBS_CNT_PACK_DED] + amounts[LBS_CNT_CBUF_DED] + amounts[LBS_CNT_CBUF_DED_DROP] +
        amounts[LBS_CNT_MID_DED] + amounts[LBS_CNT_EGRESS_DED] != 0;
    causes[LBS_IRQ_ECC_CORRECTED] = amounts[LBS_CNT_PACK_SEC] + amounts[LBS_CNT_CBUF_SEC] + amounts[LBS_CNT_LINK_SEC] +
        amounts[LBS_CNT_FREE_SEC] + amounts[LBS_CNT_MID_SEC] + amounts[LBS_CNT_CTX_SEC] +
        amounts[LBS_CNT_EGRESS_SEC] + amounts[LBS_CNT_TABLE_SEC] != 0;
    causes[LBS_IRQ_CRC] = amounts[LBS_CNT_CRC_ERR_S1] + amounts[LBS_CNT_CRC_ERR_S2] != 0;
    causes[LBS_IRQ_STAMP_EPOCH] = amounts[LBS_CNT_STAMP_ERR] + amounts[LBS_CNT_EPOCH_ERR] +
        amounts[LBS_CNT_DST_ERR] != 0;
    causes[LBS_IRQ_GAP] = amounts[LBS_CNT_GAP] != 0;
    causes[LBS_IRQ_EGRESS_OVERFLOW] = amounts[LBS_CNT_OVERFLOW_DROP] != 0;
    causes[LBS_IRQ_TAIL_DROP] = amounts[LBS_CNT_DROP_THRESH] + amounts[LBS_CNT_DROP_RESERVE] +
        amounts[LBS_CNT_OVERSIZE] + amounts[LBS_CNT_MALFORMED] != 0;
    causes[LBS_IRQ_CONFLICT] = amounts[LBS_CNT_CONFLICT] != 0;
    causes[LBS_IRQ_WRITE_REFUSED] = amounts[LBS_CNT_WRITE_REFUSED] != 0;
    causes[LBS_IRQ_TABLE_REFUSED] = amounts[LBS_CNT_TABLE_REFUSED] != 0;
    causes[LBS_IRQ_BVN_STOP] = amounts[LBS_CNT_TABLE_DED] + amounts[LBS_CNT_SIG_STOP] != 0;
    causes[LBS_IRQ_CIOQ_MISSED] = amounts[LBS_CNT_CIOQ_MISSED] != 0;
    causes[LBS_IRQ_CIOQ_VETOED] = amounts[LBS_CNT_CIOQ_VETOED] != 0;
    causes[LBS_IRQ_CIOQ_OUT_OF_STEP] = amounts[LBS_CNT_CIOQ_OUT_OF_STEP] != 0;
    causes[LBS_IRQ_CIOQ_SIG] = amounts[LBS_CNT_CIOQ_SIG] != 0;
    causes[LBS_IRQ_CIOQ_EMPTY_GRANT] = amounts[LBS_CNT_CIOQ_EMPTY_GRANT] != 0;
    return causes;
  endfunction

  function automatic logic random_bit();
    return $urandom_range(99) < event_percent;
  endfunction

  function automatic longint unsigned random_amount(int unsigned width);
    if ($urandom_range(99) >= event_percent) return 0;
    return (64'($urandom) << 32 | 64'($urandom)) & ((64'd1 << width) - 1);
  endfunction

  // Draw the events of one cycle, drive them and record their amounts
  task automatic drive_events(int slot);
    longint unsigned a[LBS_NUM_COUNTERS];
    longint unsigned sig_blocks;
    logic on_peer;
    foreach (a[i]) a[i] = 0;
    a[LBS_CNT_PKT_ACCEPTED] = random_bit();
    a[LBS_CNT_DROP_THRESH] = random_bit();
    a[LBS_CNT_DROP_RESERVE] = random_bit();
    a[LBS_CNT_OVERSIZE] = random_bit();
    a[LBS_CNT_MALFORMED] = random_bit();
    a[LBS_CNT_CELL_FLUSHED] = random_bit();
    a[LBS_CNT_CELL_CLOSED] = random_bit();
    a[LBS_CNT_PACK_SEC] = random_bit();
    a[LBS_CNT_PACK_DED] = random_bit();
    a[LBS_CNT_CBUF_SEC] = random_bit();
    a[LBS_CNT_CBUF_DED] = random_bit();
    a[LBS_CNT_LINK_SEC] = random_bit();
    a[LBS_CNT_LINK_DED] = random_bit();
    a[LBS_CNT_FREE_SEC] = random_bit();
    a[LBS_CNT_FREE_DED] = random_bit();
    a[LBS_CNT_LEAKED] = saturate_leaked ? (64'd1 << LBS_CELL_CNT_W) - 1 :
        random_amount(LBS_CELL_CNT_W);
    a[LBS_CNT_FLUSHED] = random_amount(LBS_CELL_CNT_W);
    a[LBS_CNT_FLUSHED_PKTS] = random_amount(LBS_CELL_CNT_W);
    a[LBS_CNT_TABLE_MISS] = random_bit();
    a[LBS_CNT_EPOCH_SWITCH] = random_bit();
    a[LBS_CNT_DATA_SENT] = random_bit();
    a[LBS_CNT_MID_SENT] = random_bit();
    a[LBS_CNT_STATUS_SENT] = random_bit();
    a[LBS_CNT_TX_FENCED_DROP] = random_bit();
    a[LBS_CNT_CBUF_DED_DROP] = random_bit();
    a[LBS_CNT_CRC_ERR_S1] = random_bit();
    a[LBS_CNT_CRC_ERR_S2] = random_bit();
    a[LBS_CNT_STAMP_ERR] = random_bit();
    a[LBS_CNT_EPOCH_ERR] = random_bit();
    a[LBS_CNT_DST_ERR] = random_bit();
    a[LBS_CNT_PEER_DOWN] = random_bit();
    a[LBS_CNT_PEER_UP] = random_bit();
    a[LBS_CNT_MISALIGN] = random_bit();
    a[LBS_CNT_DATA_S1] = random_bit();
    a[LBS_CNT_DATA_S2] = random_bit();
    a[LBS_CNT_NOT_IN_SERVICE] = random_bit();
    a[LBS_CNT_CONFLICT] = random_bit();
    a[LBS_CNT_MID_SEC] = random_bit();
    a[LBS_CNT_MID_DED] = random_bit();
    a[LBS_CNT_MID_FENCED_DROP] = random_bit();
    a[LBS_CNT_STALE_DROP] = random_bit();
    a[LBS_CNT_DRIFT] = random_bit();
    a[LBS_CNT_LOCK_LOST] = random_bit();
    a[LBS_CNT_RELOCKED] = random_bit();
    a[LBS_CNT_IN_SERVICE] = random_bit();
    a[LBS_CNT_SWITCH_SKIPPED] = random_bit();
    a[LBS_CNT_GAP] = random_bit();
    a[LBS_CNT_LOST_CELLS] = random_amount(LBS_SEQ_W);
    a[LBS_CNT_LOST_PKTS] = random_amount(LBS_ENDS_W);
    a[LBS_CNT_ABORTED] = random_amount(3);
    a[LBS_CNT_PKT_DONE] = random_amount(3);
    a[LBS_CNT_CTX_SEC] = random_amount(2);
    a[LBS_CNT_CTX_DED] = random_amount(2);
    a[LBS_CNT_PURGED] = random_bit();
    a[LBS_CNT_OVERFLOW_DROP] = random_amount(3);
    a[LBS_CNT_EGRESS_SEC] = random_amount(4);
    a[LBS_CNT_EGRESS_DED] = random_amount(2);
    a[LBS_CNT_EGRESS_PTR_DED] = random_amount(4);
    a[LBS_CNT_EGRESS_LEAKED] = random_amount(LBS_CHUNK_PTR_W);
    a[LBS_CNT_EGRESS_LOST] = random_bit();
    a[LBS_CNT_PKT_SENT] = random_bit();
    a[LBS_CNT_WRITE_REFUSED] = random_bit();  // from the schedule table
    a[LBS_CNT_TABLE_REFUSED] = random_bit();
    a[LBS_CNT_TABLE_SEC] = random_bit();
    a[LBS_CNT_TABLE_DED] = random_bit();
    a[LBS_CNT_SIG_PEER] = random_bit();
    a[LBS_CNT_SIG_STOP] = random_bit();
    a[LBS_CNT_CIOQ_MISSED] = random_amount(LBS_NODE_W + 1);
    a[LBS_CNT_CIOQ_VETOED] = random_amount(LBS_NODE_W + 1);
    a[LBS_CNT_CIOQ_OUT_OF_STEP] = random_bit();
    sig_blocks = random_amount(LBS_NODE_W + 1);
    on_peer = random_bit();
    a[LBS_CNT_CIOQ_SIG] = sig_blocks + on_peer;
    a[LBS_CNT_CIOQ_EMPTY_GRANT] = random_bit();

    pack_ev <= '{
        pkt_accepted: a[LBS_CNT_PKT_ACCEPTED],
        drop_thresh: a[LBS_CNT_DROP_THRESH],
        drop_reserve: a[LBS_CNT_DROP_RESERVE],
        oversize: a[LBS_CNT_OVERSIZE],
        malformed: a[LBS_CNT_MALFORMED],
        cell_flushed: a[LBS_CNT_CELL_FLUSHED],
        cell_closed: a[LBS_CNT_CELL_CLOSED],
        sec: a[LBS_CNT_PACK_SEC],
        ded: a[LBS_CNT_PACK_DED]
    };
    voq_ev <= '{
        cbuf_sec: a[LBS_CNT_CBUF_SEC],
        cbuf_ded: a[LBS_CNT_CBUF_DED],
        link_sec: a[LBS_CNT_LINK_SEC],
        link_ded: a[LBS_CNT_LINK_DED],
        free_sec: a[LBS_CNT_FREE_SEC],
        free_ded: a[LBS_CNT_FREE_DED],
        leaked: a[LBS_CNT_LEAKED],
        flushed: a[LBS_CNT_FLUSHED],
        flushed_pkts: a[LBS_CNT_FLUSHED_PKTS]
    };
    sched_ev <= '{
        table_miss: a[LBS_CNT_TABLE_MISS],
        epoch_switch: a[LBS_CNT_EPOCH_SWITCH],
        write_refused: a[LBS_CNT_WRITE_REFUSED],
        tbl_refused: a[LBS_CNT_TABLE_REFUSED],
        bvn_sec: a[LBS_CNT_TABLE_SEC],
        bvn_ded: a[LBS_CNT_TABLE_DED],
        sig_stop: a[LBS_CNT_SIG_STOP]
    };
    tx_ev <= '{
        data_sent: a[LBS_CNT_DATA_SENT],
        mid_sent: a[LBS_CNT_MID_SENT],
        status_sent: a[LBS_CNT_STATUS_SENT],
        fenced_drop: a[LBS_CNT_TX_FENCED_DROP],
        cbuf_ded_drop: a[LBS_CNT_CBUF_DED_DROP]
    };
    rx_ev <= '{
        crc_err_s1: a[LBS_CNT_CRC_ERR_S1],
        crc_err_s2: a[LBS_CNT_CRC_ERR_S2],
        stamp_err: a[LBS_CNT_STAMP_ERR],
        epoch_err: a[LBS_CNT_EPOCH_ERR],
        dst_err: a[LBS_CNT_DST_ERR],
        peer_down: a[LBS_CNT_PEER_DOWN],
        peer_up: a[LBS_CNT_PEER_UP],
        misalign: a[LBS_CNT_MISALIGN],
        data_s1: a[LBS_CNT_DATA_S1],
        data_s2: a[LBS_CNT_DATA_S2],
        not_in_service: a[LBS_CNT_NOT_IN_SERVICE],
        sig_peer: a[LBS_CNT_SIG_PEER],
        cioq_on_peer: on_peer
    };
    cioq_ev <= '{
        missed: a[LBS_CNT_CIOQ_MISSED],
        vetoed: a[LBS_CNT_CIOQ_VETOED],
        out_of_step: a[LBS_CNT_CIOQ_OUT_OF_STEP],
        sig: sig_blocks
    };
    cioq_empty <= a[LBS_CNT_CIOQ_EMPTY_GRANT];
    mid_ev <= '{
        conflict: a[LBS_CNT_CONFLICT],
        sec: a[LBS_CNT_MID_SEC],
        ded: a[LBS_CNT_MID_DED],
        fenced_drop: a[LBS_CNT_MID_FENCED_DROP],
        stale_drop: a[LBS_CNT_STALE_DROP]
    };
    timer_ev <= '{
        drift: a[LBS_CNT_DRIFT],
        lock_lost: a[LBS_CNT_LOCK_LOST],
        relocked: a[LBS_CNT_RELOCKED],
        in_service: a[LBS_CNT_IN_SERVICE],
        switch_skipped: a[LBS_CNT_SWITCH_SKIPPED]
    };
    reasm_ev <= '{
        gap: a[LBS_CNT_GAP],
        lost_cells: a[LBS_CNT_LOST_CELLS],
        lost_pkts: a[LBS_CNT_LOST_PKTS],
        aborted: a[LBS_CNT_ABORTED],
        pkt_done: a[LBS_CNT_PKT_DONE],
        ctx_sec: a[LBS_CNT_CTX_SEC],
        ctx_ded: a[LBS_CNT_CTX_DED],
        purged: a[LBS_CNT_PURGED]
    };
    egress_ev <= '{
        overflow_drop: a[LBS_CNT_OVERFLOW_DROP],
        sec: a[LBS_CNT_EGRESS_SEC],
        ded: a[LBS_CNT_EGRESS_DED],
        ptr_ded: a[LBS_CNT_EGRESS_PTR_DED],
        leaked: a[LBS_CNT_EGRESS_LEAKED],
        lost_pkts: a[LBS_CNT_EGRESS_LOST],
        pkt_sent: a[LBS_CNT_PKT_SENT]
    };

    for (int i = 0; i < LBS_NUM_COUNTERS; i++) ring[slot][i] = a[i];
    cause_ring[slot] = causes_of(a);
  endtask

  // Model step at every edge: settle the events that reads can now see, apply the clear or
  // refusal of an access that ends here, then draw the events of the new cycle
  always @(posedge clk) begin
    logic access_ok;
    logic access_refused;
    int   ended;
    access_ok = psel && penable && pready && pwrite && !pslverr;
    access_refused = psel && penable && pready && pwrite && pslverr && expect_refusal;
    ended = cycle;
    cycle = cycle + 1;
    if (!preset_n) begin
      check_reset();
      check_hist[cycle%SeenHistory] = check_now;
    end else begin
      check_step(cycle, access_ok);
    end
    if (!preset_n) begin
      foreach (settled[i]) settled[i] = 0;
      status_settled = '0;
      for (int h = 0; h < History; h++) begin
        for (int i = 0; i < LBS_NUM_COUNTERS; i++) ring[h][i] = 0;
        cause_ring[h] = '0;
      end
    end else begin
      if (access_refused) begin
        ring[ended%History][LBS_CNT_WRITE_REFUSED] += 1;
        cause_ring[ended%History][LBS_IRQ_WRITE_REFUSED] = 1'b1;
      end
      for (int i = 0; i < LBS_NUM_COUNTERS; i++) begin
        settled[i] += ring[(cycle-3)%History][i];
        ring[(cycle-3)%History][i] = 0;
      end
      status_settled |= cause_ring[(cycle-3)%History];
      cause_ring[(cycle-3)%History] = '0;

      // A counter clear drops the events before its access cycle
      if (access_ok && paddr == LBS_REG_COUNTER_CLEAR && pwdata[LBS_COUNTER_CLEAR_CLEAR_LSB]) begin
        foreach (settled[i]) settled[i] = 0;
        for (int i = 0; i < LBS_NUM_COUNTERS; i++) ring[(cycle-2)%History][i] = 0;
      end

      // An interrupt clear drops the causes of events before the cycle ahead of its access
      if (access_ok && paddr == LBS_REG_IRQ_STATUS) begin
        status_settled &= ~LBS_NUM_CAUSES'(pwdata);
      end
    end
    drive_events(cycle % History);
  end

  // -----------------------------------------------------------------------------------------------
  // APB master
  // -----------------------------------------------------------------------------------------------

  // One transfer. The access cycle, read data and error are returned; a hook runs in the access
  // cycle before it ends, so the models can take their snapshot there.
  longint unsigned snapshot[LBS_NUM_COUNTERS];
  logic [LBS_NUM_CAUSES-1:0] status_snapshot;
  word_t slot_high_model;

  task automatic transfer(input logic [15:0] address, input logic write, input word_t data,
                          input logic [3:0] strobe, output word_t read_data, output logic error,
                          output int access_cycle);
    int   waits;
    logic held;
    @(posedge clk);
    held = iso || !preset_n;
    psel <= 1'b1;
    penable <= 1'b0;
    paddr <= address;
    pwrite <= write;
    pwdata <= data;
    pstrb <= write ? strobe : 4'h0;
    if (!write && address == LBS_REG_SLOT_LO) slot_high_model = word_t'(slot_time.slot[47:32]);
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    forever begin
      #1;
      held = held || iso || !preset_n;
      if (pready) break;
      if (!write && address == LBS_REG_SLOT_LO) slot_high_model = word_t'(slot_time.slot[47:32]);
      @(posedge clk);
      waits++;
    end
    access_cycle = cycle;
    last_access  = cycle;
    check_seen   = check_hist[(cycle-1)%SeenHistory];

    // Outside isolation and reset an access completes after exactly one wait cycle
    checks++;
    if (!held && waits != 1) begin
      fail($sformatf("access to %h completed after %0d wait cycles, expected one", address, waits));
    end
    foreach (snapshot[i]) snapshot[i] = settled[i];
    status_snapshot = status_settled;
    read_data = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  // Every transfer runs in the access process at the end of the module, which also takes the
  // expected value of a read as the transfer ends. Verilator copies a task into each of its call
  // sites, and with the transfer and the read model copied into every check of the tests, its
  // front end took over 20 minutes on this testbench.
  logic access_pending = 1'b0;
  logic [15:0] access_address;
  logic access_write;
  word_t access_data;
  logic [3:0] access_strobe;
  word_t access_read_data;
  logic access_error;
  int access_end;
  word_t access_expected;

  task automatic apb(input logic [15:0] address, input logic write, input word_t data,
                     input logic [3:0] strobe, output word_t read_data, output logic error,
                     output int access_cycle);
    access_address = address;
    access_write = write;
    access_data = data;
    access_strobe = strobe;
    access_pending = 1'b1;
    wait (!access_pending);
    read_data = access_read_data;
    error = access_error;
    access_cycle = access_end;
  endtask

  task automatic write_reg(logic [15:0] address, word_t data, logic [3:0] strobe = 4'hf,
                           logic expect_error = 1'b0, logic refusal = 1'b0);
    word_t unused;
    logic error;
    int access_cycle;
    expect_refusal = refusal;
    apb(address, 1'b1, data, strobe, unused, error, access_cycle);
    expect_refusal = 1'b0;
    checks++;
    if (error !== expect_error) begin
      fail($sformatf(
           "write of %h to %h: PSLVERR %b, expected %b", data, address, error, expect_error));
    end
  endtask

  task automatic read_reg(logic [15:0] address, output word_t data,
                          input logic expect_error = 1'b0);
    logic error;
    int   access_cycle;
    apb(address, 1'b0, '0, 4'h0, data, error, access_cycle);
    checks++;
    if (error !== expect_error) begin
      fail($sformatf("read of %h: PSLVERR %b, expected %b", address, error, expect_error));
    end
  endtask

  task automatic check_reg(logic [15:0] address, string what = "");
    word_t data;
    word_t expected;
    read_reg(address, data);
    expected = access_expected;
    if (data !== expected) begin
      fail($sformatf("%s read of %h gave %h, expected %h", what, address, data, expected));
    end
  endtask

  task automatic check_counter(int index);
    word_t data;
    longint unsigned expected;
    read_reg(LBS_CNT_BASE + 16'(4 * index), data);
    expected = (snapshot[index] > CountMax) ? CountMax : snapshot[index];
    if (data !== word_t'(expected)) begin
      fail($sformatf("counter %0d read %0d, expected %0d", index, data, expected));
    end
  endtask

  // Quiet events for some cycles
  task automatic quiet(int cycles = 6);
    event_percent = 0;
    repeat (cycles) @(posedge clk);
  endtask

  // -----------------------------------------------------------------------------------------------
  // Checks of the configuration output
  // -----------------------------------------------------------------------------------------------

  function automatic word_t reg_field(logic [15:0] address, int unsigned lsb, int unsigned width);
    return (model_rw[int'(address)] >> lsb) & field(0, width, 64'hffff_ffff);
  endfunction

  task automatic check_ctrl();
    checks++;
    if (ctrl.enable !== reg_field(
            LBS_REG_CTRL, LBS_CTRL_ENABLE_LSB, 1
        ) || ctrl.node_id !== reg_field(
            LBS_REG_NODE_ID, LBS_NODE_ID_ID_LSB, LBS_NODE_ID_ID_W
        ) || ctrl.lambda !== reg_field(
            LBS_REG_LAMBDA, LBS_LAMBDA_SLOTS_LSB, LBS_LAMBDA_SLOTS_W
        ) || ctrl.cold_frame_len !== reg_field(
            LBS_REG_COLD_FRAME, LBS_COLD_FRAME_LEN_LSB, LBS_COLD_FRAME_LEN_W
        ) || ctrl.cold_epoch !== reg_field(
            LBS_REG_COLD_FRAME, LBS_COLD_FRAME_EPOCH_LSB, LBS_COLD_FRAME_EPOCH_W
        ) || ctrl.reserve_cells !== reg_field(
            LBS_REG_RESERVE, 0, LBS_RESERVE_CELLS_W
        ) || ctrl.flush_timeout !== reg_field(
            LBS_REG_FLUSH_TIMEOUT, 0, LBS_FLUSH_TIMEOUT_CYCLES_W
        ) || ctrl.max_pkt_bytes !== reg_field(
            LBS_REG_MAX_PKT, 0, LBS_MAX_PKT_BYTES_W
        ) || ctrl.class_strict !== reg_field(
            LBS_REG_CLASS_STRICT, 0, LBS_CLASS_STRICT_MASK_W
        ) || ctrl.cioq_en !== reg_field(
            LBS_REG_CIOQ_CTRL, LBS_CIOQ_CTRL_EN_LSB, 1
        )) begin
      fail("configuration output differs from the registers");
    end
    for (int t = 0; t < 2; t++) begin
      logic [15:0] address;
      address = t ? LBS_REG_TABLE1_CFG : LBS_REG_TABLE0_CFG;
      if (ctrl.tbl[t].epoch !== reg_field(
              address, LBS_TABLE0_CFG_EPOCH_LSB, LBS_TABLE0_CFG_EPOCH_W
          ) || ctrl.tbl[t].ready !== reg_field(
              address, LBS_TABLE0_CFG_READY_LSB, 1
          ) || ctrl.tbl[t].mode !== reg_field(
              address, LBS_TABLE0_CFG_MODE_LSB, LBS_TABLE0_CFG_MODE_W
          ) || ctrl.tbl[t].entries !== reg_field(
              address, LBS_TABLE0_CFG_ENTRIES_LSB, LBS_TABLE0_CFG_ENTRIES_W
          ) || ctrl.tbl[t].bvn_len !== reg_field(
              t ? LBS_REG_TABLE1_BVN : LBS_REG_TABLE0_BVN,
              LBS_TABLE0_BVN_FRAME_LSB,
              LBS_TABLE0_BVN_FRAME_W
          ) || ctrl.tbl[t].excluded !== reg_field(
              t ? LBS_REG_TABLE1_EXCL : LBS_REG_TABLE0_EXCL, 0, 32
          )) begin
        fail($sformatf("table %0d configuration output differs", t));
      end
    end
    for (int c = 0; c < 8; c++) begin
      if (ctrl.class_thresh[c] !== reg_field(
              LBS_REG_THRESH0 + 16'(4 * c), 0, 16
          ) || ctrl.class_quantum[c] !== reg_field(
              c < 4 ? LBS_REG_QUANTUM_LO : LBS_REG_QUANTUM_HI, 8 * (c % 4), 8
          )) begin
        fail($sformatf("class %0d configuration output differs", c));
      end
    end
  endtask

  // -----------------------------------------------------------------------------------------------
  // Test sections
  // -----------------------------------------------------------------------------------------------

  function automatic logic [15:0] random_unmapped();
    logic [15:0] address;
    forever begin
      address = 16'($urandom);
      if ($urandom_range(3) == 0) address[1:0] = 2'($urandom_range(3, 1));
      if (address[1:0] != 0) return address;
      if (reg_index(address) >= 0) continue;
      if (address >= LBS_CNT_BASE && address < LBS_CNT_BASE + 16'(4 * LBS_NUM_COUNTERS)) continue;
      if (address >= LBS_TABLE0_BASE && address < LBS_TABLE0_BASE + 16'(4 * CFG.max_frame))
        continue;
      if (address >= LBS_TABLE1_BASE && address < LBS_TABLE1_BASE + 16'(4 * CFG.max_frame))
        continue;
      return address;
    end
  endfunction

  task automatic test_reset_values(string what);
    quiet();
    for (int i = 0; i < LBS_NUM_REGS; i++) begin
      if (LBS_REG_ADDRS[i] == LBS_REG_IRQ_STATUS) continue;
      check_reg(LBS_REG_ADDRS[i], what);
    end
    check_ctrl();
    if (ctrl.switch_armed || ctrl.master_start || ctrl.voq_flush || ctrl.fence_set != 0 ||
        ctrl.fence_clear != 0 || tbl_wr_valid) begin
      fail($sformatf("%s: commands active after reset", what));
    end
  endtask

  // Random data and byte lanes into every register
  task automatic test_masks();
    word_t data;
    word_t expected;
    logic [3:0] strobe;
    for (int round = 0; round < 20; round++) begin
      for (int i = 0; i < LBS_NUM_REGS; i++) begin
        logic [15:0] address;
        address = LBS_REG_ADDRS[i];
        data = $urandom;
        strobe = 4'($urandom_range(15, 1));
        case (LBS_REG_KINDS[i])
          0: begin
            write_reg(address, data, strobe);
            check_reg(address, "read-only after write");
          end
          1: begin
            if (address == LBS_REG_SWITCH_CFG) data[LBS_SWITCH_CFG_ARMED_LSB] = 1'b0;
            write_reg(address, data, strobe);
            for (int b = 0; b < 4; b++) begin
              if (strobe[b]) model_rw[int'(address)][8*b+:8] = data[8*b+:8];
            end
            model_rw[int'(address)] &= LBS_REG_MASKS[i];
            if (address == LBS_REG_SWITCH_CFG) begin
              model_rw[int'(address)] &= ~field(LBS_SWITCH_CFG_ARMED_LSB, 1, 1);
            end
            check_reg(address, "read-write");
          end
          default: ;
        endcase
      end
      check_ctrl();
    end

    // Unmapped and unaligned addresses
    for (int n = 0; n < 200; n++) begin
      logic [15:0] address;
      address = random_unmapped();
      read_reg(address, data, 1'b1);
      if (data !== '0) fail($sformatf("unmapped read of %h gave %h", address, data));
      write_reg(address, $urandom, 4'hf, 1'b1);
    end

    // Write-only registers and table windows read zero
    foreach (LBS_REG_ADDRS[i]) begin
      if (LBS_REG_KINDS[i] == 2) begin
        read_reg(LBS_REG_ADDRS[i], data);
        if (data !== '0) fail($sformatf("write-only %h read %h", LBS_REG_ADDRS[i], data));
      end
    end
    read_reg(LBS_TABLE1_BASE + 16'(4 * (CFG.max_frame - 1)), data);
    if (data !== '0) fail("table window read non-zero");
  endtask

  // Watch the command outputs for some cycles after a write
  int pulse_flush;
  int pulse_set;
  int pulse_clear;
  int pulse_table;
  int pulse_tbl_clear[2];
  int pulse_tbl_check[2];
  lbs_ctrl_t last_ctrl;
  lbs_tbl_wr_t last_tbl_wr;

  always @(posedge clk) begin
    if (preset_n) begin
      if (ctrl.voq_flush) begin
        pulse_flush++;
        last_ctrl = ctrl;
      end
      if (ctrl.fence_set != 0) begin
        pulse_set++;
        last_ctrl = ctrl;
      end
      if (ctrl.fence_clear != 0) begin
        pulse_clear++;
        last_ctrl = ctrl;
      end
      if (tbl_wr_valid) begin
        pulse_table++;
        last_tbl_wr = tbl_wr;
      end
      for (int b = 0; b < 2; b++) begin
        if (ctrl.tbl_clear[b]) pulse_tbl_clear[b]++;
        if (ctrl.tbl_check[b]) pulse_tbl_check[b]++;
      end
    end
  end

  task automatic clear_pulses();
    pulse_flush = 0;
    pulse_set = 0;
    pulse_clear = 0;
    pulse_table = 0;
    pulse_tbl_clear = '{0, 0};
    pulse_tbl_check = '{0, 0};
  endtask

  task automatic test_commands();
    word_t peers;
    logic [4:0] dst;

    // Accepted while the datapath runs
    init_done = 1'b1;
    for (int n = 0; n < 20; n++) begin
      clear_pulses();
      dst = 5'($urandom);
      write_reg(LBS_REG_VOQ_FLUSH, word_t'(dst), 4'($urandom));
      peers = $urandom | 1;
      write_reg(LBS_REG_FENCE_SET, peers);
      repeat (3) @(posedge clk);
      if (pulse_flush != 1 || last_ctrl.voq_flush_dst !== dst) begin
        fail($sformatf(
             "VOQ flush: %0d pulses, destination %0d", pulse_flush, last_ctrl.voq_flush_dst));
      end
      if (pulse_set != 1 || last_ctrl.fence_set !== peers) fail("fence set pulse");
      write_reg(LBS_REG_FENCE_CLEAR, peers);
      repeat (3) @(posedge clk);
      if (pulse_clear != 1 || last_ctrl.fence_clear !== peers) fail("fence clear pulse");
    end

    // Refused while the datapath is in reset or initializing
    init_done = 1'b0;
    clear_pulses();
    write_reg(LBS_REG_VOQ_FLUSH, 1, 4'hf, 1'b1, 1'b1);
    write_reg(LBS_REG_FENCE_SET, 1, 4'hf, 1'b1, 1'b1);
    write_reg(LBS_REG_FENCE_CLEAR, 1, 4'hf, 1'b1, 1'b1);
    repeat (3) @(posedge clk);
    if (pulse_flush + pulse_set + pulse_clear != 0) fail("refused command reached the datapath");
    init_done = 1'b1;
  endtask

  task automatic test_tables();
    word_t entry;
    logic [LBS_POS_W-1:0] pos;
    for (int n = 0; n < 100; n++) begin
      logic table_sel;
      logic refuse;
      table_sel = 1'($urandom);
      pos = LBS_POS_W'($urandom_range(CFG.max_frame - 1));
      active_table = 1'($urandom);
      active_valid = 1'($urandom);
      refuse = active_valid && (active_table == table_sel);
      entry = $urandom;
      clear_pulses();
      write_reg((table_sel ? LBS_TABLE1_BASE : LBS_TABLE0_BASE) + 16'(4 * pos), entry, 4'($urandom),
                refuse, refuse);
      repeat (2) @(posedge clk);
      if (refuse) begin
        if (pulse_table != 0 || pulse_tbl_clear[0] + pulse_tbl_clear[1] != 0) begin
          fail("refused table write reached the table");
        end
      end else if (pulse_table != 1 || last_tbl_wr.table_sel !== table_sel ||
                   32'(last_tbl_wr.addr) !== 32'(pos) || last_tbl_wr.word !== entry ||
                   pulse_tbl_clear[table_sel] != 1 || pulse_tbl_clear[!table_sel] != 0 ||
                   pulse_tbl_check[0] + pulse_tbl_check[1] != 0) begin
        fail($sformatf(
             "table write %0d/%0d: %0d pulses, %p", table_sel, pos, pulse_table, last_tbl_wr));
      end
    end

    // Past the end of the window, where the window is shorter than its address range
    if (4 * CFG.max_frame < LBS_TABLE1_BASE - LBS_TABLE0_BASE) begin
      write_reg(LBS_TABLE0_BASE + 16'(4 * CFG.max_frame), 1, 4'hf, 1'b1);
      write_reg(LBS_TABLE1_BASE + 16'(4 * CFG.max_frame), 1, 4'hf, 1'b1);
    end
    active_valid = 1'b0;
  endtask

  // -----------------------------------------------------------------------------------------------
  // BvN tables
  // -----------------------------------------------------------------------------------------------

  function automatic logic [15:0] table_reg(string kind, int b);
    case (kind)
      "cfg":   return b ? LBS_REG_TABLE1_CFG : LBS_REG_TABLE0_CFG;
      "bvn":   return b ? LBS_REG_TABLE1_BVN : LBS_REG_TABLE0_BVN;
      "excl":  return b ? LBS_REG_TABLE1_EXCL : LBS_REG_TABLE0_EXCL;
      default: return b ? LBS_REG_TABLE1_SIG : LBS_REG_TABLE0_SIG;
    endcase
  endfunction

  function automatic word_t table_cfg(int epoch, bit ready, int mode, int entries);
    return field(LBS_TABLE0_CFG_EPOCH_LSB, LBS_TABLE0_CFG_EPOCH_W, epoch) |
        field(LBS_TABLE0_CFG_READY_LSB, 1, ready) |
        field(LBS_TABLE0_CFG_MODE_LSB, LBS_TABLE0_CFG_MODE_W, mode) |
        field(LBS_TABLE0_CFG_ENTRIES_LSB, LBS_TABLE0_CFG_ENTRIES_W, entries);
  endfunction

  // A write of the model's registers, kept in the model when it is accepted
  task automatic write_model(logic [15:0] address, word_t data, logic [3:0] strobe = 4'hf,
                             logic refuse = 1'b0);
    write_reg(address, data, strobe, refuse, refuse);
    if (!refuse) begin
      for (int k = 0; k < 4; k++) if (strobe[k]) model_rw[int'(address)][8*k+:8] = data[8*k+:8];
      model_rw[int'(address)] &= LBS_REG_MASKS[reg_index(address)];
    end
  endtask

  task automatic check_tables(string what);
    check_reg(LBS_REG_TABLE_STATUS, what);
    check_reg(LBS_REG_TABLE_CAUSE, what);
    check_reg(LBS_REG_TABLE0_SIG, what);
    check_reg(LBS_REG_TABLE1_SIG, what);
  endtask

  // Load and check table b as a BvN table, and wait for the check's result
  task automatic bvn_load(int b, int epoch, int unsigned length, int unsigned refuse = 0);
    int unsigned seen_results;
    refuse_percent = refuse;
    write_model(table_reg("bvn", b), field(0, LBS_TABLE0_BVN_FRAME_W, length));
    write_model(table_reg("excl", b), $urandom);
    write_model(table_reg("cfg", b), table_cfg(epoch, 1, 1, $urandom_range(CFG.bvn_entries, 1)));
    check_reg(LBS_REG_TABLE_STATUS, "check running");
    if (!check_seen[b].checking) fail("check not shown as running after READY was written");
    seen_results = check_results;
    while (check_results == seen_results) @(posedge clk);
    repeat (2) @(posedge clk);
    check_tables("check done");
  endtask

  task automatic arm(int epoch, int unsigned length, bit refuse);
    word_t data;
    data = field(LBS_SWITCH_CFG_LEN_LSB, LBS_SWITCH_CFG_LEN_W, length) |
        field(LBS_SWITCH_CFG_EPOCH_LSB, LBS_SWITCH_CFG_EPOCH_W, epoch) |
        field(LBS_SWITCH_CFG_ARMED_LSB, 1, 1);
    write_reg(LBS_REG_SWITCH_CFG, data, 4'hf, refuse, refuse);
    if (!refuse) begin
      model_rw[int'(LBS_REG_SWITCH_CFG)] = data & ~field(LBS_SWITCH_CFG_ARMED_LSB, 1, 1);
      @(posedge clk);
      if (!ctrl.switch_armed || ctrl.switch_len !== LBS_FLEN_W'(length) ||
          ctrl.switch_epoch !== LBS_EPOCH_W'(epoch)) begin
        fail($sformatf("arm of length %0d not handed to the datapath", length));
      end

      // The datapath takes the switch and finishes it
      slot_time.switch_armed = 1'b1;
      repeat (3) @(posedge clk);
      slot_time.switch_armed = 1'b0;
      repeat (3) @(posedge clk);
      if (ctrl.switch_armed) fail("arm not dropped after the switch");
    end else if (ctrl.switch_armed) begin
      fail("refused arm reached the datapath");
    end
  endtask

  task automatic test_bvn();
    int unsigned long_len;
    int unsigned epoch;
    init_done = 1'b1;
    active_valid = 1'b0;
    slot_time.node_state = LBS_NODE_IN_SERVICE;
    slot_time.switch_armed = 1'b0;
    slot_time.frame = $urandom;
    write_model(LBS_REG_SWITCH_FRAME, slot_time.frame + 3);

    // Pulses of configuration writes: every write clears its table, READY with MODE starts a check
    for (int n = 0; n < 60; n++) begin
      int b;
      string kind;
      word_t data;
      logic [3:0] strobe;
      bit starts;
      b = $urandom_range(1);
      kind = n % 3 == 0 ? "cfg" : n % 3 == 1 ? "bvn" : "excl";
      data = $urandom;
      strobe = 4'($urandom_range(15));
      starts = 1'b0;
      if (kind == "cfg") begin
        word_t merged;
        merged = model_rw[int'(table_reg(kind, b))];
        for (int k = 0; k < 4; k++) if (strobe[k]) merged[8*k+:8] = data[8*k+:8];
        starts = merged[LBS_TABLE0_CFG_READY_LSB] &&
            merged[LBS_TABLE0_CFG_MODE_LSB+:LBS_TABLE0_CFG_MODE_W] == 1;
      end
      clear_pulses();
      write_model(table_reg(kind, b), data, strobe);
      repeat (2) @(posedge clk);
      checks++;
      if (pulse_tbl_clear[b] != 1 || pulse_tbl_clear[1-b] != 0 || pulse_tbl_check[b] != starts ||
          pulse_tbl_check[1-b] != 0) begin
        fail($sformatf(
             "%s write of table %0d: %0d clears, %0d checks, expected 1 and %0d",
             kind,
             b,
             pulse_tbl_clear[b],
             pulse_tbl_check[b],
             starts
             ));
      end
      check_ctrl();
      check_tables("after a configuration write");
    end
    repeat (40) @(posedge clk);
    check_tables("after the configuration writes");

    // Checks that pass and checks that refuse, each followed by a clear of the ready table, which
    // shows at once while the selector still reports the table ready
    for (int n = 0; n < 12; n++) begin
      int b;
      b = n % 2;
      bvn_load(b, $urandom_range(15), CFG.nodes * $urandom_range(64, 1), n % 3 == 2 ? 100 : 0);
      case (n % 4)
        0: write_model(table_reg("excl", b), $urandom);
        1:
        write_reg((b ? LBS_TABLE1_BASE : LBS_TABLE0_BASE) + 16'(4 * $urandom_range(CFG.max_frame - 1
                  )), $urandom);
        2: write_model(table_reg("cfg", b), table_cfg($urandom_range(15), 0, 1, 5));
        default: write_model(table_reg("bvn", b), $urandom);
      endcase
      check_tables("right after a clear");
      repeat (8) @(posedge clk);
      check_tables("after a clear");
    end

    // A frame table's READY is its own bit, and its check fields read zero
    write_model(LBS_REG_TABLE0_CFG, table_cfg(3, 1, 0, 7));
    check_tables("frame table");
    repeat (40) @(posedge clk);
    check_tables("frame table later");

    // The configuration of the active table is locked while it is a BvN table
    bvn_load(1, 6, 2 * CFG.nodes);
    active_table = 1'b1;
    active_valid = 1'b1;
    check_tables("BvN table active");
    write_model(LBS_REG_TABLE1_CFG, table_cfg(6, 0, 1, 3), 4'hf, 1'b1);
    write_model(LBS_REG_TABLE1_BVN, 123, 4'hf, 1'b1);
    write_model(LBS_REG_TABLE1_EXCL, 123, 4'hf, 1'b1);
    write_reg(LBS_TABLE1_BASE, 1, 4'hf, 1'b1, 1'b1);
    write_model(LBS_REG_TABLE0_EXCL, $urandom);
    check_tables("BvN table active, after refused writes");
    active_table = 1'b0;
    write_model(LBS_REG_TABLE0_CFG, table_cfg(2, 1, 0, 0));
    write_model(LBS_REG_TABLE0_CFG, table_cfg(2, 0, 0, 0));
    write_reg(LBS_TABLE0_BASE, 1, 4'hf, 1'b1, 1'b1);
    check_tables("frame table active");
    active_valid = 1'b0;
    check_ctrl();

    // Arms of frames longer than the largest frame table
    long_len = CFG.max_frame + CFG.nodes;
    epoch = 9;
    write_model(LBS_REG_TABLE0_CFG, table_cfg(epoch, 0, 0, 0));
    write_model(LBS_REG_TABLE1_CFG, table_cfg(epoch, 0, 0, 0));
    repeat (8) @(posedge clk);
    arm(epoch, long_len, 1);
    bvn_load(0, epoch, long_len, 100);
    arm(epoch, long_len, 1);
    bvn_load(0, epoch, long_len + CFG.nodes);
    arm(epoch, long_len, 1);
    bvn_load(1, epoch + 1, long_len);
    arm(epoch, long_len, 1);
    arm(epoch + 1, long_len + 1, 1);
    arm(epoch + 1, 65536 + CFG.nodes, 1);
    arm(epoch + 1, long_len, 0);
    arm(epoch, long_len + CFG.nodes, 0);
    bvn_load(1, epoch, 65536);
    arm(epoch, 65536, 0);

    // A write that clears the table refuses the arm from the next access on
    write_model(LBS_REG_TABLE1_EXCL, 1);
    arm(epoch, 65536, 1);
    bvn_load(1, epoch, 65536);
    write_model(LBS_REG_TABLE1_CFG, table_cfg(epoch, 1, 1, 9));
    arm(epoch, 65536, 1);

    // Frame lengths up to the largest frame need no table
    write_model(LBS_REG_TABLE0_CFG, 0);
    write_model(LBS_REG_TABLE1_CFG, 0);
    arm(epoch, CFG.max_frame, 0);
    arm(epoch, CFG.nodes, 0);
    write_model(LBS_REG_SWITCH_FRAME, 0);
    slot_time.node_state = LBS_NODE_UNLOCKED;
    refuse_percent = 30;
  endtask

  // Switch arm rules
  task automatic test_switch();
    word_t cfg_word;
    int unsigned length;
    length = 2 * CFG.nodes;
    slot_time.node_state = LBS_NODE_IN_SERVICE;
    slot_time.switch_armed = 1'b0;
    slot_time.frame = $urandom;
    init_done = 1'b1;
    cfg_word = field(LBS_SWITCH_CFG_LEN_LSB, LBS_SWITCH_CFG_LEN_W, length) |
        field(LBS_SWITCH_CFG_EPOCH_LSB, LBS_SWITCH_CFG_EPOCH_W, 5) |
        field(LBS_SWITCH_CFG_ARMED_LSB, 1, 1);

    // Too close, behind, or a bad length
    for (int k = 0; k < 4; k++) begin
      int ahead;
      ahead = k == 0 ? 0 : k == 1 ? 1 : k == 2 ? -1 : -5;
      write_reg(LBS_REG_SWITCH_FRAME, slot_time.frame + word_t'(ahead));
      model_rw[int'(LBS_REG_SWITCH_FRAME)] = slot_time.frame + word_t'(ahead);
      write_reg(LBS_REG_SWITCH_CFG, cfg_word, 4'hf, 1'b1, 1'b1);
    end
    write_reg(LBS_REG_SWITCH_FRAME, slot_time.frame + 2);
    model_rw[int'(LBS_REG_SWITCH_FRAME)] = slot_time.frame + 2;
    for (int k = 0; k < 3; k++) begin
      word_t bad;
      bad = cfg_word & ~field(LBS_SWITCH_CFG_LEN_LSB, LBS_SWITCH_CFG_LEN_W, 64'h7ff);
      bad |= field(
          LBS_SWITCH_CFG_LEN_LSB,
          LBS_SWITCH_CFG_LEN_W,
          k == 0 ? CFG.nodes + 1 : k == 1 ? CFG.max_frame + CFG.nodes : 0
      );
      write_reg(LBS_REG_SWITCH_CFG, bad, 4'hf, 1'b1, 1'b1);
    end

    // Not in service, or a switch pending in the datapath
    slot_time.node_state = LBS_NODE_SYNCING;
    write_reg(LBS_REG_SWITCH_CFG, cfg_word, 4'hf, 1'b1, 1'b1);
    slot_time.node_state   = LBS_NODE_IN_SERVICE;
    slot_time.switch_armed = 1'b1;
    write_reg(LBS_REG_SWITCH_CFG, cfg_word, 4'hf, 1'b1, 1'b1);
    slot_time.switch_armed = 1'b0;
    if (ctrl.switch_armed) fail("refused arm reached the datapath");

    // Accepted two frames ahead
    write_reg(LBS_REG_SWITCH_CFG, cfg_word);
    model_rw[int'(LBS_REG_SWITCH_CFG)] = cfg_word & ~field(LBS_SWITCH_CFG_ARMED_LSB, 1, 1);
    @(posedge clk);
    if (!ctrl.switch_armed || ctrl.switch_frame !== slot_time.frame + 2 ||
        ctrl.switch_len !== length || ctrl.switch_epoch !== 5) begin
      fail($sformatf(
           "accepted arm: armed %b frame %0d len %0d epoch %0d",
           ctrl.switch_armed,
           ctrl.switch_frame,
           ctrl.switch_len,
           ctrl.switch_epoch
           ));
    end

    // A second arm before the datapath has taken the first is refused
    write_reg(LBS_REG_SWITCH_CFG, cfg_word, 4'hf, 1'b1, 1'b1);

    // The datapath takes the switch and later finishes it
    slot_time.switch_armed = 1'b1;
    check_reg(LBS_REG_SWITCH_CFG, "pending switch");
    repeat (5) @(posedge clk);
    if (!ctrl.switch_armed) fail("arm dropped while the datapath holds it");
    slot_time.switch_armed = 1'b0;
    repeat (3) @(posedge clk);
    if (ctrl.switch_armed) fail("arm not dropped after the switch");
    check_reg(LBS_REG_SWITCH_CFG, "after the switch");

    // MASTER clears in service
    write_reg(LBS_REG_CTRL, field(LBS_CTRL_MASTER_LSB, 1, 1));
    repeat (2) @(posedge clk);
    if (ctrl.master_start) fail("MASTER stays set in service");
    model_rw[int'(LBS_REG_CTRL)] = '0;
    slot_time.node_state = LBS_NODE_UNLOCKED;
    write_reg(LBS_REG_CTRL, field(LBS_CTRL_MASTER_LSB, 1, 1));
    model_rw[int'(LBS_REG_CTRL)] = field(LBS_CTRL_MASTER_LSB, 1, 1);
    repeat (2) @(posedge clk);
    if (!ctrl.master_start) fail("MASTER not set");
    slot_time.node_state = LBS_NODE_IN_SERVICE;
    repeat (2) @(posedge clk);
    model_rw[int'(LBS_REG_CTRL)] = '0;
    check_reg(LBS_REG_CTRL, "MASTER after entering service");
    slot_time.node_state = LBS_NODE_UNLOCKED;
  endtask

  // Random events with counter reads, clears and interrupt clears among them
  task automatic test_counters(int rounds);
    word_t data;
    for (int round = 0; round < rounds; round++) begin
      event_percent = $urandom_range(60, 5);
      case ($urandom_range(
          9
      ))
        0: begin
          write_reg(LBS_REG_COUNTER_CLEAR, 1, 4'($urandom));
        end
        1: begin
          write_reg(LBS_REG_COUNTER_CLEAR, 0);
        end
        2: begin
          word_t mask;
          mask = $urandom;
          write_reg(LBS_REG_IRQ_STATUS, mask);
        end
        3: begin
          read_reg(LBS_REG_IRQ_STATUS, data);
          if (data !== word_t'(status_snapshot)) begin
            fail($sformatf("IRQ_STATUS %h, expected %h", data, status_snapshot));
          end
        end
        default: check_counter($urandom_range(LBS_NUM_COUNTERS - 1));
      endcase
    end
  endtask

  task automatic test_irq();
    word_t data;
    logic  expected;
    for (int n = 0; n < 40; n++) begin
      event_percent = $urandom_range(3);
      model_rw[int'(LBS_REG_IRQ_ENABLE)] = $urandom & LBS_REG_MASKS[reg_index(LBS_REG_IRQ_ENABLE)];
      write_reg(LBS_REG_IRQ_ENABLE, model_rw[int'(LBS_REG_IRQ_ENABLE)]);
      repeat ($urandom_range(20)) @(posedge clk);
      quiet();
      expected = |(status_settled & model_rw[int'(LBS_REG_IRQ_ENABLE)]);
      checks++;
      if (irq !== expected) fail($sformatf("irq %b, expected %b", irq, expected));
      if ($urandom_range(1)) write_reg(LBS_REG_IRQ_STATUS, '1);
      quiet();
      expected = |(status_settled & model_rw[int'(LBS_REG_IRQ_ENABLE)]);
      if (irq !== expected) fail($sformatf("irq %b after clear, expected %b", irq, expected));
    end
  endtask

  task automatic test_saturation();
    word_t data;
    write_reg(LBS_REG_COUNTER_CLEAR, 1);
    event_percent   = 0;
    saturate_leaked = 1'b1;
    repeat (33000) @(posedge clk);
    check_counter(LBS_CNT_LEAKED);
    repeat (100) @(posedge clk);
    check_counter(LBS_CNT_LEAKED);
    saturate_leaked = 1'b0;
    quiet();
    check_counter(LBS_CNT_LEAKED);
    read_reg(LBS_CNT_BASE + 16'(4 * LBS_CNT_LEAKED), data);
    if (data !== '1) fail("LEAKED did not saturate");
    write_reg(LBS_REG_COUNTER_CLEAR, 1);
    quiet();
    check_counter(LBS_CNT_LEAKED);
  endtask

  // Register reset alone, with isolation around it, and an access that waits through it
  task automatic register_reset();
    word_t data;
    logic error;
    int access_cycle;
    quiet();
    @(posedge clk);
    iso <= 1'b1;
    repeat (3) @(posedge clk);
    fork
      begin
        // Started while isolated, completes in the first ready cycle
        apb(LBS_REG_ID, 1'b0, '0, 4'h0, data, error, access_cycle);
        if (data !== LBS_RST_ID || error) fail("first access after the register reset");
      end
      begin
        preset_n <= 1'b0;
        repeat (4) @(posedge clk);
        checks++;
        if (pready || irq || ctrl.enable) fail("pready, irq or ENABLE up in reset");
        preset_n <= 1'b1;
        repeat (3) @(posedge clk);
        if (pready) fail("pready up while isolated");
        iso <= 1'b0;
      end
    join
    model_reset();
  endtask

  // Status inputs at random
  task automatic random_status();
    slot_time = '0;
    slot_time.node_state = lbs_node_state_e'($urandom_range(2));
    slot_time.locked = 1'($urandom);
    slot_time.tx_enable = 1'($urandom);
    slot_time.input_enable = 1'($urandom);
    slot_time.slot = {16'($urandom), 32'($urandom)};
    slot_time.frame = $urandom;
    slot_time.pos = LBS_POS_W'($urandom);
    slot_time.frame_len = LBS_FLEN_W'($urandom);
    slot_time.epoch = LBS_EPOCH_W'($urandom);
    slot_time.prev_epoch = LBS_EPOCH_W'($urandom);
    for (int p = 0; p < LBS_MAX_NODES; p++) peer_state[p] = lbs_peer_state_e'($urandom_range(2));
    fence_vec = $urandom;
    voq_free = LBS_CELL_CNT_W'($urandom);
    egress_free = LBS_CHUNK_PTR_W'($urandom);
    active_table = 1'($urandom);
    active_valid = 1'($urandom);
    cioq_on = 1'($urandom);
    cioq_voter = 1'($urandom);
    cioq_holding = 1'($urandom);
    long_cells = LBS_CELL_CNT_W'($urandom);
  endtask

  task automatic test_status();
    for (int n = 0; n < 20; n++) begin
      random_status();
      slot_time.node_state = LBS_NODE_UNLOCKED;
      init_done = 1'($urandom);
      foreach (LBS_REG_ADDRS[i]) begin
        if (LBS_REG_KINDS[i] == 0) check_reg(LBS_REG_ADDRS[i], "status");
      end
      check_reg(LBS_REG_SLOT_LO, "slot low");
      slot_time.slot[47:32] = 16'($urandom);
      check_reg(LBS_REG_SLOT_HI, "captured slot high");
    end
    init_done = 1'b1;
  endtask

  // -----------------------------------------------------------------------------------------------
  // CIOQ mode
  // -----------------------------------------------------------------------------------------------

  task automatic cioq_bank(int b, int epoch, bit ready, int mode, int unsigned length);
    clear_pulses();
    write_model(table_reg("bvn", b), field(0, LBS_TABLE0_BVN_FRAME_W, length));
    write_model(table_reg("cfg", b), table_cfg(epoch, ready, mode, $urandom_range(15)));
    repeat (2) @(posedge clk);
    checks++;
    if (pulse_tbl_clear[b] != 2 || pulse_tbl_check[b] != 0) begin
      fail($sformatf("mode %0d write of table %0d: %0d clears, %0d checks", mode, b,
                     pulse_tbl_clear[b], pulse_tbl_check[b]));
    end
  endtask

  // CIOQ_CTRL and CIOQ_STATUS, the ready rule of CIOQ banks, their lock while in use and the arm
  // of their long frames, then the mode's counters and causes
  task automatic test_cioq();
    int unsigned lengths[$];
    int unsigned length;
    int epoch;
    word_t data;
    init_done = 1'b1;
    active_valid = 1'b0;
    slot_time.node_state = LBS_NODE_IN_SERVICE;
    slot_time.switch_armed = 1'b0;
    slot_time.frame = $urandom;
    write_model(LBS_REG_SWITCH_FRAME, slot_time.frame + 2);

    // EN reaches the configuration, the status comes from its inputs
    for (int n = 0; n < 16; n++) begin
      cioq_on = 1'($urandom);
      cioq_voter = 1'($urandom);
      cioq_holding = 1'($urandom);
      long_cells = LBS_CELL_CNT_W'($urandom);
      write_model(LBS_REG_CIOQ_CTRL, $urandom, 4'($urandom_range(15)));
      check_ctrl();
      check_reg(LBS_REG_CIOQ_CTRL, "CIOQ_CTRL");
      check_reg(LBS_REG_CIOQ_STATUS, "CIOQ_STATUS");
    end

    // Ready only with READY, EN in effect and a frame of 64 N to 65,536 in steps of N. Neither
    // a CIOQ bank nor a bank of mode 3 starts a check.
    lengths = '{64 * CFG.nodes, 65536, 63 * CFG.nodes, 64 * CFG.nodes + 1, 65536 + CFG.nodes,
                0, CFG.nodes * $urandom_range(2047, 65), CFG.max_frame};
    foreach (lengths[i]) begin
      for (int k = 0; k < 8; k++) begin
        int b;
        b = $urandom_range(1);
        cioq_on = k[0];
        write_model(LBS_REG_CIOQ_CTRL, word_t'(k[1]));
        cioq_bank(b, $urandom_range(15), k[2] || k == 0, (i % 4 == 3 && k == 7) ? 3 : 2,
                  lengths[i]);
        check_tables("CIOQ bank");
      end
    end

    // The configuration of a CIOQ bank in use is locked with its window
    cioq_on = 1'b1;
    write_model(LBS_REG_CIOQ_CTRL, 1);
    for (int b = 0; b < 2; b++) begin
      cioq_bank(b, 4, 1, 2, 64 * CFG.nodes);
      active_table = 1'(b);
      active_valid = 1'b1;
      check_tables("CIOQ bank active");
      write_model(table_reg("cfg", b), table_cfg(4, 0, 2, 0), 4'hf, 1'b1);
      write_model(table_reg("bvn", b), 128 * CFG.nodes, 4'hf, 1'b1);
      write_model(table_reg("excl", b), $urandom, 4'hf, 1'b1);
      write_reg((b ? LBS_TABLE1_BASE : LBS_TABLE0_BASE) + 16'(4 * $urandom_range(CFG.max_frame - 1)),
                $urandom, 4'hf, 1'b1, 1'b1);
      write_model(table_reg("excl", 1 - b), $urandom);
      write_model(LBS_REG_CIOQ_CTRL, 0);
      check_tables("CIOQ bank active with EN cleared");
      write_model(table_reg("bvn", b), 128 * CFG.nodes, 4'hf, 1'b1);
      write_model(LBS_REG_CIOQ_CTRL, 1);
      check_ctrl();
    end
    active_valid = 1'b0;
    check_tables("CIOQ bank not active");

    // Arms of long frames on a ready CIOQ bank of the arm's epoch and length
    epoch = 11;
    length = CFG.nodes * $urandom_range(1024, 64);
    write_model(table_reg("cfg", 1), table_cfg(epoch + 1, 1, 0, 0));
    cioq_bank(0, epoch, 1, 2, length);
    check_tables("CIOQ bank for the arm");
    arm(epoch, length, 0);
    arm(epoch, length + CFG.nodes, 1);
    arm(epoch + 1, length, 1);
    cioq_on = 1'b0;
    arm(epoch, length, 1);
    cioq_on = 1'b1;
    arm(epoch, length, 0);
    write_model(LBS_REG_CIOQ_CTRL, 0);
    arm(epoch, length, 1);
    write_model(LBS_REG_CIOQ_CTRL, 1);
    cioq_bank(0, epoch, 0, 2, length);
    arm(epoch, length, 1);
    cioq_bank(0, epoch, 1, 3, length);
    arm(epoch, length, 1);
    cioq_bank(1, epoch, 1, 2, length);
    arm(epoch, length, 0);
    cioq_bank(1, epoch, 1, 2, 65536);
    arm(epoch, 65536, 0);
    write_model(LBS_REG_SWITCH_FRAME, 0);

    // Counters and causes of the mode
    write_reg(LBS_REG_COUNTER_CLEAR, 1);
    write_reg(LBS_REG_IRQ_STATUS, '1);
    event_percent = 40;
    repeat (300) @(posedge clk);
    quiet();
    for (int i = LBS_CNT_CIOQ_MISSED; i <= LBS_CNT_CIOQ_EMPTY_GRANT; i++) begin
      check_counter(i);
      if (snapshot[i] == 0) fail($sformatf("counter %0d never counted", i));
    end
    read_reg(LBS_REG_IRQ_STATUS, data);
    if (data !== word_t'(status_snapshot)) begin
      fail($sformatf("IRQ_STATUS %h, expected %h", data, status_snapshot));
    end
    for (int c = LBS_IRQ_CIOQ_MISSED; c <= LBS_IRQ_CIOQ_EMPTY_GRANT; c++) begin
      if (!data[c]) fail($sformatf("cause %0d not raised", c));
    end

    // Cleared causes stay clear while no event comes
    write_reg(LBS_REG_IRQ_STATUS, '1);
    quiet();
    read_reg(LBS_REG_IRQ_STATUS, data);
    if (data !== word_t'(status_snapshot)) begin
      fail($sformatf("IRQ_STATUS %h after a clear, expected %h", data, status_snapshot));
    end
    for (int c = LBS_IRQ_CIOQ_MISSED; c <= LBS_IRQ_CIOQ_EMPTY_GRANT; c++) begin
      if (data[c]) fail($sformatf("cause %0d raised with no event", c));
    end
    slot_time.node_state = LBS_NODE_UNLOCKED;
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    expect_refusal = 1'b0;
    event_percent = 0;
    refuse_percent = 30;
    check_results = 0;
    saturate_leaked = 1'b0;
    slot_high_model = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    iso = 1'b1;
    init_done = 1'b0;
    random_status();
    slot_time.node_state = LBS_NODE_UNLOCKED;
    active_valid = 1'b0;
    preset_n = 1'b1;
    #1 preset_n = 1'b0;
    model_reset();
    repeat (4) @(posedge clk);
    if (pready) fail("pready high in reset");
    preset_n <= 1'b1;
    repeat (2) @(posedge clk);
    iso <= 1'b0;
    repeat (2) @(posedge clk);

    test_reset_values("reset");
    case (test_name)
      "registers": begin
        test_masks();
        test_status();
        test_commands();
        test_tables();
        test_switch();
        test_bvn();

        // The refusals above are counted
        quiet();
        check_counter(LBS_CNT_WRITE_REFUSED);
        if (settled[LBS_CNT_WRITE_REFUSED] == 0) fail("no write was refused");
      end
      "bvn": begin
        test_bvn();
        test_masks();
        test_bvn();
      end
      "cioq": begin
        test_cioq();
        test_masks();
        test_cioq();
      end
      "counters": begin
        test_counters(4000);
        quiet();
        for (int i = 0; i < LBS_NUM_COUNTERS; i++) check_counter(i);
        test_irq();
        test_saturation();
      end
      "reset": begin
        test_masks();
        test_counters(500);
        register_reset();
        test_reset_values("register reset");
        quiet();
        for (int i = 0; i < LBS_NUM_COUNTERS; i++) check_counter(i);
        test_counters(500);
      end
      default: begin
        test_masks();
        test_status();
        test_commands();
        test_tables();
        test_switch();
        test_bvn();
        test_counters(2000);
        test_irq();
      end
    endcase

    quiet();
    $display("%s: %0d checks", test_name, checks);
    if (checks < 100) fail("too few checks ran");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  // Access process
  initial begin
    forever begin
      wait (access_pending);
      transfer(access_address, access_write, access_data, access_strobe, access_read_data,
               access_error, access_end);
      if (!access_write) access_expected = expected_read(access_address, slot_high_model);
      access_pending = 1'b0;
    end
  end

endmodule
