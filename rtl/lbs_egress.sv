// Egress packet buffer. Chunks from lbs_reasm are stored store-and-forward in six banks of
// 128-byte chunks, linked per packet; a packet joins the completion queue when its last chunk is
// stored and lbs_egress_read sends it. Each chunk is written together with the address of the
// next one, taken from a free list when the chunk is stored, so a chain never needs a second
// write. A chunk that finds no free space drops its whole packet; a purged or dropped partial
// chain is queued as a discard and freed by the reader.
module lbs_egress #(
    parameter lbs_pkg::lbs_cfg_t CFG = lbs_pkg::LBS_CFG_DEFAULT,
    parameter type chunk_t = lbs_pkg::lbs_chunk_t,
    parameter type ev_t = lbs_pkg::lbs_egress_ev_t,
    parameter int unsigned LANES = 6
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    output logic                                  init_done,
    input  logic   [                   LANES-1:0] chunk_valid,
    input  chunk_t [                   LANES-1:0] chunk,
    input  logic                                  src_purge_valid,
    input  logic   [     lbs_pkg::LBS_NODE_W-1:0] src_purge,
    output logic   [     lbs_pkg::LBS_BEAT_W-1:0] m_axis_tdata,
    output logic   [     lbs_pkg::LBS_KEEP_W-1:0] m_axis_tkeep,
    output logic                                  m_axis_tlast,
    output logic   [lbs_pkg::LBS_TUSER_OUT_W-1:0] m_axis_tuser,
    output logic                                  m_axis_tvalid,
    input  logic                                  m_axis_tready,
    output logic   [lbs_pkg::LBS_CHUNK_PTR_W-1:0] free_chunks,
    output ev_t                                   ev
);

  import lbs_pkg::*;

  localparam int unsigned Banks = 6;
  localparam int unsigned BankW = 3;
  localparam int unsigned BankDepth = CFG.egress_chunks / Banks;
  localparam int unsigned IdxW = $clog2(BankDepth);
  localparam int unsigned PtrW = BankW + IdxW;
  localparam int unsigned MaxChunks = (CFG.max_packet + LBS_BEAT_BYTES - 1) / LBS_BEAT_BYTES;
  localparam int unsigned CntW = $clog2(MaxChunks + 2);
  localparam int unsigned NodeW = node_bits(CFG);
  localparam int unsigned ClassW = (CFG.classes > 1) ? LBS_CLASS_W : 0;
  localparam int unsigned CtxW = NodeW + ClassW;
  localparam int unsigned Contexts = CFG.nodes * CFG.classes;
  localparam int unsigned WorkLanes = LANES / 2;
  localparam int unsigned Pushes = 4;
  localparam int unsigned Words = LBS_BEAT_W / 128;
  localparam int unsigned WordCodeW = CFG.secded ? 128 + secded_check_bits(128) : 128;
  localparam int unsigned DataCodeW = Words * WordCodeW;
  localparam int unsigned MetaW = PtrW + 1;
  localparam int unsigned MetaCodeW = CFG.secded ? MetaW + secded_check_bits(MetaW) : MetaW;
  localparam int unsigned WordW = MetaCodeW + DataCodeW;
  localparam int unsigned FreeCountW = $clog2(BankDepth + 1);

  typedef struct packed {
    logic                   discard;
    logic [LBS_QUEUE_W-1:0] ctx;
    logic [7:0]             nbytes;   // of the last chunk
    logic [CntW-1:0]        count;
    logic [PtrW-1:0]        head;
  } entry_t;

  typedef struct packed {
    logic            open;
    logic            drop;
    logic [PtrW-1:0] head;
    logic [PtrW-1:0] next;
    logic [CntW-1:0] count;  // chunks taken, the next one included
  } ctx_t;

  function automatic logic [CtxW-1:0] ctx_of(logic [LBS_QUEUE_W-1:0] queue);
    return CtxW'(queue >> (LBS_CLASS_W - ClassW));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Input: a cell's lanes are stored three per cycle. Purge tokens take effect after the lanes
  // stored in the same cycle.
  // ---------------------------------------------------------------------------------------------

  logic                                    group_in;
  logic   [ WorkLanes-1:0]                 hold_valid_q;
  chunk_t [ WorkLanes-1:0]                 hold_lane_q;
  logic                                    hold_token_q;
  logic   [LBS_NODE_W-1:0]                 hold_src_q;
  logic   [ WorkLanes-1:0]                 work_valid_q;
  chunk_t [ WorkLanes-1:0]                 work_lane_q;
  logic   [           1:0]                 work_token_q;
  logic   [           1:0][LBS_NODE_W-1:0] work_src_q;

  assign group_in = chunk_valid != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
      hold_token_q <= 1'b0;
      hold_src_q   <= '0;
      work_valid_q <= '0;
      work_token_q <= '0;
      work_src_q   <= '0;
    end else begin
      if (group_in) begin
        work_valid_q <= chunk_valid[WorkLanes-1:0];
        work_token_q <= '0;
        hold_valid_q <= chunk_valid[LANES-1:WorkLanes];
        hold_token_q <= src_purge_valid;
        hold_src_q   <= src_purge;
      end else begin
        work_valid_q <= hold_valid_q;
        work_token_q <= {src_purge_valid, hold_token_q};
        work_src_q   <= {src_purge, hold_src_q};
        hold_valid_q <= '0;
        hold_token_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (group_in) begin
      work_lane_q <= chunk[WorkLanes-1:0];
      hold_lane_q <= chunk[LANES-1:WorkLanes];
    end else begin
      work_lane_q <= hold_lane_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Free lists
  // ---------------------------------------------------------------------------------------------

  logic [Banks-1:0]                 free_init_done;
  logic [Banks-1:0]                 free_avail;
  logic [Banks-1:0][      IdxW-1:0] free_head;
  logic [Banks-1:0]                 free_pop;
  logic [Banks-1:0][FreeCountW-1:0] free_count;
  logic [Banks-1:0]                 free_sec;
  logic [Banks-1:0]                 free_ded;
  logic                             ret_valid;
  logic [BankW-1:0]                 ret_bank;
  logic [ IdxW-1:0]                 ret_idx;

  for (genvar b = 0; b < Banks; b++) begin : gen_free
    lbs_egress_free #(
        .DEPTH (BankDepth),
        .SECDED(CFG.secded)
    ) u_free (
        .clk       (clk),
        .rst_n     (rst_n),
        .init_done (free_init_done[b]),
        .push_valid(ret_valid && (ret_bank == BankW'(b))),
        .push_idx  (ret_idx),
        .pop       (free_pop[b]),
        .avail     (free_avail[b]),
        .head_idx  (free_head[b]),
        .free_count(free_count[b]),
        .sec       (free_sec[b]),
        .ded       (free_ded[b])
    );
  end

  assign init_done = &free_init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_chunks <= '0;
    end else begin
      free_chunks <= LBS_CHUNK_PTR_W'(free_count[0]) + LBS_CHUNK_PTR_W'(free_count[1]) +
                     LBS_CHUNK_PTR_W'(free_count[2]) + LBS_CHUNK_PTR_W'(free_count[3]) +
                     LBS_CHUNK_PTR_W'(free_count[4]) + LBS_CHUNK_PTR_W'(free_count[5]);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Context table, in flops: the open chain of each source and class
  // ---------------------------------------------------------------------------------------------

  ctx_t [Contexts-1:0]           table_q;
  logic [Contexts-1:0]           discard_pend_q;
  logic [Contexts-1:0][PtrW-1:0] discard_head_q;
  logic [Contexts-1:0][CntW-1:0] discard_count_q;

  logic                          work_any;
  logic [    CtxW-1:0]           work_ctx;
  ctx_t                          ctx_cur;

  assign work_any = work_valid_q != '0;
  assign work_ctx = ctx_of(work_lane_q[0].ctx);

  // The context of the next cycle's lanes is read a cycle early, with this cycle's update and
  // purges applied, which keeps the table's wide read out of the allocation path.
  logic [CtxW-1:0] next_ctx;
  ctx_t            ctx_pre_q;

  assign next_ctx = group_in ? ctx_of(chunk[0].ctx) : ctx_of(hold_lane_q[0].ctx);
  assign ctx_cur  = ctx_pre_q;

  // Banks that can take a chunk this cycle, in rotating order from rot_q
  logic [ BankW-1:0]            rot_q;
  logic [ Banks-1:0]            cand_mask;
  logic [Pushes-1:0][BankW-1:0] cand_bank;
  logic [       2:0]            cand_count;
  logic                         lane0_cont;

  assign lane0_cont = work_valid_q[0] && !work_lane_q[0].purge && !work_lane_q[0].first &&
                      ctx_cur.open && !ctx_cur.drop;

  always_comb begin
    logic [BankW-1:0] b;
    for (int k = 0; k < int'(Banks); k++) begin
      cand_mask[k] = free_avail[k] && !(lane0_cont && (ctx_cur.next[PtrW-1:IdxW] == BankW'(k)));
    end
    cand_bank  = '0;
    cand_count = '0;
    for (int k = 0; k < int'(Banks); k++) begin
      b = (32'(rot_q) + k >= Banks) ? BankW'(32'(rot_q) + k - Banks) : BankW'(32'(rot_q) + k);
      for (int c = 0; c < int'(Banks); c++) begin
        if ((b == BankW'(c)) && cand_mask[c] && (cand_count < 3'(Pushes))) begin
          for (int m = 0; m < int'(Pushes); m++) begin
            if (cand_count == 3'(m)) cand_bank[m] = b;
          end
          cand_count = cand_count + 1'b1;
        end
      end
    end
  end

  // Address each candidate bank would give
  logic [Pushes-1:0][PtrW-1:0] cand_ptr;

  always_comb begin
    for (int m = 0; m < int'(Pushes); m++) begin
      cand_ptr[m] = '0;
      for (int c = 0; c < int'(Banks); c++) begin
        if (cand_bank[m] == BankW'(c)) cand_ptr[m] = {BankW'(c), free_head[c]};
      end
    end
  end

  // Lanes in order
  ctx_t                             ctx_new;
  logic   [WorkLanes-1:0]           wr_valid;
  logic   [WorkLanes-1:0][PtrW-1:0] wr_ptr;
  logic   [WorkLanes-1:0][PtrW-1:0] wr_link;
  logic   [WorkLanes-1:0]           lane_push;
  entry_t [WorkLanes-1:0]           lane_entry;
  logic   [          2:0]           pops;
  logic   [          1:0]           drops;

  always_comb begin
    logic            exhausted;
    logic [     1:0] need;
    logic [PtrW-1:0] own;
    logic [PtrW-1:0] link;
    ctx_new    = ctx_cur;
    wr_valid   = '0;
    wr_ptr     = '0;
    wr_link    = '0;
    lane_push  = '0;
    lane_entry = '0;
    pops       = '0;
    drops      = '0;
    exhausted  = 1'b0;
    for (int l = 0; l < int'(WorkLanes); l++) begin
      own  = '0;
      link = '0;
      need = '0;
      lane_entry[l].ctx    = work_lane_q[l].ctx;
      lane_entry[l].nbytes = work_lane_q[l].nbytes;
      if (work_valid_q[l]) begin
        if (work_lane_q[l].purge) begin
          lane_push[l]          = ctx_new.open;
          lane_entry[l].discard = 1'b1;
          lane_entry[l].head    = ctx_new.head;
          lane_entry[l].count   = ctx_new.count;
          ctx_new.open          = 1'b0;
          ctx_new.drop          = 1'b0;
        end else if (work_lane_q[l].first) begin
          need = work_lane_q[l].last ? 2'd1 : 2'd2;
          if (!exhausted && (pops + 3'(need) <= cand_count)) begin
            own  = cand_ptr[pops[1:0]];
            pops = pops + 1'b1;
            if (!work_lane_q[l].last) begin
              link = cand_ptr[pops[1:0]];
              pops = pops + 1'b1;
            end
            wr_valid[l] = 1'b1;
            wr_ptr[l]   = own;
            wr_link[l]  = link;
            if (work_lane_q[l].last) begin
              lane_push[l]        = 1'b1;
              lane_entry[l].head  = own;
              lane_entry[l].count = CntW'(1);
              ctx_new.open        = 1'b0;
            end else begin
              ctx_new.open  = 1'b1;
              ctx_new.head  = own;
              ctx_new.next  = link;
              ctx_new.count = CntW'(2);
            end
            ctx_new.drop = 1'b0;
          end else begin
            exhausted    = 1'b1;
            ctx_new.open = 1'b0;
            ctx_new.drop = !work_lane_q[l].last;
            if (work_lane_q[l].last) drops = drops + 1'b1;
          end
        end else if (ctx_new.drop) begin
          if (work_lane_q[l].last) begin
            ctx_new.drop = 1'b0;
            drops        = drops + 1'b1;
          end
        end else if (ctx_new.open) begin
          need = work_lane_q[l].last ? 2'd0 : 2'd1;
          if (work_lane_q[l].last ||
              (!exhausted && (pops + 3'(need) <= cand_count) &&
               (ctx_new.count <= CntW'(MaxChunks)))) begin
            own = ctx_new.next;
            if (!work_lane_q[l].last) begin
              link = cand_ptr[pops[1:0]];
              pops = pops + 1'b1;
            end
            wr_valid[l] = 1'b1;
            wr_ptr[l]   = own;
            wr_link[l]  = link;
            if (work_lane_q[l].last) begin
              lane_push[l]        = 1'b1;
              lane_entry[l].head  = ctx_new.head;
              lane_entry[l].count = ctx_new.count;
              ctx_new.open        = 1'b0;
            end else begin
              ctx_new.next  = link;
              ctx_new.count = ctx_new.count + 1'b1;
            end
          end else begin
            exhausted             = 1'b1;
            lane_push[l]          = 1'b1;
            lane_entry[l].discard = 1'b1;
            lane_entry[l].head    = ctx_new.head;
            lane_entry[l].count   = ctx_new.count;
            ctx_new.open          = 1'b0;
            ctx_new.drop          = 1'b1;
          end
        end
      end
    end
  end

  // The first pops candidates are taken from their free lists
  always_comb begin
    free_pop = '0;
    for (int m = 0; m < int'(Pushes); m++) begin
      for (int c = 0; c < int'(Banks); c++) begin
        if ((3'(m) < pops) && (cand_bank[m] == BankW'(c))) free_pop[c] = 1'b1;
      end
    end
  end

  // Context table update, then purges of whole sources
  logic [Contexts-1:0] purge_hit;
  logic                drain_valid;
  logic [    CtxW-1:0] drain_ctx;
  logic                drain_sel_valid_q;
  logic [    CtxW-1:0] drain_sel_ctx_q;

  always_comb begin
    for (int c = 0; c < int'(Contexts); c++) begin
      purge_hit[c] = 1'b0;
      for (int t = 0; t < 2; t++) begin
        if (work_token_q[t] && (NodeW'(c >> ClassW) == work_src_q[t][NodeW-1:0])) begin
          purge_hit[c] = 1'b1;
        end
      end
    end
  end

  // Lowest waiting discard, found by a tree of pairs
  localparam int unsigned TreeLevels = CtxW;

  always_comb begin
    logic [(1<<TreeLevels)-1:0]           any;
    logic [(1<<TreeLevels)-1:0][CtxW-1:0] idx;
    any = '0;
    idx = '0;
    for (int c = 0; c < int'(Contexts); c++) begin
      any[c] = discard_pend_q[c];
      idx[c] = CtxW'(c);
    end
    for (int level = 0; level < int'(TreeLevels); level++) begin
      for (int n = 0; n < (1 << (TreeLevels - level - 1)); n++) begin
        idx[n] = any[2*n] ? idx[2*n] : idx[2*n+1];
        any[n] = any[2*n] || any[2*n+1];
      end
    end
    drain_valid = any[0];
    drain_ctx   = idx[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_pre_q <= '0;
    end else if (purge_hit[next_ctx]) begin
      ctx_pre_q <= '0;
    end else if (work_any && (work_ctx == next_ctx)) begin
      ctx_pre_q <= ctx_new;
    end else begin
      ctx_pre_q <= table_q[next_ctx];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < int'(Contexts); c++) begin
        table_q[c]         <= '0;
        discard_head_q[c]  <= '0;
        discard_count_q[c] <= '0;
      end
      discard_pend_q    <= '0;
      drain_sel_valid_q <= 1'b0;
      drain_sel_ctx_q   <= '0;
      rot_q             <= '0;
    end else begin
      rot_q <= (32'(rot_q) + 32'(pops) >= Banks) ? BankW'(32'(rot_q) + 32'(pops) - Banks) :
                                                   BankW'(32'(rot_q) + 32'(pops));
      // A waiting discard is picked in one cycle and queued in the next
      if (drain_valid) discard_pend_q[drain_ctx] <= 1'b0;
      drain_sel_valid_q <= drain_valid;
      drain_sel_ctx_q   <= drain_ctx;
      for (int c = 0; c < int'(Contexts); c++) begin
        ctx_t after;
        after = (work_any && (CtxW'(c) == work_ctx)) ? ctx_new : table_q[c];
        if (purge_hit[c]) begin
          table_q[c] <= '0;
          if (after.open) begin
            discard_pend_q[c]  <= 1'b1;
            discard_head_q[c]  <= after.head;
            discard_count_q[c] <= after.count;
          end
        end else begin
          table_q[c] <= after;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Chunk banks
  // ---------------------------------------------------------------------------------------------

  logic [WorkLanes-1:0][DataCodeW-1:0] lane_code;

  for (genvar l = 0; l < WorkLanes; l++) begin : gen_lane_ecc
    if (CFG.secded) begin : gen_ecc
      for (genvar w = 0; w < Words; w++) begin : gen_word
        lbs_secded_enc #(
            .DATA_W(128)
        ) u_enc (
            .data(work_lane_q[l].data[w*128+:128]),
            .code(lane_code[l][w*WordCodeW+:WordCodeW])
        );
      end
    end else begin : gen_plain
      assign lane_code[l] = work_lane_q[l].data;
    end
  end

  logic [Banks-1:0]            bank_re;
  logic [ IdxW-1:0]            bank_raddr;
  logic [Banks-1:0][WordW-1:0] bank_rdata;

  // Chunk writes are registered on their way to the banks, and the link is encoded after that
  // register because it comes late from the allocation. A chunk is only read once its packet has
  // been through the completion queue, which takes longer.
  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    logic                 we;
    logic [     IdxW-1:0] waddr;
    logic [    MetaW-1:0] meta;
    logic [MetaCodeW-1:0] meta_code;
    logic [DataCodeW-1:0] data_code;
    logic                 we_d;
    logic [     IdxW-1:0] waddr_d;
    logic [    MetaW-1:0] meta_d;
    logic [DataCodeW-1:0] data_code_d;
    always_comb begin
      we_d        = 1'b0;
      waddr_d     = '0;
      meta_d      = '0;
      data_code_d = '0;
      for (int l = 0; l < int'(WorkLanes); l++) begin
        if (wr_valid[l] && (wr_ptr[l][PtrW-1:IdxW] == BankW'(b))) begin
          we_d        = 1'b1;
          waddr_d     = wr_ptr[l][IdxW-1:0];
          meta_d      = {work_lane_q[l].err, wr_link[l]};
          data_code_d = lane_code[l];
        end
      end
    end
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) we <= 1'b0;
      else we <= we_d;
    end
    always_ff @(posedge clk) begin
      waddr     <= waddr_d;
      meta      <= meta_d;
      data_code <= data_code_d;
    end
    if (CFG.secded) begin : gen_meta_ecc
      lbs_secded_enc #(
          .DATA_W(MetaW)
      ) u_meta_enc (
          .data(meta),
          .code(meta_code)
      );
    end else begin : gen_meta_plain
      assign meta_code = meta;
    end
    lbs_ram_1r1w #(
        .DEPTH(BankDepth),
        .WIDTH(WordW)
    ) u_bank (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (bank_re[b]),
        .raddr(bank_raddr),
        .rdata(bank_rdata[b]),
        .we   (we),
        .waddr(waddr),
        .wdata({meta_code, data_code})
    );
  end

  // ---------------------------------------------------------------------------------------------
  // Completion queue and reader
  // ---------------------------------------------------------------------------------------------

  logic   [Pushes-1:0] push_valid;
  entry_t [Pushes-1:0] push_entry;
  logic                entry_valid;
  logic                entry_ready;
  entry_t              entry;
  logic                queue_sec;
  logic                queue_ded;
  logic                read_sec;
  logic                read_ded;
  logic                pkt_sent;

  // Queue pushes are registered too
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) push_valid <= '0;
    else push_valid <= {drain_sel_valid_q, lane_push};
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < int'(WorkLanes); l++) push_entry[l] <= lane_entry[l];
    push_entry[Pushes-1]         <= '0;
    push_entry[Pushes-1].discard <= 1'b1;
    push_entry[Pushes-1].head    <= discard_head_q[drain_sel_ctx_q];
    push_entry[Pushes-1].count   <= discard_count_q[drain_sel_ctx_q];
  end

  lbs_egress_queue #(
      .entry_t(entry_t),
      .ENTRIES(CFG.egress_chunks),
      .SECDED (CFG.secded)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_entry(push_entry),
      .out_valid (entry_valid),
      .out_ready (entry_ready),
      .out_entry (entry),
      .sec       (queue_sec),
      .ded       (queue_ded)
  );

  lbs_egress_read #(
      .BANKS (Banks),
      .IDX_W (IdxW),
      .CNT_W (CntW),
      .SECDED(CFG.secded)
  ) u_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .entry_valid  (entry_valid),
      .entry_ready  (entry_ready),
      .entry_head   (entry.head),
      .entry_count  (entry.count),
      .entry_nbytes (entry.nbytes),
      .entry_ctx    (entry.ctx),
      .entry_discard(entry.discard),
      .bank_re      (bank_re),
      .bank_raddr   (bank_raddr),
      .bank_rdata   (bank_rdata),
      .free_valid   (ret_valid),
      .free_bank    (ret_bank),
      .free_idx     (ret_idx),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .pkt_sent     (pkt_sent),
      .sec          (read_sec),
      .ded          (read_ded)
  );

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev <= '0;
    end else begin
      ev.overflow_drop <= 3'(drops);
      ev.sec           <= (free_sec != '0) || queue_sec || read_sec;
      ev.ded           <= (free_ded != '0) || queue_ded || read_ded;
      ev.pkt_sent      <= pkt_sent;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (CFG.egress_chunks % Banks == 0)
    else $error("lbs_egress: egress_chunks must be a multiple of %0d", Banks);
  end

  // Groups come at most one per slot, one context per group
  assert property (@(posedge clk) disable iff (!rst_n) group_in |=> !group_in)
  else $error("lbs_egress: lane groups in back-to-back cycles");

  assert property (@(posedge clk) disable iff (!rst_n) group_in |-> init_done)
  else $error("lbs_egress: chunks before the free lists are built");

  for (genvar l = 1; l < WorkLanes; l++) begin : gen_one_ctx
    assert property (@(posedge clk) disable iff (!rst_n)
        work_valid_q[l] |-> work_valid_q[0] && (work_lane_q[l].ctx == work_lane_q[0].ctx))
    else $error("lbs_egress: lanes of two contexts in one cycle");
  end

  // A new packet only starts on a context without an open chain
  for (genvar l = 0; l < WorkLanes; l++) begin : gen_first
    assert property (@(posedge clk) disable iff (!rst_n)
        work_valid_q[l] && work_lane_q[l].first && !work_lane_q[l].purge && (l == 0) |->
        !ctx_cur.open)
    else $error("lbs_egress: packet start on a context with an open chain");
  end

  // A purge never finds an earlier discard of the same context still waiting
  for (genvar c = 0; c < Contexts; c++) begin : gen_discard
    assert property (@(posedge clk) disable iff (!rst_n)
        purge_hit[c] && discard_pend_q[c] |-> (drain_valid && (drain_ctx == CtxW'(c))) ||
        !((work_any && (CtxW'(c) == work_ctx)) ? ctx_new.open : table_q[c].open))
    else $error("lbs_egress: second discard of context %0d before the first was queued", c);
  end

  // At most one write per bank per cycle
  for (genvar l = 1; l < WorkLanes; l++) begin : gen_bank_once
    for (genvar k = 0; k < l; k++) begin : gen_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_valid[l] && wr_valid[k] |-> wr_ptr[l][PtrW-1:IdxW] != wr_ptr[k][PtrW-1:IdxW])
      else $error("lbs_egress: two chunk writes to one bank");
    end
  end
`endif

endmodule
