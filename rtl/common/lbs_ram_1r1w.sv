// RAM wrapper with one read and one write port. Read data comes one cycle after a read and holds
// until the next one. A read of the address written in the same cycle returns the old word.
// Arrays over 4,096 bits are built from the PDK's register-file macros in synthesis (or with
// LBS_RAM_MACROS defined), and the rest are flops.
module lbs_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    // Clear only where no word is ever read in the cycle after its write
    parameter bit BYPASS = 1'b1,
    // Set where the read address comes late in the cycle. The output register then takes the
    // pending word on every read, and the address compare only picks the output a cycle later.
    parameter bit LATE_ADDR = 1'b0,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata
);

  localparam int unsigned FlopBitsMax = 4096;

  // Macro table. We leave out fakeregfile_128x64 because its M4 power straps end 24 nm from its
  // pins, and the router leaves spacing violations there that it cannot mend. The straps of
  // fakeregfile_64x64 stop 72 nm short of the pins.
  localparam int unsigned NumMacros = 2;
  typedef enum int unsigned {
    RF_64X64,
    RF_32X46
  } macro_e;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      RF_64X64: return 64;
      default:  return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      RF_64X64: return 64;
      default:  return 46;
    endcase
  endfunction

  // Footprint in units of 10 nm squared, with the 2 um placement halo on every side. The sizes
  // are those of the macros' LEF views.
  function automatic longint unsigned macro_footprint(int unsigned kind);
    case (kind)
      RF_64X64: return longint'(836 + 400) * longint'(2800 + 400);
      default:  return longint'(608 + 400) * longint'(1680 + 400);
    endcase
  endfunction

  function automatic int unsigned tiles(int unsigned size, int unsigned tile);
    return (size + tile - 1) / tile;
  endfunction

  // The macro whose tiling takes the least area
  function automatic int unsigned best_macro(int unsigned depth, int unsigned width);
    longint unsigned best_area;
    longint unsigned area;
    int unsigned best;
    best = 0;
    best_area = '1;
    for (int unsigned kind = 0; kind < NumMacros; kind++) begin
      area = longint'(tiles(depth, macro_depth(kind))) * longint'(tiles(width, macro_width(kind))) *
          macro_footprint(kind);
      if (area < best_area) begin
        best_area = area;
        best = kind;
      end
    end
    return best;
  endfunction

