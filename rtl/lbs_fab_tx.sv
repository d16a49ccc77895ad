// Transmit side of the fabric port. Launched cells get their per-flow counts in match order and
// wait as pointers in a launch table indexed by match slot; each is read from the cell buffer
// four slots before its launch slot, given its header and CRC, and sent in the even cycle. The
// odd cycle carries the intermediate store's cell, and a status cell fills either cycle when
// there is nothing else toward a peer that is not down. In-service status cells are built two
// slots ahead; syncing ones are built a cycle ahead, so that they follow a relock closely. In CIOQ
// mode every even-cycle cell carries the scheduler's request block in payload bytes 229 to 239.
module lbs_fab_tx
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter type ctrl_t = lbs_ctrl_t,
    parameter type time_t = lbs_time_t,
    parameter type hdr_t = lbs_hdr_t,
    parameter type status_t = lbs_status_t,
    parameter type launch_t = lbs_launch_t,
    parameter type cbuf_req_t = lbs_cbuf_req_t,
    parameter type cbuf_rsp_t = lbs_cbuf_rsp_t,
    parameter type mid_rd_t = lbs_mid_rd_t,
    parameter type bvn_sig_t = lbs_bvn_sig_t,
    parameter type cioq_tx_t = lbs_cioq_tx_t,
    parameter type ev_t = lbs_tx_ev_t
) (
    input logic clk,
    input logic rst_n,

    // Only the node id and the fabric latency of ctrl are used
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t           ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input time_t           slot_time,
    input lbs_peer_state_e peer_state[LBS_MAX_NODES],

    // Signature of the BvN table in force, for status cells
    input bvn_sig_t bvn_sig,

    // Request block of the first-stage cell of slot cioq_block.slot (this slot plus 3 in the odd
    // cycle, plus 2 in the even cycle), and the CIOQ bit in effect for status cells
    input cioq_tx_t cioq_block,
    input logic     cioq_on,

    input logic    launch_valid,
    input launch_t launch,

    output logic      cbuf_req_valid,
    output cbuf_req_t cbuf_req,
    input  logic      cbuf_rsp_valid,
    input  cbuf_rsp_t cbuf_rsp,

    input logic    mid_rd_valid,
    input mid_rd_t mid_rd,

    input  logic                                       flush_skip_valid,
    input  logic [     LBS_NODE_W-1:0]                 flush_skip_dst,
    input  logic [LBS_MAX_CLASSES-1:0][ LBS_SEQ_W-1:0] flush_skip_cells,
    input  logic [LBS_MAX_CLASSES-1:0][LBS_ENDS_W-1:0] flush_skip_ends,
    output logic                                       flush_skip_ready,
    input  logic                                       trunc_skip_valid,
    // Class bits past the configured classes are zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [    LBS_QUEUE_W-1:0]                 trunc_skip_queue,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [      LBS_SEQ_W-1:0]                 trunc_skip_cells,
    input  logic [     LBS_ENDS_W-1:0]                 trunc_skip_ends,
    output logic                                       trunc_skip_ready,

    output logic [LBS_CELL_W-1:0] fab_tx_data,
    output logic                  fab_tx_valid,
    output logic                  fab_tx_sos,

    output logic init_done,
    output ev_t  ev
);

  localparam int unsigned N = CFG.nodes;
  localparam int unsigned NODE_BITS = node_bits(CFG);
  localparam int unsigned PAIR_BITS = NODE_BITS - 1;
  localparam int unsigned CLASS_BITS = class_bits(CFG);
  localparam int unsigned ENTRIES = 2 * N;
  localparam int unsigned IDX_W = NODE_BITS + 1;
  localparam int unsigned STATUS_W = $bits(status_t);
  localparam int unsigned READ_AHEAD = 4;
  localparam int unsigned STEP_W = NODE_BITS + 1;

  typedef logic [LBS_MSLOT_W-1:0] mslot_t;

  typedef struct packed {
    logic [LBS_SEQ_W-1:0]  seq;
    logic [LBS_ENDS_W-1:0] ends;
  } count_t;

  typedef struct packed {
    logic             read;
    logic [IDX_W-1:0] idx;
    mslot_t           mslot;
    mslot_t           slot;
  } meta_t;

  logic [    NODE_BITS-1:0] node;
  logic                     in_service;
  logic [            N-1:0] peer_up;
  logic [            N-1:0] peer_down;
  logic [LBS_MAX_NODES-1:0] report_vec;

  always_comb begin
    node       = ctrl.node_id[NODE_BITS-1:0];
    in_service = slot_time.node_state == LBS_NODE_IN_SERVICE;
    report_vec = '0;
    for (int p = 0; p < N; p++) begin
      peer_up[p]    = peer_state[p] == LBS_PEER_UP;
      peer_down[p]  = peer_state[p] == LBS_PEER_DOWN;
      report_vec[p] = peer_down[p];
    end
  end

  // Two fence entries per header, the pair chosen by the round number, so every peer hears
  // the whole vector within N/2 rounds
  function automatic logic [5:0] fence_report(logic [PAIR_BITS-1:0] pair,
                                              logic [LBS_MAX_NODES-1:0] vec);
    return {vec[{pair, 1'b1}], vec[{pair, 1'b0}], 4'(pair)};
  endfunction

  // -----------------------------------------------------------------------------------------
  // Sequence numbers and end counts
  // -----------------------------------------------------------------------------------------

  logic               count_valid;
  logic   [IDX_W-1:0] count_idx;
  count_t             count;

  lbs_fab_tx_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .launch_valid    (launch_valid),
      .launch_flow     ({launch.dst[NODE_BITS-1:0], launch.cls[CLASS_BITS-1:0]}),
      .launch_idx      (launch.mslot[IDX_W-1:0]),
      .launch_nends    (launch.nends),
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
      .count_valid     (count_valid),
      .count_idx       (count_idx),
      .count           (count),
      .init_done       (init_done)
  );

  // -----------------------------------------------------------------------------------------
  // Launch table, one entry per match slot modulo 2N
  // -----------------------------------------------------------------------------------------

  logic   [    ENTRIES-1:0] entry_valid_q;
  mslot_t                   entry_mslot_q [ENTRIES];
  logic   [LBS_EPOCH_W-1:0] entry_epoch_q [ENTRIES];
  logic   [ LBS_NODE_W-1:0] entry_dst_q   [ENTRIES];
  logic   [LBS_CLASS_W-1:0] entry_cls_q   [ENTRIES];
  logic   [  LBS_PTR_W-1:0] entry_ptr_q   [ENTRIES];
  count_t                   entry_count_q [ENTRIES];

  // Request for launch slot s: looked up in the odd cycle of slot s - 5 and presented from
  // registers in the even cycle of slot s - 4
  mslot_t                   req_slot;
  logic   [  NODE_BITS-1:0] req_delta;
  mslot_t                   req_mslot;
  logic   [      IDX_W-1:0] req_idx;
  logic   [      IDX_W-1:0] sweep_q;
  logic   [      IDX_W-1:0] visit_idx;
  logic                     launch_hit;
  mslot_t                   visit_mslot;
  logic   [  LBS_PTR_W-1:0] visit_ptr;
  logic                     req_fire;
  logic                     req_read;
  logic   [  NODE_BITS-1:0] req_peer;
  mslot_t                   req_slot_q;
  mslot_t                   req_mslot_q;
  logic   [      IDX_W-1:0] req_idx_q;
  logic   [  NODE_BITS-1:0] req_peer_q;
  logic   [      IDX_W-1:0] req_visit_q;

  always_comb begin
    req_slot = slot_time.slot[LBS_MSLOT_W-1:0] + mslot_t'(READ_AHEAD + 1);
    req_delta = NODE_BITS'(2 * req_slot) - NODE_BITS'(LBS_L_SLOTS) + node;
    req_mslot = req_slot - mslot_t'(LBS_L_SLOTS) - mslot_t'(req_delta);
    req_idx = req_mslot[IDX_W-1:0];
    req_peer = node + req_slot[NODE_BITS-1:0];

    // Outside the input role the table is swept instead, one entry a slot
    visit_idx = slot_time.input_enable ? req_idx_q : sweep_q;

    // The earliest launch arrives in the cycle of its lookup, so it is taken from the port
    launch_hit = launch_valid && init_done && (launch.mslot[IDX_W-1:0] == visit_idx);
    visit_mslot = launch_hit ? launch.mslot[LBS_MSLOT_W-1:0] : entry_mslot_q[visit_idx];
    visit_ptr = launch_hit ? launch.ptr : entry_ptr_q[visit_idx];
    req_fire = slot_time.odd && init_done && (entry_valid_q[visit_idx] || launch_hit);
    req_read = req_fire && slot_time.input_enable && (visit_mslot == req_mslot_q) &&
        peer_up[req_peer_q];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q  <= '0;
      sweep_q        <= '0;
      req_slot_q     <= '0;
      req_mslot_q    <= '0;
      req_idx_q      <= '0;
      req_peer_q     <= '0;
      req_visit_q    <= '0;
      cbuf_req_valid <= 1'b0;
      cbuf_req       <= '0;
    end else begin
      if (!slot_time.odd) begin
        req_slot_q  <= req_slot;
        req_mslot_q <= req_mslot;
        req_idx_q   <= req_idx;
        req_peer_q  <= req_peer;
      end
      if (slot_time.odd && !slot_time.input_enable) sweep_q <= sweep_q + 1'b1;
      if (req_fire) entry_valid_q[visit_idx] <= 1'b0;
      if (launch_valid && init_done && !(launch_hit && req_fire)) begin
        entry_valid_q[launch.mslot[IDX_W-1:0]] <= 1'b1;
      end
      cbuf_req_valid <= req_fire;
      cbuf_req       <= '0;
      cbuf_req.read  <= req_read;
      cbuf_req.free  <= 1'b1;
      cbuf_req.ptr   <= visit_ptr;
      req_visit_q    <= visit_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (launch_valid) begin
      entry_mslot_q[launch.mslot[IDX_W-1:0]] <= launch.mslot[LBS_MSLOT_W-1:0];
      entry_epoch_q[launch.mslot[IDX_W-1:0]] <= launch.epoch;
      entry_dst_q[launch.mslot[IDX_W-1:0]]   <= launch.dst;
      entry_cls_q[launch.mslot[IDX_W-1:0]]   <= launch.cls;
      entry_ptr_q[launch.mslot[IDX_W-1:0]]   <= launch.ptr;
    end
    if (count_valid) entry_count_q[count_idx] <= count;
  end

  // Request metadata until the response, three cycles
  meta_t meta_q  [LBS_CBUF_RD_LAT];
  meta_t meta_in;

  always_comb begin
    meta_in.read  = cbuf_req_valid && cbuf_req.read;
    meta_in.idx   = req_visit_q;
    meta_in.mslot = req_mslot_q;
    meta_in.slot  = req_slot_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < LBS_CBUF_RD_LAT; k++) meta_q[k] <= '0;
    end else begin
      meta_q[0] <= meta_in;
      for (int k = 1; k < LBS_CBUF_RD_LAT; k++) meta_q[k] <= meta_q[k-1];
    end
  end

  localparam int unsigned BlockW = $bits(lbs_cioq_block_t);
  localparam int unsigned BlockLsb = LBS_HDR_W + 8 * LBS_CIOQ_PAYLOAD_BYTES;

  // -----------------------------------------------------------------------------------------
  // Data cell build, odd cycle of slot s - 3
  // -----------------------------------------------------------------------------------------

  meta_t                  rsp_meta;
  hdr_t                   data_hdr;
  logic                   data_ok;
  logic                   ded_drop;
  logic  [LBS_CELL_W-1:0] data_word_q;
  logic                   data_word_valid_q;
  logic  [LBS_CELL_W-1:0] data_hold_q;
  logic                   data_hold_valid_q;
  logic  [          31:0] data_crc_q;
  logic                   data_block_due;
  logic                   data_block_on;
  logic  [LBS_CELL_W-1:0] data_word;

  always_comb begin
    rsp_meta = meta_q[LBS_CBUF_RD_LAT-1];

    data_hdr = '0;
    data_hdr.is_data = 1'b1;
    data_hdr.src = LBS_NODE_W'(node);
    data_hdr.dst = entry_dst_q[rsp_meta.idx];
    data_hdr.cls = entry_cls_q[rsp_meta.idx];
    data_hdr.epoch = entry_epoch_q[rsp_meta.idx];
    data_hdr.mslot = rsp_meta.mslot;
    data_hdr.seq = entry_count_q[rsp_meta.idx].seq;
    data_hdr.ends = entry_count_q[rsp_meta.idx].ends;
    {data_hdr.fence_bits, data_hdr.fence_pair} =
        fence_report(rsp_meta.slot[NODE_BITS+:PAIR_BITS], report_vec);
    data_hdr.valid_bytes = cbuf_rsp.desc.valid_bytes;
    data_hdr.starts_pkt = cbuf_rsp.desc.starts_pkt;
    data_hdr.aborted = cbuf_rsp.desc.aborted;
    data_hdr.end_off = cbuf_rsp.desc.end_off;
    data_hdr.crc = '0;

    data_ok = rsp_meta.read && cbuf_rsp_valid && !cbuf_rsp.ded;
    ded_drop = rsp_meta.read && cbuf_rsp_valid && cbuf_rsp.ded;

    // A cell longer than 229 bytes keeps its bytes, and the assertion below reports it
    data_block_due = cioq_block.valid && (cioq_block.slot[LBS_MSLOT_W-1:0] == rsp_meta.slot);
    data_block_on = data_block_due &&
        (cbuf_rsp.desc.valid_bytes <= LBS_BYTE_IDX_W'(LBS_CIOQ_PAYLOAD_BYTES));
    data_word = {cbuf_rsp.payload, data_hdr};
    if (data_block_on) data_word[BlockLsb+:BlockW] = cioq_block.block;
  end

  // -----------------------------------------------------------------------------------------
  // Status cell build, even cycle of slot s - 2
  // -----------------------------------------------------------------------------------------

  // The look-ahead time is read only for the fields a status cell carries
  /* verilator lint_off UNUSEDSIGNAL */
  time_t                    ahead;
  logic                     ahead_skipped;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     ahead_allow;
  logic    [ NODE_BITS-1:0] ahead_peer;
  status_t                  status;
  hdr_t                     status_hdr;
  logic    [LBS_CELL_W-1:0] status_word_q;
  logic    [LBS_CELL_W-1:0] status_hold_q;
  logic    [          31:0] status_crc_q;

  lbs_slot_timer_step #(
      .CFG   (CFG),
      .time_t(time_t)
  ) u_ahead (
      .cur         (slot_time),
      .step        (STEP_W'(2)),
      .switch_allow(ahead_allow),
      .next        (ahead),
      .skipped     (ahead_skipped)
  );

  logic [LBS_SPAN_W-1:0] min_epoch_len_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) min_epoch_len_q <= '0;
    else min_epoch_len_q <= LBS_SPAN_W'(offset_h(CFG, ctrl.lambda)) + LBS_SPAN_W'(N);
  end

  assign ahead_allow = slot_time.epoch_span >= min_epoch_len_q;

  // Timing fields describe the cell's own slot, and are zero unless in service
  always_comb begin
    ahead_peer = node + ahead.slot[NODE_BITS-1:0];
    status = '0;
    status.fence_vec = report_vec;
    status.reset_flag = slot_time.reset_flag;
    status.node_state = slot_time.node_state;
    if (in_service) begin
      status.rejoin_frame = slot_time.rejoin_frame;
      status.rejoin_valid = slot_time.rejoin_valid && (ahead.frame != slot_time.rejoin_frame);
      status.epoch_slot   = ahead.epoch_slot;
      status.prev_epoch   = ahead.prev_epoch;
      status.switch_len   = ahead.switch_len;
      status.switch_epoch = ahead.switch_epoch;
      status.switch_frame = ahead.switch_frame;
      status.switch_armed = ahead.switch_armed;
      status.epoch        = ahead.epoch;
      status.frame_len    = ahead.frame_len;
      status.pos          = ahead.pos;
      status.frame        = ahead.frame;
      status.slot         = ahead.slot;
      status.bvn_valid    = bvn_sig.valid && (bvn_sig.epoch == ahead.epoch);
      status.bvn_sig      = bvn_sig.sig;
      status.cioq_on      = cioq_on;
    end

    status_hdr = '0;
    status_hdr.src = LBS_NODE_W'(node);
    status_hdr.dst = LBS_NODE_W'(ahead_peer);
    status_hdr.epoch = in_service ? ahead.epoch : '0;
    status_hdr.mslot = ahead.slot[LBS_MSLOT_W-1:0];
    status_hdr.end_off = {LBS_MAX_ENDS{LBS_NO_END}};
    {status_hdr.fence_bits, status_hdr.fence_pair} =
        fence_report(ahead.slot[NODE_BITS+:PAIR_BITS], report_vec);
  end

  // Status blocks. The CRC unit sees the word with its block, for the even cycle. The odd cycle
  // sends the same cell without it, and its CRC is corrected by the CRC of the block alone at
  // its place in a zero word, less that of the zero word. Both fold to short XOR trees.
  logic                  status_block_on;
  logic [LBS_CELL_W-1:0] status_word;
  logic [    BlockW-1:0] status_block_bits_q;
  logic [    BlockW-1:0] status_hold_bits_q;
  logic [LBS_CELL_W-1:0] block_word;
  logic [          31:0] block_crc;
  logic [          31:0] zero_crc;
  logic [          31:0] block_delta_q;
  logic                  unused_block_valid;
  logic                  unused_zero_valid;

  always_comb begin
    status_block_on = in_service && cioq_block.valid && (cioq_block.slot == ahead.slot);
    status_word = {(LBS_PAYLOAD_W - STATUS_W)'(0), status, status_hdr};
    if (status_block_on) status_word[BlockLsb+:BlockW] = cioq_block.block;
    block_word = '0;
    block_word[BlockLsb+:BlockW] = status_block_bits_q;
  end

  lbs_crc32 #(
      .DATA_W(LBS_CELL_W),
      .STAGES(1)
  ) u_block_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .data     (block_word),
      .out_valid(unused_block_valid),
      .crc      (block_crc)
  );

  lbs_crc32 #(
      .DATA_W(LBS_CELL_W),
      .STAGES(1)
  ) u_zero_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .data     ('0),
      .out_valid(unused_zero_valid),
      .crc      (zero_crc)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_block_bits_q <= '0;
      status_hold_bits_q  <= '0;
      block_delta_q       <= '0;
    end else if (!slot_time.odd) begin
      status_block_bits_q <= status_block_on ? cioq_block.block : '0;
      status_hold_bits_q  <= status_block_bits_q;
      block_delta_q       <= block_crc ^ zero_crc;
    end
  end

  // -----------------------------------------------------------------------------------------
  // CRC, data words in even cycles and status words in odd cycles
  // -----------------------------------------------------------------------------------------

  logic [LBS_CELL_W-1:0] crc_in;
  logic [          31:0] crc_out;
  logic                  crc_out_valid;

  logic                  status_word_valid_q;
  logic                  crc_in_valid;

  assign crc_in       = slot_time.odd ? status_word_q : data_word_q;
  assign crc_in_valid = slot_time.odd ? status_word_valid_q : data_word_valid_q;

  lbs_crc32 #(
      .DATA_W(LBS_CELL_W),
      .STAGES(2)
  ) u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (crc_in_valid),
      .data     (crc_in),
      .out_valid(crc_out_valid),
      .crc      (crc_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_word_valid_q   <= 1'b0;
      data_hold_valid_q   <= 1'b0;
      status_word_valid_q <= 1'b0;
    end else if (slot_time.odd) begin
      data_word_valid_q <= data_ok;
      data_hold_valid_q <= data_word_valid_q;
    end else begin
      status_word_valid_q <= 1'b1;
    end
  end

  // Words are held in flops with no reset; their valid flags above are reset
  always_ff @(posedge clk) begin
    if (slot_time.odd) begin
      data_word_q  <= data_word;
      data_hold_q  <= data_word_q;
      status_crc_q <= crc_out;
    end else begin
      status_word_q <= status_word;
      status_hold_q <= status_word_q;
      data_crc_q    <= crc_out;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Syncing status cell, built in the cycle before the port register from the slot it goes in.
  // Only its fence report and reset flag vary, so its CRC is a short XOR tree after folding.
  // -----------------------------------------------------------------------------------------

  typedef struct packed {
    logic [NODE_BITS-1:0]     peer;
    mslot_t                   slot;
    logic                     reset_flag;
    logic [LBS_MAX_NODES-1:0] fence_vec;
  } sync_t;

  function automatic logic [LBS_CELL_W-1:0] sync_word(sync_t fields, logic [NODE_BITS-1:0] src);
    status_t sync_status;
    hdr_t    sync_hdr;
    sync_status = '0;
    sync_status.node_state = LBS_NODE_SYNCING;
    sync_status.reset_flag = fields.reset_flag;
    sync_status.fence_vec = fields.fence_vec;
    sync_hdr = '0;
    sync_hdr.src = LBS_NODE_W'(src);
    sync_hdr.dst = LBS_NODE_W'(fields.peer);
    sync_hdr.mslot = fields.slot;
    sync_hdr.end_off = {LBS_MAX_ENDS{LBS_NO_END}};
    {sync_hdr.fence_bits, sync_hdr.fence_pair} =
        fence_report(fields.slot[NODE_BITS+:PAIR_BITS], fields.fence_vec);
    return {(LBS_PAYLOAD_W - STATUS_W)'(0), sync_status, sync_hdr};
  endfunction

  sync_t                  sync_next;
  sync_t                  sync_q;
  logic                   sync_hold_q;
  logic                   sync_crc_valid;
  logic  [          31:0] sync_crc;
  logic  [LBS_CELL_W-1:0] sync_next_word;

  always_comb begin
    sync_next.slot       = slot_time.slot[LBS_MSLOT_W-1:0] + 1'b1;
    sync_next.peer       = node + sync_next.slot[NODE_BITS-1:0];
    sync_next.reset_flag = slot_time.reset_flag;
    sync_next.fence_vec  = report_vec;
    sync_next_word       = sync_word(sync_next, node);
  end

  lbs_crc32 #(
      .DATA_W(LBS_CELL_W),
      .STAGES(1)
  ) u_sync_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b1),
      .data     (sync_next_word),
      .out_valid(sync_crc_valid),
      .crc      (sync_crc)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q      <= '0;
      sync_hold_q <= 1'b1;
    end else begin
      sync_q      <= sync_next;
      sync_hold_q <= slot_time.tx_hold;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Port register
  // -----------------------------------------------------------------------------------------

  logic    [ NODE_BITS-1:0] out_peer;
  logic                     out_enable;
  logic    [LBS_CELL_W-1:0] out_word;
  logic                     out_valid;
  logic                     pick_data;
  logic                     pick_mid;
  logic                     pick_status;
  logic                     pick_sync;
  logic                     send_data;
  logic                     send_mid;
  logic                     send_status;
  logic                     send_sync;
  logic                     late_drop;
  logic                     phase_drop;
  logic    [           1:0] drops_now;
  logic    [           1:0] drop_pend_q;
  mslot_t                   out_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  hdr_t                     status_hold_hdr;
  status_t                  status_hold_body;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     status_current;

  always_comb begin
    // In the odd cycle we prepare the next slot's even word, in the even cycle its odd word.
    // Nothing prepared in a cycle after which the node state or slot count is replaced is sent,
    // and an in-service status cell goes out only while the node is still in service.
    out_slot = slot_time.slot[LBS_MSLOT_W-1:0] + mslot_t'(slot_time.odd);
    out_peer = node + out_slot[NODE_BITS-1:0];
    out_enable = init_done && slot_time.tx_enable && !peer_down[out_peer];
    status_hold_hdr = hdr_t'(status_hold_q[LBS_HDR_W-1:0]);
    status_hold_body = status_t'(status_hold_q[LBS_HDR_W+:STATUS_W]);
    status_current = (status_hold_hdr.mslot == out_slot) &&
        (status_hold_body.node_state == LBS_NODE_IN_SERVICE);
    pick_data = slot_time.odd && out_enable && data_hold_valid_q && in_service && peer_up[out_peer];
    pick_mid = !slot_time.odd && out_enable && mid_rd_valid && in_service && peer_up[out_peer];
    pick_status = out_enable && in_service && !pick_data && !pick_mid && status_current;
    pick_sync = out_enable && !in_service && !sync_hold_q && sync_crc_valid;

    // The hold comes late in the cycle, so it gates the valid bit and leaves the word alone
    send_data = pick_data && !slot_time.tx_hold;
    send_mid = pick_mid && !slot_time.tx_hold;
    send_status = pick_status && !slot_time.tx_hold;
    send_sync = pick_sync && !slot_time.tx_hold;
    late_drop = slot_time.odd && data_hold_valid_q && !send_data;

    // A response can land in an even cycle only after the cycle phase was relocked. It is
    // dropped, and since a request drop may fall in the same cycle, drops queue for the event.
    phase_drop = !slot_time.odd && data_ok;
    drops_now = 2'(cbuf_req_valid && !cbuf_req.read) + 2'(late_drop) + 2'(phase_drop);
    out_valid = send_data || send_mid || send_status || send_sync;

    out_word = '0;
    if (pick_data) begin
      out_word         = data_hold_q;
      out_word[127:96] = data_crc_q;
    end else if (pick_mid) begin
      out_word = mid_rd.word;
    end else if (pick_sync) begin
      out_word         = sync_word(sync_q, node);
      out_word[127:96] = sync_crc;
    end else if (slot_time.odd) begin
      out_word         = status_hold_q;
      out_word[127:96] = crc_out;
    end else begin
      out_word                   = status_hold_q;
      out_word[BlockLsb+:BlockW] = status_hold_q[BlockLsb+:BlockW] ^ status_hold_bits_q;
      out_word[127:96]           = status_crc_q ^ block_delta_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_tx_valid <= 1'b0;
      drop_pend_q  <= '0;
      ev           <= '0;
    end else begin
      fab_tx_valid     <= out_valid;
      ev.data_sent     <= send_data;
      ev.mid_sent      <= send_mid;
      ev.status_sent   <= send_status || send_sync;
      ev.fenced_drop   <= (drop_pend_q + drops_now) != '0;
      drop_pend_q      <= drop_pend_q + drops_now - 2'((drop_pend_q + drops_now) != '0);
      ev.cbuf_ded_drop <= ded_drop;
    end
  end

  always_ff @(posedge clk) begin
    fab_tx_data <= out_word;
  end

  // The marker is not registered, so that it follows the node state of its own cycle and an
  // unlocked node drops it at once
  assign fab_tx_sos = !slot_time.odd && slot_time.tx_enable;

