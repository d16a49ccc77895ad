// Proof harness of the gap counts of reassembly
module lbs_reasm_formal
  import lbs_pkg::*;
  import lbs_formal_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_FORMAL_REASM
) (
    input logic clk,

    // Held constant after the first cycle
    input logic [LBS_NODE_W+LBS_CLASS_W-1:0] track_ctx,

    input logic                                          out_valid,
    input logic [    LBS_NODE_W-1:0]                     src_in,
    input logic [   LBS_CLASS_W-1:0]                     cls_in,
    input logic [     LBS_SEQ_W-1:0]                     seq_in,
    input logic [    LBS_ENDS_W-1:0]                     ends_in,
    input logic [               2:0]                     nends_in,
    input logic                                          aborted_in,
    input logic                                          starts_in,
    input logic [LBS_BYTE_IDX_W-1:0]                     valid_bytes_in,
    input logic [  LBS_MAX_ENDS-1:0][LBS_BYTE_IDX_W-1:0] end_off_in,
    input logic                                          purge_valid,
    input logic [    LBS_NODE_W-1:0]                     purge_src_in
);

  localparam int unsigned N = CFG.nodes;

  // Reset in the first cycle, free constant from then on
  logic                              rst_n = 1'b0;
  logic                              out_last_q = 1'b0;
  logic [LBS_NODE_W+LBS_CLASS_W-1:0] track_ctx_q;

  always_ff @(posedge clk) begin
    rst_n       <= 1'b1;
    out_last_q  <= out_valid;
    track_ctx_q <= track_ctx;
  end

  // Cell and purge
  lbs_out_cell_t out_cell;
  lbs_purge_t    purge;

  always_comb begin
    out_cell                  = '0;
    out_cell.src              = src_in;
    out_cell.cls              = cls_in;
    out_cell.seq              = seq_in;
    out_cell.ends             = ends_in;
    out_cell.desc.nends       = nends_in;
    out_cell.desc.aborted     = aborted_in;
    out_cell.desc.starts_pkt  = starts_in;
    out_cell.desc.valid_bytes = valid_bytes_in;
    out_cell.desc.end_off     = end_off_in;
    purge                     = '0;
    purge.src                 = purge_src_in;

    if (rst_n) assume (track_ctx == track_ctx_q);
    assume (32'(track_ctx[LBS_CLASS_W+:LBS_NODE_W]) < N);
    if (purge_valid) assume (rst_n && (32'(purge_src_in) < N));

    // A legal descriptor: ends in ascending order inside the valid bytes, unused ends all ones,
    // and an abort closing the cell at its last used end
    if (out_valid) begin
      assume (rst_n && !out_last_q);
      assume (32'(src_in) < N);
      assume (valid_bytes_in != '0 && valid_bytes_in <= LBS_BYTE_IDX_W'(LBS_PAYLOAD_BYTES));
      assume (nends_in <= 3'(LBS_MAX_ENDS));
      for (int e = 0; e < LBS_MAX_ENDS; e++) begin
        if (3'(e) < nends_in) begin
          assume (end_off_in[e] < valid_bytes_in);
          if (e > 0) assume (end_off_in[e] > end_off_in[e-1]);
        end else begin
          assume (end_off_in[e] == LBS_NO_END);
        end
      end
      if (aborted_in) begin
        assume (nends_in != '0);
        assume (end_off_in[2'(nends_in-3'd1)] == valid_bytes_in - 1'b1);
      end
    end
  end

  logic          [           5:0] chunk_valid;
  lbs_chunk_t    [           5:0] chunk;
  logic                           src_purge_valid;
  logic          [LBS_NODE_W-1:0] src_purge;
  lbs_reasm_ev_t                  ev;

  lbs_reasm #(
      .CFG(CFG)
  ) u_reasm (
      .clk            (clk),
      .rst_n          (rst_n),
      .out_valid      (out_valid),
      .out_cell       (out_cell),
      .purge_valid    (purge_valid),
      .purge          (purge),
      .chunk_valid    (chunk_valid),
      .chunk          (chunk),
      .src_purge_valid(src_purge_valid),
      .src_purge      (src_purge),
      .ev             (ev)
  );

  lbs_reasm_props #(
      .CFG      (CFG),
      .TRACK_ALL(1'b0)
  ) u_props (
      .clk        (clk),
      .rst_n      (rst_n),
      .out_valid  (out_valid),
      .out_cell   (out_cell),
      .purge_valid(purge_valid),
      .purge      (purge),
      .ev         (ev),
      .track_ctx  (track_ctx)
  );

  // Reachability of the cases the properties speak about
  c_gap_checked :
  cover property (@(posedge clk) u_props.gen_ctx[0].due[7] && u_props.gen_ctx[0].due_want[7].gap);
  c_hunt_gap_checked :
  cover property (@(posedge clk) u_props.gen_ctx[0].hit && u_props.gen_ctx[0].hunting &&
                  u_props.gen_ctx[0].gap);
  c_wrap_gap_checked :
  cover property (@(posedge clk) u_props.gen_ctx[0].hit && u_props.gen_ctx[0].gap &&
                  (out_cell.seq < u_props.gen_ctx[0].exp_seq));
  c_purged_then_cell :
  cover property (@(posedge clk) u_props.gen_ctx[0].hit && u_props.gen_ctx[0].state == 2'd0 &&
                  u_props.gen_ctx[0].exp_seq != '0);

endmodule
