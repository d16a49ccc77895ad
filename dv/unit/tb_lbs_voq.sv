// Unit testbench of the virtual output queues
//
// The model keeps every queue as a list of cells in handshake order and applies the interface
// rules: a cell is visible (and can be dequeued) from the second cycle after its handshake, a
// flush command in cycle c marks its destination pending, and a pending destination is detached
// (its queues emptied) in the cycle after the one in which it is picked. Pending destinations are
// picked in turn after the one picked last, in the first cycle that is SkipGap cycles past the
// previous pick and has no dequeue request to the destination. A dequeue that leaves two or more
// cells reads a link entry, and a bad one cuts the queue three cycles later. A dequeue response
// gives the head of the visible queue, or ok = 0 when the queue is empty or from a cut until its
// flow skip has left. Pointers are learned from dequeue responses only, every cell read back is
// compared with what was enqueued, and at the end of each test the whole buffer is filled once
// more so that a pointer handed out twice shows up.
//
// The flow skips go to the transmitter's numbering unit (lbs_fab_tx_seq), which takes each
// dequeued cell one cycle after its response, as the selector hands it on. A pick waits for the
// transmitter's ready, and a truncation skip leaves in the first cycle with the spacing passed and
// the transmitter ready. Every launched cell must get the number of cells and packet ends
// appended to its queue before it since reset, whatever was flushed or cut in between. Filler
// launches of a destination that carries no traffic can keep the numbering unit's skip path busy.
//
// Errors are injected by flipping bits in the storage arrays of the RAM wrappers' flop models,
// so LBS_RAM_MACROS must not be defined:
//   cell buffer  dut.u_cbuf.gen_bank[b].u_ram.gen_flops.mem_q[index], b = pointer / (cells / 2)
//   link RAM     dut.u_link.u_ram.gen_flops.mem_q[pointer]
//   free rings   dut.u_free.gen_ring[b].u_ram.gen_flops.mem_q[entry]
// A cell word holds eight SECDED words of 255 bits, word w at bits [255w +: 255]; link and ring
// entries are one SECDED word each. The testbench writes the arrays from its own process between
// clock edges (the simulator warns about a second writer of mem_q), which is what an upset does
// to a real array. Link and ring errors are put into every entry at once, because the testbench
// does not know which entries are in use; the expected counts follow from the queue contents.
`timescale 1ns / 1ps

`ifndef LBS_TB_CFG
`define LBS_TB_CFG LBS_CFG_N4
`endif

