// Flush queue and reclaim chain of the VOQ joined by their splice handshake, as lbs_voq joins
// them, so that a proof can treat the splice signals as internal.
module lbs_voq_splice #(
    parameter lbs_pkg::lbs_cfg_t CFG = lbs_pkg::LBS_CFG_DEFAULT,
    localparam int unsigned Nodes = CFG.nodes,
    localparam int unsigned Classes = CFG.classes,
    localparam int unsigned NodeW = $clog2(CFG.nodes),
    localparam int unsigned PtrW = lbs_pkg::cell_ptr_bits(CFG),
    localparam int unsigned CountW = PtrW + 1,
    localparam int unsigned EndsW = CountW + 2
) (
    input logic clk,
    input logic rst_n,

    // Flush queue
    input  logic                                                         flush,
    input  logic [                   NodeW-1:0]                          flush_dst,
    input  logic                                                         deq_valid,
    input  logic [                   NodeW-1:0]                          deq_dst,
    output logic [                   NodeW-1:0]                          detach_dst,
    output logic [                   Nodes-1:0]                          detach_onehot,
    input  logic [                 Classes-1:0][             CountW-1:0] class_count,
    input  logic [                 Classes-1:0][              EndsW-1:0] class_ends,
    input  logic [                 Classes-1:0][               PtrW-1:0] class_head,
    input  logic [                 Classes-1:0][               PtrW-1:0] class_tail,
    output logic                                                         splice_valid,
    output logic [                  CountW-1:0]                          splice_count,
    output logic [                   EndsW-1:0]                          splice_ends,
    output logic                                                         splice_ready,
    output logic                                                         busy,
    output logic                                                         skip_valid,
    output logic [     lbs_pkg::LBS_NODE_W-1:0]                          skip_dst,
    output logic [lbs_pkg::LBS_MAX_CLASSES-1:0][ lbs_pkg::LBS_SEQ_W-1:0] skip_cells,
    output logic [lbs_pkg::LBS_MAX_CLASSES-1:0][lbs_pkg::LBS_ENDS_W-1:0] skip_ends,
    input  logic                                                         skip_ready,

    // Reclaim chain
    output logic              link_wr_req,
    output logic [  PtrW-1:0] link_wr_addr,
    output logic [  PtrW-1:0] link_wr_ptr,
    input  logic              link_wr_gnt,
    output logic              link_rd_req,
    output logic [  PtrW-1:0] link_rd_addr,
    input  logic              link_rd_gnt,
    input  logic [  PtrW-1:0] link_rd_ptr,
    input  logic              link_rd_ded,
    output logic              push_valid,
    output logic [  PtrW-1:0] push_ptr,
    input  logic              push_ready,
    output logic [CountW-1:0] leaked
);

  logic [PtrW-1:0] splice_head;
  logic [PtrW-1:0] splice_tail;

  lbs_voq_flush #(
      .CFG(CFG)
  ) u_flush (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .flush_dst    (flush_dst),
      .deq_valid    (deq_valid),
      .deq_dst      (deq_dst),
      .detach_dst   (detach_dst),
      .detach_onehot(detach_onehot),
      .class_count  (class_count),
      .class_ends   (class_ends),
      .class_head   (class_head),
      .class_tail   (class_tail),
      .splice_valid (splice_valid),
      .splice_head  (splice_head),
      .splice_tail  (splice_tail),
      .splice_count (splice_count),
      .splice_ends  (splice_ends),
      .splice_ready (splice_ready),
      .busy         (busy),
      .skip_valid   (skip_valid),
      .skip_dst     (skip_dst),
      .skip_cells   (skip_cells),
      .skip_ends    (skip_ends),
      .skip_ready   (skip_ready)
  );

  lbs_voq_reclaim #(
      .CFG(CFG)
  ) u_reclaim (
      .clk         (clk),
      .rst_n       (rst_n),
      .splice_valid(splice_valid),
      .splice_head (splice_head),
      .splice_tail (splice_tail),
      .splice_count(splice_count),
      .splice_ready(splice_ready),
      .link_wr_req (link_wr_req),
      .link_wr_addr(link_wr_addr),
      .link_wr_ptr (link_wr_ptr),
      .link_wr_gnt (link_wr_gnt),
      .link_rd_req (link_rd_req),
      .link_rd_addr(link_rd_addr),
      .link_rd_gnt (link_rd_gnt),
      .link_rd_ptr (link_rd_ptr),
      .link_rd_ded (link_rd_ded),
      .push_valid  (push_valid),
      .push_ptr    (push_ptr),
      .push_ready  (push_ready),
      .leaked      (leaked)
  );

endmodule