`ifdef SYNTHESIS
  localparam bit MacroBuild = 1'b1;
`elsif LBS_RAM_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif
  localparam bit UseMacros = MacroBuild && (DEPTH * WIDTH > FlopBitsMax);

  if (DEPTH < 2) begin : gen_bad_depth
    $error("lbs_ram_1r1w needs a depth of at least two");
  end

  if (!UseMacros) begin : gen_flops
    logic [WIDTH-1:0] mem_q      [DEPTH];
    logic [WIDTH-1:0] rdata_q;
    logic             unused_rst;

    // The flop array has no flags to reset
    assign unused_rst = rst_n;

    always_ff @(posedge clk) begin
      if (we) begin
        mem_q[waddr] <= wdata;
      end
      if (re) begin
        rdata_q <= mem_q[raddr];
      end
    end

    assign rdata = rdata_q;

  end else begin : gen_macros
    localparam macro_e Kind = macro_e'(best_macro(DEPTH, WIDTH));
    localparam int unsigned MacroDepth = macro_depth(Kind);
    localparam int unsigned MacroWidth = macro_width(Kind);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = tiles(DEPTH, MacroDepth);
    localparam int unsigned Cols = tiles(WIDTH, MacroWidth);
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedW = Cols * MacroWidth;

    // The macros do not say what a read returns while the same word is written, so every write
    // waits one cycle in a register and reads of that word are served from the register.
    logic                  pending_q;
    logic [        AW-1:0] pending_addr_q;
    logic [     WIDTH-1:0] pending_data_q;
    logic                  bypass;
    logic                  read_q;
    logic                  bypass_q;
    logic                  bypass_used_q;
    logic [     WIDTH-1:0] out_q;
    logic [      RowW-1:0] read_row;
    logic [      RowW-1:0] write_row;
    logic [MacroAddrW-1:0] read_local;
    logic [MacroAddrW-1:0] write_local;
    logic [   PaddedW-1:0] padded_wdata;
    logic [   PaddedW-1:0] row_rdata      [Rows];
    logic [     WIDTH-1:0] macro_rdata;

    // Address split into row and macro address
    if (AW > MacroAddrW) begin : gen_rows
      assign read_local = raddr[MacroAddrW-1:0];
      assign write_local = pending_addr_q[MacroAddrW-1:0];
      assign read_row = RowW'(raddr[AW-1:MacroAddrW]);
      assign write_row = RowW'(pending_addr_q[AW-1:MacroAddrW]);
    end else begin : gen_one_row
      assign read_local = MacroAddrW'(raddr);
      assign write_local = MacroAddrW'(pending_addr_q);
      assign read_row = '0;
      assign write_row = '0;
    end

    assign padded_wdata = PaddedW'(pending_data_q);

    // Without the bypass the output register no longer waits on the read address compare, which
    // takes a late address out of a wide enable
    if (BYPASS) begin : gen_bypass
      assign bypass = pending_q && (pending_addr_q == raddr);
    end else begin : gen_no_bypass
      assign bypass = 1'b0;
    end
    assign bypass_used_q = BYPASS && bypass_q;

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic read_enable;
      logic write_enable;
      assign read_enable  = re && !bypass && (read_row == RowW'(r));
      assign write_enable = pending_q && (write_row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : gen_col
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = padded_wdata[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = tile_rdata;

        case (Kind)
          RF_64X64: begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (read_local),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (write_enable),
                .waddr_in (write_local),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          default:
          begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (read_enable),
                .raddr_in (read_local),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (write_enable),
                .waddr_in (write_local),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end

    // Write delay register and read flags
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q <= 1'b0;
        read_q    <= 1'b0;
        bypass_q  <= 1'b0;
      end else begin
        pending_q <= we;
        read_q    <= re;
        if (re) begin
          bypass_q <= bypass;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (we) begin
        pending_addr_q <= waddr;
        pending_data_q <= wdata;
      end
    end

    // Output register: a bypassed word, or a copy of the macro word that holds it afterwards.
    // With a late address every read loads the pending word, which is used only if it was the
    // word read, so the wide enable does not wait for the address compare.
    logic take_pending;

    assign take_pending = LATE_ADDR ? re : (re && bypass);

    always_ff @(posedge clk) begin
      if (take_pending) begin
        out_q <= pending_data_q;
      end else if (read_q && !bypass_used_q) begin
        out_q <= macro_rdata;
      end
    end

    // Row of the last read
    if (Rows > 1) begin : gen_row_select
      logic [RowW-1:0] read_row_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_row_q <= '0;
        end else if (re) begin
          read_row_q <= read_row;
        end
      end

      assign macro_rdata = row_rdata[read_row_q][WIDTH-1:0];
    end else begin : gen_row_only
      assign macro_rdata = row_rdata[0][WIDTH-1:0];
    end

    assign rdata = (read_q && !bypass_used_q) ? macro_rdata : out_q;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) !$isunknown(re) && !$isunknown(we))
  else $error("RAM read or write enable unknown");

  assert property (@(posedge clk) re |-> !$isunknown(raddr) && (32'(raddr) < DEPTH))
  else $error("RAM read address %0d unknown or past depth %0d", raddr, DEPTH);

  assert property (@(posedge clk) we |-> !$isunknown(waddr) && (32'(waddr) < DEPTH))
  else $error("RAM write address %0d unknown or past depth %0d", waddr, DEPTH);

  if (!BYPASS) begin : gen_no_bypass_check
    logic          written_q;
    logic [AW-1:0] written_addr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) written_q <= 1'b0;
      else written_q <= we;
    end

    always_ff @(posedge clk) begin
      if (we) written_addr_q <= waddr;
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        re && written_q |-> raddr != written_addr_q)
    else $error("RAM word %0d read in the cycle after its write, with no bypass", raddr);
  end
`endif

endmodule
