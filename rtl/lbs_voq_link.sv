// Link RAM of the VOQ: entry p holds the pointer, end count and long flag of the cell after p. The
// word is registered, so read data comes two cycles after the read; the RAM's output mux and the
// decoder take most of a cycle at full size and must not feed the queue logic directly.
module lbs_voq_link #(
    parameter lbs_pkg::lbs_cfg_t CFG = lbs_pkg::LBS_CFG_DEFAULT,
    localparam int unsigned PtrW = lbs_pkg::cell_ptr_bits(CFG),
    localparam int unsigned LinkW = PtrW + 4
) (
    input logic clk,
    input logic rst_n,

    input logic             we,
    input logic [ PtrW-1:0] waddr,
    input logic [LinkW-1:0] wdata,

    input  logic             re,
    input  logic             walk_read,
    input  logic [ PtrW-1:0] raddr,
    output logic [LinkW-1:0] rdata,
    output logic             rd_sec,
    output logic             rd_ded,
    output logic             walk_ded
);

  localparam int unsigned CheckW = CFG.secded ? lbs_pkg::secded_check_bits(LinkW) : 0;
  localparam int unsigned CodeW = LinkW + CheckW;

  logic [CodeW-1:0] wcode;
  logic [CodeW-1:0] rcode;
  logic [LinkW-1:0] decoded;
  logic             single_err;
  logic             double_err;
  logic             read_q;
  logic [LinkW-1:0] rdata_q;
  logic             sec_q;
  logic             ded_q;
  logic             walk_q;
  logic             walk_ded_q;

  lbs_ram_1r1w #(
      .DEPTH(CFG.voq_cells),
      .WIDTH(CodeW)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (re),
      .raddr(raddr),
      .rdata(rcode),
      .we   (we),
      .waddr(waddr),
      .wdata(wcode)
  );

  if (CFG.secded) begin : gen_ecc
    lbs_secded_enc #(
        .DATA_W(LinkW)
    ) u_enc (
        .data(wdata),
        .code(wcode)
    );

    lbs_secded_dec #(
        .DATA_W(LinkW)
    ) u_dec (
        .code      (rcode),
        .data      (decoded),
        .single_err(single_err),
        .double_err(double_err)
    );
  end else begin : gen_plain
    assign wcode      = wdata;
    assign decoded    = rcode;
    assign single_err = 1'b0;
    assign double_err = 1'b0;
  end

  // Output register. The reclaim walker gets a double-error flag of its own, so that it does
  // not sit at the end of the buffer tree that carries rd_ded to every queue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q     <= 1'b0;
      sec_q      <= 1'b0;
      ded_q      <= 1'b0;
      walk_q     <= 1'b0;
      walk_ded_q <= 1'b0;
    end else begin
      read_q     <= re;
      sec_q      <= read_q && single_err && !double_err;
      ded_q      <= read_q && double_err;
      walk_q     <= re && walk_read;
      walk_ded_q <= walk_q && double_err;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      rdata_q <= decoded;
    end
  end

  assign rdata = rdata_q;
  assign rd_sec = sec_q;
  assign rd_ded = ded_q;
  assign walk_ded = walk_ded_q;

`ifndef SYNTHESIS
  a_no_same_address :
  assert property (@(posedge clk) disable iff (!rst_n) re && we |-> raddr != waddr);
`endif

endmodule
