// Shared definitions of the endpoint: configuration, cell layout, timing constants and the
// request and response structs passed between units.
package lbs_pkg;

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    int unsigned nodes;          // N, a power of two from 4 to 32
    int unsigned classes;        // 1 or 8
    int unsigned voq_cells;      // VOQ cell buffer, a power of two, two banks
    int unsigned max_frame;      // largest frame-table length T in slots, a multiple of N
    int unsigned bvn_entries;    // largest BvN table in entries, at most max_frame
    int unsigned egress_chunks;  // egress buffer in 128-byte chunks, a multiple of 6 banks
    int unsigned max_packet;     // largest packet in bytes
    bit          secded;         // SECDED on buffer and pointer RAMs
    bit          packing;        // several packets per cell
  } lbs_cfg_t;

  localparam lbs_cfg_t LBS_CFG_DEFAULT = '{
      nodes: 32,
      classes: 8,
      voq_cells: 16384,
      max_frame: 1024,
      bvn_entries: 1024,
      egress_chunks: 6144,
      max_packet: 9216,
      secded: 1'b1,
      packing: 1'b1
  };

  localparam lbs_cfg_t LBS_CFG_MIN = '{
      nodes: 32,
      classes: 1,
      voq_cells: 16384,
      max_frame: 1024,
      bvn_entries: 1024,
      egress_chunks: 6144,
      max_packet: 9216,
      secded: 1'b0,
      packing: 1'b0
  };

  localparam lbs_cfg_t LBS_CFG_PNR = '{
      nodes: 8,
      classes: 8,
      voq_cells: 1024,
      max_frame: 1024,
      bvn_entries: 1024,
      egress_chunks: 768,
      max_packet: 9216,
      secded: 1'b1,
      packing: 1'b1
  };

  localparam lbs_cfg_t LBS_CFG_N4 = '{
      nodes: 4,
      classes: 8,
      voq_cells: 512,
      max_frame: 64,
      bvn_entries: 64,
      egress_chunks: 768,
      max_packet: 2048,
      secded: 1'b1,
      packing: 1'b1
  };

  localparam lbs_cfg_t LBS_CFG_N4_MIN = '{
      nodes: 4,
      classes: 1,
      voq_cells: 512,
      max_frame: 64,
      bvn_entries: 64,
      egress_chunks: 768,
      max_packet: 2048,
      secded: 1'b0,
      packing: 1'b0
  };

  localparam lbs_cfg_t LBS_CFG_N8 = '{
      nodes: 8,
      classes: 8,
      voq_cells: 1024,
      max_frame: 128,
      bvn_entries: 128,
      egress_chunks: 1536,
      max_packet: 2048,
      secded: 1'b1,
      packing: 1'b1
  };

  // ---------------------------------------------------------------------------------------------
  // Fixed widths
  // ---------------------------------------------------------------------------------------------

  // Struct fields are sized for the largest build. Units size their arrays from CFG and leave
  // the upper bits of node, queue and pointer fields at zero.
  localparam int unsigned LBS_MAX_NODES = 32;
  localparam int unsigned LBS_MAX_CLASSES = 8;
  localparam int unsigned LBS_NODE_W = 5;
  localparam int unsigned LBS_CLASS_W = 3;
  localparam int unsigned LBS_QUEUE_W = LBS_NODE_W + LBS_CLASS_W;
  localparam int unsigned LBS_PTR_W = 16;
  localparam int unsigned LBS_CHUNK_PTR_W = 16;

  localparam int unsigned LBS_BEAT_BYTES = 128;
  localparam int unsigned LBS_BEAT_W = 8 * LBS_BEAT_BYTES;
  localparam int unsigned LBS_KEEP_W = LBS_BEAT_BYTES;
  localparam int unsigned LBS_TUSER_IN_W = LBS_NODE_W + LBS_CLASS_W;
  localparam int unsigned LBS_TUSER_OUT_W = LBS_NODE_W + LBS_CLASS_W + 1;

  localparam int unsigned LBS_CELL_BYTES = 256;
  localparam int unsigned LBS_HDR_BYTES = 16;
  localparam int unsigned LBS_PAYLOAD_BYTES = LBS_CELL_BYTES - LBS_HDR_BYTES;
  localparam int unsigned LBS_CELL_W = 8 * LBS_CELL_BYTES;
  localparam int unsigned LBS_HDR_W = 8 * LBS_HDR_BYTES;
  localparam int unsigned LBS_PAYLOAD_W = 8 * LBS_PAYLOAD_BYTES;
  localparam int unsigned LBS_MAX_ENDS = 4;
  localparam int unsigned LBS_CHUNK_LANES = 6;
  localparam int unsigned LBS_BYTE_IDX_W = 8;
  localparam logic [LBS_BYTE_IDX_W-1:0] LBS_NO_END = 8'hff;

  localparam int unsigned LBS_SLOT_W = 48;
  localparam int unsigned LBS_FRAME_W = 32;
  localparam int unsigned LBS_POS_W = 16;
  localparam int unsigned LBS_FLEN_W = 17;
  localparam int unsigned LBS_EPOCH_W = 4;
  localparam int unsigned LBS_MSLOT_W = 12;
  localparam int unsigned LBS_SEQ_W = 12;
  localparam int unsigned LBS_ENDS_W = 6;
  localparam int unsigned LBS_LAMBDA_W = 4;
  localparam int unsigned LBS_AGE_W = LBS_MSLOT_W + 2;
  localparam int unsigned LBS_SPAN_W = LBS_MSLOT_W;
  localparam int unsigned LBS_REJOIN_WAIT_W = 4;  // frames a peer's rejoin can lie ahead
  localparam int unsigned LBS_PKT_LEN_W = 14;
  localparam int unsigned LBS_CELL_CNT_W = 17;
  localparam int unsigned LBS_THRESH_W = 16;
  localparam int unsigned LBS_QUANTUM_W = 8;
  localparam int unsigned LBS_TIMEOUT_W = 16;

  // Schedule tables: one 32-bit word per entry in both modes
  localparam int unsigned LBS_TBL_WORD_W = 32;
  localparam int unsigned LBS_TBL_ADDR_W = 10;  // entries per bank, 1,024 at most
  localparam int unsigned LBS_BVN_MAX_FRAME = 65536;
  localparam int unsigned LBS_BVN_STRATA = 16;
  localparam int unsigned LBS_BVN_PRIME = 4;  // visits per stratum ready at a frame start
  localparam int unsigned LBS_BVN_WCODE_W = 16;  // weight - 1
  localparam int unsigned LBS_BVN_ID_W = 10;
  localparam int unsigned LBS_BVN_CNT_W = LBS_TBL_ADDR_W + 1;
  localparam int unsigned LBS_BVN_USES_W = 17;
  localparam int unsigned LBS_BVN_ROUND_W = 15;
  localparam int unsigned LBS_BVN_SIG_W = 32;

  // CIOQ mode
  localparam int unsigned LBS_CIOQ_SLICE = 8;  // destinations per request block
  localparam int unsigned LBS_CIOQ_CNT_W = 8;
  localparam int unsigned LBS_CIOQ_SIG_W = 16;
  localparam int unsigned LBS_CIOQ_MISS_W = 6;
  localparam logic [LBS_CIOQ_MISS_W-1:0] LBS_CIOQ_MISS_NONE = 6'd62;
  localparam logic [LBS_CIOQ_MISS_W-1:0] LBS_CIOQ_MISS_MANY = 6'd63;
  localparam int unsigned LBS_CIOQ_BLOCK_BYTES = 11;
  localparam int unsigned LBS_CIOQ_PAYLOAD_BYTES = LBS_PAYLOAD_BYTES - LBS_CIOQ_BLOCK_BYTES;
  localparam int unsigned LBS_CIOQ_LAMBDA_MAX = 6;
  localparam int unsigned LBS_CIOQ_WINDOW_LEAD = 6;  // W, slots from a round's end to its window
  localparam int unsigned LBS_CIOQ_LIST_LAG = LBS_CIOQ_LAMBDA_MAX + 6;  // Delta, list behind count
  localparam int unsigned LBS_CIOQ_DECIDE_SLOTS = 8;  // receive checks, decision, arbiter lead
  localparam int unsigned LBS_CIOQ_MIN_ROUNDS = 64;  // shortest CIOQ frame in rounds

  localparam int unsigned LBS_APB_ADDR_W = 16;
  localparam int unsigned LBS_APB_DATA_W = 32;

  // ---------------------------------------------------------------------------------------------
  // Pipeline constants
  // ---------------------------------------------------------------------------------------------

  // Slots from VOQ append to eligibility, from the dequeue decision to the earliest launch, and
  // from receipt to the earliest second-stage transmit at the intermediate; slots of output
  // checks until the cell is accepted by reassembly.
  localparam int unsigned LBS_E_SLOTS = 2;
  localparam int unsigned LBS_L_SLOTS = 6;
  localparam int unsigned LBS_M_SLOTS = 1;
  localparam int unsigned LBS_R_SLOTS = 2;

  // Fixed latencies in cycles
  localparam int unsigned LBS_APPEND_LAT = 2;  // enqueue handshake to queue_nonempty
  localparam int unsigned LBS_DEQ_LAT = 2;  // dequeue request to response
  localparam int unsigned LBS_CBUF_RD_LAT = 3;  // cell-buffer read request to response
  localparam int unsigned LBS_RX_LAT = 2;  // cell on the receive port to the checked outputs
  localparam int unsigned LBS_TBL_RD_LAT = 2;  // granted table read request to its data
  localparam int unsigned LBS_BVN_SEL_LAT = 2;  // selector step to its pick

  // ---------------------------------------------------------------------------------------------
  // Helper functions
  // ---------------------------------------------------------------------------------------------

  function automatic int unsigned node_bits(lbs_cfg_t cfg);
    return $clog2(cfg.nodes);
  endfunction

  function automatic int unsigned class_bits(lbs_cfg_t cfg);
    return (cfg.classes > 1) ? $clog2(cfg.classes) : 1;
  endfunction

  function automatic int unsigned num_queues(lbs_cfg_t cfg);
    return cfg.nodes * cfg.classes;
  endfunction

  function automatic int unsigned cell_ptr_bits(lbs_cfg_t cfg);
    return $clog2(cfg.voq_cells);
  endfunction

  // A = 3 + ceil((W + Delta + lambda_max + 8) / N), rounds from a capture to its apply
  function automatic int unsigned cioq_apply_rounds(lbs_cfg_t cfg);
    int unsigned lead;
    lead = LBS_CIOQ_WINDOW_LEAD + LBS_CIOQ_LIST_LAG + LBS_CIOQ_LAMBDA_MAX + LBS_CIOQ_DECIDE_SLOTS;
    return 3 + (lead + cfg.nodes - 1) / cfg.nodes;
  endfunction

  // K = max(ceil(N / 8), A), rounds between two captures of one slice
  function automatic int unsigned cioq_slice_rounds(lbs_cfg_t cfg);
    int unsigned slices;
    slices = (cfg.nodes + LBS_CIOQ_SLICE - 1) / LBS_CIOQ_SLICE;
    return (slices > cioq_apply_rounds(cfg)) ? slices : cioq_apply_rounds(cfg);
  endfunction

  // Slices that hold destinations, ceil(N / 8)
  function automatic int unsigned cioq_slices(lbs_cfg_t cfg);
    return (cfg.nodes + LBS_CIOQ_SLICE - 1) / LBS_CIOQ_SLICE;
  endfunction

  // Check bits of an extended Hamming code over data_w bits
  function automatic int unsigned secded_check_bits(int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  // Queue index of a destination and class
  function automatic logic [LBS_QUEUE_W-1:0] queue_of(logic [LBS_NODE_W-1:0] dst,
                                                      logic [LBS_CLASS_W-1:0] cls);
    return {dst, cls};
  endfunction

  // H = L + N - 1 + lambda + M, the smallest delivery offset
  function automatic logic [LBS_MSLOT_W-1:0] offset_h(lbs_cfg_t cfg,
                                                      logic [LBS_LAMBDA_W-1:0] lambda);
    return LBS_MSLOT_W'(LBS_L_SLOTS + cfg.nodes - 1 + LBS_M_SLOTS) + LBS_MSLOT_W'(lambda);
  endfunction

  // D(k) = H + ((k - H) mod N), delivery offset of output k
  function automatic logic [LBS_MSLOT_W-1:0] offset_d(
      lbs_cfg_t cfg, logic [LBS_LAMBDA_W-1:0] lambda, logic [LBS_NODE_W-1:0] k);
    logic [LBS_MSLOT_W-1:0] h;
    logic [LBS_MSLOT_W-1:0] diff;
    h = offset_h(cfg, lambda);
    diff = (LBS_MSLOT_W'(k) - h) & LBS_MSLOT_W'(cfg.nodes - 1);
    return h + diff;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Cell header, bits [127:0] of the cell word; payload byte b at bits [128 + 8b +: 8]
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [31:0]                                 crc;          // [127:96]
    logic [LBS_MAX_ENDS-1:0][LBS_BYTE_IDX_W-1:0] end_off;      // [95:64], end_off[0] at [71:64]
    logic                                        aborted;      // [63]
    logic                                        starts_pkt;   // [62]
    logic [LBS_BYTE_IDX_W-1:0]                   valid_bytes;  // [61:54]
    logic [1:0]                                  fence_bits;   // [53:52], peers 2p and 2p+1
    logic [3:0]                                  fence_pair;   // [51:48], pair p
    logic [LBS_ENDS_W-1:0]                       ends;         // [47:42]
    logic [LBS_SEQ_W-1:0]                        seq;          // [41:30]
    logic [LBS_MSLOT_W-1:0]                      mslot;        // [29:18]
    logic [LBS_EPOCH_W-1:0]                      epoch;        // [17:14]
    logic [LBS_CLASS_W-1:0]                      cls;          // [13:11]
    logic [LBS_NODE_W-1:0]                       dst;          // [10:6]
    logic [LBS_NODE_W-1:0]                       src;          // [5:1]
    logic                                        is_data;      // [0]
  } lbs_hdr_t;

  typedef struct packed {
    logic [LBS_PAYLOAD_W-1:0] payload;
    lbs_hdr_t                 hdr;
  } lbs_cell_t;

  // Boundary descriptor kept with a cell in the VOQ buffer
  typedef struct packed {
    logic [LBS_MAX_ENDS-1:0][LBS_BYTE_IDX_W-1:0] end_off;
    logic [2:0]                                  nends;
    logic                                        aborted;
    logic                                        starts_pkt;
    logic [LBS_BYTE_IDX_W-1:0]                   valid_bytes;
  } lbs_desc_t;

  // ---------------------------------------------------------------------------------------------
  // Node and peer states, status cells
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [1:0] {
    LBS_NODE_UNLOCKED   = 2'd0,
    LBS_NODE_SYNCING    = 2'd1,
    LBS_NODE_IN_SERVICE = 2'd2
  } lbs_node_state_e;

  typedef enum logic [1:0] {
    LBS_PEER_DOWN    = 2'd0,
    LBS_PEER_JOINING = 2'd1,
    LBS_PEER_UP      = 2'd2
  } lbs_peer_state_e;

  // Status-cell payload, in the low bits of the payload field; the rest of the payload is zero
  typedef struct packed {
    logic                     cioq_on;       // CIOQ_CTRL.EN in effect
    logic                     bvn_valid;     // table in force is a ready BvN table
    logic [LBS_BVN_SIG_W-1:0] bvn_sig;       // its signature
    logic [LBS_MAX_NODES-1:0] fence_vec;     // peers this node holds down
    logic [LBS_FRAME_W-1:0]   rejoin_frame;  // frame at which this node becomes up everywhere
    logic                     rejoin_valid;
    logic                     reset_flag;    // datapath reset since this node was last in service
    lbs_node_state_e          node_state;
    logic [LBS_SLOT_W-1:0]    epoch_slot;    // first slot of the epoch in force
    logic [LBS_EPOCH_W-1:0]   prev_epoch;
    logic [LBS_FLEN_W-1:0]    switch_len;
    logic [LBS_EPOCH_W-1:0]   switch_epoch;
    logic [LBS_FRAME_W-1:0]   switch_frame;
    logic                     switch_armed;
    logic [LBS_EPOCH_W-1:0]   epoch;
    logic [LBS_FLEN_W-1:0]    frame_len;
    logic [LBS_POS_W-1:0]     pos;           // frame position of this cell's slot
    logic [LBS_FRAME_W-1:0]   frame;         // frame number of this cell's slot
    logic [LBS_SLOT_W-1:0]    slot;          // transmit slot of this cell
  } lbs_status_t;

  // ---------------------------------------------------------------------------------------------
  // Time base, from lbs_slot_timer to every unit. Describes the current cycle in transmit slots.
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    lbs_node_state_e        node_state;
    logic                   locked;        // marker phase known
    logic                   tx_enable;     // syncing or in service: status cells may be sent
    logic                   input_enable;  // input role active, from a frame boundary on
    logic                   tx_hold;       // state or count is replaced after this cycle
    logic                   odd;           // second cycle of the slot
    logic                   frame_start;   // slot is position 0 of its frame
    logic [LBS_SLOT_W-1:0]  slot;          // transmit slot
    logic [LBS_SLOT_W-1:0]  rx_slot;       // receive slot, slot - lambda
    logic [LBS_FRAME_W-1:0] frame;
    logic [LBS_POS_W-1:0]   pos;
    logic [LBS_FLEN_W-1:0]  frame_len;
    logic [LBS_EPOCH_W-1:0] epoch;
    logic [LBS_EPOCH_W-1:0] prev_epoch;
    logic [LBS_SLOT_W-1:0]  epoch_slot;    // first slot of the epoch in force
    logic [LBS_AGE_W-1:0]   epoch_age;     // slot - epoch_slot, saturated
    logic [LBS_SPAN_W-1:0]  epoch_span;    // end of this frame - epoch_slot, saturated
    logic                   switch_armed;
    logic [LBS_FRAME_W-1:0] switch_frame;
    logic [LBS_EPOCH_W-1:0] switch_epoch;
    logic [LBS_FLEN_W-1:0]  switch_len;
    logic                   reset_flag;
    logic                   rejoin_valid;
    logic [LBS_FRAME_W-1:0] rejoin_frame;
  } lbs_time_t;

  // ---------------------------------------------------------------------------------------------
  // Configuration and commands from lbs_csr
  // ---------------------------------------------------------------------------------------------

  typedef enum logic [1:0] {
    LBS_TBL_FRAME = 2'd0,
    LBS_TBL_BVN   = 2'd1,
    LBS_TBL_CIOQ  = 2'd2
  } lbs_tbl_mode_e;

  // One schedule table bank as software configured it
  typedef struct packed {
    logic                     ready;     // software's READY bit
    logic [LBS_EPOCH_W-1:0]   epoch;
    lbs_tbl_mode_e            mode;
    logic [LBS_BVN_CNT_W-1:0] entries;   // BvN entries H
    logic [LBS_FLEN_W-1:0]    bvn_len;   // BvN frame T_b, or the CIOQ frame T
    logic [LBS_MAX_NODES-1:0] excluded;  // BvN excluded intermediates, or CIOQ excluded nodes
  } lbs_tbl_cfg_t;

  typedef struct packed {
    logic enable;  // node may join the fabric
    logic [LBS_NODE_W-1:0] node_id;
    logic [LBS_LAMBDA_W-1:0] lambda;  // fabric latency in slots
    logic master_start;  // level, cleared by lbs_csr at the first lock
    logic [LBS_FLEN_W-1:0] cold_frame_len;
    logic [LBS_EPOCH_W-1:0] cold_epoch;
    logic switch_armed;
    logic [LBS_FRAME_W-1:0] switch_frame;
    logic [LBS_EPOCH_W-1:0] switch_epoch;
    logic [LBS_FLEN_W-1:0] switch_len;
    lbs_tbl_cfg_t [1:0] tbl;  // per table
    logic [1:0] tbl_check;  // pulses: READY written 1 to a BvN table
    logic [1:0] tbl_clear;  // pulses: a table or its configuration was written
    logic [LBS_MAX_CLASSES-1:0][LBS_THRESH_W-1:0] class_thresh;  // cells per queue
    logic [LBS_THRESH_W-1:0] reserve_cells;
    logic [LBS_TIMEOUT_W-1:0] flush_timeout;  // cycles, 0 disables
    logic [LBS_PKT_LEN_W-1:0] max_pkt_bytes;
    logic [LBS_MAX_CLASSES-1:0] class_strict;
    logic [LBS_MAX_CLASSES-1:0][LBS_QUANTUM_W-1:0] class_quantum;  // cells per DRR round
    logic voq_flush;  // pulse
    logic [LBS_NODE_W-1:0] voq_flush_dst;
    logic [LBS_MAX_NODES-1:0] fence_clear;  // pulses
    logic [LBS_MAX_NODES-1:0] fence_set;  // pulses
    logic cioq_en;  // CIOQ_CTRL.EN, the mode asked for
  } lbs_ctrl_t;

  // Switch fields of the configuration, compared as one value to see an arm or a drop
  typedef struct packed {
    logic                   armed;
    logic [LBS_FRAME_W-1:0] frame;
    logic [LBS_EPOCH_W-1:0] epoch;
    logic [LBS_FLEN_W-1:0]  len;
  } lbs_switch_t;

  typedef struct packed {
    logic                  valid;
    logic [LBS_NODE_W-1:0] out;
  } lbs_tbl_entry_t;

  // BvN view of a table word
  typedef struct packed {
    logic [LBS_BVN_ID_W-1:0]    id;     // [31:22]
    logic                       valid;  // [21]
    logic [LBS_NODE_W-1:0]      out;    // [20:16]
    logic [LBS_BVN_WCODE_W-1:0] wcode;  // [15:0], weight - 1
  } lbs_bvn_entry_t;

  typedef struct packed {
    logic                      table_sel;
    logic [LBS_TBL_ADDR_W-1:0] addr;
    logic [LBS_TBL_WORD_W-1:0] word;
  } lbs_tbl_wr_t;

  // Frame view of a table word: OUT [4:0], VALID [8]
  function automatic lbs_tbl_entry_t frame_entry(logic [LBS_TBL_WORD_W-1:0] word);
    return '{valid: word[8], out: word[LBS_NODE_W-1:0]};
  endfunction

  typedef enum logic [2:0] {
    LBS_BVN_OK     = 3'd0,
    LBS_BVN_COUNT  = 3'd1,
    LBS_BVN_LENGTH = 3'd2,
    LBS_BVN_ORDER  = 3'd3,
    LBS_BVN_ECC    = 3'd4
  } lbs_bvn_cause_e;

  typedef struct packed {
    logic [LBS_TBL_ADDR_W-1:0]  start;
    logic [LBS_BVN_CNT_W-1:0]   count;
    logic [LBS_BVN_USES_W-1:0]  uses;
    logic [LBS_TBL_ADDR_W-1:0]  fetch_ptr;    // entry of visit LBS_BVN_PRIME, within the stratum
    logic [LBS_BVN_ROUND_W-1:0] fetch_round;  // and its round
  } lbs_bvn_stratum_t;

  // One visit of a stratum's entry stream: one use, or two with extra
  typedef struct packed {
    logic                  valid;
    logic [LBS_NODE_W-1:0] out;
    logic                  extra;
  } lbs_bvn_visit_t;

  // A checked BvN bank, from the check to the selector
  typedef struct packed {
    logic                                                   ok;
    logic [LBS_FLEN_W-1:0]                                  tb;
    logic [LBS_BVN_USES_W-1:0]                              wsum;
    logic [LBS_MAX_NODES-1:0]                               excluded;
    logic [LBS_BVN_SIG_W-1:0]                               sig;
    lbs_bvn_stratum_t [LBS_BVN_STRATA-1:0]                  stratum;
    lbs_bvn_visit_t [LBS_BVN_STRATA-1:0][LBS_BVN_PRIME-1:0] prime;
  } lbs_bvn_plan_t;

  // lbs_sched_tbl to lbs_bvn_sel, one per slot at most
  typedef struct packed {
    logic                 restart;   // position 0 of a BvN frame
    logic                 bank;
    logic [LBS_POS_W-1:0] pos;
    logic                 excluded;  // intermediate of the slot excluded
  } lbs_bvn_step_t;

  // lbs_bvn_sel to lbs_sched_tbl, LBS_BVN_SEL_LAT cycles after the step
  typedef struct packed {
    logic                      used;   // a use of the frame, not an excluded slot
    logic [LBS_TBL_ADDR_W-1:0] entry;
    logic                      valid;
    logic [LBS_NODE_W-1:0]     out;
    logic                      err;    // no entry can be given until the next restart
  } lbs_bvn_pick_t;

  // Signature of the BvN table in force, from lbs_sched_tbl to lbs_fab_tx and lbs_fab_rx
  typedef struct packed {
    logic                     valid;
    logic [LBS_EPOCH_W-1:0]   epoch;
    logic [LBS_BVN_SIG_W-1:0] sig;
  } lbs_bvn_sig_t;

  // ---------------------------------------------------------------------------------------------
  // Input side
  // ---------------------------------------------------------------------------------------------

  // lbs_pack to lbs_voq, valid/ready
  typedef struct packed {
    logic [LBS_QUEUE_W-1:0]   qid;
    lbs_desc_t                desc;
    logic [LBS_PAYLOAD_W-1:0] payload;
  } lbs_enq_req_t;

  // lbs_sched_tbl to lbs_slot_sel, one per match slot
  typedef struct packed {
    logic [LBS_SLOT_W-1:0]  mslot;
    logic [LBS_EPOCH_W-1:0] epoch;
    logic                   valid;  // entry valid and not masked
    logic                   cioq;   // a grant of the CIOQ scheduler
    logic [LBS_NODE_W-1:0]  out;
  } lbs_match_t;

  // lbs_slot_sel to lbs_voq, at most one per slot, to a queue shown non-empty
  typedef struct packed {logic [LBS_QUEUE_W-1:0] qid;} lbs_deq_req_t;

  // lbs_voq to lbs_slot_sel, LBS_DEQ_LAT cycles after the request
  typedef struct packed {
    logic                 ok;     // low when the queue was emptied by a flush or error
    logic [LBS_PTR_W-1:0] ptr;
    logic [2:0]           nends;
  } lbs_deq_rsp_t;

  // lbs_slot_sel to lbs_fab_tx, one per served match slot, by the end of slot mslot + 1
  typedef struct packed {
    logic [LBS_SLOT_W-1:0]  mslot;
    logic [LBS_EPOCH_W-1:0] epoch;
    logic [LBS_NODE_W-1:0]  dst;
    logic [LBS_CLASS_W-1:0] cls;
    logic [LBS_PTR_W-1:0]   ptr;
    logic [2:0]             nends;
  } lbs_launch_t;

  // lbs_fab_tx to lbs_voq, at most one per slot
  typedef struct packed {
    logic                 read;  // read the cell
    logic                 free;  // return the pointer to its free list afterwards
    logic [LBS_PTR_W-1:0] ptr;
  } lbs_cbuf_req_t;

  // lbs_voq to lbs_fab_tx, LBS_CBUF_RD_LAT cycles after a read request
  typedef struct packed {
    logic                     ded;      // uncorrectable error in the cell
    lbs_desc_t                desc;
    logic [LBS_PAYLOAD_W-1:0] payload;
  } lbs_cbuf_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Fabric side
  // ---------------------------------------------------------------------------------------------

  // lbs_fab_rx to lbs_mid: a checked first-stage data cell, LBS_RX_LAT cycles after the port
  typedef struct packed {
    logic [LBS_SLOT_W-1:0] mslot;  // full match slot
    logic [LBS_NODE_W-1:0] dst;
    logic [LBS_CELL_W-1:0] word;   // unchanged, CRC included
  } lbs_mid_wr_t;

  // lbs_mid to lbs_fab_tx: the second-stage cell for the current transmit slot, presented in
  // its even cycle and driven on the port in its odd cycle
  typedef struct packed {logic [LBS_CELL_W-1:0] word;} lbs_mid_rd_t;

  // lbs_fab_rx to lbs_reasm: a checked second-stage data cell
  typedef struct packed {
    logic [LBS_SLOT_W-1:0]    mslot;
    logic [LBS_NODE_W-1:0]    src;
    logic [LBS_CLASS_W-1:0]   cls;
    logic [LBS_SEQ_W-1:0]     seq;
    logic [LBS_ENDS_W-1:0]    ends;
    lbs_desc_t                desc;
    logic [LBS_PAYLOAD_W-1:0] payload;
  } lbs_out_cell_t;

  // lbs_fab_rx to lbs_slot_timer: a good cell of any kind
  typedef struct packed {
    logic                   odd;        // arrived in the second-stage cycle
    logic                   is_status;
    logic [LBS_NODE_W-1:0]  src;
    logic [LBS_MSLOT_W-1:0] mslot;
    lbs_status_t            status;     // meaningful for status cells
  } lbs_rx_good_t;

  // lbs_fab_rx to lbs_reasm: purge every context of one source
  typedef struct packed {logic [LBS_NODE_W-1:0] src;} lbs_purge_t;

  // lbs_reasm to lbs_egress: one chunk of at most 128 bytes of one packet, starting at byte 0
  typedef struct packed {
    logic [LBS_QUEUE_W-1:0] ctx;     // {source, class}
    logic                   first;
    logic                   last;
    logic                   purge;   // discard the context's partial packet; no data
    logic                   err;     // uncorrectable error in this chunk's data
    logic [7:0]             nbytes;  // 1 to 128
    logic [LBS_BEAT_W-1:0]  data;
  } lbs_chunk_t;

  // ---------------------------------------------------------------------------------------------
  // CIOQ mode
  // ---------------------------------------------------------------------------------------------

  // Request block, payload bytes 229 to 239 of a first-stage cell; count[0] is byte 229
  typedef struct packed {
    logic [LBS_CIOQ_SIG_W-1:0]                      sig;      // bytes 238 and 239
    logic                                           present;  // byte 237 bit 7
    logic                                           voter;    // byte 237 bit 6
    logic [LBS_CIOQ_MISS_W-1:0]                     missed;   // byte 237 bits 5:0
    logic [LBS_CIOQ_SLICE-1:0][LBS_CIOQ_CNT_W-1:0] count;    // bytes 229 to 236
  } lbs_cioq_block_t;

  // lbs_fab_rx to lbs_cioq_sched: the block of a good first-stage cell, LBS_RX_LAT cycles after
  // the port
  typedef struct packed {
    logic [LBS_SLOT_W-1:0] slot;  // receive slot
    logic [LBS_NODE_W-1:0] src;
    lbs_cioq_block_t       block;
  } lbs_cioq_rx_t;

  // lbs_sched_tbl to lbs_cioq_sched, with the lookup of match slot t (odd cycle of slot t-3)
  typedef struct packed {
    logic [LBS_SLOT_W-1:0]    mslot;
    logic                     frame_start;
    logic                     frame_end;  // mslot is the last slot of its frame
    logic                     active;    // the frame's table is a CIOQ bank in use
    logic [LBS_MAX_NODES-1:0] excluded;  // excluded nodes of that bank, 0 otherwise
  } lbs_cioq_step_t;

  // lbs_cioq_sched to lbs_sched_tbl, this node's grant for match slot t in the odd cycle of slot
  // t-2
  typedef struct packed {
    logic [LBS_SLOT_W-1:0] mslot;
    logic                  valid;  // granted, and this node is a voter for the round
    logic [LBS_NODE_W-1:0] out;
  } lbs_cioq_pick_t;

  // lbs_cioq_sched to lbs_fab_tx: the block for a cell built for transmit slot slot, which holds
  // the count part of its count window and the list part of its list window
  typedef struct packed {
    logic                  valid;  // the bit in effect, the node syncing or in service
    logic [LBS_SLOT_W-1:0] slot;
    lbs_cioq_block_t       block;
  } lbs_cioq_tx_t;

  typedef struct packed {
    logic [LBS_NODE_W:0] missed;       // blocks missed at a window end
    logic [LBS_NODE_W:0] vetoed;       // rows zeroed at a decision point
    logic                out_of_step;
    logic [LBS_NODE_W:0] sig;          // voters' blocks whose signature differs
  } lbs_cioq_ev_t;

  // ---------------------------------------------------------------------------------------------
  // Events to lbs_csr, each field a count for this cycle
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic pkt_accepted;
    logic drop_thresh;
    logic drop_reserve;
    logic oversize;
    logic malformed;
    logic cell_flushed;
    logic cell_closed;
    logic sec;
    logic ded;
  } lbs_pack_ev_t;

  typedef struct packed {
    logic                      cbuf_sec;
    logic                      cbuf_ded;
    logic                      link_sec;
    logic                      link_ded;
    logic                      free_sec;
    logic                      free_ded;
    logic [LBS_CELL_CNT_W-1:0] leaked;
    logic [LBS_CELL_CNT_W-1:0] flushed;
    logic [LBS_CELL_CNT_W-1:0] flushed_pkts;
  } lbs_voq_ev_t;

  typedef struct packed {
    logic check_done;
    logic refused;
    logic sec;
    logic ded;
  } lbs_bvn_ev_t;

  typedef struct packed {
    logic table_miss;
    logic epoch_switch;
    logic write_refused;
    logic tbl_refused;    // BvN table refused by its check
    logic bvn_sec;
    logic bvn_ded;        // input stage stopped by an uncorrectable table error
    logic sig_stop;       // input stage stopped by a signature that differs from most peers
  } lbs_sched_ev_t;

  typedef struct packed {
    logic data_sent;
    logic mid_sent;
    logic status_sent;
    logic fenced_drop;
    logic cbuf_ded_drop;
  } lbs_tx_ev_t;

  typedef struct packed {
    logic crc_err_s1;
    logic crc_err_s2;
    logic stamp_err;
    logic epoch_err;
    logic dst_err;
    logic peer_down;
    logic peer_up;
    logic misalign;
    logic data_s1;
    logic data_s2;
    logic not_in_service;
    logic sig_peer;  // a peer's BvN signature differs from this node's
    logic cioq_on_peer;  // a peer's CIOQ_CTRL.EN in effect differs from this node's
  } lbs_rx_ev_t;

  typedef struct packed {
    logic conflict;
    logic sec;
    logic ded;
    logic fenced_drop;
    logic stale_drop;
  } lbs_mid_ev_t;

  typedef struct packed {
    logic drift;
    logic lock_lost;
    logic relocked;
    logic in_service;
    logic switch_skipped;
  } lbs_timer_ev_t;

  typedef struct packed {
    logic                  gap;
    logic [LBS_SEQ_W-1:0]  lost_cells;
    logic [LBS_ENDS_W-1:0] lost_pkts;
    logic [2:0]            aborted;
    logic [2:0]            pkt_done;
    logic [1:0]            ctx_sec;     // control word and partial beat
    logic [1:0]            ctx_ded;
    logic                  purged;
  } lbs_reasm_ev_t;

  typedef struct packed {
    logic [2:0]                 overflow_drop;
    logic [3:0]                 sec;            // every egress RAM
    logic [1:0]                 ded;            // chunk data and the error flag of last chunks
    logic [3:0]                 ptr_ded;        // free lists, completion queue and followed links
    logic [LBS_CHUNK_PTR_W-1:0] leaked;         // chunks lost to those pointer errors
    logic                       lost_pkts;      // packets lost with a completion-queue entry
    logic                       pkt_sent;
  } lbs_egress_ev_t;

endpackage
