// Proof harness of per-flow order through a source node, an intermediate and an output
module lbs_order_formal
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_N4_MIN,
    // Output 3 has the smallest delivery offset at N = 4 and lambda = 1 (D = H = 11), which brings
    // the first arrivals within the depth. Intermediate 0 carries the match slots t = 0 mod 4.
    parameter logic [LBS_NODE_W-1:0] SRC_NODE = 5'd1,
    parameter logic [LBS_NODE_W-1:0] MID_NODE = 5'd0,
    parameter logic [LBS_NODE_W-1:0] OUT_NODE = 5'd3
) (
    input logic clk,

    input logic                  launch_valid,
    input logic [LBS_NODE_W-1:0] launch_dst,
    input logic [ LBS_PTR_W-1:0] launch_ptr,
    input logic                  launch_late,
    input logic                  flush_valid,
    input logic [ LBS_SEQ_W-1:0] flush_cells,
    input logic [LBS_ENDS_W-1:0] flush_ends
);

  localparam int unsigned N = CFG.nodes;
  localparam int unsigned NODE_BITS = $clog2(N);
  localparam int unsigned LAMBDA = 1;
  localparam int unsigned IDEAL = 4 * N;
  localparam int unsigned REF_DEPTH = 32;
  localparam int unsigned REF_W = $clog2(REF_DEPTH);

  typedef logic [LBS_SLOT_W-1:0] slot_t;
  typedef logic [LBS_MSLOT_W-1:0] mslot_t;
  typedef logic [NODE_BITS-1:0] node_t;

  logic [LBS_NODE_W-1:0] src_node;
  logic [LBS_NODE_W-1:0] mid_node;
  logic [LBS_NODE_W-1:0] out_node;

  assign src_node = SRC_NODE;
  assign mid_node = MID_NODE;
  assign out_node = OUT_NODE;

  // Reset in the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Global transmit slot count. It starts at a fixed slot, 16 slots before the 12-bit match-slot
  // stamp wraps, because a free start made each step of the proof many times slower. The launch
  // slots stay free, so every match slot residue and launch lead is still reached.
  localparam logic [LBS_MSLOT_W:0] START_SLOT = 13'd4080;

  logic  [LBS_MSLOT_W:0] slot_low = START_SLOT;
  slot_t                 slot_q;
  logic                  odd_q = 1'b0;

  assign slot_q = slot_t'(slot_low);

  always_ff @(posedge clk) begin
    odd_q <= !odd_q;
    if (odd_q) slot_low <= slot_low + 1'b1;
  end

  function automatic lbs_time_t time_base();
    lbs_time_t t;
    t              = '0;
    t.slot         = slot_q;
    t.rx_slot      = slot_q - slot_t'(LAMBDA);
    t.odd          = odd_q;
    t.node_state   = LBS_NODE_IN_SERVICE;
    t.locked       = 1'b1;
    t.tx_enable    = 1'b1;
    t.input_enable = 1'b1;
    t.frame_len    = LBS_FLEN_W'(CFG.max_frame);
    return t;
  endfunction

  function automatic lbs_ctrl_t node_ctrl(logic [LBS_NODE_W-1:0] id);
    lbs_ctrl_t c;
    c         = '0;
    c.enable  = 1'b1;
    c.node_id = id;
    c.lambda  = LBS_LAMBDA_W'(LAMBDA);
    return c;
  endfunction

  // A cell's descriptor follows from its pointer, so the cell buffer and the launch agree on it
  function automatic lbs_desc_t desc_of(logic [LBS_PTR_W-1:0] ptr);
    lbs_desc_t d;
    d             = '0;
    d.nends       = 3'(ptr[1:0]);
    d.starts_pkt  = ptr[2];
    d.valid_bytes = LBS_BYTE_IDX_W'(LBS_PAYLOAD_BYTES);
    for (int e = 0; e < LBS_MAX_ENDS; e++) begin
      d.end_off[e] = (e < 32'(ptr[1:0])) ? LBS_BYTE_IDX_W'(e) : LBS_NO_END;
    end
    return d;
  endfunction

  function automatic mslot_t drain_offset(logic [LBS_NODE_W-1:0] out);
    return offset_d(CFG, LBS_LAMBDA_W'(LAMBDA), out);
  endfunction

  lbs_time_t       slot_time;
  lbs_peer_state_e peer_state[LBS_MAX_NODES];

  always_comb begin
    slot_time = time_base();
    for (int p = 0; p < LBS_MAX_NODES; p++) peer_state[p] = LBS_PEER_UP;
  end

  // ---------------------------------------------------------------------------------------------
  // Source node: launches held to the slot selector's contract
  // ---------------------------------------------------------------------------------------------

  logic              src_init;
  lbs_launch_t       launch;
  logic              launched_q = 1'b0;
  slot_t             last_mslot_q;
  slot_t             last_launch_slot_q;
  slot_t             launch_step;

  // One flush message in eight cycles at most, as lbs_voq sends them, and only while the
  // transmitter is ready for it
  logic        [2:0] flush_gap_q = '0;
  logic              src_flush_ready;
  logic              src_trunc_ready;

  always_ff @(posedge clk) begin
    if (flush_valid) flush_gap_q <= 3'd7;
    else if (flush_gap_q != '0) flush_gap_q <= flush_gap_q - 1'b1;
  end

  always_comb begin
    launch       = '0;
    launch.mslot = launch_late ? slot_q - 1'b1 : slot_q;
    launch.dst   = launch_dst;
    launch.ptr   = launch_ptr;
    launch.nends = 3'(launch_ptr[1:0]);
    launch_step  = launch.mslot - last_mslot_q - 1'b1;
    if (launch_valid) begin
      assume (rst_n && src_init);
      assume (32'(launch_dst) < N);
      assume (!launched_q || ((last_launch_slot_q != slot_q) && !launch_step[LBS_SLOT_W-1]));
    end
    if (flush_valid) assume (rst_n && src_init && (flush_gap_q == '0) && src_flush_ready);
`ifdef LBS_FORMAL_NO_SKIP
    assume (!flush_valid);
`endif
  end


  always_ff @(posedge clk) begin
    if (rst_n && launch_valid) begin
      launched_q         <= 1'b1;
      last_mslot_q       <= launch.mslot;
      last_launch_slot_q <= slot_q;
    end
  end

  // Cell buffer of the source, answering three cycles after a read
  logic                                src_req_valid;
  lbs_cbuf_req_t                       src_req;
  logic          [LBS_CBUF_RD_LAT-1:0] src_read_pipe = '0;
  logic          [      LBS_PTR_W-1:0] src_ptr_pipe       [LBS_CBUF_RD_LAT];
  lbs_cbuf_rsp_t                       src_rsp;

  always_ff @(posedge clk) begin
    src_read_pipe   <= {src_read_pipe[LBS_CBUF_RD_LAT-2:0], rst_n && src_req_valid && src_req.read};
    src_ptr_pipe[0] <= src_req.ptr;
    for (int k = 1; k < LBS_CBUF_RD_LAT; k++) src_ptr_pipe[k] <= src_ptr_pipe[k-1];
  end

  always_comb begin
    src_rsp      = '0;
    src_rsp.desc = desc_of(src_ptr_pipe[LBS_CBUF_RD_LAT-1]);
  end

  logic        [LBS_CELL_W-1:0] src_tx_data;
  logic                         src_tx_valid;
  logic                         src_tx_sos;
  lbs_tx_ev_t                   src_ev;
  lbs_mid_rd_t                  no_mid_rd;

  assign no_mid_rd = '0;

  // Flush skips of the tracked queue, as lbs_voq reports them
  logic [LBS_MAX_CLASSES-1:0][ LBS_SEQ_W-1:0] skip_cells;
  logic [LBS_MAX_CLASSES-1:0][LBS_ENDS_W-1:0] skip_ends;

  always_comb begin
    skip_cells    = '0;
    skip_ends     = '0;
    skip_cells[0] = flush_cells;
    skip_ends[0]  = flush_ends;
  end

  lbs_fab_tx #(
      .CFG(CFG)
  ) u_src_tx (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl            (node_ctrl(src_node)),
      .slot_time       (slot_time),
      .peer_state      (peer_state),
      .bvn_sig         ('0),
      .launch_valid    (launch_valid),
      .launch          (launch),
      .cbuf_req_valid  (src_req_valid),
      .cbuf_req        (src_req),
      .cbuf_rsp_valid  (src_read_pipe[LBS_CBUF_RD_LAT-1]),
      .cbuf_rsp        (src_rsp),
      .mid_rd_valid    (1'b0),
      .mid_rd          (no_mid_rd),
      .flush_skip_valid(flush_valid),
      .flush_skip_dst  (out_node),
      .flush_skip_cells(skip_cells),
      .flush_skip_ends (skip_ends),
      .flush_skip_ready(src_flush_ready),
      .trunc_skip_valid(1'b0),
      .trunc_skip_queue('0),
      .trunc_skip_cells('0),
      .trunc_skip_ends ('0),
      .trunc_skip_ready(src_trunc_ready),
      .fab_tx_data     (src_tx_data),
      .fab_tx_valid    (src_tx_valid),
      .fab_tx_sos      (src_tx_sos),
      .init_done       (src_init),
      .ev              (src_ev)
  );

  // ---------------------------------------------------------------------------------------------
  // First hop: the receive checks of the first stage, then the intermediate
  // ---------------------------------------------------------------------------------------------

  lbs_hdr_t s1_hdr;
  logic     s1_data;
  node_t    s1_peer;
  mslot_t   s1_age;
  slot_t    s1_mslot;

  always_comb begin
    s1_hdr   = lbs_hdr_t'(src_tx_data[LBS_HDR_W-1:0]);
    s1_data  = src_tx_valid && !odd_q && s1_hdr.is_data;
    s1_peer  = node_t'(src_node) + node_t'(slot_q);
    s1_age   = mslot_t'(slot_q) - s1_hdr.mslot;
    s1_mslot = slot_q - slot_t'(s1_age);
  end

  // Port to receive port takes 2 lambda cycles, the receive checks two more
  logic        [3:0] hop1_valid = '0;
  lbs_mid_wr_t       hop1            [4];

  always_ff @(posedge clk) begin
    hop1_valid <= {hop1_valid[2:0], rst_n && s1_data && (s1_peer == node_t'(mid_node))};
    hop1[0].mslot <= s1_mslot;
    hop1[0].dst <= s1_hdr.dst;
    hop1[0].word <= src_tx_data;
    for (int k = 1; k < 4; k++) hop1[k] <= hop1[k-1];
  end

  logic        mid_rd_valid;
  lbs_mid_rd_t mid_rd;
  lbs_mid_ev_t mid_ev;

  lbs_mid #(
      .CFG(CFG)
  ) u_mid (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot_time   (slot_time),
      .ctrl        (node_ctrl(mid_node)),
      .peer_state  (peer_state),
      .mid_wr_valid(hop1_valid[3]),
      .mid_wr      (hop1[3]),
      .mid_rd_valid(mid_rd_valid),
      .mid_rd      (mid_rd),
      .ev          (mid_ev)
  );

  // Ideal intermediates for every match slot whose intermediate is not mid_node. Cells for the
  // output wait by match slot and are presented in the even cycle of slot t + D(k), as the store
  // presents its own. Four rounds of entries, because a cell may still wait in the slot in which
  // the cell of t + 2N arrives.
  localparam int unsigned IDEAL_W = NODE_BITS + 2;

  typedef struct packed {
    logic [LBS_MSLOT_W-1:0] mslot;
    logic [LBS_SEQ_W-1:0]   seq;
    logic [LBS_ENDS_W-1:0]  ends;
    logic [LBS_NODE_W-1:0]  src;
  } ideal_t;

  logic   [IDEAL-1:0] ideal_valid = '0;
  ideal_t             ideal_cell       [IDEAL];
  logic               ideal_take;
  logic   [IDEAL-1:0] ideal_due;

  assign ideal_take = rst_n && s1_data && (s1_peer != node_t'(mid_node)) &&
      (s1_hdr.dst == out_node);

  always_comb begin
    for (int e = 0; e < IDEAL; e++) begin
      ideal_due[e] = ideal_valid[e] && !odd_q &&
          (ideal_cell[e].mslot + drain_offset(out_node) == mslot_t'(slot_q));
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < IDEAL; e++) begin
      if (ideal_due[e]) ideal_valid[e] <= 1'b0;
    end
    if (ideal_take) begin
      ideal_valid[s1_hdr.mslot[IDEAL_W-1:0]] <= 1'b1;
      ideal_cell[s1_hdr.mslot[IDEAL_W-1:0]] <= '{s1_hdr.mslot, s1_hdr.seq, s1_hdr.ends, s1_hdr.src};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Second hop to the output and its receive checks
  // ---------------------------------------------------------------------------------------------

  // The store presents a cell in the even cycle of its drain slot s2, and the transmitter of
  // mid_node drives it in the odd cycle toward node mid_node + s2
  lbs_hdr_t s2_hdr;
  logic     s2_real;
  logic     s2_ideal;
  node_t    s2_peer;
  mslot_t   s2_age;
  logic     s2_wrong;
  ideal_t   arrive_cell;

  always_comb begin
    s2_hdr = lbs_hdr_t'(mid_rd.word[LBS_HDR_W-1:0]);
    s2_peer = node_t'(mid_node) + node_t'(slot_q);
    s2_real = rst_n && mid_rd_valid && !odd_q;
    s2_age = mslot_t'(slot_q) - s2_hdr.mslot;
    s2_wrong = s2_real &&
        ((node_t'(s2_hdr.dst) != s2_peer) || (s2_age != drain_offset(s2_hdr.dst)));
    s2_ideal = |ideal_due;
    arrive_cell = '{s2_hdr.mslot, s2_hdr.seq, s2_hdr.ends, s2_hdr.src};
    for (int e = 0; e < IDEAL; e++) begin
      if (ideal_due[e]) arrive_cell = ideal_cell[e];
    end
  end

  // A cell for the output node from either path reaches reassembly five cycles later: the port,
  // two cycles of fabric and two of receive checks
  localparam int unsigned HOP2 = 5;

  logic              arrive;
  logic   [HOP2-1:0] hop2_valid = '0;
  logic   [HOP2-1:0] hop2_real = '0;
  ideal_t            hop2_cell       [HOP2];
  slot_t             hop2_mslot      [HOP2];

  assign arrive = (s2_real && (s2_peer == node_t'(out_node))) || s2_ideal;

  always_ff @(posedge clk) begin
    hop2_valid    <= {hop2_valid[HOP2-2:0], arrive};
    hop2_real     <= {hop2_real[HOP2-2:0], arrive && !s2_ideal};
    hop2_cell[0]  <= arrive_cell;
    hop2_mslot[0] <= slot_q - slot_t'(drain_offset(out_node));
    for (int k = 1; k < HOP2; k++) begin
      hop2_cell[k]  <= hop2_cell[k-1];
      hop2_mslot[k] <= hop2_mslot[k-1];
    end
  end

  // Descriptors are not carried here: reassembly reports a gap from the numbers alone
  lbs_out_cell_t out_cell;

  always_comb begin
    out_cell                  = '0;
    out_cell.mslot            = hop2_mslot[HOP2-1];
    out_cell.src              = hop2_cell[HOP2-1].src;
    out_cell.seq              = hop2_cell[HOP2-1].seq;
    out_cell.ends             = hop2_cell[HOP2-1].ends;
    out_cell.desc.starts_pkt  = 1'b1;
    out_cell.desc.valid_bytes = LBS_BYTE_IDX_W'(LBS_PAYLOAD_BYTES);
    out_cell.desc.end_off     = {LBS_MAX_ENDS{LBS_NO_END}};
  end

  logic          [           5:0] chunk_valid;
  lbs_chunk_t    [           5:0] chunk;
  logic                           src_purge_valid;
  logic          [LBS_NODE_W-1:0] src_purge;
  lbs_reasm_ev_t                  reasm_ev;
  lbs_purge_t                     no_purge;

  assign no_purge = '0;

  lbs_reasm #(
      .CFG(CFG)
  ) u_reasm (
      .clk            (clk),
      .rst_n          (rst_n),
      .out_valid      (hop2_valid[HOP2-1]),
      .out_cell       (out_cell),
      .purge_valid    (1'b0),
      .purge          (no_purge),
      .chunk_valid    (chunk_valid),
      .chunk          (chunk),
      .src_purge_valid(src_purge_valid),
      .src_purge      (src_purge),
      .ev             (reasm_ev)
  );

  lbs_order_ref #(
      .CFG      (CFG),
      .REF_DEPTH(REF_DEPTH)
  ) u_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot        (slot_q),
      .odd         (odd_q),
      .flow_dst    (out_node),
      .launch_valid(launch_valid && src_init),
      .launch      (launch),
      .skip_valid  (flush_valid),
      .skip_cells  (flush_cells),
      .skip_ends   (flush_ends),
      .arrive      (hop2_valid[HOP2-1] && (out_cell.src == src_node)),
      .arrive_cell (out_cell),
      .reasm_ev    (reasm_ev)
  );

  // The source numbers and times its cells as the receivers check them, the store presents each
  // in its drain slot, reassembly sees the flow in match order, and the two paths never deliver
  // in one slot
  lbs_order_props #(
      .CFG      (CFG),
      .TRACK_ALL(1'b0)
  ) u_src_props (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl            (node_ctrl(src_node)),
      .slot_time       (slot_time),
      .launch_valid    (launch_valid),
      .launch          (launch),
      .init_done       (src_init),
      .flush_skip_valid(flush_valid),
      .flush_skip_dst  (out_node),
      .flush_skip_cells(skip_cells),
      .flush_skip_ends (skip_ends),
      .trunc_skip_valid(1'b0),
      .trunc_skip_queue('0),
      .trunc_skip_cells('0),
      .trunc_skip_ends ('0),
      .fab_tx_data     (src_tx_data),
      .fab_tx_valid    (src_tx_valid),
      .fab_tx_sos      (src_tx_sos),
      .count_valid     (u_src_tx.count_valid),
      .count_idx       (u_src_tx.count_idx),
      .count           (u_src_tx.count),
      .track_flow      ({out_node, 3'd0})
  );

  lbs_arrival_props #(
      .CFG(CFG)
  ) u_arrival_props (
      .clk      (clk),
      .rst_n    (rst_n),
      .out_valid(hop2_valid[HOP2-1]),
      .out_cell (out_cell)
  );

  a_drain_slot :
  assert property (@(posedge clk) !s2_wrong);
  a_one_arrival :
  assert property (@(posedge clk) !(s2_real && (s2_peer == node_t'(out_node)) && s2_ideal));

  // Reachability
  c_real_checked :
  cover property (@(posedge clk) u_ref.arrive && hop2_real[HOP2-1] && (u_ref.arrived_q >= 2));
  c_order_checked :
  cover property (@(posedge clk) u_ref.arrive && (u_ref.arrived_q == 2));
  c_skip_checked :
  cover property (@(posedge clk) u_ref.due[7] && u_ref.due_gap[7]);

endmodule
