// Single-port RAM wrapper. Read data comes one cycle after a read and holds until the next one.
// Arrays over 4,096 bits are built from the PDK's single-port macros in synthesis, tiled in depth
// and width, and the rest are flops. Defining LBS_RAM_MACROS selects the macros in simulation too.
module lbs_ram_1p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned AddrW = $clog2(DEPTH);
  localparam int unsigned FlopBitsMax = 4096;

  // Macro table
  localparam int unsigned NumMacros = 9;
  typedef enum int unsigned {
    RAM_256X256,
    RAM_64X256,
    RAM_2048X39,
    RAM_256X32,
    RAM_256X34,
    RAM_128X64,
    RAM_64X21,
    RAM_64X25,
    RAM_64X28
  } macro_e;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      RAM_256X256, RAM_256X32, RAM_256X34: return 256;
      RAM_2048X39: return 2048;
      RAM_128X64: return 128;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      RAM_256X256, RAM_64X256: return 256;
      RAM_2048X39: return 39;
      RAM_256X32: return 32;
      RAM_256X34: return 34;
      RAM_128X64: return 64;
      RAM_64X21: return 21;
      RAM_64X25: return 25;
      default: return 28;
    endcase
  endfunction

  // Footprint in units of 10 nm squared, with the 2 um placement halo on every side. The sizes
  // are those of the macros' LEF views.
  function automatic longint unsigned macro_footprint(int unsigned kind);
    longint unsigned width_10nm;
    longint unsigned height_10nm;
    case (kind)
      RAM_256X256: begin
        width_10nm  = 3325;
        height_10nm = 8400;
      end
      RAM_64X256: begin
        width_10nm  = 3325;
        height_10nm = 4680;
      end
      RAM_2048X39: begin
        width_10nm  = 2033;
        height_10nm = 16660;
      end
      RAM_256X32: begin
        width_10nm  = 836;
        height_10nm = 4200;
      end
      RAM_256X34: begin
        width_10nm  = 893;
        height_10nm = 4200;
      end
      RAM_128X64: begin
        width_10nm  = 1672;
        height_10nm = 2160;
      end
      RAM_64X21: begin
        width_10nm  = 551;
        height_10nm = 1120;
      end
      RAM_64X25: begin
        width_10nm  = 1311;
        height_10nm = 600;
      end
      default: begin
        width_10nm  = 1463;
        height_10nm = 600;
      end
    endcase
    return (width_10nm + 400) * (height_10nm + 400);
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
    $error("lbs_ram_1p needs a depth of at least two");
  end

  if (!UseMacros) begin : gen_flops
    logic [WIDTH-1:0] mem_q      [DEPTH];
    logic [WIDTH-1:0] rdata_q;
    logic             unused_rst;

    // The flop array has no flags to reset
    assign unused_rst = rst_n;

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem_q[addr] <= wdata;
      end
      if (en && !we) begin
        rdata_q <= mem_q[addr];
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

    logic [MacroAddrW-1:0] local_addr;
    logic [      RowW-1:0] row;
    logic                  read_q;
    logic [   PaddedW-1:0] padded_wdata;
    logic [   PaddedW-1:0] row_rdata    [Rows];
    logic [     WIDTH-1:0] macro_rdata;
    logic [     WIDTH-1:0] hold_q;

    // Address split into row and macro address
    if (AddrW > MacroAddrW) begin : gen_rows
      assign local_addr = addr[MacroAddrW-1:0];
      assign row = RowW'(addr[AddrW-1:MacroAddrW]);
    end else begin : gen_one_row
      assign local_addr = MacroAddrW'(addr);
      assign row = '0;
    end

    assign padded_wdata = PaddedW'(wdata);

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic row_enable;
      assign row_enable = en && (row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : gen_col
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = padded_wdata[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = tile_rdata;

        case (Kind)
          RAM_256X256: begin : gen_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          RAM_64X256: begin : gen_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          RAM_2048X39: begin : gen_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          RAM_256X32: begin : gen_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          RAM_256X34: begin : gen_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          RAM_128X64: begin : gen_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          RAM_64X21: begin : gen_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          RAM_64X25: begin : gen_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : gen_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end

    // The macros' outputs are valid only after a read, so a copy keeps the word for later cycles
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q <= 1'b0;
      end else begin
        read_q <= en && !we;
      end
    end

    always_ff @(posedge clk) begin
      if (read_q) begin
        hold_q <= macro_rdata;
      end
    end

    // Row of the last read
    if (Rows > 1) begin : gen_row_select
      logic [RowW-1:0] row_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_q <= '0;
        end else if (en && !we) begin
          row_q <= row;
        end
      end

      assign macro_rdata = row_rdata[row_q][WIDTH-1:0];
    end else begin : gen_row_only
      assign macro_rdata = row_rdata[0][WIDTH-1:0];
    end

    assign rdata = read_q ? macro_rdata : hold_q;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) !$isunknown(en) && (en -> !$isunknown(we)))
  else $error("RAM enable or write enable unknown");

  assert property (@(posedge clk) en |-> !$isunknown(addr) && (32'(addr) < DEPTH))
  else $error("RAM address %0d unknown or past depth %0d", addr, DEPTH);
`endif

endmodule