`ifndef SYNTHESIS
  // A data word sent has had its CRC computed
  assert property (@(posedge clk) disable iff (!rst_n)
      !slot_time.odd && data_hold_valid_q |-> crc_out_valid);
  // Requests only in even cycles, responses exactly when a read was made
  assert property (@(posedge clk) disable iff (!rst_n) cbuf_req_valid |-> !slot_time.odd);
  assert property (@(posedge clk) disable iff (!rst_n)
      cbuf_rsp_valid |-> meta_q[LBS_CBUF_RD_LAT-1].read);
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_q[LBS_CBUF_RD_LAT-1].read |-> cbuf_rsp_valid);
  // A launch never lands on a staged entry
  assert property (@(posedge clk) disable iff (!rst_n)
      launch_valid && init_done |-> !entry_valid_q[launch.mslot[IDX_W-1:0]] ||
      (req_fire && (visit_idx == launch.mslot[IDX_W-1:0])));
  // Nothing toward a down peer, nothing while transmission is off or about to change
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> slot_time.tx_enable && !slot_time.tx_hold && !peer_down[out_peer]);
  assert property (@(posedge clk) disable iff (!rst_n) send_sync |-> (sync_q.peer == out_peer));
  assert property (@(posedge clk) disable iff (!rst_n) drop_pend_q <= 2'd2);
  // A status cell names a BvN signature only for the epoch of its own slot, and only in service
  assert property (@(posedge clk) disable iff (!rst_n)
      status.bvn_valid |-> in_service && bvn_sig.valid && (status.epoch == bvn_sig.epoch));
  assert property (@(posedge clk) disable iff (!rst_n)
      !in_service |-> (status.bvn_valid == 1'b0) && (status.bvn_sig == '0));
  // Request blocks: in service the scheduler's block is for this slot plus 3 in the odd cycle,
  // held over the next even cycle, and a data cell due a block leaves room for it
  assert property (@(posedge clk) disable iff (!rst_n)
      cioq_block.valid && in_service |->
      cioq_block.slot == slot_time.slot + LBS_SLOT_W'(slot_time.odd ? 3 : 2));
  // A reset that asserts at the edge ending the odd cycle clears the block. When it lasts one
  // cycle the disable has lifted by the next edge, so the sampled rst_n leaves that cycle out.
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !slot_time.odd && $past(
      slot_time.odd
  ) |-> $stable(
      cioq_block
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_time.odd && data_ok && data_block_due |->
      cbuf_rsp.desc.valid_bytes <= LBS_BYTE_IDX_W'(LBS_CIOQ_PAYLOAD_BYTES));
  // An odd-cycle status cell goes out without its block
  assert property (@(posedge clk) disable iff (!rst_n)
      !slot_time.odd && pick_status |-> out_word[BlockLsb+:BlockW] == '0);
`endif

endmodule
