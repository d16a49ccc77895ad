// Egress reader: follows each queued packet's chunk links at one chunk per cycle, returns every
// chunk to its bank's free list as it is read, and drives the AXI4-Stream master. Discarded chains
// are walked the same way without driving the port.
module lbs_egress_read #(
    parameter int unsigned BANKS = 6,
    parameter int unsigned IDX_W = 10,
    parameter int unsigned CNT_W = 7,
    parameter bit SECDED = 1'b1,
    localparam int unsigned BankW = $clog2(BANKS),
    localparam int unsigned PtrW = BankW + IDX_W,
    localparam int unsigned MetaW = PtrW + 1,
    localparam int unsigned MetaCodeW = SECDED ? MetaW + lbs_pkg::secded_check_bits(MetaW) : MetaW,
    localparam int unsigned DataCodeW = SECDED ? 8 * (128 + lbs_pkg::secded_check_bits(
        128
    )) : lbs_pkg::LBS_BEAT_W,
    localparam int unsigned WordW = MetaCodeW + DataCodeW
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           entry_valid,
    output logic                                           entry_ready,
    input  logic [                    PtrW-1:0]            entry_head,
    input  logic [                   CNT_W-1:0]            entry_count,
    input  logic [                         7:0]            entry_nbytes,
    input  logic [    lbs_pkg::LBS_QUEUE_W-1:0]            entry_ctx,
    input  logic                                           entry_discard,
    output logic [                   BANKS-1:0]            bank_re,
    output logic [                   IDX_W-1:0]            bank_raddr,
    input  logic [                   BANKS-1:0][WordW-1:0] bank_rdata,
    output logic                                           free_valid,
    output logic [                   BankW-1:0]            free_bank,
    output logic [                   IDX_W-1:0]            free_idx,
    output logic [     lbs_pkg::LBS_BEAT_W-1:0]            m_axis_tdata,
    output logic [     lbs_pkg::LBS_KEEP_W-1:0]            m_axis_tkeep,
    output logic                                           m_axis_tlast,
    output logic [lbs_pkg::LBS_TUSER_OUT_W-1:0]            m_axis_tuser,
    output logic                                           m_axis_tvalid,
    input  logic                                           m_axis_tready,
    output logic                                           pkt_sent,
    output logic [                         1:0]            sec,
    output logic [                         1:0]            data_ded,
    output logic                                           link_ded,
    output logic [                   CNT_W-1:0]            leaked
);

  import lbs_pkg::*;

  localparam int unsigned OutDepth = 4;
  localparam int unsigned Words = LBS_BEAT_W / 128;
  localparam int unsigned WordCodeW = DataCodeW / Words;

  typedef struct packed {
    logic [LBS_BEAT_W-1:0]      data;
    logic [7:0]                 nbytes;
    logic                       last;
    logic [LBS_TUSER_OUT_W-1:0] user;
  } beat_t;

  // Current entry
  logic                           busy_q;
  logic  [              PtrW-1:0] ptr_q;
  logic                           from_link_q;
  logic  [             CNT_W-1:0] remaining_q;
  logic                           discard_q;
  logic  [                   7:0] nbytes_q;
  logic  [                   7:0] ctx_q;

  // Read in flight (stage 1) and read data held for decoding (stage 2)
  logic                           r1_valid;
  logic                           r1_out;
  logic  [             BankW-1:0] r1_bank;
  logic                           r1_last;
  logic                           r1_need_link;
  logic  [                   7:0] r1_nbytes;
  logic  [                   7:0] r1_ctx;
  logic                           r2_out;
  logic                           r2_last;
  logic                           r2_err;
  logic  [                   7:0] r2_nbytes;
  logic  [                   7:0] r2_ctx;
  logic  [         DataCodeW-1:0] r2_code;
  logic                           err_pkt_q;

  logic  [             WordW-1:0] word;
  logic  [             MetaW-1:0] meta;
  logic                           meta_single;
  logic                           meta_double;
  logic  [              PtrW-1:0] link;
  logic                           link_bad;
  logic  [              PtrW-1:0] cur_ptr;
  logic                           credit_ok;
  logic                           issue;
  logic                           last_chunk;
  logic                           load;
  logic  [$clog2(OutDepth+1)-1:0] out_count;
  logic                           out_in_ready;
  beat_t                          out_beat_in;
  beat_t                          out_beat;

  always_comb begin
    word = '0;
    for (int b = 0; b < int'(BANKS); b++) begin
      if (r1_bank == BankW'(b)) word = bank_rdata[b];
    end
  end

  logic [MetaCodeW-1:0] meta_code;

  assign meta_code = word[DataCodeW+:MetaCodeW];

  if (SECDED) begin : gen_meta_ecc
    lbs_secded_dec #(
        .DATA_W(MetaW)
    ) u_meta_dec (
        .code      (meta_code),
        .data      (meta),
        .single_err(meta_single),
        .double_err(meta_double)
    );
  end else begin : gen_meta_plain
    assign meta        = meta_code;
    assign meta_single = 1'b0;
    assign meta_double = 1'b0;
  end

  assign link     = meta[PtrW-1:0];

  // A link that cannot be trusted ends the packet at the chunk that holds it
  assign link_bad = r1_valid && r1_need_link && meta_double;

  // The next read is addressed with the link as stored, before its check completes, which keeps
  // the decoder out of the one-cycle link chase. The code keeps the link in its low bits. A link
  // that needs correcting holds the walk for a cycle, and the read made with it is ignored.
  logic [PtrW-1:0] raw_link;
  logic            link_fix;
  logic            read_ok;
  logic            clean_load;

  assign raw_link    = meta_code[PtrW-1:0];
  assign link_fix    = r1_valid && r1_need_link && meta_single;
  assign cur_ptr     = from_link_q ? raw_link : ptr_q;
  assign credit_ok   = 32'(out_count) + 32'(r1_valid && r1_out) + 32'(r2_out) < OutDepth;
  assign read_ok     = busy_q && (discard_q || credit_ok);
  assign issue       = read_ok && !link_bad && !link_fix;
  assign last_chunk  = remaining_q == CNT_W'(1);
  assign clean_load  = !busy_q || (read_ok && last_chunk);
  assign load        = link_bad || (!link_fix && clean_load);
  assign entry_ready = load;

  always_comb begin
    for (int b = 0; b < int'(BANKS); b++)
    bank_re[b] = read_ok && (cur_ptr[PtrW-1:IDX_W] == BankW'(b));
  end
  assign bank_raddr = cur_ptr[IDX_W-1:0];
  assign free_valid = issue;
  assign free_bank  = cur_ptr[PtrW-1:IDX_W];
  assign free_idx   = cur_ptr[IDX_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      ptr_q        <= '0;
      from_link_q  <= 1'b0;
      remaining_q  <= '0;
      discard_q    <= 1'b0;
      nbytes_q     <= '0;
      ctx_q        <= '0;
      r1_valid     <= 1'b0;
      r1_out       <= 1'b0;
      r1_bank      <= '0;
      r1_last      <= 1'b0;
      r1_need_link <= 1'b0;
      r1_nbytes    <= '0;
      r1_ctx       <= '0;
      r2_out       <= 1'b0;
      r2_last      <= 1'b0;
      r2_err       <= 1'b0;
      r2_nbytes    <= '0;
      r2_ctx       <= '0;
      err_pkt_q    <= 1'b0;
    end else begin
      // Walk. The link check comes late out of the decoder, so its two outcomes are tested
      // first and select last, over the step taken for a clean link. A link in need of
      // correction only comes right after a read that follows it, so from_link_q is set.
      if (load) begin
        busy_q      <= entry_valid;
        ptr_q       <= entry_head;
        from_link_q <= 1'b0;
        remaining_q <= entry_count;
        discard_q   <= entry_discard;
        nbytes_q    <= entry_nbytes;
        ctx_q       <= entry_ctx;
      end else if (link_fix) begin
        ptr_q       <= link;
        from_link_q <= 1'b0;
      end else if (read_ok) begin
        remaining_q <= remaining_q - 1'b1;
        from_link_q <= 1'b1;
      end else if (from_link_q && r1_valid) begin
        ptr_q       <= raw_link;
        from_link_q <= 1'b0;
      end

      r1_valid     <= issue;
      r1_out       <= !discard_q;
      r1_bank      <= cur_ptr[PtrW-1:IDX_W];
      r1_last      <= last_chunk;
      r1_need_link <= !last_chunk;
      r1_nbytes    <= last_chunk ? nbytes_q : 8'd128;
      r1_ctx       <= ctx_q;

      r2_out       <= r1_valid && r1_out;
      r2_last      <= r1_last || link_bad;
      r2_err       <= meta_double || meta[PtrW];
      r2_nbytes    <= r1_nbytes;
      r2_ctx       <= r1_ctx;

      if (r2_out) begin
        err_pkt_q <= r2_last ? 1'b0 : out_beat_in.user[LBS_TUSER_OUT_W-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    r2_code <= word[DataCodeW-1:0];
  end

  // Data check
  logic [DataCodeW-1:0] data_code;
  logic [Words-1:0] data_single;
  logic [Words-1:0] data_double;
  logic [LBS_BEAT_W-1:0] data;

  assign data_code = r2_code;

  for (genvar w = 0; w < Words; w++) begin : gen_data
    if (SECDED) begin : gen_ecc
      lbs_secded_dec #(
          .DATA_W(128)
      ) u_dec (
          .code      (data_code[w*WordCodeW+:WordCodeW]),
          .data      (data[w*128+:128]),
          .single_err(data_single[w]),
          .double_err(data_double[w])
      );
    end else begin : gen_plain
      assign data[w*128+:128] = data_code[w*WordCodeW+:WordCodeW];
      assign data_single[w]   = 1'b0;
      assign data_double[w]   = 1'b0;
    end
  end

  assign out_beat_in.data = data;
  assign out_beat_in.nbytes = r2_nbytes;
  assign out_beat_in.last = r2_last;
  // tuser is {error, class, source}; the context number is {source, class}
  assign out_beat_in.user = {
    r2_err || (data_double != '0) || err_pkt_q,
    r2_ctx[LBS_CLASS_W-1:0],
    r2_ctx[LBS_QUEUE_W-1:LBS_CLASS_W]
  };

  // The output buffer is split in two halves that move in step, because the synthesis flow
  // refuses a memory of over 4,096 bits and the whole beat takes four entries of 1,042.
  localparam int unsigned HalfW = ($bits(beat_t) + 1) / 2;

  logic [1:0][             HalfW-1:0] half_in;
  logic [1:0][             HalfW-1:0] half_out;
  logic [1:0]                         half_in_ready;
  logic [1:0]                         half_out_valid;
  logic [1:0][$clog2(OutDepth+1)-1:0] half_count;

  assign half_in = (2 * HalfW)'(out_beat_in);

  for (genvar h = 0; h < 2; h++) begin : gen_out
    lbs_fifo #(
        .T    (logic [HalfW-1:0]),
        .DEPTH(OutDepth)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (r2_out),
        .in_ready (half_in_ready[h]),
        .in_data  (half_in[h]),
        .out_valid(half_out_valid[h]),
        .out_ready(m_axis_tready),
        .out_data (half_out[h]),
        .count    (half_count[h])
    );
  end

  assign out_beat      = beat_t'(half_out);
  assign out_in_ready  = &half_in_ready;
  assign m_axis_tvalid = half_out_valid[0];
  assign out_count     = half_count[0];

  assign m_axis_tdata  = out_beat.data;
  assign m_axis_tlast  = out_beat.last;
  assign m_axis_tuser  = out_beat.user;

  always_comb begin
    for (int b = 0; b < LBS_KEEP_W; b++) m_axis_tkeep[b] = 8'(b) < out_beat.nbytes;
  end

  assign pkt_sent = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  // Errors count once per word read. The link and error flag of a discarded chain's last chunk
  // are never used, and that chunk may never have been written, so its word is not checked. An
  // uncorrectable error in the last chunk's link word only marks the packet, while one in a link
  // that is followed leaves the chunks of the chain that were not yet read behind.
  logic meta_used;

  assign meta_used = r1_valid && (r1_need_link || r1_out);
  assign sec = 2'(meta_used && meta_single) + 2'(r2_out && (data_single != '0));
  assign data_ded  = 2'(meta_used && !r1_need_link && meta_double) +
                     2'(r2_out && (data_double != '0));
  assign link_ded = link_bad;
  assign leaked = link_bad ? remaining_q : '0;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) r2_out |-> out_in_ready)
  else $error("lbs_egress_read: output buffer overrun");

  assert property (@(posedge clk) disable iff (!rst_n)
      (half_count[0] == half_count[1]) && (half_out_valid[0] == half_out_valid[1]))
  else $error("lbs_egress_read: output buffer halves out of step");

  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid && entry_ready |-> entry_count != '0)
  else $error("lbs_egress_read: empty chain queued");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $error("lbs_egress_read: beat changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) link_fix |-> busy_q && from_link_q)
  else $error("lbs_egress_read: link corrected outside a walk");

  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> m_axis_tkeep[0])
  else $error("lbs_egress_read: beat without data");
`endif

endmodule
