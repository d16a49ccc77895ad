// Reassembly of second-stage cells into packets, one context per source and class.
// A context holds the expected sequence number and end count, its state and one partial 128-byte
// beat. Each cell reads its context, checks for a sequence gap, and is cut at its packet ends into
// chunks that each start a packet at byte 0 or continue one; the chunks of one cell leave together
// on up to six lanes toward lbs_egress. The control word and the partial beat live in two RAMs,
// read at the stages that need them, and the last write of each is forwarded to a cell that read
// its context before that write landed.
module lbs_reasm #(
    parameter lbs_pkg::lbs_cfg_t CFG = lbs_pkg::LBS_CFG_DEFAULT,
    parameter type cell_t = lbs_pkg::lbs_out_cell_t,
    parameter type purge_t = lbs_pkg::lbs_purge_t,
    parameter type chunk_t = lbs_pkg::lbs_chunk_t,
    parameter type ev_t = lbs_pkg::lbs_reasm_ev_t,
    parameter int unsigned LANES = 6
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             out_valid,
    // The match slot of the cell is not needed here
    // verilator lint_off UNUSEDSIGNAL
    input  cell_t                            out_cell,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                             purge_valid,
    input  purge_t                           purge,
    output logic   [              LANES-1:0] chunk_valid,
    output chunk_t [              LANES-1:0] chunk,
    output logic                             src_purge_valid,
    output logic   [lbs_pkg::LBS_NODE_W-1:0] src_purge,
    output ev_t                              ev
);

  import lbs_pkg::*;

  localparam int unsigned NodeW = node_bits(CFG);
  localparam int unsigned ClassW = (CFG.classes > 1) ? LBS_CLASS_W : 0;
  localparam int unsigned CtxW = NodeW + ClassW;
  localparam int unsigned Contexts = CFG.nodes * CFG.classes;
  localparam int unsigned PartialWords = LBS_BEAT_W / 128;
  localparam int unsigned WordW = 128;
  localparam int unsigned WordCodeW = CFG.secded ? WordW + secded_check_bits(WordW) : WordW;
  localparam int unsigned TokenDelay = 8;
  localparam int unsigned StaleDelay = 3;

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_INPKT = 2'd1,
    ST_HUNT  = 2'd2
  } ctx_state_e;

  typedef struct packed {
    logic [LBS_SEQ_W-1:0]  exp_seq;
    logic [LBS_ENDS_W-1:0] exp_ends;
    ctx_state_e            state;
    logic [6:0]            fill;
    logic                  sent;      // chunks of the open packet already went to lbs_egress
  } ctl_t;

  localparam int unsigned CtlW = $bits(ctl_t);
  localparam int unsigned CtlCodeW = CFG.secded ? CtlW + secded_check_bits(CtlW) : CtlW;

  typedef struct packed {
    logic       valid;
    logic       purge;
    logic       first;
    logic       last;
    logic       uses_partial;
    logic [9:0] offset;        // payload byte at lane byte 0, two's complement
    logic [7:0] nbytes;
  } lane_ctl_t;

  typedef struct packed {
    logic [LBS_NODE_W-1:0]                       src;
    logic [LBS_CLASS_W-1:0]                      cls;
    logic [CtxW-1:0]                             ctx;
    logic [LBS_SEQ_W-1:0]                        seq;
    logic [LBS_ENDS_W-1:0]                       ends;
    logic [LBS_MAX_ENDS-1:0][LBS_BYTE_IDX_W-1:0] end_off;
    logic [2:0]                                  nends;
    logic                                        aborted;
    logic                                        starts_pkt;
    logic [LBS_BYTE_IDX_W-1:0]                   valid_bytes;
  } meta_t;

  typedef struct packed {
    logic [LBS_NODE_W-1:0]  src;
    logic [LBS_CLASS_W-1:0] cls;
    logic [CtxW-1:0]        ctx;
  } ident_t;

  function automatic logic [CtxW-1:0] ctx_of(logic [LBS_NODE_W-1:0] src,
                                             logic [LBS_CLASS_W-1:0] cls);
    return CtxW'({src, cls} >> (LBS_CLASS_W - ClassW));
  endfunction


  // ---------------------------------------------------------------------------------------------
  // Input register (stage 0) and control RAM read
  // ---------------------------------------------------------------------------------------------

  logic                      s0_valid;
  meta_t                     s0_meta;
  logic  [LBS_PAYLOAD_W-1:0] s0_payload;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
    end else begin
      s0_valid <= out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid) begin
      s0_meta.src         <= out_cell.src;
      s0_meta.cls         <= (CFG.classes > 1) ? out_cell.cls : '0;
      s0_meta.ctx         <= ctx_of(out_cell.src, out_cell.cls);
      s0_meta.seq         <= out_cell.seq;
      s0_meta.ends        <= out_cell.ends;
      s0_meta.end_off     <= out_cell.desc.end_off;
      s0_meta.nends       <= out_cell.desc.nends;
      s0_meta.aborted     <= out_cell.desc.aborted;
      s0_meta.starts_pkt  <= out_cell.desc.starts_pkt;
      s0_meta.valid_bytes <= out_cell.desc.valid_bytes;
      s0_payload          <= out_cell.payload;
    end
  end

  logic                ctl_we;
  logic [    CtxW-1:0] ctl_waddr;
  ctl_t                ctl_wdata;
  logic [CtlCodeW-1:0] ctl_wcode;
  logic [CtlCodeW-1:0] ctl_rcode_ram;
  logic [CtlCodeW-1:0] ctl_rcode;
  ctl_t                ctl_rdata;
  logic                ctl_single;
  logic                ctl_double;

  lbs_ram_1r1w #(
      .DEPTH(Contexts),
      .WIDTH(CtlCodeW)
  ) u_ctl_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (s0_valid),
      .raddr(s0_meta.ctx),
      .rdata(ctl_rcode_ram),
      .we   (ctl_we),
      .waddr(ctl_waddr),
      .wdata(ctl_wcode)
  );

  assign ctl_rcode = ctl_rcode_ram;

  if (CFG.secded) begin : gen_ctl_ecc
    lbs_secded_enc #(
        .DATA_W(CtlW)
    ) u_enc (
        .data(ctl_wdata),
        .code(ctl_wcode)
    );
    lbs_secded_dec #(
        .DATA_W(CtlW)
    ) u_dec (
        .code      (ctl_rcode),
        .data      (ctl_rdata),
        .single_err(ctl_single),
        .double_err(ctl_double)
    );
  end else begin : gen_ctl_plain
    assign ctl_wcode  = ctl_wdata;
    assign ctl_rdata  = ctl_rcode;
    assign ctl_single = 1'b0;
    assign ctl_double = 1'b0;
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 1: context word out of the RAM, decoded
  // ---------------------------------------------------------------------------------------------

  logic                      s1_valid;
  meta_t                     s1_meta;
  logic  [LBS_PAYLOAD_W-1:0] s1_payload;

  logic                      s2_valid;
  meta_t                     s2_meta;
  logic  [LBS_PAYLOAD_W-1:0] s2_payload;
  ctl_t                      s2_ctl;
  logic                      s2_single;
  logic                      s2_double;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_meta    <= s0_meta;
    s1_payload <= s0_payload;
    s2_meta    <= s1_meta;
    s2_payload <= s1_payload;
    s2_ctl     <= ctl_rdata;
    s2_single  <= ctl_single;
    s2_double  <= ctl_double;
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: sequence check, state and the context's next control word
  // ---------------------------------------------------------------------------------------------

  // Contexts without a baseline: all after reset, all of a source after its purge
  logic [      Contexts-1:0]                 stale_q;
  logic                                      stale_next;
  logic                                      stale_s2_q;
  logic [    StaleDelay-1:0]                 purge_pipe_valid;
  logic [    StaleDelay-1:0][LBS_NODE_W-1:0] purge_pipe_src;

  // Last control write, for a cell that read its context before it landed
  logic                                      ctl_last_valid;
  logic [          CtxW-1:0]                 ctl_last_ctx;
  ctl_t                                      ctl_last;

  logic                                      forwarded;
  ctl_t                                      ctl_cur;
  logic                                      stale_cur;
  logic                                      ded_reset;
  logic                                      no_base;
  logic                                      gap;
  logic [     LBS_SEQ_W-1:0]                 lost_cells;
  logic [    LBS_ENDS_W-1:0]                 end_delta;
  logic                                      hunting;
  logic                                      in_packet;
  logic                                      cont;
  logic                                      skip0;
  logic                                      discard_open;
  logic                                      purge_lane;
  logic                                      purged_ev;
  logic [    LBS_ENDS_W-1:0]                 lost_pkts;
  logic [               6:0]                 fill0;
  logic                                      sent0;
  logic [               9:0]                 seg0_len;
  logic [               9:0]                 len0;
  logic                                      abort_last;
  logic                                      seg0_aborted;
  logic                                      aborted_ev;
  logic [LBS_BYTE_IDX_W-1:0]                 last_end;
  logic [               9:0]                 tail_start;
  logic [               9:0]                 tail_len;
  logic [               1:0]                 full0;
  ctl_t                                      ctl_next;

  assign forwarded = ctl_last_valid && (ctl_last_ctx == s2_meta.ctx);
  assign ctl_cur   = forwarded ? ctl_last : s2_ctl;
  assign stale_cur = stale_s2_q;
  assign ded_reset = !stale_cur && !forwarded && s2_double;
  assign no_base   = stale_cur || ded_reset;

  always_comb begin
    gap = !no_base && (s2_meta.seq != ctl_cur.exp_seq);
    lost_cells = gap ? s2_meta.seq - ctl_cur.exp_seq : '0;
    end_delta = s2_meta.ends - ctl_cur.exp_ends;
    hunting = !no_base && (ctl_cur.state == ST_HUNT);
    in_packet = !no_base && (ctl_cur.state == ST_INPKT);
    cont = in_packet && !gap && !s2_meta.starts_pkt;
    skip0 = !s2_meta.starts_pkt && !cont;
    discard_open = in_packet && !cont;

    // A packet that lost bytes is counted at its end: in the gap's end count when the end was lost,
    // else by the cell that ends a hunt or cuts off an open packet in order
    lost_pkts = gap ? end_delta : '0;
    purged_ev = (skip0 && (s2_meta.nends != '0)) ||
        (s2_meta.starts_pkt && (in_packet || hunting) && !gap);

    // Seg0: from payload byte 0 to the first end, or to the end of the cell
    fill0 = cont ? ctl_cur.fill : '0;
    sent0 = cont && ctl_cur.sent;
    seg0_len = (s2_meta.nends != '0) ? 10'(s2_meta.end_off[0]) + 10'd1 : 10'(s2_meta.valid_bytes);
    len0 = 10'(fill0) + seg0_len;
    abort_last = s2_meta.aborted && (s2_meta.nends != '0);
    seg0_aborted = abort_last && (s2_meta.nends == 3'd1);
    aborted_ev = abort_last && !(seg0_aborted && skip0);
    purge_lane   = (discard_open && ctl_cur.sent) || ded_reset ||
                   (cont && seg0_aborted && ctl_cur.sent);

    // Tail: after the last end
    last_end = s2_meta.end_off[(s2_meta.nends=='0)?2'd0 : 2'(s2_meta.nends-3'd1)];
    tail_start = 10'(last_end) + 10'd1;
    tail_len = 10'(s2_meta.valid_bytes) - tail_start;
    full0 = (len0 >= 10'd256) ? 2'd2 : (len0 >= 10'd128) ? 2'd1 : 2'd0;

    ctl_next.exp_seq = s2_meta.seq + 1'b1;
    ctl_next.exp_ends = s2_meta.ends + LBS_ENDS_W'(s2_meta.nends);
    if (s2_meta.nends == '0) begin
      if (skip0) begin
        ctl_next.state = ST_HUNT;
        ctl_next.fill  = '0;
        ctl_next.sent  = 1'b0;
      end else begin
        ctl_next.state = ST_INPKT;
        ctl_next.fill  = 7'(len0 - {full0, 7'd0});
        ctl_next.sent  = sent0 || (full0 != 2'd0);
      end
    end else if (tail_len != '0) begin
      ctl_next.state = ST_INPKT;
      ctl_next.fill  = 7'((tail_len >= 10'd128) ? tail_len - 10'd128 : tail_len);
      ctl_next.sent  = tail_len >= 10'd128;
    end else begin
      ctl_next.state = ST_IDLE;
      ctl_next.fill  = '0;
      ctl_next.sent  = 1'b0;
    end
  end

  // Which chunks the cell gives, decided here so that stage 3 only places them
  logic [ 3:1][9:0] seg_start;
  logic [ 3:1][9:0] seg_len;
  logic [ 3:1]      seg_deliver;
  logic [10:0]      cand_valid;
  logic [10:0]      cand_last;

  always_comb begin
    cand_valid    = '0;
    cand_last     = '0;
    cand_valid[0] = purge_lane;
    for (int i = 0; i < 3; i++) begin
      if (!skip0) begin
        if (s2_meta.nends != '0) begin
          cand_valid[1+i] = !seg0_aborted && (len0 > 10'(128 * i));
          cand_last[1+i]  = len0 <= 10'(128 * (i + 1));
        end else begin
          cand_valid[1+i] = len0 >= 10'(128 * (i + 1));
        end
      end
    end
    for (int k = 1; k < 4; k++) begin
      seg_start[k] = 10'(s2_meta.end_off[k-1]) + 10'd1;
      seg_len[k] = 10'(s2_meta.end_off[k]) - 10'(s2_meta.end_off[k-1]);
      seg_deliver[k] = (3'(k) < s2_meta.nends) && !(abort_last && (3'(k) == s2_meta.nends - 3'd1));
      for (int j = 0; j < 2; j++) begin
        cand_valid[4+2*(k-1)+j] = seg_deliver[k] && (seg_len[k] > 10'(128 * j));
        cand_last[4+2*(k-1)+j]  = seg_len[k] <= 10'(128 * (j + 1));
      end
    end
    cand_valid[10] = (s2_meta.nends != '0) && (tail_len >= 10'd128);
  end

  // The next cell's stale bit is read in stage 1, with this cycle's update applied, to keep the
  // wide read out of the stage 2 decisions.
  always_comb begin
    stale_next = stale_q[s1_meta.ctx];
    if (purge_pipe_valid[StaleDelay-1] &&
        (NodeW'(s1_meta.ctx >> ClassW) == purge_pipe_src[StaleDelay-1][NodeW-1:0])) begin
      stale_next = 1'b1;
    end else if (s2_valid && (s1_meta.ctx == s2_meta.ctx)) begin
      stale_next = 1'b0;
    end
  end

  // Stale bits and purge timing. A purge in cycle p reaches this stage's flops in cycle p + 3,
  // after the cell presented in cycle p and before the one presented in cycle p + 1.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q          <= '1;
      stale_s2_q       <= 1'b1;
      purge_pipe_valid <= '0;
      purge_pipe_src   <= '0;
    end else begin
      stale_s2_q       <= stale_next;
      purge_pipe_valid <= {purge_pipe_valid[StaleDelay-2:0], purge_valid};
      purge_pipe_src   <= {purge_pipe_src[StaleDelay-2:0], purge.src};
      for (int c = 0; c < int'(Contexts); c++) begin
        if (purge_pipe_valid[StaleDelay-1] &&
            (NodeW'(c >> ClassW) == purge_pipe_src[StaleDelay-1][NodeW-1:0])) begin
          stale_q[c] <= 1'b1;
        end else if (s2_valid && (CtxW'(c) == s2_meta.ctx)) begin
          stale_q[c] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 3: control write, lane plan
  // ---------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [6:0] fill0;
    logic       sent0;
    logic [9:0] len0;
    logic [1:0] full0;
    logic [9:0] tail_start;
    logic [9:0] tail_len;
  } plan_in_t;

  logic                              s3_valid;
  ident_t                            s3_id;
  logic     [              3:1][9:0] s3_seg_start;
  logic     [              3:1][9:0] s3_seg_len;
  logic     [             10:0]      s3_cand_valid;
  logic     [             10:0]      s3_cand_last;
  logic     [              2:0]      s3_nends;
  logic     [LBS_PAYLOAD_W-1:0]      s3_payload;
  plan_in_t                          s3_plan;
  ctl_t                              s3_ctl_next;
  ev_t                               s3_ev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s3_ev    <= '0;
    end else begin
      s3_valid <= s2_valid;
      s3_ev    <= '0;
      if (s2_valid) begin
        s3_ev.gap        <= gap;
        s3_ev.lost_cells <= lost_cells;
        s3_ev.lost_pkts  <= lost_pkts;
        s3_ev.aborted    <= 3'(aborted_ev);
        s3_ev.ctx_sec    <= 2'(!stale_cur && !forwarded && s2_single);
        s3_ev.ctx_ded    <= 2'(ded_reset);
        s3_ev.purged     <= purged_ev;
      end
    end
  end

  always_ff @(posedge clk) begin
    s3_id              <= '{src: s2_meta.src, cls: s2_meta.cls, ctx: s2_meta.ctx};
    s3_seg_start       <= seg_start;
    s3_seg_len         <= seg_len;
    s3_cand_valid      <= cand_valid;
    s3_cand_last       <= cand_last;
    s3_nends           <= s2_meta.nends;
    s3_payload         <= s2_payload;
    s3_ctl_next        <= ctl_next;
    s3_plan.fill0      <= fill0;
    s3_plan.sent0      <= sent0;
    s3_plan.len0       <= len0;
    s3_plan.full0      <= full0;
    s3_plan.tail_start <= tail_start;
    s3_plan.tail_len   <= tail_len;
  end

  assign ctl_we    = s3_valid;
  assign ctl_waddr = s3_id.ctx;
  assign ctl_wdata = s3_ctl_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_last_valid <= 1'b0;
      ctl_last_ctx   <= '0;
      ctl_last       <= '0;
    end else if (s3_valid) begin
      ctl_last_valid <= 1'b1;
      ctl_last_ctx   <= s3_id.ctx;
      ctl_last       <= s3_ctl_next;
    end
  end

  // Lane plan
  lane_ctl_t [LANES-1:0]      lane_plan;
  logic      [      9:0]      partial_offset;
  logic      [      7:0]      partial_nbytes;
  logic                       partial_uses;
  logic      [      2:0]      done_count;
  logic      [      3:0]      cand_count;

  logic      [LANES-1:0]      plan_valid;
  logic      [LANES-1:0]      plan_purge;
  logic      [LANES-1:0]      plan_first;
  logic      [LANES-1:0]      plan_last;
  logic      [LANES-1:0]      plan_uses_partial;
  logic      [LANES-1:0][9:0] plan_offset;
  logic      [LANES-1:0][7:0] plan_nbytes;

  always_comb begin
    for (int l = 0; l < int'(LANES); l++) begin
      lane_plan[l].valid        = plan_valid[l];
      lane_plan[l].purge        = plan_purge[l];
      lane_plan[l].first        = plan_first[l];
      lane_plan[l].last         = plan_last[l];
      lane_plan[l].uses_partial = plan_uses_partial[l];
      lane_plan[l].offset       = plan_offset[l];
      lane_plan[l].nbytes       = plan_nbytes[l];
    end
  end

  lbs_reasm_plan #(
      .LANES(LANES)
  ) u_plan (
      .cand_valid       (s3_cand_valid),
      .cand_last        (s3_cand_last),
      .fill0            (s3_plan.fill0),
      .sent0            (s3_plan.sent0),
      .len0             (s3_plan.len0),
      .full0            (s3_plan.full0),
      .tail_start       (s3_plan.tail_start),
      .tail_len         (s3_plan.tail_len),
      .nends            (s3_nends),
      .seg_start        (s3_seg_start),
      .seg_len          (s3_seg_len),
      .next_fill        (s3_ctl_next.fill),
      .lane_valid       (plan_valid),
      .lane_purge       (plan_purge),
      .lane_first       (plan_first),
      .lane_last        (plan_last),
      .lane_uses_partial(plan_uses_partial),
      .lane_offset      (plan_offset),
      .lane_nbytes      (plan_nbytes),
      .partial_offset   (partial_offset),
      .partial_nbytes   (partial_nbytes),
      .partial_uses     (partial_uses),
      .done_count       (done_count),
      .cand_count       (cand_count)
  );

  // ---------------------------------------------------------------------------------------------
  // Stages 4 to 6: windows, partial read, merge
  // ---------------------------------------------------------------------------------------------

  logic                                          s4_valid;
  logic                                          s5_valid;
  logic                                          s6_valid;
  ident_t                                        s4_id;
  ident_t                                        s5_id;
  ident_t                                        s6_id;
  lane_ctl_t [        LANES-1:0]                 s4_lanes;
  lane_ctl_t [        LANES-1:0]                 s5_lanes;
  lane_ctl_t [        LANES-1:0]                 s6_lanes;
  logic      [              9:0]                 s4_partial_offset;
  logic      [              7:0]                 s4_partial_nbytes;
  logic                                          s4_partial_uses;
  logic                                          s5_partial_uses;
  logic                                          s6_partial_uses;
  logic      [LBS_PAYLOAD_W-1:0]                 s4_payload;
  logic      [          LANES:0][LBS_BEAT_W-1:0] window_data;
  ev_t                                           s4_ev;
  ev_t                                           s5_ev;
  ev_t                                           s6_ev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
      s6_valid <= 1'b0;
      s4_ev    <= '0;
      s5_ev    <= '0;
      s6_ev    <= '0;
    end else begin
      s4_valid       <= s3_valid;
      s5_valid       <= s4_valid;
      s6_valid       <= s5_valid;
      s4_ev          <= s3_ev;
      s4_ev.pkt_done <= s3_valid ? done_count : '0;
      s5_ev          <= s4_ev;
      s6_ev          <= s5_ev;
    end
  end

  always_ff @(posedge clk) begin
    s4_id             <= s3_id;
    s5_id             <= s4_id;
    s6_id             <= s5_id;
    s4_lanes          <= lane_plan;
    s5_lanes          <= s4_lanes;
    s6_lanes          <= s5_lanes;
    s4_partial_offset <= partial_offset;
    s4_partial_nbytes <= partial_nbytes;
    s4_partial_uses   <= partial_uses;
    s5_partial_uses   <= s4_partial_uses;
    s6_partial_uses   <= s5_partial_uses;
    s4_payload        <= s3_payload;
  end

  for (genvar l = 0; l <= LANES; l++) begin : gen_window
    logic [9:0] offset;
    logic [7:0] nbytes;
    if (l == LANES) begin : gen_partial
      assign offset = s4_partial_offset;
      assign nbytes = s4_partial_nbytes;
    end else begin : gen_lane
      assign offset = s4_lanes[l].offset;
      assign nbytes = s4_lanes[l].purge ? 8'd0 : s4_lanes[l].nbytes;
    end
    lbs_reasm_window u_window (
        .clk    (clk),
        .payload(s4_payload),
        .offset (offset),
        .nbytes (nbytes),
        .data   (window_data[l])
    );
  end

  // Partial beat RAM, read in stage 5 and written from stage 7
  logic                                   part_we;
  logic [        CtxW-1:0]                part_waddr;
  logic [  LBS_BEAT_W-1:0]                part_wdata;
  logic [PartialWords-1:0][WordCodeW-1:0] part_wcode;
  logic [PartialWords-1:0][WordCodeW-1:0] part_rcode_ram;
  logic [PartialWords-1:0][WordCodeW-1:0] part_rcode;
  logic [  LBS_BEAT_W-1:0]                part_rdata;
  logic [PartialWords-1:0]                part_single;
  logic [PartialWords-1:0]                part_double;

  lbs_ram_1r1w #(
      .DEPTH(Contexts),
      .WIDTH(PartialWords * WordCodeW)
  ) u_part_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (s5_valid),
      .raddr(s5_id.ctx),
      .rdata(part_rcode_ram),
      .we   (part_we),
      .waddr(part_waddr),
      .wdata(part_wcode)
  );

  assign part_rcode = part_rcode_ram;

  for (genvar w = 0; w < PartialWords; w++) begin : gen_part_ecc
    if (CFG.secded) begin : gen_ecc
      lbs_secded_enc #(
          .DATA_W(WordW)
      ) u_enc (
          .data(part_wdata[w*WordW+:WordW]),
          .code(part_wcode[w])
      );
      lbs_secded_dec #(
          .DATA_W(WordW)
      ) u_dec (
          .code      (part_rcode[w]),
          .data      (part_rdata[w*WordW+:WordW]),
          .single_err(part_single[w]),
          .double_err(part_double[w])
      );
    end else begin : gen_plain
      assign part_wcode[w] = part_wdata[w*WordW+:WordW];
      assign part_rdata[w*WordW+:WordW] = part_rcode[w];
      assign part_single[w] = 1'b0;
      assign part_double[w] = 1'b0;
    end
  end

  // Last partial write, for the cell one slot behind
  logic                  part_last_valid;
  logic [      CtxW-1:0] part_last_ctx;
  logic [LBS_BEAT_W-1:0] part_last;

  // The top byte of the stored beat is never data (a partial holds at most 127 bytes); it
  // carries the error mark of bytes that came from a beat with an uncorrectable error.
  localparam int unsigned ErrBit = LBS_BEAT_W - 1;

  logic                  part_forwarded;
  logic [LBS_BEAT_W-1:0] partial_cur;
  logic                  partial_err;
  logic                  partial_used;
  logic                  partial_sec;
  logic                  partial_ded;

  assign part_forwarded = part_last_valid && (part_last_ctx == s6_id.ctx);
  assign partial_cur    = part_forwarded ? part_last : part_rdata;
  assign partial_used   = s6_valid && (s6_lanes[0].uses_partial || s6_partial_uses);
  assign partial_ded    = partial_used && !part_forwarded && (part_double != '0);
  assign partial_sec    = partial_used && !part_forwarded && (part_single != '0);
  assign partial_err    = partial_cur[ErrBit] || partial_ded;

  // Stage 7: lanes out, partial written
  logic                  s7_valid;
  logic [LBS_BEAT_W-1:0] s7_partial;
  logic [      CtxW-1:0] s7_ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s7_valid    <= 1'b0;
      chunk_valid <= '0;
      ev          <= '0;
    end else begin
      s7_valid   <= s6_valid;
      ev         <= s6_ev;
      ev.ctx_sec <= s6_ev.ctx_sec + 2'(partial_sec);
      ev.ctx_ded <= s6_ev.ctx_ded + 2'(partial_ded);
      for (int l = 0; l < int'(LANES); l++) begin
        chunk_valid[l] <= s6_valid && s6_lanes[l].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [LBS_BEAT_W-1:0] merged;
    s7_ctx <= s6_id.ctx;
    for (int l = 0; l < int'(LANES); l++) begin
      chunk[l].ctx    <= {s6_id.src, s6_id.cls};
      chunk[l].first  <= s6_lanes[l].first;
      chunk[l].last   <= s6_lanes[l].last;
      chunk[l].purge  <= s6_lanes[l].purge;
      chunk[l].err    <= s6_lanes[l].uses_partial && partial_err;
      chunk[l].nbytes <= s6_lanes[l].purge ? 8'd0 : s6_lanes[l].nbytes;
      merged = window_data[l];
      if (s6_lanes[l].uses_partial) merged = merged | {1'b0, partial_cur[ErrBit-1:0]};
      chunk[l].data <= merged;
    end
    merged = window_data[LANES];
    if (s6_partial_uses) merged = merged | {1'b0, partial_cur[ErrBit-1:0]};
    merged[ErrBit] = s6_partial_uses && partial_err;
    s7_partial <= merged;
  end

  assign part_we    = s7_valid;
  assign part_waddr = s7_ctx;
  assign part_wdata = s7_partial;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_last_valid <= 1'b0;
      part_last_ctx   <= '0;
      part_last       <= '0;
    end else if (s7_valid) begin
      part_last_valid <= 1'b1;
      part_last_ctx   <= s7_ctx;
      part_last       <= s7_partial;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Purge token toward lbs_egress, in step with the lanes of the cell presented with the purge
  // ---------------------------------------------------------------------------------------------

  logic [TokenDelay-1:0] token_valid;
  logic [TokenDelay-1:0][LBS_NODE_W-1:0] token_src;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid <= '0;
      token_src   <= '0;
    end else begin
      token_valid <= {token_valid[TokenDelay-2:0], purge_valid};
      token_src   <= {token_src[TokenDelay-2:0], purge.src};
    end
  end

  assign src_purge_valid = token_valid[TokenDelay-1];
  assign src_purge       = token_src[TokenDelay-1];

`ifndef SYNTHESIS
  // The early stale read agrees with the stale bits
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid |-> stale_s2_q == stale_q[s2_meta.ctx])
  else $error("lbs_reasm: early stale bit differs from the table");

  // Cells come at most one per slot
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |=> !out_valid)
  else $error("lbs_reasm: cells in back-to-back cycles");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out_cell.desc.valid_bytes != '0) &&
                    (out_cell.desc.valid_bytes <= LBS_BYTE_IDX_W'(LBS_PAYLOAD_BYTES)))
  else $error("lbs_reasm: cell with %0d valid bytes", out_cell.desc.valid_bytes);

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_cell.desc.nends <= 3'(LBS_MAX_ENDS))
  else $error("lbs_reasm: more than four packet ends");

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && (out_cell.desc.nends != '0) |->
      out_cell.desc.end_off[out_cell.desc.nends - 3'd1] < out_cell.desc.valid_bytes)
  else $error("lbs_reasm: packet end past the valid bytes");

  // The plan never needs more lanes than there are
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> cand_count <= 4'(LANES))
  else $error("lbs_reasm: cell needs %0d lanes", cand_count);

  // Bytes of the partial beat only ever go out on lane 0
  for (genvar l = 1; l < LANES; l++) begin : gen_partial_lane
    assert property (@(posedge clk) disable iff (!rst_n)
        s6_valid |-> !(s6_lanes[l].valid && s6_lanes[l].uses_partial))
    else $error("lbs_reasm: partial beat on lane %0d", l);
  end

`endif

endmodule