module tb_lbs_voq;
  import lbs_pkg::*;

  localparam lbs_cfg_t CFG = lbs_pkg::`LBS_TB_CFG;
  localparam int Cells = CFG.voq_cells;
  localparam int BankCells = Cells / 2;
  localparam int Nodes = CFG.nodes;
  localparam int Classes = CFG.classes;
  localparam int Queues = Nodes * Classes;
  localparam int PtrW = $clog2(Cells);
  localparam int DescW = $bits(lbs_desc_t);
  localparam int SubDataW = 246;
  localparam int SubCodeW = 255;
  localparam int LinkCodeW = PtrW + 4 + (CFG.secded ? secded_check_bits(PtrW + 4) : 0);
  localparam int RingCodeW = PtrW - 1 + (CFG.secded ? secded_check_bits(PtrW - 1) : 0);

  // A cell may be read E + L slots after its handshake at the earliest
  localparam int ReadLead = 2 * (2 + 6);
  // Spacing of flush detaches and of truncations
  localparam int SkipGap = 2 * Classes + 8;
  localparam longint Watchdog = 2_000_000;

  logic clk = 1'b0;
  logic rst_n;

  // Reset is asserted at time zero as an edge, so that every flop sees it
  initial rst_n = 1'b0;

  always #1 clk = ~clk;

  // CIOQ counts of the DUT
  logic          [  LBS_MAX_NODES-1:0][LBS_CELL_CNT_W-1:0] dst_cells;
  logic          [ LBS_CELL_CNT_W-1:0]                     long_cells;

  // DUT ports
  lbs_ctrl_t                                               ctrl;
  logic                                                    init_done;
  logic                                                    enq_valid;
  logic                                                    enq_ready;
  lbs_enq_req_t                                            enq;
  logic          [         Queues-1:0]                     queue_over;
  logic                                                    free_low;
  logic          [         Queues-1:0]                     queue_nonempty;
  logic                                                    deq_valid;
  lbs_deq_req_t                                            deq;
  logic                                                    deq_rsp_valid;
  lbs_deq_rsp_t                                            deq_rsp;
  logic                                                    cbuf_req_valid;
  lbs_cbuf_req_t                                           cbuf_req;
  logic                                                    cbuf_rsp_valid;
  lbs_cbuf_rsp_t                                           cbuf_rsp;
  logic          [ LBS_CELL_CNT_W-1:0]                     free_count;
  logic                                                    flush_skip_valid;
  logic          [     LBS_NODE_W-1:0]                     flush_skip_dst;
  logic          [LBS_MAX_CLASSES-1:0][     LBS_SEQ_W-1:0] flush_skip_cells;
  logic          [LBS_MAX_CLASSES-1:0][    LBS_ENDS_W-1:0] flush_skip_ends;
  logic                                                    trunc_skip_valid;
  logic          [    LBS_QUEUE_W-1:0]                     trunc_skip_queue;
  logic          [      LBS_SEQ_W-1:0]                     trunc_skip_cells;
  logic          [     LBS_ENDS_W-1:0]                     trunc_skip_ends;
  logic                                                    flush_skip_ready;
  logic                                                    trunc_skip_ready;
  lbs_voq_ev_t                                             ev;

  // Numbering unit of the transmitter
  localparam int NodeBits = node_bits(CFG);
  localparam int ClassBits = class_bits(CFG);
  localparam int FlowW = NodeBits + ClassBits;
  localparam int IdxW = NodeBits + 1;

  logic                            launch_valid;
  logic [               FlowW-1:0] launch_flow;
  logic [                IdxW-1:0] launch_idx;
  logic [                     2:0] launch_nends;
  logic                            count_valid;
  logic [                IdxW-1:0] count_idx;
  logic [LBS_SEQ_W+LBS_ENDS_W-1:0] count;
  logic                            seq_init_done;

  lbs_voq #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctrl            (ctrl),
      .init_done       (init_done),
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
      .dst_cells       (dst_cells),
      .long_cells      (long_cells),
      .free_count      (free_count),
      .ev              (ev)
  );

  lbs_fab_tx_seq #(
      .CFG(CFG)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .launch_valid    (launch_valid),
      .launch_flow     (launch_flow),
      .launch_idx      (launch_idx),
      .launch_nends    (launch_nends),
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
      .init_done       (seq_init_done)
  );

  // ---------------------------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------------------------

  typedef struct {
    logic [LBS_PAYLOAD_W-1:0] payload;
    lbs_desc_t                desc;
    longint                   hs;
    int                       q;
    int                       flow_cells;  // cells appended to the queue before it
    int                       flow_ends;   // their packet ends
  } cell_t;

  // A launch to the numbering unit and the count it must return
  typedef struct {
    int flow;
    int nends;
    int seq;
    int ends;
  } launch_t;

  typedef struct {
    longint due;
    bit     ok;
    int     id;
    int     q;
  } deq_exp_t;

  typedef struct {
    longint due;
    int     id;
    int     ptr;
    int     inject;  // 0 none, 1 single, 2 double
  } rd_exp_t;

  typedef struct {
    longint due;
    int     dst;
    int     q;
    int     cells[LBS_MAX_CLASSES];
    int     ends[LBS_MAX_CLASSES];
  } skip_exp_t;

  cell_t cells[int];
  skip_exp_t flush_skip_exp[$];
  skip_exp_t trunc_skip_exp[$];
  int next_id;
  int pending[$];  // handshaken, not yet visible
  int vis[Queues][$];
  int prev_vis[Queues];
  logic [15:0] prev_thresh[LBS_MAX_CLASSES];
  deq_exp_t deq_exp[$];
  rd_exp_t rd_exp[$];
  int out_id[int];  // dequeued, not freed: ptr -> id
  longint out_hs[int];
  int out_ptrs[$];
  int trunc_at[Queues];  // model cycle of a pending truncation, or -1
  bit trunc_armed[Queues];
  int appended[Queues];  // cells appended since reset
  int appended_ends[Queues];
  launch_t launch_next[$];  // due in the next cycle
  launch_t count_exp[$];
  int filler_sent[Classes];
  int filler_ends[Classes];
  longint n_launched;
  longint n_filler;
  longint n_ready_waits;  // cycles in which only the transmitter held a pick back

  longint cyc;
  longint n_enq;
  longint n_deq_ok;
  longint n_deq_empty;
  longint n_read;
  longint n_flushed_model;
  longint n_flushed_ends_model;
  longint n_leaked_model;
  longint n_bank_deq[2];
  longint stall_free;  // cycles with a cell offered and refused while cells were free

  // Event totals
  longint ev_cbuf_sec;
  longint ev_cbuf_ded;
  longint ev_link_sec;
  longint ev_link_ded;
  longint ev_free_sec;
  longint ev_free_ded;
  longint ev_leaked;
  longint ev_flushed;
  longint ev_flushed_pkts;

  // Long cells (more than 229 bytes): handshakes, and dequeues and removals, since reset. The
  // count is due to take a cell in the cycle after its handshake and to let it go two cycles
  // after it leaves.
  longint long_in;
  longint long_out;
  longint long_out_prev;
  longint long_flush_out;
  longint long_flush_prev[2];
  longint n_dst_checks;
  longint dst_cells_max;
  longint long_cells_max;

  // ---------------------------------------------------------------------------------------------
  // Driver knobs, set by the tests
  // ---------------------------------------------------------------------------------------------

  int enq_pct;  // chance of a new cell in a cycle
  int enq_queue;  // -1 random, else this queue
  int enq_dst;  // -1 any, else random class of this destination
  int enq_dst_max;  // highest destination of random traffic
  int enq_pattern[$];  // if not empty: gaps between offered cells, repeated
  int pattern_pos;
  int pattern_wait;
  int deq_pct;  // chance of a dequeue in an even cycle
  int deq_only;
  int deq_any_pct;  // -1 any visible queue, else only this queue
  int deq_force_q;  // >= 0: dequeue this queue in the next even cycle regardless
  bit deq_every_slot;  // count even cycles without a dequeue
  longint slots_missed;
  int force_frees[$];  // freed without read, one per even cycle, ahead of other reads
  int read_pct;  // chance of a read in an even cycle
  int free_pct;  // chance that a read also frees
  int drop_pct;  // chance of a free without read
  int anchor[$];  // pointers read without free when no other read is due
  bit anchor_mode;
  int anchor_bank;  // -1: reads move between the banks every 64 cycles
  int inject_pct;  // chance of an injected error on a cell read
  int inject_kind;  // 1 single, 2 double, 3 two singles in different words
  bit check_over;
  bit filler_on;  // launch filler cells of the last destination in every free cycle
  bit skip_busy;  // the flush bound of the specification does not apply
  int flush_with_deq;  // >= 0: flush this destination in the cycle after the forced dequeue

  // Offered cell
  bit offer;
  logic [LBS_PAYLOAD_W-1:0] offer_payload;
  lbs_desc_t offer_desc;
  int offer_q;
  int flush_cmds[$];  // destinations, one command per cycle
  bit flush_pending[Nodes];
  longint flush_cmd_time[Nodes];
  longint last_pick;
  longint flush_effect;
  int flush_effect_dst;
  longint last_flush;
  longint last_trunc;
  longint last_trunc_emit;
  longint flip_time;  // cycle of the last bit flips in every link entry
  longint n_link_flipped;  // dequeues that read a link entry older than flip_time
  longint n_flush_picks;
  int last_served;

  int errors;

  function automatic void tb_error(string msg);
    errors++;
    $error("%s", msg);
  endfunction

  function automatic int rand_pct();
    return $urandom_range(99);
  endfunction

  function automatic logic [LBS_QUEUE_W-1:0] qid_of(int q);
    int dst;
    int cls;
    dst = q / Classes;
    cls = q % Classes;
    return LBS_QUEUE_W'((dst << LBS_CLASS_W) | cls);
  endfunction

  // Sequence numbers a flow skips for n removed cells
  function automatic int seq_skip(int n);
    if (n == 0) return 0;
    if (n % 4096 == 0) return 1;
    return n % 4096;
  endfunction

  function automatic int ends_of(int q);
    int n;
    n = 0;
    for (int i = 0; i < vis[q].size(); i++) n += int'(cells[vis[q][i]].desc.nends);
    return n;
  endfunction

  function automatic bit is_long(int id);
    return int'(cells[id].desc.valid_bytes) > LBS_CIOQ_PAYLOAD_BYTES;
  endfunction

  function automatic int long_of(int q);
    int n;
    n = 0;
    foreach (vis[q][i]) n += is_long(vis[q][i]);
    return n;
  endfunction

  function automatic int visible_total();
    int n;
    n = 0;
    for (int q = 0; q < Queues; q++) n += vis[q].size();
    return n;
  endfunction

  task automatic new_offer();
    int q;
    if (enq_queue >= 0) q = enq_queue;
    else if (enq_dst >= 0) q = enq_dst * Classes + $urandom_range(Classes - 1);
    else q = $urandom_range((enq_dst_max + 1) * Classes - 1);
    offer_q = q;
    for (int w = 0; w < LBS_PAYLOAD_W / 32; w++) offer_payload[w*32+:32] = $urandom();
    offer_desc.nends = 3'($urandom_range(4));
    offer_desc.aborted = 1'($urandom_range(1));
    offer_desc.starts_pkt = 1'($urandom_range(1));
    offer_desc.valid_bytes = 8'($urandom_range(1, 240));
    for (int e = 0; e < LBS_MAX_ENDS; e++) offer_desc.end_off[e] = 8'($urandom());
    offer = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Error injection into the RAM models
  // ---------------------------------------------------------------------------------------------

  task automatic flip_cell(int ptr, int bit_a, int bit_b);
    int idx;
    idx = ptr % BankCells;
    if (ptr / BankCells == 0) begin
      dut.u_cbuf.gen_bank[0].u_ram.gen_flops.mem_q[idx][bit_a] ^= 1'b1;
      if (bit_b >= 0) dut.u_cbuf.gen_bank[0].u_ram.gen_flops.mem_q[idx][bit_b] ^= 1'b1;
    end else begin
      dut.u_cbuf.gen_bank[1].u_ram.gen_flops.mem_q[idx][bit_a] ^= 1'b1;
      if (bit_b >= 0) dut.u_cbuf.gen_bank[1].u_ram.gen_flops.mem_q[idx][bit_b] ^= 1'b1;
    end
  endtask

  task automatic flip_all_links(int bits);
    for (int i = 0; i < Cells; i++) begin
      dut.u_link.u_ram.gen_flops.mem_q[i][0] ^= 1'b1;
      if (bits > 1) dut.u_link.u_ram.gen_flops.mem_q[i][LinkCodeW-2] ^= 1'b1;
    end
  endtask

  task automatic flip_all_rings(int bank, int bits);
    for (int i = 0; i < BankCells; i++) begin
      if (bank == 0) begin
        dut.u_free.gen_ring[0].u_ram.gen_flops.mem_q[i][1] ^= 1'b1;
        if (bits > 1) dut.u_free.gen_ring[0].u_ram.gen_flops.mem_q[i][RingCodeW-2] ^= 1'b1;
      end else begin
        dut.u_free.gen_ring[1].u_ram.gen_flops.mem_q[i][1] ^= 1'b1;
        if (bits > 1) dut.u_free.gen_ring[1].u_ram.gen_flops.mem_q[i][RingCodeW-2] ^= 1'b1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Model and drivers, once per cycle at the falling edge
  // ---------------------------------------------------------------------------------------------

  task automatic model_reset();
    cells.delete();
    pending.delete();
    for (int q = 0; q < Queues; q++) begin
      vis[q].delete();
      prev_vis[q] = 0;
      trunc_at[q] = -1;
      trunc_armed[q] = 1'b0;
    end
    // The admission outputs come out of reset clear
    for (int c = 0; c < LBS_MAX_CLASSES; c++) prev_thresh[c] = '1;
    deq_exp.delete();
    rd_exp.delete();
    flush_skip_exp.delete();
    trunc_skip_exp.delete();
    out_id.delete();
    out_hs.delete();
    out_ptrs.delete();
    offer = 1'b0;
    flush_cmds.delete();
    foreach (flush_pending[d]) flush_pending[d] = 1'b0;
    last_pick = -1000;
    last_served = Nodes - 1;
    last_trunc = -1000;
    last_trunc_emit = -1000;
    flush_effect = -1;
    foreach (appended[q]) begin
      appended[q] = 0;
      appended_ends[q] = 0;
    end
    foreach (filler_sent[c]) begin
      filler_sent[c] = 0;
      filler_ends[c] = 0;
    end
    launch_next.delete();
    count_exp.delete();
    long_in = 0;
    long_out = 0;
    long_out_prev = 0;
    long_flush_out = 0;
    long_flush_prev = '{0, 0};
  endtask

  task automatic check_outputs();
    // Cells per destination: those visible now, which are the ones handshaken two cycles ago or
    // earlier less every dequeue and removal up to the last cycle
    for (int k = 0; k < LBS_MAX_NODES; k++) begin
      int n;
      n = 0;
      if (k < Nodes) for (int c = 0; c < Classes; c++) n += vis[k*Classes+c].size();
      if (int'(dst_cells[k]) != n) begin
        tb_error($sformatf("cycle %0d: dst_cells[%0d] %0d, model %0d", cyc, k, dst_cells[k], n));
      end
      if (n > dst_cells_max) dst_cells_max = n;
    end
    n_dst_checks++;
    // A flush's long cells leave the total one cycle after those of a dequeue or truncation
    if (longint'(long_cells) != long_in - long_out_prev - long_flush_prev[1]) begin
      tb_error($sformatf("cycle %0d: long_cells %0d, model %0d", cyc, long_cells,
                         long_in - long_out_prev - long_flush_prev[1]));
    end
    if (longint'(long_cells) > long_cells_max) long_cells_max = longint'(long_cells);
    long_out_prev = long_out;
    long_flush_prev[1] = long_flush_prev[0];
    long_flush_prev[0] = long_flush_out;

    // Dequeue responses
    if (deq_exp.size() > 0 && deq_exp[0].due == cyc) begin
      deq_exp_t e;
      e = deq_exp.pop_front();
      if (!deq_rsp_valid) begin
        tb_error($sformatf("cycle %0d: dequeue response missing", cyc));
      end else if (deq_rsp.ok != e.ok) begin
        tb_error($sformatf(
                 "cycle %0d: queue %0d dequeue ok %0d, model %0d", cyc, e.q, deq_rsp.ok, e.ok));
      end else if (e.ok) begin
        int ptr;
        ptr = int'(deq_rsp.ptr);
        if (ptr >= Cells) tb_error($sformatf("cycle %0d: pointer %0d out of range", cyc, ptr));
        else if (out_id.exists(ptr))
          tb_error($sformatf("cycle %0d: pointer %0d handed out twice", cyc, ptr));
        else begin
          out_id[ptr] = e.id;
          out_hs[ptr] = cells[e.id].hs;
          out_ptrs.push_back(ptr);
          n_bank_deq[ptr/BankCells]++;
        end
        if (deq_rsp.nends != cells[e.id].desc.nends) begin
          tb_error($sformatf(
                   "cycle %0d: nends %0d, model %0d", cyc, deq_rsp.nends, cells[e.id].desc.nends));
        end
        begin
          launch_t l;
          l.flow  = e.q;
          l.nends = int'(cells[e.id].desc.nends);
          l.seq   = cells[e.id].flow_cells % 4096;
          l.ends  = cells[e.id].flow_ends % 64;
          launch_next.push_back(l);
        end
      end
    end else if (deq_rsp_valid) begin
      tb_error($sformatf("cycle %0d: unexpected dequeue response", cyc));
    end

    // Cell reads
    if (rd_exp.size() > 0 && rd_exp[0].due == cyc) begin
      rd_exp_t e;
      e = rd_exp.pop_front();
      if (!cbuf_rsp_valid) begin
        tb_error($sformatf("cycle %0d: cell read response missing", cyc));
      end else if (e.inject == 2) begin
        if (!cbuf_rsp.ded) tb_error($sformatf("cycle %0d: double error not flagged", cyc));
      end else if (cbuf_rsp.ded) begin
        tb_error($sformatf("cycle %0d: cell %0d flagged uncorrectable", cyc, e.ptr));
      end else if (cbuf_rsp.payload !== cells[e.id].payload || cbuf_rsp.desc !== cells[e.id].desc)
      begin
        tb_error($sformatf("cycle %0d: cell at %0d read back wrong", cyc, e.ptr));
      end
    end else if (cbuf_rsp_valid) begin
      tb_error($sformatf("cycle %0d: unexpected cell read response", cyc));
    end

    // Visibility
    for (int q = 0; q < Queues; q++) begin
      if (queue_nonempty[q] != (vis[q].size() > 0)) begin
        tb_error($sformatf(
                 "cycle %0d: queue %0d nonempty %0d, model %0d cells",
                 cyc,
                 q,
                 queue_nonempty[q],
                 vis[q].size()
                 ));
      end
      if (check_over && queue_over[q] != (prev_vis[q] >= int'(prev_thresh[q%Classes]))) begin
        tb_error($sformatf(
                 "cycle %0d: queue %0d over %0d, model %0d of %0d",
                 cyc,
                 q,
                 queue_over[q],
                 prev_vis[q],
                 prev_thresh[q%Classes]
                 ));
      end
    end

    if (!init_done && enq_ready) tb_error($sformatf("cycle %0d: ready before initialization", cyc));

    // Events
    ev_cbuf_sec += ev.cbuf_sec;
    ev_cbuf_ded += ev.cbuf_ded;
    ev_link_sec += ev.link_sec;
    ev_link_ded += ev.link_ded;
    ev_free_sec += ev.free_sec;
    ev_free_ded += ev.free_ded;
    ev_leaked += ev.leaked;
    ev_flushed += ev.flushed;
    ev_flushed_pkts += ev.flushed_pkts;

    // Flow skips
    if (flush_skip_exp.size() > 0 && flush_skip_exp[0].due == cyc) begin
      skip_exp_t e;
      e = flush_skip_exp.pop_front();
      if (!flush_skip_valid || int'(flush_skip_dst) != e.dst) begin
        tb_error($sformatf("cycle %0d: flush skip for destination %0d missing", cyc, e.dst));
      end else begin
        for (int c = 0; c < LBS_MAX_CLASSES; c++) begin
          if (int'(flush_skip_cells[c]) != e.cells[c] || int'(flush_skip_ends[c]) != e.ends[c]) begin
            tb_error($sformatf(
                     "cycle %0d: flush skip class %0d: %0d cells %0d ends, model %0d %0d",
                     cyc,
                     c,
                     flush_skip_cells[c],
                     flush_skip_ends[c],
                     e.cells[c],
                     e.ends[c]
                     ));
          end
        end
      end
    end else if (flush_skip_valid) begin
      tb_error($sformatf("cycle %0d: unexpected flush skip", cyc));
    end
    if (trunc_skip_exp.size() > 0 && trunc_skip_exp[0].due <= cyc &&
        cyc >= last_trunc_emit + SkipGap && trunc_skip_ready) begin
      skip_exp_t e;
      e = trunc_skip_exp.pop_front();
      last_trunc_emit = cyc;
      if (!trunc_skip_valid || trunc_skip_queue != qid_of(
              e.q
          ) || int'(trunc_skip_cells) != e.cells[0] || int'(trunc_skip_ends) != e.ends[0]) begin
        tb_error($sformatf("cycle %0d: truncation skip of queue %0d wrong or missing", cyc, e.q));
      end
    end else if (trunc_skip_valid) begin
      tb_error($sformatf("cycle %0d: unexpected truncation skip", cyc));
    end

    // Counts of the launch of the previous cycle
    if (count_valid) begin
      launch_t l;
      if (count_exp.size() == 0) begin
        tb_error($sformatf("cycle %0d: count without a launch", cyc));
      end else begin
        l = count_exp.pop_front();
        if (int'(count[LBS_ENDS_W+:LBS_SEQ_W]) != l.seq || int'(count[LBS_ENDS_W-1:0]) != l.ends)
        begin
          tb_error($sformatf(
                   "cycle %0d: flow %0d numbered %0d with %0d ends before, model %0d and %0d",
                   cyc,
                   l.flow,
                   count[LBS_ENDS_W+:LBS_SEQ_W],
                   count[LBS_ENDS_W-1:0],
                   l.seq,
                   l.ends
                   ));
        end
      end
    end else if (count_exp.size() > 0) begin
      tb_error($sformatf("cycle %0d: launch not numbered", cyc));
      count_exp.delete();
    end
  endtask

  task automatic model_cycle();
    // Promote cells handshaken two cycles ago
    while (pending.size() > 0 && cells[pending[0]].hs <= cyc - 2) begin
      int id;
      id = pending.pop_front();
      vis[cells[id].q].push_back(id);
    end

    check_outputs();

    for (int q = 0; q < Queues; q++) prev_vis[q] = vis[q].size();
    for (int c = 0; c < LBS_MAX_CLASSES; c++) prev_thresh[c] = ctrl.class_thresh[c];

    // Truncation after a double error in a link entry
    for (int q = 0; q < Queues; q++) begin
      if (trunc_at[q] == cyc) begin
        skip_exp_t e;
        // Truncation skips leave SkipGap cycles apart, each once the transmitter is ready
        e.due = cyc + 1;
        e.q = q;
        e.cells[0] = seq_skip(vis[q].size());
        e.ends[0] = ends_of(q) % 64;
        trunc_skip_exp.push_back(e);
        n_leaked_model += vis[q].size();
        long_out += long_of(q);
        vis[q].delete();
        trunc_at[q] = -1;
        last_trunc  = cyc;
      end
    end

    // Flush commanded last cycle
    if (flush_effect == cyc) begin
      skip_exp_t e;
      e.due = cyc + 1;
      e.dst = flush_effect_dst;
      for (int c = 0; c < LBS_MAX_CLASSES; c++) begin
        e.cells[c] = 0;
        e.ends[c]  = 0;
      end
      for (int c = 0; c < Classes; c++) begin
        int q;
        q = flush_effect_dst * Classes + c;
        e.cells[c] = seq_skip(vis[q].size());
        e.ends[c] = ends_of(q) % 64;
        if (vis[q].size() >= 4096) tb_error("a flush of 4,096 cells is outside the model");
        n_flushed_model += vis[q].size();
        n_flushed_ends_model += ends_of(q);
        long_flush_out += long_of(q);
        vis[q].delete();
      end
      flush_skip_exp.push_back(e);
    end
  endtask

  task automatic drive_cycle();
    bit even;
    even = (cyc % 2) == 0;

    // Flush command
    ctrl.voq_flush = 1'b0;
    if (flush_cmds.size() > 0) begin
      int dst;
      dst = flush_cmds.pop_front();
      ctrl.voq_flush = 1'b1;
      ctrl.voq_flush_dst = LBS_NODE_W'(dst);
      if (!flush_pending[dst]) flush_cmd_time[dst] = cyc;
      flush_pending[dst] = 1'b1;
      last_flush = cyc;
    end

    // Dequeue
    deq_valid = 1'b0;
    if (even) begin
      int q;
      q = -1;
      if (deq_force_q >= 0) begin
        q = deq_force_q;
        deq_force_q = -1;
        if (flush_with_deq >= 0) begin
          flush_cmds.push_back(flush_with_deq);
          flush_with_deq = -1;
        end
      end else if (init_done && rand_pct() < deq_pct) begin
        int cand[$];
        for (int k = 0; k < Queues; k++) begin
          if (vis[k].size() > 0 && (deq_only < 0 || deq_only == k)) cand.push_back(k);
        end
        if (cand.size() > 0) q = cand[$urandom_range(cand.size()-1)];
        // Now and then a queue that may be shown empty
        if (rand_pct() < deq_any_pct) q = $urandom_range(Queues - 1);
      end
      if (q >= 0) begin
        deq_exp_t e;
        deq_valid = 1'b1;
        deq.qid = qid_of(q);
        e.due = cyc + LBS_DEQ_LAT;
        e.q = q;
        e.ok = vis[q].size() > 0 &&
            !(cyc >= last_trunc && (trunc_skip_exp.size() > 0 || cyc <= last_trunc_emit));
        e.id = -1;
        if (e.ok) begin
          e.id = vis[q].pop_front();
          long_out += is_long(e.id);
          n_deq_ok++;
          // That entry was written when the cell after the new head was appended
          if (vis[q].size() >= 2 && cells[vis[q][1]].hs + 1 < flip_time) n_link_flipped++;
          // A dequeue that leaves two or more cells reads the link entry of the new head, and a
          // bad entry cuts the queue three cycles later
          if (trunc_armed[q] && vis[q].size() >= 2) begin
            trunc_armed[q] = 1'b0;
            trunc_at[q] = int'(cyc + 3);
          end
        end else begin
          n_deq_empty++;
        end
        deq_exp.push_back(e);
      end
      if (deq_every_slot && !deq_valid) slots_missed++;
    end

    // Pick of a pending flush, which waits for a dequeue request to its destination
    if (cyc - last_pick >= SkipGap) begin
      int next;
      next = -1;
      for (int k = 1; k <= Nodes && next < 0; k++) begin
        if (flush_pending[(last_served+k)%Nodes]) next = (last_served + k) % Nodes;
      end
      if (next >= 0 && !(deq_valid && int'(deq.qid >> LBS_CLASS_W) == next) && !flush_skip_ready)
      begin
        n_ready_waits++;
      end else if (next >= 0 && !(deq_valid && int'(deq.qid >> LBS_CLASS_W) == next)) begin
        // Bound of the specification: the detach follows the command within N (2C + 8) + 1 cycles
        if (!skip_busy && cyc - flush_cmd_time[next] > Nodes * SkipGap) begin
          tb_error($sformatf(
                   "cycle %0d: flush of %0d commanded in cycle %0d picked too late",
                   cyc,
                   next,
                   flush_cmd_time[next]
                   ));
        end
        flush_pending[next] = 1'b0;
        flush_effect = cyc + 1;
        flush_effect_dst = next;
        last_served = next;
        last_pick = cyc;
        n_flush_picks++;
      end
    end

    // Cell read or free
    cbuf_req_valid = 1'b0;
    cbuf_req = '0;
    if (even && init_done && force_frees.size() > 0) begin
      int ptr;
      int pick;
      ptr  = force_frees.pop_front();
      pick = -1;
      foreach (out_ptrs[i]) if (out_ptrs[i] == ptr) pick = i;
      cbuf_req_valid = 1'b1;
      cbuf_req.ptr   = LBS_PTR_W'(ptr);
      cbuf_req.read  = 1'b0;
      cbuf_req.free  = 1'b1;
      out_id.delete(ptr);
      out_hs.delete(ptr);
      if (pick >= 0) out_ptrs.delete(pick);
    end else if (even && init_done) begin
      int pick;
      pick = -1;
      if (rand_pct() < read_pct) begin
        for (int k = 0; k < out_ptrs.size() && k < 8; k++) begin
          int j;
          j = $urandom_range(out_ptrs.size() - 1);
          if (out_hs[out_ptrs[j]] <= cyc - ReadLead) begin
            pick = j;
            break;
          end
        end
      end
      if (pick >= 0) begin
        int ptr;
        bit do_read;
        bit do_free;
        ptr = out_ptrs[pick];
        do_read = rand_pct() >= drop_pct;
        do_free = !do_read || rand_pct() < free_pct;
        cbuf_req_valid = 1'b1;
        cbuf_req.ptr = LBS_PTR_W'(ptr);
        cbuf_req.read = do_read;
        cbuf_req.free = do_free;
        if (do_read) begin
          rd_exp_t e;
          e.due = cyc + LBS_CBUF_RD_LAT;
          e.id = out_id[ptr];
          e.ptr = ptr;
          e.inject = 0;
          if (CFG.secded && rand_pct() < inject_pct) begin
            int w;
            int a;
            int b;
            w = $urandom_range(7);
            a = w * SubCodeW + $urandom_range(SubCodeW - 1);
            case (inject_kind)
              1: begin
                flip_cell(ptr, a, -1);
                e.inject = 1;
              end
              2: begin
                do b = w * SubCodeW + $urandom_range(SubCodeW - 1); while (b == a);
                flip_cell(ptr, a, b);
                e.inject = 2;
              end
              default: begin
                b = ((w + 1) % 8) * SubCodeW + $urandom_range(SubCodeW - 1);
                flip_cell(ptr, a, b);
                e.inject = 1;
              end
            endcase
          end
          rd_exp.push_back(e);
          n_read++;
        end
        if (do_free) begin
          out_id.delete(ptr);
          out_hs.delete(ptr);
          out_ptrs.delete(pick);
        end
      end else if (anchor_mode && anchor.size() > 0) begin
        int ptr;
        rd_exp_t e;
        // Reads stay on one bank for 64 cycles, then move to the other
        ptr = anchor[$urandom_range(anchor.size()-1)];
        foreach (anchor[i]) begin
          if (anchor[i] / BankCells == ((anchor_bank >= 0) ? anchor_bank : (cyc / 64) % 2)) begin
            ptr = anchor[i];
          end
        end
        cbuf_req_valid = 1'b1;
        cbuf_req.ptr = LBS_PTR_W'(ptr);
        cbuf_req.read = 1'b1;
        cbuf_req.free = 1'b0;
        e.due = cyc + LBS_CBUF_RD_LAT;
        e.id = out_id[ptr];
        e.ptr = ptr;
        e.inject = 0;
        rd_exp.push_back(e);
      end
    end

    // Launches to the numbering unit
    launch_valid = 1'b0;
    launch_flow  = '0;
    launch_idx   = '0;
    launch_nends = '0;
    if (launch_next.size() > 0) begin
      launch_t l;
      l = launch_next.pop_front();
      launch_valid = 1'b1;
      launch_flow = FlowW'(((l.flow / Classes) << ClassBits) | (l.flow % Classes));
      launch_nends = 3'(l.nends);
      count_exp.push_back(l);
      n_launched++;
    end else if (filler_on && seq_init_done) begin
      launch_t l;
      int c;
      c = $urandom_range(Classes - 1);
      l.flow = (Nodes - 1) * Classes + c;
      l.nends = $urandom_range(4);
      l.seq = filler_sent[c] % 4096;
      l.ends = filler_ends[c] % 64;
      filler_sent[c]++;
      filler_ends[c] += l.nends;
      launch_valid = 1'b1;
      launch_flow  = FlowW'(((Nodes - 1) << ClassBits) | c);
      launch_nends = 3'(l.nends);
      count_exp.push_back(l);
      n_filler++;
    end

    // Enqueue
    if (!offer) begin
      if (enq_pattern.size() > 0) begin
        if (pattern_wait == 0) begin
          new_offer();
          pattern_wait = enq_pattern[pattern_pos];
          pattern_pos  = (pattern_pos + 1) % enq_pattern.size();
        end
      end else if (rand_pct() < enq_pct) begin
        new_offer();
      end
    end
    if (pattern_wait > 0) pattern_wait--;
    enq_valid = offer;
    enq.qid = qid_of(offer_q);
    enq.payload = offer_payload;
    enq.desc = offer_desc;
    if (offer && enq_ready) begin
      cell_t c;
      c.payload = offer_payload;
      c.desc = offer_desc;
      c.hs = cyc;
      c.q = offer_q;
      c.flow_cells = appended[offer_q];
      c.flow_ends = appended_ends[offer_q];
      appended[offer_q]++;
      appended_ends[offer_q] += int'(offer_desc.nends);
      cells[next_id] = c;
      pending.push_back(next_id);
      long_in += is_long(next_id);
      next_id++;
      n_enq++;
      offer = 1'b0;
    end else if (offer && free_count > 8 && init_done) begin
      stall_free++;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      model_cycle();
      drive_cycle();
    end else begin
      enq_valid = offer;
      deq_valid = 1'b0;
      cbuf_req_valid = 1'b0;
      ctrl.voq_flush = 1'b0;
      launch_valid = 1'b0;
    end
    cyc++;
    if (cyc > Watchdog) $fatal(1, "watchdog: test did not finish");
  end

  // ---------------------------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------------------------

  // Test code runs just after a rising edge, clear of the model at the falling edge
  task automatic cycles(int n);
    repeat (n) @(posedge clk);
    #0.1;
  endtask

  task automatic set_traffic(int enq, int deq, int read, int free, int drop);
    enq_pct  = enq;
    deq_pct  = deq;
    read_pct = read;
    free_pct = free;
    drop_pct = drop;
  endtask

  task automatic quiet();
    enq_pct = 0;
    enq_pattern.delete();
    deq_pct = 0;
    read_pct = 0;
    anchor_mode = 1'b0;
  endtask

  // Wait for responses and visibility; an offer refused for lack of space may stay pending
  task automatic wait_idle();
    while (deq_exp.size() > 0 || rd_exp.size() > 0 || pending.size() > 0) cycles(1);
    cycles(4);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    model_reset();
    cycles(3);
    #0.4 rst_n = 1'b1;
    while (!init_done) cycles(1);
    cycles(4);
  endtask

  // Dequeue everything, read and free every cell, and check that every free cell came back
  task automatic empty_everything();
    quiet();
    deq_pct = 100;
    read_pct = 100;
    free_pct = 100;
    drop_pct = 0;
    inject_pct = 0;
    anchor.delete();
    while (offer || visible_total() > 0 || pending.size() > 0 || out_ptrs.size() > 0
           || deq_exp.size() > 0) begin
      cycles(1);
    end
    quiet();
    wait_idle();
  endtask

  // Empty the buffer and check that every cell not leaked is free. Then a census: fill the
  // whole buffer, so that every free pointer is handed out at once and a duplicate shows up,
  // and empty it again.
  task automatic drain_and_check(string what);
    longint enq_start;
    empty_everything();
    // Flushed chains drain at about one cell every two cycles
    cycles(3 * Cells + 100);
    if (int'(free_count) != Cells - ev_leaked) begin
      tb_error($sformatf(
               "%s: free count %0d, expected %0d (%0d leaked)",
               what,
               free_count,
               Cells - ev_leaked,
               ev_leaked
               ));
    end
    if (ev_flushed_pkts != n_flushed_ends_model) begin
      tb_error($sformatf(
               "%s: %0d packet ends counted flushed, model %0d",
               what,
               ev_flushed_pkts,
               n_flushed_ends_model
               ));
    end
    if (ev_flushed != n_flushed_model) begin
      tb_error($sformatf(
               "%s: %0d cells counted flushed, model %0d", what, ev_flushed, n_flushed_model));
    end
    for (int q = 0; q < Queues; q++) begin
      if (queue_nonempty[q]) tb_error($sformatf("%s: queue %0d not empty at the end", what, q));
    end
    enq_start = n_enq;
    fill_until_full(8 * Cells);
    if (n_enq - enq_start != Cells - ev_leaked) begin
      tb_error($sformatf(
               "%s: census took %0d cells, expected %0d", what, n_enq - enq_start, Cells - ev_leaked
               ));
    end
    dequeue_all();
    if (out_ptrs.size() != Cells - ev_leaked) begin
      tb_error($sformatf("%s: census dequeued %0d cells", what, out_ptrs.size()));
    end
    empty_everything();
    cycles(20);
    if (int'(free_count) != Cells - ev_leaked) begin
      tb_error($sformatf("%s: free count %0d after the census", what, free_count));
    end
  endtask

  task automatic fill_until_full(int limit);
    int refused;
    refused = 0;
    enq_pct = 100;
    while (refused < 200 && limit > 0) begin
      cycles(1);
      limit--;
      if (offer && !enq_ready) refused++;
      else refused = 0;
    end
    enq_pct = 0;
  endtask

  task automatic issue_flush(int dst);
    while (cyc - last_flush < 6 * Classes + 20) cycles(1);
    flush_cmds.push_back(dst);
    cycles(2);
  endtask

  // A flush command in the cycle of a forced dequeue of queue q, which is an even cycle
  task automatic issue_flush_at_deq(int dst, int q);
    while (cyc % 2 != 0) cycles(1);
    flush_cmds.push_back(dst);
    deq_force_q = q;
    cycles(2);
  endtask

  function automatic bit flush_busy();
    if (flush_cmds.size() > 0 || flush_effect >= cyc || flush_skip_exp.size() > 0) return 1'b1;
    foreach (flush_pending[d]) if (flush_pending[d]) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------

  task automatic test_random(int length);
    deq_any_pct = 3;
    set_traffic(60, 70, 80, 85, 5);
    for (int k = 0; k < length / 2000; k++) begin
      cycles(1500);
      for (int c = 0; c < LBS_MAX_CLASSES; c++) ctrl.class_thresh[c] = 16'($urandom_range(1, 40));
      ctrl.reserve_cells = 16'($urandom_range(0, Cells));
      if (rand_pct() < 50) issue_flush($urandom_range(Nodes - 1));
      enq_pct = $urandom_range(20, 100);
      deq_pct = $urandom_range(20, 100);
      cycles(500);
    end
    deq_any_pct = 0;
    drain_and_check("random");
  endtask

  task automatic test_full();
    fill_until_full(8 * Cells);
    if (n_enq != Cells)
      tb_error($sformatf("full: %0d cells accepted, buffer holds %0d", n_enq, Cells));
    if (free_count != 0) tb_error($sformatf("full: free count %0d", free_count));
    if (!free_low && ctrl.reserve_cells > 0) tb_error($sformatf("full: free_low not asserted"));
    drain_and_check("full");
    // Second round on recycled pointers
    n_enq = 0;
    fill_until_full(8 * Cells);
    if (n_enq != Cells) tb_error($sformatf("full again: %0d cells accepted", n_enq));
    drain_and_check("full again");
  endtask

  // Each bank runs out of free cells alone while the other still has some
  task automatic test_bank_empty();
    fill_until_full(8 * Cells);
    if (n_enq != Cells) tb_error($sformatf("bank: %0d cells accepted", n_enq));
    // Dequeue all, then free half the cells of one bank only
    dequeue_all();
    for (int b = 0; b < 2; b++) begin
      longint enq_start;
      longint bank_start[2];
      int freed;
      freed = 0;
      enq_start = n_enq;
      for (int i = out_ptrs.size() - 1; i >= 0; i--) begin
        if (out_ptrs[i] / BankCells == b && freed < BankCells / 2) begin
          force_frees.push_back(out_ptrs[i]);
          freed++;
        end
      end
      while (force_frees.size() > 0) cycles(1);
      cycles(20);
      // The cell refused last may already have taken one of them
      if (int'(free_count) + (n_enq - enq_start) != freed) begin
        tb_error($sformatf("bank %0d: free count %0d after %0d freed", b, free_count, freed));
      end
      fill_until_full(8 * Cells);
      if (n_enq - enq_start != freed) begin
        tb_error($sformatf("bank %0d: %0d cells accepted into %0d free", b, n_enq - enq_start, freed
                 ));
      end
      bank_start = n_bank_deq;
      dequeue_all();
      if (n_bank_deq[b] - bank_start[b] != freed || n_bank_deq[1-b] != bank_start[1-b]) begin
        tb_error($sformatf(
                 "bank %0d: cells went to %0d and %0d",
                 b,
                 n_bank_deq[0] - bank_start[0],
                 n_bank_deq[1] - bank_start[1]
                 ));
      end
    end
    drain_and_check("bank empty");
  endtask

  task automatic enqueue_n(int n);
    longint target;
    target  = n_enq + n;
    enq_pct = 100;
    while (n_enq < target) cycles(1);
    enq_pct = 0;
    wait_idle();
  endtask

  task automatic dequeue_all();
    deq_pct = 100;
    while (visible_total() > 0 || pending.size() > 0) cycles(1);
    deq_pct = 0;
    wait_idle();
  endtask

  // Wait for a cycle of the given parity; test code then acts in that cycle
  task automatic to_parity(int parity);
    cycles(1);
    if (cyc % 2 != parity) cycles(1);
  endtask

  // Periodic one- and two-beat cells against a read in every even cycle
  task automatic test_r1();
    int per_bank[2];
    int keep[$];
    // Two anchor cells in each bank, read in every slot and never freed
    enqueue_n(8);
    dequeue_all();
    per_bank = '{0, 0};
    foreach (out_ptrs[i]) begin
      int b;
      b = out_ptrs[i] / BankCells;
      if (per_bank[b] < 2) begin
        anchor.push_back(out_ptrs[i]);
        per_bank[b]++;
      end else begin
        keep.push_back(out_ptrs[i]);
      end
    end
    if (per_bank[0] == 0 || per_bank[1] == 0)
      tb_error($sformatf("r1: first cells all in one bank"));
    out_ptrs = keep;
    read_pct = 100;
    free_pct = 100;
    while (out_ptrs.size() > 0) cycles(1);
    read_pct = 0;
    wait_idle();
    anchor_mode  = 1'b1;
    stall_free   = 0;
    n_bank_deq   = '{0, 0};
    enq_pattern  = '{1, 1, 1, 0, 0, 1, 0, 1, 1, 0, 0, 0, 1};
    pattern_pos  = 0;
    pattern_wait = 0;
    begin
      longint enq_start;
      int refused;
      enq_start = n_enq;
      refused   = 0;
      while (refused < 200) begin
        cycles(1);
        if (offer && !enq_ready) refused++;
        else refused = 0;
      end
      enq_pattern.delete();
      if (n_enq - enq_start != Cells - anchor.size()) begin
        tb_error($sformatf(
                 "r1: %0d cells accepted, %0d were free", n_enq - enq_start, Cells - anchor.size()
                 ));
      end
    end
    if (stall_free != 0) begin
      tb_error($sformatf("r1: ingress refused in %0d cycles with cells free", stall_free));
    end
    anchor_mode = 1'b0;
    dequeue_all();
    if (n_bank_deq[0] != BankCells - per_bank[0] || n_bank_deq[1] != BankCells - per_bank[1]) begin
      tb_error($sformatf("r1: cells per bank %0d and %0d", n_bank_deq[0], n_bank_deq[1]));
    end

    // Bank 0 nearly empty and read in every slot, bank 1 with 64 free cells: a cell that
    // arrives while its bank's buffered cell waits for the read must go to the other bank
    begin
      int freed1;
      longint enq_start;
      freed1 = 0;
      foreach (out_ptrs[i]) begin
        if (out_ptrs[i] / BankCells == 0) force_frees.push_back(out_ptrs[i]);
        else if (freed1 < 64) begin
          force_frees.push_back(out_ptrs[i]);
          freed1++;
        end
      end
      while (force_frees.size() > 0) cycles(1);
      wait_idle();
      anchor_bank = 0;
      anchor_mode = 1'b1;
      stall_free = 0;
      enq_start = n_enq;
      enq_pattern = '{0};
      pattern_pos = 0;
      pattern_wait = 0;
      while (n_enq - enq_start < 60) cycles(1);
      enq_pattern.delete();
      if (stall_free != 0) begin
        tb_error($sformatf("r1: ingress refused in %0d cycles with one bank read", stall_free));
      end
      anchor_mode = 1'b0;
      anchor_bank = -1;
    end
    foreach (anchor[i]) out_ptrs.push_back(anchor[i]);
    anchor.delete();
    drain_and_check("r1");
  endtask

  // One queue dequeued in every slot, fed one cell per slot after a lead of three
  task automatic test_backlog();
    int q;
    longint first;
    q = Queues - 1;
    enq_queue = q;
    enqueue_n(3);
    enq_pattern = '{1};
    pattern_pos = 0;
    pattern_wait = 0;
    deq_only = q;
    deq_pct = 100;
    read_pct = 100;
    free_pct = 100;
    cycles(20);
    first = n_deq_ok;
    slots_missed = 0;
    deq_every_slot = 1'b1;
    cycles(4 * Cells);
    deq_every_slot = 1'b0;
    if (slots_missed != 0)
      tb_error($sformatf("backlog: %0d slots without a dequeue", slots_missed));
    if (n_deq_ok - first < 2 * Cells - 2) begin
      tb_error($sformatf("backlog: only %0d dequeues", n_deq_ok - first));
    end
    if (n_deq_empty != 0)
      tb_error($sformatf("backlog: %0d dequeues found the queue empty", n_deq_empty));
    // Then one cell per cycle, so that the queue grows
    enq_pattern = '{0};
    cycles(2 * Cells);
    enq_pattern.delete();
    deq_only  = -1;
    enq_queue = -1;
    drain_and_check("backlog");
  endtask

  // Enqueue and dequeue of one queue in one cycle, with 0, 1 and 2 visible cells, and with the
  // handshake one cycle enq_start the dequeue
  task automatic test_same_cycle();
    for (int depth = 0; depth < 3; depth++) begin
      for (int lag = 0; lag < 2; lag++) begin
        int q;
        longint hs;
        q = (depth * 2 + lag) % Queues;
        enq_queue = q;
        if (depth > 0) enqueue_n(depth);
        if (vis[q].size() != depth) tb_error($sformatf("same cycle: setup of queue %0d", q));
        to_parity(lag);
        hs = cyc;
        new_offer();
        deq_force_q = q;
        cycles(1);
        if (offer || cells[next_id-1].hs != hs) begin
          tb_error($sformatf("same cycle: handshake not in cycle %0d", hs));
        end
        wait_idle();
        if (vis[q].size() != ((depth > 0) ? depth : 1)) begin
          tb_error($sformatf(
                   "same cycle: queue %0d holds %0d, expected %0d",
                   q,
                   vis[q].size(),
                   (depth > 0) ? depth : 1
                   ));
        end
        deq_only = q;
        dequeue_all();
        deq_only = -1;
      end
    end
    enq_queue = -1;
    // Both dequeues of the empty queue find it empty: the new cell is not visible yet
    if (n_deq_empty != 2)
      tb_error($sformatf("same cycle: %0d empty dequeues, expected 2", n_deq_empty));
    drain_and_check("same cycle");
  endtask

  // A flush of one destination with a dequeue from c - 3 to c + 3 and enqueues around it
  task automatic test_flush_race();
    int dst;
    dst = 1 % Nodes;
    for (int offset = -3; offset <= 3; offset++) begin
      int q;
      q = dst * Classes + ((offset + 3) % Classes);
      enq_dst = dst;
      enq_pct = 100;
      cycles(5 * Classes);
      enq_pct = 0;
      wait_idle();
      while (cyc - last_flush < 6 * Classes + 20) cycles(1);
      enq_pct = 100;
      if (offset < 0) begin
        to_parity(0);
        deq_force_q = q;
        cycles(-offset);
        flush_cmds.push_back(dst);
      end else begin
        to_parity(offset % 2);
        flush_cmds.push_back(dst);
        if (offset > 0) cycles(offset);
        deq_force_q = q;
      end
      cycles(6);
      enq_pct = 0;
      wait_idle();
      cycles(6 * Classes + 20);
    end
    enq_dst = -1;

    // Commands in three consecutive cycles, the third repeating the first destination after
    // its detach was picked, so that it is served again
    if (Nodes > 1) begin
      longint picks0;
      enq_pct = 100;
      cycles(Cells / 4);
      quiet();
      wait_idle();
      while (cyc - last_flush < 6 * Classes + 20) cycles(1);
      picks0 = n_flush_picks;
      for (int k = 0; k < 3; k++) flush_cmds.push_back((k == 1) ? 1 : 0);
      cycles(1);
      while (flush_busy()) cycles(1);
      if (n_flush_picks - picks0 != 3) begin
        tb_error($sformatf("flush race: %0d detaches for 3 commands", n_flush_picks - picks0));
      end
    end
    drain_and_check("flush race");
  endtask

  // Flush commands in consecutive cycles under traffic: first two destinations, then count
  // commands, which name every destination once before any repeats
  task automatic test_flush_b2b(int count);
    int order[$];
    longint picks0;
    set_traffic(60, 70, 80, 85, 5);
    cycles(Cells / 2);
    for (int round = 0; round < 2; round++) begin
      int n;
      n = (round == 0) ? 2 : count;
      order.delete();
      while (order.size() < n) begin
        int perm[$];
        for (int d = 0; d < Nodes; d++) perm.push_back(d);
        perm.shuffle();
        foreach (perm[i]) if (order.size() < n) order.push_back(perm[i]);
      end
      if (round == 0 && order[0] == order[1]) order[1] = (order[0] + 1) % Nodes;
      picks0 = n_flush_picks;
      foreach (order[i]) flush_cmds.push_back(order[i]);
      cycles(1);
      while (flush_busy()) cycles(1);
      // A repeat that comes after its destination was picked is served again
      if (n_flush_picks - picks0 < ((n < Nodes) ? n : Nodes) || n_flush_picks - picks0 > n) begin
        tb_error($sformatf("flush b2b: %0d detaches for %0d commands", n_flush_picks - picks0, n));
      end
      $display("flush b2b: %0d commands, %0d detaches, done %0d cycles after the first", n,
               n_flush_picks - picks0, cyc - last_flush + n - 1);
      cycles(Cells / 4);
    end
    quiet();
    drain_and_check("flush b2b");
  endtask

  // Back-to-back flush commands while filler launches hold the numbering unit's skip path busy,
  // so that its walker cannot write a skip back and each pick waits for its ready. Traffic goes
  // to every destination but the last, which carries the filler.
  task automatic test_flush_busy(int count);
    int order[$];
    longint picks0;
    longint waits0;
    enq_dst_max = Nodes - 2;
    skip_busy   = 1'b1;
    set_traffic(60, 70, 80, 85, 5);
    cycles(Cells / 2);
    for (int round = 0; round < 3; round++) begin
      order.delete();
      while (order.size() < count) begin
        int perm[$];
        for (int d = 0; d < Nodes; d++) perm.push_back(d);
        perm.shuffle();
        foreach (perm[i]) if (order.size() < count) order.push_back(perm[i]);
      end
      picks0 = n_flush_picks;
      waits0 = n_ready_waits;
      foreach (order[i]) flush_cmds.push_back(order[i]);
      // Busy spells of the skip path, with short breaks in which the walker catches up
      while (flush_busy()) begin
        filler_on = 1'b1;
        cycles($urandom_range(40, 300));
        filler_on = 1'b0;
        cycles($urandom_range(1, 12));
      end
      if (n_flush_picks - picks0 < ((count < Nodes) ? count : Nodes) ||
          n_flush_picks - picks0 > count) begin
        tb_error($sformatf(
                 "flush busy: %0d detaches for %0d commands", n_flush_picks - picks0, count));
      end
      if (n_ready_waits == waits0) tb_error("flush busy: no pick waited for the transmitter");
      $display(
          "flush busy: %0d commands, %0d detaches, %0d cycles of picks held by the transmitter",
          count, n_flush_picks - picks0, n_ready_waits - waits0);
      cycles(Cells / 4);
    end
    quiet();
    wait_idle();
    cycles(20);
    $display("flush busy: %0d cells and %0d filler cells numbered", n_launched, n_filler);
    if (n_filler == 0 || n_launched == 0) tb_error("flush busy: nothing launched");
    drain_and_check("flush busy");
  endtask

  // A dequeue reads the bad link entry of its queue's new head, and a flush of the destination
  // drops the read while it is in flight. The reclaim walk reads the same entry and counts the
  // double error, and the cells behind it are leaked: one count in all, not two.
  task automatic test_ecc_link_flush();
    if (!CFG.secded) return;
    for (int round = 0; round < 4; round++) begin
      int q;
      int dst;
      int in_queue;
      longint ded0;
      longint leaked0;
      longint flushed0;
      dst = round % Nodes;
      q = dst * Classes + (round % Classes);
      enq_queue = q;
      enq_pct = 100;
      while (vis[q].size() + pending.size() < 5 + round) cycles(1);
      quiet();
      enq_queue = -1;
      wait_idle();
      in_queue = vis[q].size();
      ded0 = ev_link_ded;
      leaked0 = ev_leaked;
      flushed0 = n_flushed_model;
      flip_all_links(2);
      // The flush command comes in the dequeue cycle in even rounds, where the pick waits a cycle
      // for the dequeue, and in the cycle after it in odd rounds
      if (round % 2 == 0) issue_flush_at_deq(dst, q);
      else begin
        flush_with_deq = dst;
        deq_force_q = q;
      end
      cycles(3 * Cells);
      if (n_flushed_model - flushed0 != in_queue - 1) begin
        tb_error($sformatf(
                 "ecc link flush: %0d cells flushed, expected %0d",
                 n_flushed_model - flushed0,
                 in_queue - 1
                 ));
      end
      if (ev_link_ded - ded0 != 1) begin
        tb_error($sformatf(
                 "ecc link flush: %0d double errors counted for one bad entry", ev_link_ded - ded0
                 ));
      end
      if (ev_leaked - leaked0 != in_queue - 2) begin
        tb_error($sformatf(
                 "ecc link flush: %0d cells leaked, expected %0d", ev_leaked - leaked0, in_queue - 2
                 ));
      end
      $display("ecc link flush: %0d cells, %0d flushed, %0d double error, %0d leaked", in_queue,
               n_flushed_model - flushed0, ev_link_ded - ded0, ev_leaked - leaked0);
    end
    drain_and_check("ecc link flush");
  endtask

  task automatic test_ecc_cbuf();
    if (!CFG.secded) return;
    for (int kind = 1; kind <= 3; kind++) begin
      longint sec0;
      longint ded0;
      longint reads0;
      sec0 = ev_cbuf_sec;
      ded0 = ev_cbuf_ded;
      inject_kind = kind;
      inject_pct = 100;
      set_traffic(50, 100, 100, 100, 0);
      reads0 = n_read;
      cycles(2000);
      quiet();
      wait_idle();
      inject_pct = 0;
      if (kind == 2) begin
        if (ev_cbuf_ded - ded0 != n_read - reads0 || ev_cbuf_sec != sec0) begin
          tb_error($sformatf(
                   "ecc cell: %0d double and %0d single errors counted for %0d reads",
                   ev_cbuf_ded - ded0,
                   ev_cbuf_sec - sec0,
                   n_read - reads0
                   ));
        end
      end else begin
        if (ev_cbuf_sec - sec0 != n_read - reads0 || ev_cbuf_ded != ded0) begin
          tb_error($sformatf(
                   "ecc cell: %0d single and %0d double errors counted for %0d reads",
                   ev_cbuf_sec - sec0,
                   ev_cbuf_ded - ded0,
                   n_read - reads0
                   ));
        end
      end
      if (n_read == reads0) tb_error($sformatf("ecc cell: no reads"));
    end
    drain_and_check("ecc cell");
  endtask

  // Fill a few queues without dequeues and return the number of link entries that draining them
  // reads, one for each cell after the second, and the number of queues with such cells
  task automatic load_queues(output int live, output int multi);
    enq_pct = 100;
    cycles(Cells / 4);
    quiet();
    wait_idle();
    live  = 0;
    multi = 0;
    for (int q = 0; q < Queues; q++) begin
      if (vis[q].size() > 2) begin
        live += vis[q].size() - 2;
        multi++;
      end
    end
  endtask

  task automatic test_ecc_link();
    int live;
    int multi;
    longint leaked0;
    if (!CFG.secded) return;

    // Single errors in every entry, then every queue drained
    load_queues(live, multi);
    flip_all_links(1);
    deq_pct = 100;
    while (visible_total() > 0) cycles(1);
    quiet();
    wait_idle();
    if (ev_link_sec != live || ev_link_ded != 0) begin
      tb_error($sformatf(
               "ecc link: %0d single, %0d double errors counted, %0d entries read",
               ev_link_sec,
               ev_link_ded,
               live
               ));
    end

    // Double errors: every queue with three or more cells is cut after its first dequeue
    load_queues(live, multi);
    for (int q = 0; q < Queues; q++) trunc_armed[q] = vis[q].size() > 2;
    leaked0 = ev_leaked;
    flip_all_links(2);
    deq_pct = 100;
    while (visible_total() > 0) cycles(1);
    quiet();
    wait_idle();
    cycles(4);
    if (ev_link_ded != multi)
      tb_error($sformatf("ecc link: %0d double errors, expected %0d", ev_link_ded, multi));
    if (ev_leaked - leaked0 != n_leaked_model || n_leaked_model == 0) begin
      tb_error($sformatf(
               "ecc link: %0d cells leaked, model %0d", ev_leaked - leaked0, n_leaked_model));
    end

    // Double errors on the reclaim chain of a flushed destination
    enq_dst = 0;
    enq_pct = 100;
    cycles(Cells / 4);
    quiet();
    enq_dst = -1;
    wait_idle();
    leaked0 = ev_leaked;
    issue_flush(0);
    cycles(Classes + 6);
    flip_all_links(2);
    cycles(2 * Cells);
    if (ev_leaked == leaked0)
      tb_error($sformatf("ecc link: nothing leaked from the reclaim chain"));
    drain_and_check("ecc link");
  endtask

  task automatic test_ecc_free();
    longint enq_start;
    int free0;
    if (!CFG.secded) return;

    // Single errors in every ring entry: every cell still allocatable
    flip_all_rings(0, 1);
    flip_all_rings(1, 1);
    fill_until_full(8 * Cells);
    if (n_enq != Cells)
      tb_error($sformatf("ecc free: %0d cells accepted after single errors", n_enq));
    if (ev_free_sec == 0 || ev_free_sec > Cells || ev_free_ded != 0) begin
      tb_error($sformatf("ecc free: %0d single, %0d double errors", ev_free_sec, ev_free_ded));
    end
    drain_and_check("ecc free single");

    // Double errors in each bank's ring: each bad entry loses its cell, and nothing else is lost
    for (int b = 0; b < 2; b++) begin
      longint ded0;
      longint leaked0;
      ded0 = ev_free_ded;
      leaked0 = ev_leaked;
      free0 = int'(free_count);
      flip_all_rings(b, 2);
      enq_start = n_enq;
      fill_until_full(8 * Cells);
      // Ingress may have given up while the ring was still reading bad entries
      cycles(BankCells + 20);
      if (ev_free_ded == ded0) tb_error($sformatf("ecc free: no double error in bank %0d", b));
      if (ev_leaked - leaked0 != ev_free_ded - ded0) begin
        tb_error($sformatf(
                 "ecc free: bank %0d: %0d leaked, %0d double errors",
                 b,
                 ev_leaked - leaked0,
                 ev_free_ded - ded0
                 ));
      end
      if (n_enq - enq_start + ev_leaked - leaked0 != free0) begin
        tb_error($sformatf(
                 "ecc free: bank %0d: %0d accepted and %0d leaked of %0d free",
                 b,
                 n_enq - enq_start,
                 ev_leaked - leaked0,
                 free0
                 ));
      end
      drain_and_check("ecc free double");
    end
  endtask

  // Single errors in the link RAM, both free rings and the cells, read back under traffic: every
  // event is counted, also in cycles where two RAMs report one
  task automatic test_ecc_two();
    int live;
    int multi;
    int free_at_flip;
    longint flipped_reads;
    longint link0;
    longint both;
    longint reads0;
    if (!CFG.secded) return;
    load_queues(live, multi);
    free_at_flip = int'(free_count);
    flip_all_links(1);
    flip_all_rings(0, 1);
    flip_all_rings(1, 1);
    flip_time = cyc;
    link0 = ev_link_sec;
    reads0 = n_read;
    both = 0;
    n_link_flipped = 0;
    inject_kind = 1;
    inject_pct = 100;
    set_traffic(40, 100, 100, 100, 0);
    for (int k = 0; k < 4000; k++) begin
      cycles(1);
      if (int'(ev.cbuf_sec) + int'(ev.link_sec) + int'(ev.free_sec) >= 2) both++;
    end
    quiet();
    inject_pct = 0;
    wait_idle();
    if (ev_link_sec - link0 != n_link_flipped || n_link_flipped == 0) begin
      tb_error($sformatf(
               "ecc two: %0d link errors counted, %0d flipped entries read",
               ev_link_sec - link0,
               n_link_flipped
               ));
    end
    if (ev_cbuf_sec != n_read - reads0 || ev_cbuf_ded != 0) begin
      tb_error($sformatf(
               "ecc two: %0d cell errors counted for %0d reads", ev_cbuf_sec, n_read - reads0));
    end
    if (ev_free_sec == 0 || ev_free_sec > free_at_flip || ev_free_ded != 0) begin
      tb_error($sformatf(
               "ecc two: %0d single and %0d double free-list errors, %0d entries flipped",
               ev_free_sec,
               ev_free_ded,
               free_at_flip
               ));
    end
    if (both == 0) tb_error("ecc two: no cycle with errors from two RAMs");
    $display("ecc two: %0d cycles with errors from two RAMs", both);
    drain_and_check("ecc two");
  endtask

  task automatic test_reset();
    enq_pct  = 70;
    deq_pct  = 80;
    read_pct = 80;
    free_pct = 90;
    cycles(1500);
    issue_flush(0);
    cycles(3);
    // Reset in the middle of traffic, with a cell offered throughout
    #0.2 rst_n = 1'b0;
    model_reset();
    new_offer();
    cycles(3);
    ev_leaked = 0;
    ev_flushed = 0;
    ev_flushed_pkts = 0;
    n_flushed_model = 0;
    n_flushed_ends_model = 0;
    // A dequeue in the first cycle after reset finds every queue empty
    deq_force_q = 0;
    #0.4 rst_n = 1'b1;
    while (!init_done) cycles(1);
    if (n_deq_empty == 0) tb_error($sformatf("reset: no dequeue right after reset"));
    cycles(4);
    test_random(4000);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------

  initial begin
    string test;
    int length;
    int flushes;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("cycles=%d", length)) length = 20000;
    if (!$value$plusargs("flushes=%d", flushes)) flushes = Nodes;
    ctrl = '0;
    for (int c = 0; c < LBS_MAX_CLASSES; c++) ctrl.class_thresh[c] = 16'(8 + c);
    ctrl.reserve_cells = 16'(Cells / 8);
    enq_valid = 1'b0;
    enq = '0;
    deq_valid = 1'b0;
    deq = '0;
    cbuf_req_valid = 1'b0;
    cbuf_req = '0;
    next_id = 0;
    cyc = 0;
    last_flush = -1000;
    flip_time = -1000;
    enq_queue = -1;
    enq_dst = -1;
    enq_dst_max = Nodes - 1;
    filler_on = 1'b0;
    skip_busy = 1'b0;
    flush_with_deq = -1;
    launch_valid = 1'b0;
    launch_flow = '0;
    launch_idx = '0;
    launch_nends = '0;
    deq_only = -1;
    deq_force_q = -1;
    deq_every_slot = 1'b0;
    check_over = 1'b1;
    deq_any_pct = 0;
    anchor_bank = -1;
    free_pct = 100;
    drop_pct = 0;
    inject_pct = 0;
    inject_kind = 1;
    quiet();
    model_reset();

    do_reset();
    if (int'(free_count) != Cells)
      tb_error($sformatf("free count %0d after initialization", free_count));

    case (test)
      "random": test_random(length);
      "short": test_random(6000);
      "full": test_full();
      "bank_empty": test_bank_empty();
      "r1": test_r1();
      "backlog": test_backlog();
      "same_cycle": test_same_cycle();
      "flush_race": test_flush_race();
      "flush_b2b": test_flush_b2b(flushes);
      "flush_busy": test_flush_busy(flushes);
      "ecc_link_flush": test_ecc_link_flush();
      "ecc_cbuf": test_ecc_cbuf();
      "ecc_link": test_ecc_link();
      "ecc_free": test_ecc_free();
      "ecc_two": test_ecc_two();
      "reset": test_reset();
      default: $fatal(1, "unknown test %s", test);
    endcase

    $display("enqueued %0d, dequeued %0d (+%0d empty), read %0d, flushed %0d, leaked %0d", n_enq,
             n_deq_ok, n_deq_empty, n_read, ev_flushed, ev_leaked);
    $display("events: cell %0d/%0d, link %0d/%0d, free %0d/%0d", ev_cbuf_sec, ev_cbuf_ded,
             ev_link_sec, ev_link_ded, ev_free_sec, ev_free_ded);
    $display(
        "CIOQ counts: %0d cycles checked, most cells of one destination %0d, most long cells %0d",
        n_dst_checks, dst_cells_max, long_cells_max);
    if (n_dst_checks == 0) tb_error("dst_cells never checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
