// APB4 register block: configuration, commands, table loading, status, counters and the
// interrupt line. The request is registered in the setup cycle and decoded in the first access
// cycle, a wait state in which the write is checked and the read data sampled, and the registers
// drive the response in the second access cycle. A write takes effect at the end of the access.
module lbs_csr
  import lbs_pkg::*;
  import lbs_reg_pkg::*;
#(
    parameter lbs_cfg_t CFG         = LBS_CFG_DEFAULT,
    parameter type      ctrl_t      = lbs_ctrl_t,
    parameter type      tbl_wr_t    = lbs_tbl_wr_t,
    parameter type      time_t      = lbs_time_t,
    parameter type      pack_ev_t   = lbs_pack_ev_t,
    parameter type      voq_ev_t    = lbs_voq_ev_t,
    parameter type      sched_ev_t  = lbs_sched_ev_t,
    parameter type      tx_ev_t     = lbs_tx_ev_t,
    parameter type      rx_ev_t     = lbs_rx_ev_t,
    parameter type      mid_ev_t    = lbs_mid_ev_t,
    parameter type      timer_ev_t  = lbs_timer_ev_t,
    parameter type      reasm_ev_t  = lbs_reasm_ev_t,
    parameter type      egress_ev_t = lbs_egress_ev_t,
    parameter type      cioq_ev_t   = lbs_cioq_ev_t
) (
    input  logic                                  clk,
    input  logic                                  preset_n,
    input  logic                                  iso,
    input  logic            [ LBS_APB_ADDR_W-1:0] paddr,
    input  logic                                  psel,
    input  logic                                  penable,
    input  logic                                  pwrite,
    input  logic            [ LBS_APB_DATA_W-1:0] pwdata,
    input  logic            [                3:0] pstrb,
    input  logic            [                2:0] pprot,
    output logic            [ LBS_APB_DATA_W-1:0] prdata,
    output logic                                  pready,
    output logic                                  pslverr,
    output ctrl_t                                 ctrl,
    output logic                                  tbl_wr_valid,
    output tbl_wr_t                               tbl_wr,
    input  logic                                  active_table,
    input  logic                                  active_valid,
    input  logic            [                1:0] tbl_ready,
    input  logic            [                1:0] tbl_checking,
    input  lbs_bvn_cause_e                        tbl_cause   [            2],
    input  logic            [  LBS_BVN_SIG_W-1:0] tbl_sig     [            2],
    input  logic            [     LBS_FLEN_W-1:0] tbl_len     [            2],
    input  pack_ev_t                              pack_ev,
    input  voq_ev_t                               voq_ev,
    input  sched_ev_t                             sched_ev,
    input  tx_ev_t                                tx_ev,
    input  rx_ev_t                                rx_ev,
    input  mid_ev_t                               mid_ev,
    input  timer_ev_t                             timer_ev,
    input  reasm_ev_t                             reasm_ev,
    input  egress_ev_t                            egress_ev,
    input  cioq_ev_t                              cioq_ev,
    input  logic                                  cioq_empty,
    input  time_t                                 slot_time,
    input  lbs_peer_state_e                       peer_state  [LBS_MAX_NODES],
    input  logic            [  LBS_MAX_NODES-1:0] fence_vec,
    input  logic            [ LBS_CELL_CNT_W-1:0] voq_free,
    input  logic            [LBS_CHUNK_PTR_W-1:0] egress_free,
    input  logic                                  init_done,
    input  logic                                  cioq_on,
    input  logic                                  cioq_voter,
    input  logic                                  cioq_holding,
    input  logic            [ LBS_CELL_CNT_W-1:0] long_cells,
    output logic                                  irq
);

  typedef logic [31:0] word_t;

  localparam int unsigned CounterIndexW = $clog2(LBS_NUM_COUNTERS);
  localparam int unsigned NodeMask = CFG.nodes - 1;
  localparam logic [15:0] CounterEnd = LBS_CNT_BASE + 16'(4 * LBS_NUM_COUNTERS);
  localparam logic [15:0] TableWindow = 16'(4 * CFG.max_frame);
  localparam int unsigned ClearHold = 4;
  localparam int unsigned FrameHalfW = LBS_FRAME_W / 2;
  localparam int unsigned CioqMinFrame = LBS_CIOQ_MIN_ROUNDS * CFG.nodes;

  typedef logic [$clog2(ClearHold+1)-1:0] hold_t;

  // Insert a field into a word
  function automatic word_t field(int unsigned lsb, int unsigned width, word_t value);
    word_t mask;
    mask = (width >= 32) ? '1 : ((word_t'(1) << width) - 1);
    return (value & mask) << lsb;
  endfunction

  // Take a field out of a word
  function automatic word_t get(word_t word, int unsigned lsb, int unsigned width);
    word_t mask;
    mask = (width >= 32) ? '1 : ((word_t'(1) << width) - 1);
    return (word >> lsb) & mask;
  endfunction

  // Byte lanes of a write
  function automatic word_t merge(word_t old, word_t data, logic [3:0] strobe);
    word_t result;
    for (int unsigned b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? data[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Access decode
  // ---------------------------------------------------------------------------------------------

  logic                       active_q;
  logic                       held_q;
  logic                       ready_q;
  logic  [LBS_APB_ADDR_W-1:0] addr_q;
  word_t                      wdata_q;
  logic  [               3:0] strb_q;
  logic                       write_q;
  logic                       sample;
  logic                       error_q;
  logic                       refused_q;
  logic                       access;
  logic                       write;
  logic                       aligned;
  logic                       counter_hit;
  logic                       table_hit;
  logic                       table_sel;
  logic  [LBS_TBL_ADDR_W-1:0] table_pos;
  logic                       reg_hit;
  logic                       mapped;
  logic  [ CounterIndexW-1:0] counter_index;
  logic                       refused;
  logic                       write_ok;
  logic                       arm_request;
  logic                       arm_ok;
  logic  [   LBS_FRAME_W-1:0] switch_frame_q;
  logic  [    LBS_FLEN_W-1:0] switch_len_q;
  logic  [   LBS_EPOCH_W-1:0] switch_epoch_q;
  logic                       config_hit;
  logic                       config_sel;
  logic                       config_locked;
  logic  [               1:0] clear_bank;
  logic                       check_write;
  logic                       long_ok;
  logic  [               1:0] bank_ready;
  logic  [               1:0] bank_hold;
  word_t                      arm_epoch;
  logic                       dp_command;
  word_t                      frame_ahead;
  logic  [      FrameHalfW:0] ahead_low;
  logic  [    FrameHalfW-1:0] ahead_high;
  logic  [    FrameHalfW-1:0] ahead_high_borrow;
  word_t                      arm_len;
  word_t                      write_word;
  word_t                      reg_value;

  // Request registers, loaded in every cycle of a transfer before the one that completes it, so
  // that the ports reach nothing but these flops and the handshake
  always_ff @(posedge clk or negedge preset_n) begin
    if (!preset_n) begin
      held_q  <= 1'b0;
      addr_q  <= '0;
      wdata_q <= '0;
      strb_q  <= '0;
      write_q <= 1'b0;
    end else begin
      held_q <= psel && !access;
      if (psel && !access) begin
        addr_q  <= paddr;
        wdata_q <= pwdata;
        strb_q  <= pstrb;
        write_q <= pwrite;
      end
    end
  end

  // The response is taken in every cycle of a transfer after the request is registered and
  // before the one that completes it. A held request keeps psel and penable high until pready,
  // so pready alone marks the access, and psel and penable reach only the request registers.
  assign pready = ready_q && active_q && !iso;
  assign pslverr = error_q;
  assign access = pready;
  assign write = access && write_q;
  assign sample = held_q && !access;
  assign aligned = addr_q[1:0] == 2'b00;

  assign counter_hit = aligned && (addr_q >= LBS_CNT_BASE) && (addr_q < CounterEnd);
  assign counter_index = CounterIndexW'((addr_q - LBS_CNT_BASE) >> 2);

  // Table windows, one word per frame position
  always_comb begin
    table_hit = 1'b0;
    table_sel = 1'b0;
    if (aligned && (addr_q >= LBS_TABLE0_BASE) && (addr_q < LBS_TABLE0_BASE + TableWindow)) begin
      table_hit = 1'b1;
    end
    if (aligned && (addr_q >= LBS_TABLE1_BASE) && (addr_q < LBS_TABLE1_BASE + TableWindow)) begin
      table_hit = 1'b1;
      table_sel = 1'b1;
    end
  end

  assign table_pos = LBS_TBL_ADDR_W'((addr_q - (table_sel ? LBS_TABLE1_BASE : LBS_TABLE0_BASE)) >> 2);

  // Table configuration registers, each of which clears the check of its table, and the window
  // writes, which do the same
  always_comb begin
    config_hit = 1'b0;
    config_sel = 1'b0;
    case (addr_q)
      LBS_REG_TABLE0_CFG, LBS_REG_TABLE0_BVN, LBS_REG_TABLE0_EXCL: config_hit = 1'b1;
      LBS_REG_TABLE1_CFG, LBS_REG_TABLE1_BVN, LBS_REG_TABLE1_EXCL: begin
        config_hit = 1'b1;
        config_sel = 1'b1;
      end
      default: ;
    endcase
    clear_bank = '0;
    if (table_hit) clear_bank[table_sel] = 1'b1;
    if (config_hit) clear_bank[config_sel] = 1'b1;
  end

  always_comb begin
    case (addr_q)
      LBS_REG_ID, LBS_REG_BUILD, LBS_REG_BUILD_VOQ, LBS_REG_BUILD_FRAME, LBS_REG_BUILD_EGRESS,
      LBS_REG_CTRL, LBS_REG_NODE_ID, LBS_REG_LAMBDA, LBS_REG_COLD_FRAME, LBS_REG_SWITCH_FRAME,
      LBS_REG_SWITCH_CFG, LBS_REG_TABLE0_CFG, LBS_REG_TABLE1_CFG, LBS_REG_TABLE_STATUS,
      LBS_REG_TABLE_CAUSE, LBS_REG_TABLE0_BVN, LBS_REG_TABLE1_BVN, LBS_REG_TABLE0_EXCL,
      LBS_REG_TABLE1_EXCL, LBS_REG_TABLE0_SIG, LBS_REG_TABLE1_SIG, LBS_REG_CIOQ_CTRL,
      LBS_REG_CIOQ_STATUS,
      LBS_REG_THRESH0, LBS_REG_THRESH1, LBS_REG_THRESH2, LBS_REG_THRESH3, LBS_REG_THRESH4,
      LBS_REG_THRESH5, LBS_REG_THRESH6, LBS_REG_THRESH7, LBS_REG_RESERVE, LBS_REG_FLUSH_TIMEOUT,
      LBS_REG_MAX_PKT, LBS_REG_CLASS_STRICT, LBS_REG_QUANTUM_LO, LBS_REG_QUANTUM_HI,
      LBS_REG_VOQ_FLUSH, LBS_REG_FENCE_SET, LBS_REG_FENCE_CLEAR, LBS_REG_COUNTER_CLEAR,
      LBS_REG_IRQ_STATUS, LBS_REG_IRQ_ENABLE, LBS_REG_NODE_STATUS, LBS_REG_SLOT_LO,
      LBS_REG_SLOT_HI, LBS_REG_FRAME, LBS_REG_POS_EPOCH, LBS_REG_PEER_UP, LBS_REG_PEER_JOINING,
      LBS_REG_PEER_DOWN, LBS_REG_FENCE_VEC, LBS_REG_VOQ_FREE, LBS_REG_EGRESS_FREE:
      reg_hit = 1'b1;
      default: reg_hit = 1'b0;
    endcase
  end

  assign mapped = reg_hit || counter_hit || table_hit;

  // Register value after a write with byte strobes
  assign write_word = merge(reg_value, wdata_q, strb_q);

  lbs_tbl_mode_e write_mode;

  assign write_mode = lbs_tbl_mode_e'(write_word[LBS_TABLE0_CFG_MODE_LSB+:LBS_TABLE0_CFG_MODE_W]);
  assign check_write = ((addr_q == LBS_REG_TABLE0_CFG) || (addr_q == LBS_REG_TABLE1_CFG)) &&
      write_word[LBS_TABLE0_CFG_READY_LSB] && (write_mode == LBS_TBL_BVN);

  // ---------------------------------------------------------------------------------------------
  // Refused writes
  // ---------------------------------------------------------------------------------------------

  // A switch may be armed in service, with no switch pending here or in the datapath, for a frame
  // length that is a multiple of N within the build's range, and at least two frames ahead. A
  // longer frame needs a checked BvN table or a ready CIOQ bank of the switch epoch with that
  // length. ARMED reads the datapath's pending switch, so an arm needs its own byte lane written.
  assign arm_request = (addr_q == LBS_REG_SWITCH_CFG) && strb_q[LBS_SWITCH_CFG_ARMED_LSB/8] &&
      wdata_q[LBS_SWITCH_CFG_ARMED_LSB];
  assign arm_len = get(
      merge(
          word_t'(switch_len_q) << LBS_SWITCH_CFG_LEN_LSB, wdata_q, strb_q
      ),
      LBS_SWITCH_CFG_LEN_LSB,
      LBS_SWITCH_CFG_LEN_W
  );
  assign arm_epoch = get(
      merge(
          word_t'(switch_epoch_q) << LBS_SWITCH_CFG_EPOCH_LSB, wdata_q, strb_q
      ),
      LBS_SWITCH_CFG_EPOCH_LSB,
      LBS_SWITCH_CFG_EPOCH_W
  );
  // Switch lead in carry-select halves. Synthesis builds the whole subtract as one ripple chain,
  // and from the slot timer's frame count that chain missed the clock into the refusal flag.
  assign ahead_low = {1'b0, switch_frame_q[FrameHalfW-1:0]} -
      {1'b0, slot_time.frame[FrameHalfW-1:0]};
  assign ahead_high = switch_frame_q[LBS_FRAME_W-1:FrameHalfW] -
      slot_time.frame[LBS_FRAME_W-1:FrameHalfW];
  assign ahead_high_borrow = switch_frame_q[LBS_FRAME_W-1:FrameHalfW] +
      ~slot_time.frame[LBS_FRAME_W-1:FrameHalfW];
  assign frame_ahead = word_t'({
    ahead_low[FrameHalfW] ? ahead_high_borrow : ahead_high, ahead_low[FrameHalfW-1:0]
  });

  always_comb begin
    long_ok = 1'b0;
    for (int unsigned b = 0; b < 2; b++) begin
      if (bank_ready[b] && (word_t'(ctrl.tbl[b].epoch) == arm_epoch) &&
          (((ctrl.tbl[b].mode == LBS_TBL_BVN) && (word_t'(tbl_len[b]) == arm_len)) ||
           ((ctrl.tbl[b].mode == LBS_TBL_CIOQ) && (word_t'(ctrl.tbl[b].bvn_len) == arm_len)))) begin
        long_ok = 1'b1;
      end
    end
  end

  assign arm_ok = init_done && (slot_time.node_state == LBS_NODE_IN_SERVICE) &&
      !slot_time.switch_armed && !ctrl.switch_armed && ((arm_len & NodeMask) == 0) &&
      (arm_len >= CFG.nodes) &&
      ((arm_len <= CFG.max_frame) || ((arm_len <= LBS_BVN_MAX_FRAME) && long_ok)) &&
      (frame_ahead >= 2) && !frame_ahead[31];

  // The configuration of a BvN table or CIOQ bank in use is locked with its window, because a
  // write would clear its check and stop the selector, or change the scheduler's frame, in
  // mid-frame
  assign config_locked = config_hit && active_valid && (config_sel == active_table) &&
      ((ctrl.tbl[active_table].mode == LBS_TBL_BVN) ||
       (ctrl.tbl[active_table].mode == LBS_TBL_CIOQ));

  assign dp_command = (addr_q == LBS_REG_VOQ_FLUSH) || (addr_q == LBS_REG_FENCE_SET) ||
      (addr_q == LBS_REG_FENCE_CLEAR);

  assign refused = write_q && ((table_hit && active_valid && (table_sel == active_table)) ||
                              config_locked || (dp_command && !init_done) ||
                              (arm_request && !arm_ok));

  // A write is checked in the cycle before the access completes and takes effect at its end
  assign write_ok = write && !error_q;

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------

  logic switch_taken_q;
  logic [1:0] check_started_q;
  hold_t [1:0] hold_q;
  logic [LBS_NUM_CAUSES-1:0] irq_status_q;
  logic [LBS_NUM_CAUSES-1:0] irq_enable_q;
  logic [LBS_NUM_CAUSES-1:0] cause;
  logic counter_clear;
  logic [15:0] slot_high_q;
  word_t prdata_q;
  word_t read_word;
  word_t counter_value;

  // The counter clear is registered once more inside the counter block
  assign counter_clear = write_ok && (addr_q == LBS_REG_COUNTER_CLEAR) &&
      wdata_q[LBS_COUNTER_CLEAR_CLEAR_LSB];

  always_ff @(posedge clk or negedge preset_n) begin
    if (!preset_n) begin
      active_q <= 1'b0;
      ctrl <= '0;
      ctrl.lambda <= LBS_LAMBDA_W'(get(LBS_RST_LAMBDA, LBS_LAMBDA_SLOTS_LSB, LBS_LAMBDA_SLOTS_W));
      ctrl.cold_frame_len <= LBS_FLEN_W'(get(
          LBS_RST_COLD_FRAME, LBS_COLD_FRAME_LEN_LSB, LBS_COLD_FRAME_LEN_W
      ));
      ctrl.cold_epoch <= LBS_EPOCH_W'(get(
          LBS_RST_COLD_FRAME, LBS_COLD_FRAME_EPOCH_LSB, LBS_COLD_FRAME_EPOCH_W
      ));
      for (int unsigned c = 0; c < LBS_MAX_CLASSES; c++) begin
        ctrl.class_thresh[c] <= LBS_THRESH_W'(get(
            LBS_RST_THRESH0, LBS_THRESH0_CELLS_LSB, LBS_THRESH0_CELLS_W
        ));
        ctrl.class_quantum[c] <= LBS_QUANTUM_W'(get(
            LBS_RST_QUANTUM_LO, LBS_QUANTUM_LO_Q0_LSB, LBS_QUANTUM_LO_Q0_W
        ));
      end
      ctrl.reserve_cells <= LBS_THRESH_W'(get(
          LBS_RST_RESERVE, LBS_RESERVE_CELLS_LSB, LBS_RESERVE_CELLS_W
      ));
      ctrl.flush_timeout <= LBS_TIMEOUT_W'(get(
          LBS_RST_FLUSH_TIMEOUT, LBS_FLUSH_TIMEOUT_CYCLES_LSB, LBS_FLUSH_TIMEOUT_CYCLES_W
      ));
      ctrl.max_pkt_bytes <= LBS_PKT_LEN_W'(CFG.max_packet);
      switch_len_q <= '0;
      switch_epoch_q <= '0;
      switch_frame_q <= '0;
      switch_taken_q <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq <= 1'b0;
      tbl_wr_valid <= 1'b0;
      tbl_wr <= '0;
      check_started_q <= '0;
      hold_q <= '0;
    end else begin
      active_q <= 1'b1;

      // Command pulses last one cycle
      ctrl.voq_flush <= 1'b0;
      ctrl.fence_set <= '0;
      ctrl.fence_clear <= '0;
      ctrl.tbl_check <= '0;
      ctrl.tbl_clear <= '0;
      tbl_wr_valid <= 1'b0;

      if (write_ok) begin
        case (addr_q)
          LBS_REG_CTRL: begin
            ctrl.enable <= write_word[LBS_CTRL_ENABLE_LSB];
            ctrl.master_start <= write_word[LBS_CTRL_MASTER_LSB];
          end
          LBS_REG_NODE_ID: begin
            ctrl.node_id <= LBS_NODE_W'(get(write_word, LBS_NODE_ID_ID_LSB, LBS_NODE_ID_ID_W));
          end
          LBS_REG_LAMBDA: begin
            ctrl.lambda <= LBS_LAMBDA_W'(get(write_word, LBS_LAMBDA_SLOTS_LSB, LBS_LAMBDA_SLOTS_W));
          end
          LBS_REG_COLD_FRAME: begin
            ctrl.cold_frame_len <= LBS_FLEN_W'(get(
                write_word, LBS_COLD_FRAME_LEN_LSB, LBS_COLD_FRAME_LEN_W
            ));
            ctrl.cold_epoch <= LBS_EPOCH_W'(get(
                write_word, LBS_COLD_FRAME_EPOCH_LSB, LBS_COLD_FRAME_EPOCH_W
            ));
          end
          LBS_REG_SWITCH_FRAME: begin
            switch_frame_q <= write_word;
          end
          LBS_REG_SWITCH_CFG: begin
            switch_len_q <= LBS_FLEN_W'(arm_len);
            switch_epoch_q <= LBS_EPOCH_W'(get(
                write_word, LBS_SWITCH_CFG_EPOCH_LSB, LBS_SWITCH_CFG_EPOCH_W
            ));
          end
          LBS_REG_TABLE0_CFG, LBS_REG_TABLE1_CFG: begin
            ctrl.tbl[config_sel].epoch <= LBS_EPOCH_W'(get(
                write_word, LBS_TABLE0_CFG_EPOCH_LSB, LBS_TABLE0_CFG_EPOCH_W
            ));
            ctrl.tbl[config_sel].ready <= write_word[LBS_TABLE0_CFG_READY_LSB];
            ctrl.tbl[config_sel].mode <= write_mode;
            ctrl.tbl[config_sel].entries <= LBS_BVN_CNT_W'(get(
                write_word, LBS_TABLE0_CFG_ENTRIES_LSB, LBS_TABLE0_CFG_ENTRIES_W
            ));
            ctrl.tbl_check[config_sel] <= check_write;
          end
          LBS_REG_TABLE0_BVN, LBS_REG_TABLE1_BVN: begin
            ctrl.tbl[config_sel].bvn_len <=
                LBS_FLEN_W'(get(write_word, LBS_TABLE0_BVN_FRAME_LSB, LBS_TABLE0_BVN_FRAME_W));
          end
          LBS_REG_TABLE0_EXCL, LBS_REG_TABLE1_EXCL: begin
            ctrl.tbl[config_sel].excluded <=
                LBS_MAX_NODES'(get(write_word, LBS_TABLE0_EXCL_NODES_LSB, LBS_TABLE0_EXCL_NODES_W));
          end
          LBS_REG_THRESH0, LBS_REG_THRESH1, LBS_REG_THRESH2, LBS_REG_THRESH3, LBS_REG_THRESH4,
          LBS_REG_THRESH5, LBS_REG_THRESH6, LBS_REG_THRESH7: begin
            ctrl.class_thresh[3'((addr_q-LBS_REG_THRESH0)>>2)] <=
                LBS_THRESH_W'(get(write_word, LBS_THRESH0_CELLS_LSB, LBS_THRESH0_CELLS_W));
          end
          LBS_REG_RESERVE: begin
            ctrl.reserve_cells <=
                LBS_THRESH_W'(get(write_word, LBS_RESERVE_CELLS_LSB, LBS_RESERVE_CELLS_W));
          end
          LBS_REG_FLUSH_TIMEOUT: begin
            ctrl.flush_timeout <= LBS_TIMEOUT_W
                '(get(write_word, LBS_FLUSH_TIMEOUT_CYCLES_LSB, LBS_FLUSH_TIMEOUT_CYCLES_W));
          end
          LBS_REG_MAX_PKT: begin
            ctrl.max_pkt_bytes <=
                LBS_PKT_LEN_W'(get(write_word, LBS_MAX_PKT_BYTES_LSB, LBS_MAX_PKT_BYTES_W));
          end
          LBS_REG_CLASS_STRICT: begin
            ctrl.class_strict <= LBS_MAX_CLASSES
                '(get(write_word, LBS_CLASS_STRICT_MASK_LSB, LBS_CLASS_STRICT_MASK_W));
          end
          LBS_REG_QUANTUM_LO, LBS_REG_QUANTUM_HI: begin
            for (int unsigned c = 0; c < 4; c++) begin
              ctrl.class_quantum[4*(addr_q==LBS_REG_QUANTUM_HI)+c] <= write_word[8*c+:8];
            end
          end
          LBS_REG_VOQ_FLUSH: begin
            ctrl.voq_flush <= 1'b1;
            ctrl.voq_flush_dst <= LBS_NODE_W'(wdata_q);
          end
          LBS_REG_FENCE_SET: begin
            ctrl.fence_set <= wdata_q;
          end
          LBS_REG_FENCE_CLEAR: begin
            ctrl.fence_clear <= wdata_q;
          end
          LBS_REG_IRQ_ENABLE: begin
            irq_enable_q <= LBS_NUM_CAUSES'(write_word);
          end
          LBS_REG_CIOQ_CTRL: begin
            ctrl.cioq_en <= write_word[LBS_CIOQ_CTRL_EN_LSB];
          end
          default: ;
        endcase

        // Table words go to the schedule table one cycle later, whole in both modes
        if (table_hit) begin
          tbl_wr_valid <= 1'b1;
          tbl_wr.table_sel <= table_sel;
          tbl_wr.addr <= table_pos;
          tbl_wr.word <= wdata_q;
        end
        ctrl.tbl_clear <= clear_bank;
      end

      // The selector answers a clear or a check start a few cycles after the pulse, so for that
      // long the status shows the answer it will give
      for (int unsigned b = 0; b < 2; b++) begin
        if (write_ok && clear_bank[b]) begin
          hold_q[b] <= hold_t'(ClearHold);
          check_started_q[b] <= check_write;
        end else if (hold_q[b] != 0) begin
          hold_q[b] <= hold_q[b] - 1'b1;
        end
      end

      // The switch fields reach the datapath only with an accepted arm. The arm stays up until
      // the datapath has taken it and finished with it, so that a lone change of the fields is
      // never seen as a new switch; a datapath reset drops it.
      if (write_ok && arm_request) begin
        ctrl.switch_armed <= 1'b1;
        ctrl.switch_frame <= switch_frame_q;
        ctrl.switch_epoch <= LBS_EPOCH_W'(get(
            write_word, LBS_SWITCH_CFG_EPOCH_LSB, LBS_SWITCH_CFG_EPOCH_W
        ));
        ctrl.switch_len <= LBS_FLEN_W'(arm_len);
        switch_taken_q <= 1'b0;
      end else if (!init_done) begin
        ctrl.switch_armed <= 1'b0;
        switch_taken_q <= 1'b0;
      end else if (ctrl.switch_armed && slot_time.switch_armed) begin
        switch_taken_q <= 1'b1;
      end else if (switch_taken_q && !slot_time.switch_armed) begin
        ctrl.switch_armed <= 1'b0;
        switch_taken_q <= 1'b0;
      end

      // A master bit left set while in service would make the node restart the time base after
      // its next reset, so it clears whenever the node is in service
      if (slot_time.node_state == LBS_NODE_IN_SERVICE) begin
        ctrl.master_start <= 1'b0;
      end

      // Interrupts: a cause that meets its clear stays pending
      irq_status_q <= (irq_status_q & ~((write_ok && (addr_q == LBS_REG_IRQ_STATUS)) ?
          LBS_NUM_CAUSES'(wdata_q) : '0)) | cause;
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------------------------

  // Table checks as software sees them
  logic [1:0] checking_view;
  lbs_bvn_cause_e cause_view[2];
  word_t sig_view[2];

  // A CIOQ bank is ready by the same rule as at the schedule table, taken from this block's own
  // configuration so that a write that changes it shows from the cycle after its access
  logic cioq_view;
  logic [1:0] cioq_len_ok;

  assign cioq_view = ctrl.cioq_en && cioq_on;

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      cioq_len_ok[b] = ((32'(ctrl.tbl[b].bvn_len) & NodeMask) == 0) &&
          (32'(ctrl.tbl[b].bvn_len) >= CioqMinFrame) &&
          (32'(ctrl.tbl[b].bvn_len) <= LBS_BVN_MAX_FRAME);
      bank_hold[b] = hold_q[b] != 0;
      checking_view[b] = 1'b0;
      cause_view[b] = LBS_BVN_OK;
      sig_view[b] = '0;
      case (ctrl.tbl[b].mode)
        LBS_TBL_FRAME: bank_ready[b] = ctrl.tbl[b].ready;
        LBS_TBL_BVN: begin
          bank_ready[b] = tbl_ready[b] && !bank_hold[b];
          checking_view[b] = bank_hold[b] ? check_started_q[b] : tbl_checking[b];
          if (!bank_hold[b]) cause_view[b] = tbl_cause[b];
          if (bank_ready[b]) sig_view[b] = word_t'(tbl_sig[b]);
        end
        LBS_TBL_CIOQ: bank_ready[b] = ctrl.tbl[b].ready && cioq_view && cioq_len_ok[b];
        default: bank_ready[b] = 1'b0;
      endcase
    end
  end

  // Peer state as one bit per peer
  word_t peer_up;
  word_t peer_joining;
  word_t peer_down;

  always_comb begin
    peer_up = '0;
    peer_joining = '0;
    peer_down = '0;
    for (int unsigned p = 0; p < CFG.nodes; p++) begin
      peer_up[p] = peer_state[p] == LBS_PEER_UP;
      peer_joining[p] = peer_state[p] == LBS_PEER_JOINING;
      peer_down[p] = peer_state[p] == LBS_PEER_DOWN;
    end
  end

  // Current value of the addressed register, as read and as the base of a partial write
  always_comb begin
    reg_value = '0;
    case (addr_q)
      LBS_REG_ID: reg_value = LBS_RST_ID;
      LBS_REG_BUILD: begin
        reg_value = field(LBS_BUILD_NODES_LSB, LBS_BUILD_NODES_W, CFG.nodes) |
            field(LBS_BUILD_CLASSES_LSB, LBS_BUILD_CLASSES_W, CFG.classes) |
            field(LBS_BUILD_SECDED_LSB, LBS_BUILD_SECDED_W, word_t'(CFG.secded)) |
            field(LBS_BUILD_PACKING_LSB, LBS_BUILD_PACKING_W, word_t'(CFG.packing)) |
            field(LBS_BUILD_BVN_ENTRIES_LSB, LBS_BUILD_BVN_ENTRIES_W, CFG.bvn_entries);
      end
      LBS_REG_BUILD_VOQ:
      reg_value = field(LBS_BUILD_VOQ_CELLS_LSB, LBS_BUILD_VOQ_CELLS_W, CFG.voq_cells);
      LBS_REG_BUILD_FRAME:
      reg_value = field(LBS_BUILD_FRAME_SLOTS_LSB, LBS_BUILD_FRAME_SLOTS_W, CFG.max_frame);
      LBS_REG_BUILD_EGRESS:
      reg_value = field(LBS_BUILD_EGRESS_CHUNKS_LSB, LBS_BUILD_EGRESS_CHUNKS_W, CFG.egress_chunks);
      LBS_REG_CTRL: begin
        reg_value = field(LBS_CTRL_ENABLE_LSB, LBS_CTRL_ENABLE_W, word_t'(ctrl.enable)) |
            field(LBS_CTRL_MASTER_LSB, LBS_CTRL_MASTER_W, word_t'(ctrl.master_start));
      end
      LBS_REG_NODE_ID:
      reg_value = field(LBS_NODE_ID_ID_LSB, LBS_NODE_ID_ID_W, word_t'(ctrl.node_id));
      LBS_REG_LAMBDA:
      reg_value = field(LBS_LAMBDA_SLOTS_LSB, LBS_LAMBDA_SLOTS_W, word_t'(ctrl.lambda));
      LBS_REG_COLD_FRAME: begin
        reg_value = field(LBS_COLD_FRAME_LEN_LSB, LBS_COLD_FRAME_LEN_W, word_t'(ctrl.cold_frame_len)
            ) | field(LBS_COLD_FRAME_EPOCH_LSB, LBS_COLD_FRAME_EPOCH_W, word_t'(ctrl.cold_epoch));
      end
      LBS_REG_SWITCH_FRAME: reg_value = switch_frame_q;
      LBS_REG_SWITCH_CFG: begin
        reg_value = field(LBS_SWITCH_CFG_LEN_LSB, LBS_SWITCH_CFG_LEN_W, word_t'(switch_len_q)) |
            field(LBS_SWITCH_CFG_EPOCH_LSB, LBS_SWITCH_CFG_EPOCH_W, word_t'(switch_epoch_q)) | field
            (LBS_SWITCH_CFG_ARMED_LSB, LBS_SWITCH_CFG_ARMED_W, word_t'(slot_time.switch_armed));
      end
      LBS_REG_TABLE0_CFG, LBS_REG_TABLE1_CFG: begin
        reg_value = field(
          LBS_TABLE0_CFG_EPOCH_LSB, LBS_TABLE0_CFG_EPOCH_W, word_t'(ctrl.tbl[config_sel].epoch)
        ) | field(
          LBS_TABLE0_CFG_READY_LSB, LBS_TABLE0_CFG_READY_W, word_t'(ctrl.tbl[config_sel].ready)
        ) | field(
          LBS_TABLE0_CFG_MODE_LSB, LBS_TABLE0_CFG_MODE_W, word_t'(ctrl.tbl[config_sel].mode)
        ) | field(
          LBS_TABLE0_CFG_ENTRIES_LSB,
          LBS_TABLE0_CFG_ENTRIES_W,
          word_t'(ctrl.tbl[config_sel].entries)
        );
      end
      LBS_REG_TABLE0_BVN, LBS_REG_TABLE1_BVN: begin
        reg_value = field(LBS_TABLE0_BVN_FRAME_LSB, LBS_TABLE0_BVN_FRAME_W,
                          word_t'(ctrl.tbl[config_sel].bvn_len));
      end
      LBS_REG_TABLE0_EXCL, LBS_REG_TABLE1_EXCL: reg_value = word_t'(ctrl.tbl[config_sel].excluded);
      LBS_REG_TABLE0_SIG: reg_value = sig_view[0];
      LBS_REG_TABLE1_SIG: reg_value = sig_view[1];
      LBS_REG_TABLE_CAUSE: begin
        reg_value =
            field(LBS_TABLE_CAUSE_CAUSE0_LSB, LBS_TABLE_CAUSE_CAUSE0_W, word_t'(cause_view[0])) |
            field(LBS_TABLE_CAUSE_CAUSE1_LSB, LBS_TABLE_CAUSE_CAUSE1_W, word_t'(cause_view[1]));
      end
      LBS_REG_TABLE_STATUS: begin
        reg_value = field(
          LBS_TABLE_STATUS_ACTIVE_LSB, LBS_TABLE_STATUS_ACTIVE_W, word_t'(active_table)
        ) | field(
          LBS_TABLE_STATUS_ACTIVE_VALID_LSB, LBS_TABLE_STATUS_ACTIVE_VALID_W, word_t'(active_valid)
        ) | field(
          LBS_TABLE_STATUS_MODE_LSB,
          LBS_TABLE_STATUS_MODE_W,
          active_valid ? word_t'(ctrl.tbl[active_table].mode) : '0
        ) | field(
          LBS_TABLE_STATUS_READY_LSB, LBS_TABLE_STATUS_READY_W, word_t'(bank_ready)
        ) | field(
          LBS_TABLE_STATUS_CHECKING_LSB, LBS_TABLE_STATUS_CHECKING_W, word_t'(checking_view)
        ) | field(
          LBS_TABLE_STATUS_EPOCH_LSB, LBS_TABLE_STATUS_EPOCH_W, word_t'(slot_time.epoch)
        ) | field(
          LBS_TABLE_STATUS_FRAME_LEN_LSB, LBS_TABLE_STATUS_FRAME_LEN_W, word_t'(slot_time.frame_len)
        );
      end
      LBS_REG_THRESH0, LBS_REG_THRESH1, LBS_REG_THRESH2, LBS_REG_THRESH3, LBS_REG_THRESH4,
      LBS_REG_THRESH5, LBS_REG_THRESH6, LBS_REG_THRESH7:
      reg_value = word_t'(ctrl.class_thresh[3'((addr_q-LBS_REG_THRESH0)>>2)]);
      LBS_REG_RESERVE: reg_value = word_t'(ctrl.reserve_cells);
      LBS_REG_FLUSH_TIMEOUT: reg_value = word_t'(ctrl.flush_timeout);
      LBS_REG_MAX_PKT: reg_value = word_t'(ctrl.max_pkt_bytes);
      LBS_REG_CLASS_STRICT: reg_value = word_t'(ctrl.class_strict);
      LBS_REG_QUANTUM_LO:
      reg_value = {
        ctrl.class_quantum[3], ctrl.class_quantum[2], ctrl.class_quantum[1], ctrl.class_quantum[0]
      };
      LBS_REG_QUANTUM_HI:
      reg_value = {
        ctrl.class_quantum[7], ctrl.class_quantum[6], ctrl.class_quantum[5], ctrl.class_quantum[4]
      };
      LBS_REG_IRQ_STATUS: reg_value = word_t'(irq_status_q);
      LBS_REG_IRQ_ENABLE: reg_value = word_t'(irq_enable_q);
      LBS_REG_NODE_STATUS: begin
        reg_value = field(
          LBS_NODE_STATUS_STATE_LSB, LBS_NODE_STATUS_STATE_W, word_t'(slot_time.node_state)
        ) | field(
          LBS_NODE_STATUS_LOCKED_LSB, LBS_NODE_STATUS_LOCKED_W, word_t'(slot_time.locked)
        ) | field(
          LBS_NODE_STATUS_TX_ENABLE_LSB, LBS_NODE_STATUS_TX_ENABLE_W, word_t'(slot_time.tx_enable)
        ) | field(
          LBS_NODE_STATUS_INPUT_ENABLE_LSB,
          LBS_NODE_STATUS_INPUT_ENABLE_W,
          word_t'(slot_time.input_enable)
        ) | field(
          LBS_NODE_STATUS_INIT_DONE_LSB, LBS_NODE_STATUS_INIT_DONE_W, word_t'(init_done)
        );
      end
      LBS_REG_SLOT_LO: reg_value = slot_time.slot[31:0];
      LBS_REG_SLOT_HI: reg_value = word_t'(slot_high_q);
      LBS_REG_FRAME: reg_value = word_t'(slot_time.frame);
      LBS_REG_POS_EPOCH: begin
        reg_value = field(LBS_POS_EPOCH_POS_LSB, LBS_POS_EPOCH_POS_W, word_t'(slot_time.pos)) |
            field(LBS_POS_EPOCH_EPOCH_LSB, LBS_POS_EPOCH_EPOCH_W, word_t'(slot_time.epoch)) |
            field(LBS_POS_EPOCH_PREV_EPOCH_LSB, LBS_POS_EPOCH_PREV_EPOCH_W,
                  word_t'(slot_time.prev_epoch));
      end
      LBS_REG_PEER_UP: reg_value = peer_up;
      LBS_REG_PEER_JOINING: reg_value = peer_joining;
      LBS_REG_PEER_DOWN: reg_value = peer_down;
      LBS_REG_FENCE_VEC: reg_value = word_t'(fence_vec) & field(0, CFG.nodes, '1);
      LBS_REG_VOQ_FREE: reg_value = word_t'(voq_free);
      LBS_REG_EGRESS_FREE: reg_value = word_t'(egress_free);
      LBS_REG_CIOQ_CTRL:
      reg_value = field(LBS_CIOQ_CTRL_EN_LSB, LBS_CIOQ_CTRL_EN_W, word_t'(ctrl.cioq_en));
      LBS_REG_CIOQ_STATUS: begin
        reg_value = field(LBS_CIOQ_STATUS_ACTIVE_LSB, LBS_CIOQ_STATUS_ACTIVE_W, word_t'(cioq_view))
            | field(LBS_CIOQ_STATUS_VOTER_LSB, LBS_CIOQ_STATUS_VOTER_W, word_t'(cioq_voter)) |
            field(LBS_CIOQ_STATUS_HOLDING_LSB, LBS_CIOQ_STATUS_HOLDING_W, word_t'(cioq_holding)) |
            field(LBS_CIOQ_STATUS_LONG_CELLS_LSB, LBS_CIOQ_STATUS_LONG_CELLS_W,
                  word_t'(long_cells));
      end
      default: reg_value = '0;
    endcase
  end

  assign read_word = counter_hit ? counter_value : reg_value;

  // Response, read data and the high slot word
  always_ff @(posedge clk or negedge preset_n) begin
    if (!preset_n) begin
      ready_q     <= 1'b0;
      error_q     <= 1'b0;
      refused_q   <= 1'b0;
      prdata_q    <= '0;
      slot_high_q <= '0;
    end else begin
      ready_q <= sample;
      if (sample) begin
        error_q   <= !mapped || refused;
        refused_q <= refused;
        prdata_q  <= mapped && !write_q ? read_word : '0;
        if (!write_q && addr_q == LBS_REG_SLOT_LO) begin
          slot_high_q <= slot_time.slot[47:32];
        end
      end
    end
  end

  assign prdata = prdata_q;

  // ---------------------------------------------------------------------------------------------
  // Counters and causes
  // ---------------------------------------------------------------------------------------------

  lbs_csr_counters #(
      .pack_ev_t  (pack_ev_t),
      .voq_ev_t   (voq_ev_t),
      .sched_ev_t (sched_ev_t),
      .tx_ev_t    (tx_ev_t),
      .rx_ev_t    (rx_ev_t),
      .mid_ev_t   (mid_ev_t),
      .timer_ev_t (timer_ev_t),
      .reasm_ev_t (reasm_ev_t),
      .egress_ev_t(egress_ev_t),
      .cioq_ev_t  (cioq_ev_t)
  ) u_counters (
      .clk          (clk),
      .rst_n        (preset_n),
      .pack_ev      (pack_ev),
      .voq_ev       (voq_ev),
      .sched_ev     (sched_ev),
      .tx_ev        (tx_ev),
      .rx_ev        (rx_ev),
      .mid_ev       (mid_ev),
      .timer_ev     (timer_ev),
      .reasm_ev     (reasm_ev),
      .egress_ev    (egress_ev),
      .cioq_ev      (cioq_ev),
      .cioq_empty   (cioq_empty),
      .write_refused(access && refused_q),
      .clear        (counter_clear),
      .read_index   (counter_index),
      .read_value   (counter_value),
      .cause        (cause)
  );

  logic unused_inputs;
  assign unused_inputs = ^{pprot, slot_time};

`ifndef SYNTHESIS
  // APB: address, direction and data hold from setup to the end of the access
  assert property (@(posedge clk) disable iff (!preset_n)
      psel && !(penable && pready) |=> psel && $stable(
      paddr
  ) && $stable(
      pwrite
  ))
  else $error("APB request changed or withdrawn before it completed");

  assert property (@(posedge clk) disable iff (!preset_n) penable |-> psel)
  else $error("APB penable without psel");

  assert property (@(posedge clk) disable iff (!preset_n) psel && !penable |=> penable)
  else $error("APB setup phase not followed by the access phase");

  assert property (@(posedge clk) disable iff (!preset_n) psel && !penable |=> !pready)
  else $error("pready high in the first access cycle");

  assert property (@(posedge clk) disable iff (!preset_n) pready |-> psel && penable)
  else $error("pready high outside an access");

  assert property (@(posedge clk) disable iff (!preset_n) iso |-> !pready)
  else $error("pready high while isolated");

  assert property (@(posedge clk) disable iff (!preset_n) !$isunknown({pready, pslverr, irq}))
  else $error("APB response or irq unknown");

  assert property (@(posedge clk) disable iff (!preset_n) $countones(
      {ctrl.voq_flush, |ctrl.fence_set, |ctrl.fence_clear, tbl_wr_valid}
  ) <= 1)
  else $error("two commands from one access");

  assert property (@(posedge clk) disable iff (!preset_n) (ctrl.tbl_check & ~ctrl.tbl_clear) == '0)
  else $error("table check started without clearing the table");

  assert property (@(posedge clk) disable iff (!preset_n) $countones(ctrl.tbl_clear) <= 1)
  else $error("one access cleared both tables");

  assert property (@(posedge clk) disable iff (!preset_n) tbl_wr_valid |-> ctrl.tbl_clear[tbl_wr.table_sel])
  else $error("table word written without clearing its table");

  assert property (@(posedge clk) disable iff (!preset_n) ctrl.switch_armed && !$past(
      ctrl.switch_armed
  ) |-> (32'(ctrl.switch_len) <= CFG.max_frame) || $past(
      long_ok, 2
  ))
  else $error("long frame armed without a checked BvN table or a ready CIOQ bank");

  assert property (@(posedge clk) disable iff (!preset_n) access && refused_q |-> pslverr)
  else $error("refused write answered without PSLVERR");

  assert property (@(posedge clk) disable iff (!preset_n) write_ok |-> !refused_q && mapped)
  else $error("write taken that the wait cycle refused");
`endif

endmodule
