// Egress packet buffer. Chunks from lbs_reasm are stored store-and-forward in six banks of
// 128-byte chunks, linked per packet; a packet joins the completion queue when its last chunk is
// stored and lbs_egress_read sends it. Each chunk is written together with the address of the
// next one, taken from a free list when the chunk is stored, so a chain never needs a second
// write. Any chunk may go to any bank: we take the banks with the most free chunks, one chunk per
// bank and cycle. A chunk that finds no bank left drops its whole packet, and a purged or dropped
// partial chain is queued as a discard and freed by the reader.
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
  logic                             ret_valid_q;
  logic [BankW-1:0]                 ret_bank_q;
  logic [ IdxW-1:0]                 ret_idx_q;

  // Returned chunks are registered, because their address comes from a link just read and
  // decoded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q <= 1'b0;
      ret_bank_q  <= '0;
      ret_idx_q   <= '0;
    end else begin
      ret_valid_q <= ret_valid;
      ret_bank_q  <= ret_bank;
      ret_idx_q   <= ret_idx;
    end
  end

  for (genvar b = 0; b < Banks; b++) begin : gen_free
    lbs_egress_free #(
        .DEPTH (BankDepth),
        .SECDED(CFG.secded)
    ) u_free (
        .clk       (clk),
        .rst_n     (rst_n),
        .init_done (free_init_done[b]),
        .push_valid(ret_valid_q && (ret_bank_q == BankW'(b))),
        .push_idx  (ret_idx_q),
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

  // A purge does not queue an open chain at once. It marks the context, and the chain is queued
  // as a discard when the context is next used or when the sweep reaches it, so a second purge
  // of the same source only finds the mark already set and nothing waits in a second place.
  ctx_t [Contexts-1:0] table_q;
  logic [Contexts-1:0] mark_q;

  // The work context's new state is written one cycle late, which keeps the allocation out of
  // the table's write fan-out. Every read of the table looks through this register first.
  // The context is also kept decoded, so that no context compare sits in the table's fan-out.
  logic                wb_valid_q;
  logic [    CtxW-1:0] wb_ctx_q;
  logic [Contexts-1:0] wb_hit_q;
  ctx_t                wb_q;
  logic                wb_mark_q;

  ctx_t [Contexts-1:0] cur_table;
  logic [Contexts-1:0] cur_marks;

  always_comb begin
    for (int c = 0; c < int'(Contexts); c++) begin
      cur_table[c] = wb_hit_q[c] ? wb_q : table_q[c];
      cur_marks[c] = wb_hit_q[c] ? wb_mark_q : mark_q[c];
    end
  end

  logic                work_any;
  logic [    CtxW-1:0] work_ctx;
  logic [Contexts-1:0] work_hit;
  logic [    CtxW-1:0] next_ctx;
  logic                next_work;
  ctx_t                ctx_pre_q;
  logic                mark_pre_q;
  ctx_t                ctx_cur_q;

  assign work_any = work_valid_q != '0;
  assign work_ctx = ctx_of(work_lane_q[0].ctx);

  always_comb begin
    for (int c = 0; c < int'(Contexts); c++) work_hit[c] = work_any && (work_ctx == CtxW'(c));
  end

  // The context of the next cycle's lanes is read a cycle early, with this cycle's changes
  // applied, so the wide table read stays out of the allocation path. The read is addressed
  // straight from the incoming lane, with no valid or hold select in front of its wide fan-out.
  // Held lanes belong to the work context, so their cycle takes the work result instead, and a
  // cycle with no lanes next ignores what was read.
  assign next_ctx  = ctx_of(chunk[0].ctx);
  assign next_work = work_any && ((hold_valid_q != '0) || (next_ctx == work_ctx));

  // Purges of whole sources
  logic [Contexts-1:0] purge_hit;
  logic                work_purge;

  always_comb begin
    for (int c = 0; c < int'(Contexts); c++) begin
      purge_hit[c] = 1'b0;
      for (int t = 0; t < 2; t++) begin
        if (work_token_q[t] && (NodeW'(c >> ClassW) == work_src_q[t][NodeW-1:0])) begin
          purge_hit[c] = 1'b1;
        end
      end
    end
    work_purge = 1'b0;
    for (int t = 0; t < 2; t++) begin
      if (work_token_q[t] && (NodeW'(work_ctx >> ClassW) == work_src_q[t][NodeW-1:0])) begin
        work_purge = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------------------------

  // Each chunk may go to any bank. The chunks taken in one cycle come from different banks, so
  // every bank is written and popped at most once per cycle. Slot i is the address of lane i and
  // slot i + 1 its link. While the work context has an open chain, slot 0 is the address it
  // reserved and the other slots avoid that bank. The choice follows the open chain alone, not
  // what lane 0 does with it, to keep the lane flags out of the wide slot select. A purge in
  // lane 0 then only costs that bank for the cycle.
  logic [  Banks-1:0][Banks-1:0] pref_q;  // pref_q[k][b]: bank b is k-th in preference
  logic [  Banks-1:0]            cont_onehot;
  logic                          slot_cont_q;
  logic [WorkLanes:0][Banks-1:0] rel_onehot;
  logic [WorkLanes:0][BankW-1:0] rel_bank;
  logic [WorkLanes:0]            rel_avail;
  logic [WorkLanes:0][ PtrW-1:0] rel_ptr;
  logic [WorkLanes:0][Banks-1:0] cont_pick;
  logic [WorkLanes:0][Banks-1:0] start_pick;

  always_comb begin
    for (int b = 0; b < int'(Banks); b++) begin
      cont_onehot[b] = ctx_cur_q.next[PtrW-1:IdxW] == BankW'(b);
    end
  end

  // Preference order: the banks with the most free chunks first, lower bank first on a tie. It is
  // ranked from free counts a few cycles old, which only costs balance, never a wrong pop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < int'(Banks); k++) pref_q[k] <= Banks'(1) << k;
    end else begin
      for (int b = 0; b < int'(Banks); b++) begin
        int unsigned rank;
        rank = 0;
        for (int a = 0; a < int'(Banks); a++) begin
          if ((free_count[a] > free_count[b]) || ((free_count[a] == free_count[b]) && (a < b))) begin
            rank++;
          end
        end
        for (int k = 0; k < int'(Banks); k++) pref_q[k][b] <= rank == k;
      end
    end
  end

  // Both slot sets are picked before lane 0 decides between them, each taking the usable banks in
  // preference order. The picks are one-hot, so the address is an AND-OR of the list heads.
  always_comb begin
    int unsigned start_n;
    int unsigned cont_n;
    start_pick   = '0;
    cont_pick    = '0;
    start_n      = 0;
    cont_n       = 1;
    cont_pick[0] = cont_onehot;
    for (int k = 0; k < int'(Banks); k++) begin
      if ((pref_q[k] & free_avail) != '0) begin
        for (int i = 0; i <= int'(WorkLanes); i++) begin
          if (start_n == i) start_pick[i] = pref_q[k];
        end
        start_n++;
      end
      if ((pref_q[k] & free_avail & ~cont_onehot) != '0) begin
        for (int i = 1; i <= int'(WorkLanes); i++) begin
          if (cont_n == i) cont_pick[i] = pref_q[k];
        end
        cont_n++;
      end
    end
  end

  // Whether a slot gets a bank only depends on how many banks are usable, which is quicker to
  // find than the pick itself and feeds the lane decisions
  logic [BankW-1:0] start_usable;
  logic [BankW-1:0] cont_usable;

  assign start_usable = BankW'($countones(free_avail));
  assign cont_usable  = BankW'($countones(free_avail & ~cont_onehot));

  always_comb begin
    for (int i = 0; i <= int'(WorkLanes); i++) begin
      rel_onehot[i] = slot_cont_q ? cont_pick[i] : start_pick[i];
      rel_avail[i]  = slot_cont_q ? (i == 0) || (32'(cont_usable) >= i) : (32'(start_usable) > i);
      rel_bank[i]   = '0;
      rel_ptr[i]    = '0;
      for (int b = 0; b < int'(Banks); b++) begin
        rel_bank[i] = rel_bank[i] | (BankW'(b) & {BankW{rel_onehot[i][b]}});
        rel_ptr[i]  = rel_ptr[i] | ({BankW'(b), free_head[b]} & {PtrW{rel_onehot[i][b]}});
      end
    end
  end

  // Length limit of the chain that was open at the start of the cycle, at each lane. A chain
  // that starts in this cycle is still far below it.
  logic [WorkLanes-1:0] count_ok;

  always_comb begin
    for (int l = 0; l < int'(WorkLanes); l++) begin
      count_ok[l] = 32'(ctx_cur_q.count) + l <= MaxChunks;
    end
  end

  // Lanes in order. Only the chain state (open, dropping, which chain) ripples through the
  // lanes; addresses and counts follow from lane positions, so they are picked, not carried.
  ctx_t                             ctx_new;
  logic   [WorkLanes-1:0]           wr_valid;
  logic   [WorkLanes-1:0][IdxW-1:0] wr_idx;
  logic   [WorkLanes-1:0][PtrW-1:0] wr_link;
  logic   [  WorkLanes:0]           pop_rel;
  logic   [WorkLanes-1:0]           lane_push;
  entry_t [WorkLanes-1:0]           lane_entry;
  logic   [          1:0]           drops;
  logic                             space_short;

  always_comb begin
    logic                   open;
    logic                   drop;
    logic                   own;  // the chain is the one open at the start of the cycle
    int unsigned            start;  // else the lane that started it
    int unsigned            last;  // last valid lane
    logic        [PtrW-1:0] head;
    logic        [CntW-1:0] count;
    open        = ctx_cur_q.open;
    drop        = ctx_cur_q.drop;
    own         = 1'b1;
    start       = 0;
    last        = 0;
    wr_valid    = '0;
    wr_idx      = '0;
    wr_link     = '0;
    pop_rel     = '0;
    lane_push   = '0;
    lane_entry  = '0;
    drops       = '0;
    space_short = 1'b0;
    for (int l = 0; l < int'(WorkLanes); l++) begin
      head = own ? ctx_cur_q.head : rel_ptr[start];
      count = own ? ctx_cur_q.count + CntW'(l) : CntW'(l - start + 1);
      lane_entry[l].ctx = work_lane_q[l].ctx;
      lane_entry[l].nbytes = work_lane_q[l].nbytes;
      lane_entry[l].head = head;
      lane_entry[l].count = count;
      wr_idx[l] = (l == 0 && slot_cont_q) ? ctx_cur_q.next[IdxW-1:0] : rel_ptr[l][IdxW-1:0];
      wr_link[l] = rel_ptr[l+1];
      if (work_valid_q[l]) begin
        last = l;
        if (work_lane_q[l].purge) begin
          lane_push[l]          = open;
          lane_entry[l].discard = 1'b1;
          open                  = 1'b0;
          drop                  = 1'b0;
        end else if (work_lane_q[l].first) begin
          if (rel_avail[l] && (work_lane_q[l].last || rel_avail[l+1])) begin
            wr_valid[l] = 1'b1;
            pop_rel[l]  = 1'b1;
            if (work_lane_q[l].last) begin
              lane_push[l]        = 1'b1;
              lane_entry[l].head  = rel_ptr[l];
              lane_entry[l].count = CntW'(1);
              open                = 1'b0;
            end else begin
              pop_rel[l+1] = 1'b1;
              open         = 1'b1;
              own          = 1'b0;
              start        = l;
            end
            drop = 1'b0;
          end else begin
            open        = 1'b0;
            drop        = !work_lane_q[l].last;
            space_short = 1'b1;
            if (work_lane_q[l].last) drops = drops + 1'b1;
          end
        end else if (drop) begin
          if (work_lane_q[l].last) begin
            drop  = 1'b0;
            drops = drops + 1'b1;
          end
        end else if (open) begin
          if (work_lane_q[l].last) begin
            wr_valid[l]  = 1'b1;
            lane_push[l] = 1'b1;
            open         = 1'b0;
          end else if (rel_avail[l+1] && (count_ok[l] || !own)) begin
            wr_valid[l]  = 1'b1;
            pop_rel[l+1] = 1'b1;
          end else begin
            lane_push[l]          = 1'b1;
            lane_entry[l].discard = 1'b1;
            open                  = 1'b0;
            drop                  = 1'b1;
            space_short           = space_short || !rel_avail[l+1];
          end
        end
      end
    end
    // An open chain took a link in the last valid lane
    ctx_new.open  = open;
    ctx_new.drop  = drop;
    ctx_new.head  = own ? ctx_cur_q.head : rel_ptr[start];
    ctx_new.next  = rel_ptr[last+1];
    ctx_new.count = own ? ctx_cur_q.count + CntW'(last + 1) : CntW'(last - start + 2);
  end

  always_comb begin
    free_pop = '0;
    for (int i = 0; i <= int'(WorkLanes); i++) begin
      if (pop_rel[i]) free_pop = free_pop | rel_onehot[i];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Table update, purge marks and the sweep of marked contexts
  // ---------------------------------------------------------------------------------------------

  ctx_t                res_value;
  logic                res_mark;
  logic                self_discard;
  logic                sweep_valid;
  logic [    CtxW-1:0] sweep_ctx;
  logic [    CtxW-1:0] pick_ctx_q;
  logic [Contexts-1:0] pick_hit_q;
  logic [Contexts-1:0] sweep_clear;
  logic                sweep_take;
  logic [    PtrW-1:0] sweep_head;
  logic [    CntW-1:0] sweep_count;

  // The work context after its lanes, with a purge of its source applied last
  assign res_value = (work_purge && !ctx_new.open) ? '0 : ctx_new;
  assign res_mark = work_purge && ctx_new.open;

  // A marked work context gives its old chain to the discard slot itself
  assign self_discard = work_any && mark_pre_q;

  // Lowest marked context, found by a tree of pairs and taken a cycle later if it is still
  // marked, is not the work context and the discard slot is free
  localparam int unsigned TreeLevels = CtxW;

  always_comb begin
    logic [(1<<TreeLevels)-1:0]           any;
    logic [(1<<TreeLevels)-1:0][CtxW-1:0] idx;
    any = '0;
    idx = '0;
    for (int c = 0; c < int'(Contexts); c++) begin
      any[c] = mark_q[c];
      idx[c] = CtxW'(c);
    end
    for (int level = 0; level < int'(TreeLevels); level++) begin
      for (int n = 0; n < (1 << (TreeLevels - level - 1)); n++) begin
        idx[n] = any[2*n] ? idx[2*n] : idx[2*n+1];
        any[n] = any[2*n] || any[2*n+1];
      end
    end
    sweep_valid = any[0];
    sweep_ctx   = idx[0];
  end

  // The take is decided per context from the decoded pick, which keeps the wide select of the
  // pick's mark out of the table update.
  always_comb begin
    for (int c = 0; c < int'(Contexts); c++) begin
      sweep_clear[c] = pick_hit_q[c] && cur_marks[c] && !self_discard && !work_hit[c];
    end
  end

  assign sweep_take  = sweep_clear != '0;
  assign sweep_head  = cur_table[pick_ctx_q].head;
  assign sweep_count = cur_table[pick_ctx_q].count;

  // Every context after this cycle's sweep and purges, the work context aside
  ctx_t [Contexts-1:0] upd_table;
  logic [Contexts-1:0] upd_marks;

  always_comb begin
    for (int c = 0; c < int'(Contexts); c++) begin
      upd_table[c] = cur_table[c];
      upd_marks[c] = cur_marks[c];
      if (sweep_clear[c]) begin
        upd_table[c] = '0;
        upd_marks[c] = 1'b0;
      end else if (purge_hit[c]) begin
        if (cur_table[c].open) upd_marks[c] = 1'b1;
        else upd_table[c] = '0;
      end
    end
  end

  // State of the next cycle's context. The write-back, sweep and purges are applied after the
  // wide table read, not before it as for the table update, to keep the read path short.
  ctx_t pre_value;
  logic pre_mark;

  always_comb begin
    logic next_purge;
    next_purge = 1'b0;
    for (int t = 0; t < 2; t++) begin
      if (work_token_q[t] && (NodeW'(next_ctx >> ClassW) == work_src_q[t][NodeW-1:0])) begin
        next_purge = 1'b1;
      end
    end
    pre_value = table_q[next_ctx];
    pre_mark  = mark_q[next_ctx];
    if (wb_valid_q && (wb_ctx_q == next_ctx)) begin
      pre_value = wb_q;
      pre_mark  = wb_mark_q;
    end
    if (sweep_take && (pick_ctx_q == next_ctx)) begin
      pre_value = '0;
      pre_mark  = 1'b0;
    end else if (next_purge) begin
      if (pre_value.open) pre_mark = 1'b1;
      else pre_value = '0;
    end
    if (next_work) begin
      pre_value = res_value;
      pre_mark  = res_mark;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_pre_q   <= '0;
      mark_pre_q  <= 1'b0;
      ctx_cur_q   <= '0;
      slot_cont_q <= 1'b0;
    end else begin
      ctx_pre_q   <= pre_value;
      mark_pre_q  <= pre_mark;
      ctx_cur_q   <= pre_mark ? '0 : pre_value;
      slot_cont_q <= !pre_mark && pre_value.open;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < int'(Contexts); c++) table_q[c] <= '0;
      mark_q     <= '0;
      wb_valid_q <= 1'b0;
      wb_ctx_q   <= '0;
      wb_hit_q   <= '0;
      wb_q       <= '0;
      wb_mark_q  <= 1'b0;
      pick_ctx_q <= '0;
      pick_hit_q <= '0;
    end else begin
      pick_ctx_q <= sweep_ctx;
      wb_valid_q <= work_any;
      wb_ctx_q   <= work_ctx;
      wb_hit_q   <= work_hit;
      wb_q       <= res_value;
      wb_mark_q  <= res_mark;
      // The work context's own state arrives through the write-back register next cycle
      for (int c = 0; c < int'(Contexts); c++) begin
        table_q[c]    <= upd_table[c];
        mark_q[c]     <= upd_marks[c] && !work_hit[c];
        pick_hit_q[c] <= sweep_valid && (sweep_ctx == CtxW'(c));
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

  // Chunk writes are registered by lane and steered to their banks after the register, because
  // the lane-to-bank choice comes late from the allocation. A chunk is only read once its packet
  // has been through the completion queue, which takes longer.
  logic [WorkLanes-1:0]                wr_valid_q;
  logic [WorkLanes-1:0][     IdxW-1:0] wr_idx_q;
  logic [WorkLanes-1:0][    MetaW-1:0] wr_meta_q;
  logic [WorkLanes-1:0][DataCodeW-1:0] wr_code_q;
  logic [WorkLanes-1:0][    BankW-1:0] wr_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_valid_q <= '0;
    else wr_valid_q <= wr_valid;
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < int'(WorkLanes); l++) begin
      wr_bank_q[l] <= rel_bank[l];
      wr_idx_q[l]  <= wr_idx[l];
      wr_meta_q[l] <= {work_lane_q[l].err, wr_link[l]};
      wr_code_q[l] <= lane_code[l];
    end
  end

  logic [Banks-1:0]            bank_re;
  logic [ IdxW-1:0]            bank_raddr;
  logic [Banks-1:0][WordW-1:0] bank_rdata;

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    logic                 we;
    logic [     IdxW-1:0] waddr;
    logic [    MetaW-1:0] meta;
    logic [MetaCodeW-1:0] meta_code;
    logic [DataCodeW-1:0] data_code;
    always_comb begin
      we        = 1'b0;
      waddr     = '0;
      meta      = '0;
      data_code = '0;
      for (int l = 0; l < int'(WorkLanes); l++) begin
        if (wr_valid_q[l] && (wr_bank_q[l] == BankW'(b))) begin
          we        = 1'b1;
          waddr     = wr_idx_q[l];
          meta      = wr_meta_q[l];
          data_code = wr_code_q[l];
        end
      end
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
    // A chunk is never read in the cycle after its write, as above, so the bank needs no bypass
    lbs_ram_1r1w #(
        .DEPTH (BankDepth),
        .WIDTH (WordW),
        .BYPASS(1'b0)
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

  typedef struct packed {
    logic            discard;
    logic [CntW-1:0] count;
  } side_t;

  logic   [Pushes-1:0] push_valid;
  entry_t [Pushes-1:0] push_entry;
  side_t  [Pushes-1:0] push_side;
  logic                entry_valid;
  logic                entry_ready;
  entry_t              entry;
  logic   [       1:0] queue_sec;
  logic   [       1:0] queue_ded;
  logic                queue_lost;
  side_t               queue_lost_side;
  logic   [       1:0] read_sec;
  logic   [       1:0] read_data_ded;
  logic                read_link_ded;
  logic   [  CntW-1:0] read_leaked;
  logic                pkt_sent;

  // Queue pushes are registered too. The last push is the discard slot.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) push_valid <= '0;
    else push_valid <= {self_discard || sweep_take, lane_push};
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < int'(WorkLanes); l++) push_entry[l] <= lane_entry[l];
    push_entry[Pushes-1]         <= '0;
    push_entry[Pushes-1].discard <= 1'b1;
    push_entry[Pushes-1].head    <= self_discard ? ctx_pre_q.head : sweep_head;
    push_entry[Pushes-1].count   <= self_discard ? ctx_pre_q.count : sweep_count;
  end

  always_comb begin
    for (int p = 0; p < int'(Pushes); p++) begin
      push_side[p].discard = push_entry[p].discard;
      push_side[p].count   = push_entry[p].count;
    end
  end

  lbs_egress_queue #(
      .entry_t(entry_t),
      .side_t (side_t),
      .ENTRIES(CFG.egress_chunks),
      .SECDED (CFG.secded)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_entry(push_entry),
      .push_side (push_side),
      .out_valid (entry_valid),
      .out_ready (entry_ready),
      .out_entry (entry),
      .lost_valid(queue_lost),
      .lost_side (queue_lost_side),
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
      .data_ded     (read_data_ded),
      .link_ded     (read_link_ded),
      .leaked       (read_leaked)
  );

  // Events. Every RAM read with an error counts once, so several can land in one cycle. The
  // error flags come late from the decoders and are registered before they are added up.
  logic [Banks-1:0] free_sec_q;
  logic [Banks-1:0] free_ded_q;
  logic [      1:0] queue_sec_q;
  logic [      1:0] queue_ded_q;
  logic             queue_lost_pkt_q;
  logic [ CntW-1:0] queue_lost_count_q;
  logic [      1:0] read_sec_q;
  logic             read_link_ded_q;
  logic [ CntW-1:0] read_leaked_q;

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
      queue_lost_pkt_q   <= queue_lost && !queue_lost_side.discard;
      queue_lost_count_q <= queue_lost ? queue_lost_side.count : '0;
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
      for (int b = 0; b < int'(Banks); b++) begin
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
    assert (CFG.egress_chunks % Banks == 0)
    else $error("lbs_egress: egress_chunks must be a multiple of %0d", Banks);
    assert (MaxChunks >= WorkLanes)
    else $error("lbs_egress: max_packet below %0d chunks", WorkLanes);
  end

  // Groups come at most one per slot, one context per group
  assert property (@(posedge clk) disable iff (!rst_n) group_in |=> !group_in)
  else $error("lbs_egress: lane groups in back-to-back cycles");

  assert property (@(posedge clk) disable iff (!rst_n) (hold_valid_q != '0) |-> !group_in)
  else $error("lbs_egress: lane group while held lanes wait");

  for (genvar l = 0; l < WorkLanes; l++) begin : gen_hold_ctx
    assert property (@(posedge clk) disable iff (!rst_n)
        hold_valid_q[l] |-> work_valid_q[0] && (hold_lane_q[l].ctx == work_lane_q[0].ctx))
    else $error("lbs_egress: held lane of another context");
  end

  assert property (@(posedge clk) disable iff (!rst_n) group_in |-> init_done)
  else $error("lbs_egress: chunks before the free lists are built");

  for (genvar l = 1; l < WorkLanes; l++) begin : gen_one_ctx
    assert property (@(posedge clk) disable iff (!rst_n)
        work_valid_q[l] |-> work_valid_q[0] && (work_lane_q[l].ctx == work_lane_q[0].ctx))
    else $error("lbs_egress: lanes of two contexts in one cycle");
  end

  // A new packet only starts on a context without an open chain
  assert property (@(posedge clk) disable iff (!rst_n)
      work_valid_q[0] && work_lane_q[0].first && !work_lane_q[0].purge |-> !ctx_cur_q.open)
  else $error("lbs_egress: packet start on a context with an open chain");

  // Only open chains are marked, and the pre-read agrees with the table
  for (genvar c = 0; c < Contexts; c++) begin : gen_mark
    assert property (@(posedge clk) disable iff (!rst_n) mark_q[c] |-> table_q[c].open)
    else $error("lbs_egress: context %0d marked without an open chain", c);
  end

  assert property (@(posedge clk) disable iff (!rst_n) mark_pre_q |-> ctx_pre_q.open)
  else $error("lbs_egress: marked work context without an open chain");

  assert property (@(posedge clk) disable iff (!rst_n)
      work_any |-> (ctx_pre_q == cur_table[work_ctx]) && (mark_pre_q == cur_marks[work_ctx]))
  else $error("lbs_egress: pre-read context differs from the table");

  // Pops only from banks with a free chunk
  assert property (@(posedge clk) disable iff (!rst_n) (free_pop & ~free_avail) == '0)
  else $error("lbs_egress: pop from an empty free list");

  // The preference order is a permutation of the banks
  for (genvar k = 0; k < Banks; k++) begin : gen_pref
    assert property (@(posedge clk) disable iff (!rst_n) $onehot(pref_q[k]))
    else $error("lbs_egress: preference position %0d holds no single bank", k);

    assert property (@(posedge clk) disable iff (!rst_n) $onehot(
        {pref_q[0][k], pref_q[1][k], pref_q[2][k], pref_q[3][k], pref_q[4][k], pref_q[5][k]}
    ))
    else $error("lbs_egress: bank %0d not placed once in the preference order", k);
  end

  // Slots of one cycle take different banks, and so do the chunk writes
  for (genvar i = 0; i <= WorkLanes; i++) begin : gen_slot
    for (genvar j = i + 1; j <= WorkLanes; j++) begin : gen_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          work_any |-> (rel_onehot[i] & rel_onehot[j]) == '0)
      else $error("lbs_egress: slots %0d and %0d share a bank", i, j);
    end
  end

  for (genvar l = 0; l < WorkLanes; l++) begin : gen_write
    for (genvar m = l + 1; m < WorkLanes; m++) begin : gen_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_valid_q[l] && wr_valid_q[m] |-> wr_bank_q[l] != wr_bank_q[m])
      else $error("lbs_egress: lanes %0d and %0d write one bank", l, m);
    end
  end

  for (genvar i = 0; i <= WorkLanes; i++) begin : gen_slot_avail
    assert property (@(posedge clk) disable iff (!rst_n)
        work_any |-> rel_avail[i] == (rel_onehot[i] != '0))
    else $error("lbs_egress: slot %0d availability differs from its pick", i);
  end

  assert property (@(posedge clk) disable iff (!rst_n) work_any |-> slot_cont_q == ctx_cur_q.open)
  else $error("lbs_egress: slot select out of step with the work context");

  assert property (@(posedge clk) disable iff (!rst_n) pop_rel[0] |-> !slot_cont_q)
  else $error("lbs_egress: slot 0 popped while the work context holds its address");

  // Overflow rule: a chunk finds no bank only while three banks are empty, and so with at most
  // 3B + 4 chunks free. Free chunks are counted here from the pops and the reader's returns. A
  // damaged free-list entry is only found when its list reads it, at one entry per cycle, so the
  // bound is checked a bank's depth later, against the entries found damaged by then.
  localparam int unsigned FreeBound = 3 * BankDepth + 4;
  localparam int unsigned FreeSettle = BankDepth + 8;

  int unsigned in_use_q;
  int unsigned free_lost_q;
  int unsigned free_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use_q    <= 0;
      free_lost_q <= 0;
    end else begin
      in_use_q    <= in_use_q + $countones(free_pop) - 32'(ret_valid);
      free_lost_q <= free_lost_q + $countones(free_ded);
    end
  end

  assign free_now = CFG.egress_chunks - in_use_q - free_lost_q;

  assert property (@(posedge clk) disable iff (!rst_n) space_short |-> $countones(~free_avail) >= 3)
  else $error("lbs_egress: packet dropped with fewer than three empty banks");

  property free_bound_p;
    int unsigned free_then
    ;
    int unsigned lost_then;
    @(posedge clk) disable iff (!rst_n) (space_short,
    free_then = free_now
    ,
    lost_then = free_lost_q
    ) |-> ##FreeSettle free_then - (free_lost_q - lost_then) <= FreeBound;
  endproperty

  assert property (free_bound_p)
  else $error("lbs_egress: packet dropped with more than %0d chunks free", FreeBound);
`endif

endmodule
