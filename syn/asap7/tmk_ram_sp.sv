// Single-port RAM, ASAP7 macro mapping
//
// Arrays above 4,096 bits are tiled from the fakeram7 macro whose tiling
// costs the least area, counting the placement halo around each macro. The
// macros give no guarantee on their output after a write or an idle cycle, so
// the last read word is held in flops. Smaller arrays stay in flops.
module tmk_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  localparam int unsigned FlopBitsMax = 4096;
  localparam int unsigned MacroCount = 9;
  localparam int unsigned HaloSize = 400;

  // Macro shapes and outlines, sizes in units of 10 nm
  function automatic int unsigned macro_depth(int unsigned index);
    case (index)
      0: return 2048;
      1: return 256;
      2: return 64;
      3: return 256;
      4: return 256;
      5: return 128;
      6: return 64;
      7: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned index);
    case (index)
      0: return 39;
      1: return 256;
      2: return 256;
      3: return 32;
      4: return 34;
      5: return 64;
      6: return 21;
      7: return 25;
      default: return 28;
    endcase
  endfunction

  function automatic int unsigned macro_size_x(int unsigned index);
    case (index)
      0: return 2033;
      1: return 3325;
      2: return 3325;
      3: return 836;
      4: return 893;
      5: return 1672;
      6: return 551;
      7: return 1311;
      default: return 1463;
    endcase
  endfunction

  function automatic int unsigned macro_size_y(int unsigned index);
    case (index)
      0: return 16660;
      1: return 8400;
      2: return 4680;
      3: return 4200;
      4: return 4200;
      5: return 2160;
      6: return 1120;
      7: return 600;
      default: return 600;
    endcase
  endfunction

  function automatic longint unsigned macro_area(int unsigned index);
    int unsigned size_x = macro_size_x(index) + HaloSize;
    int unsigned size_y = macro_size_y(index) + HaloSize;
    return longint'(size_x) * longint'(size_y);
  endfunction

  function automatic int unsigned best_macro(int unsigned depth, int unsigned width);
    longint unsigned best_area = 0;
    int unsigned best = 0;
    for (int unsigned index = 0; index < MacroCount; index++) begin
      int unsigned rows = (depth + macro_depth(index) - 1) / macro_depth(index);
      int unsigned columns = (width + macro_width(index) - 1) / macro_width(index);
      longint unsigned area = longint'(rows * columns) * macro_area(index);
      if (index == 0 || area < best_area) begin
        best_area = area;
        best = index;
      end
    end
    return best;
  endfunction

  if (Depth * Width <= FlopBitsMax) begin : gen_flops

    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        memory_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        rdata_q <= memory_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : gen_macros

    localparam int unsigned Macro = best_macro(Depth, Width);
    localparam int unsigned MacroDepth = macro_depth(Macro);
    localparam int unsigned MacroWidth = macro_width(Macro);
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PaddedAddrWidth = MacroAddrWidth + ((Rows > 1) ? RowWidth : 0);
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [PaddedAddrWidth-1:0] address_padded;
    logic [MacroAddrWidth-1:0] address_low;
    logic [RowWidth-1:0] row;
    logic [PaddedWidth-1:0] wdata_padded;
    logic [PaddedWidth-1:0] macro_rdata[Rows];
    logic read_q;
    logic [RowWidth-1:0] row_q;
    logic [Width-1:0] hold_q;

    // Address split
    assign address_padded = PaddedAddrWidth'(addr_i);
    assign address_low = address_padded[MacroAddrWidth-1:0];
    if (Rows > 1) begin : gen_row_select
      assign row = address_padded[PaddedAddrWidth-1:MacroAddrWidth];
    end else begin : gen_single_row
      assign row = '0;
    end
    assign wdata_padded = PaddedWidth'(wdata_i);

    // Macro array
    for (genvar r = 0; r < Rows; r++) begin : gen_row
      logic chip_enable;
      assign chip_enable = req_i && (row == RowWidth'(r));

      for (genvar c = 0; c < Columns; c++) begin : gen_column
        case (Macro)
          0: begin : gen_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(address_low),
                .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
                .rd_out (macro_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          1: begin : gen_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(address_low),
                .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
                .rd_out (macro_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          2: begin : gen_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(address_low),
                .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
                .rd_out (macro_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          3: begin : gen_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(address_low),
                .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
                .rd_out (macro_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          4: begin : gen_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(address_low),
                .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
                .rd_out (macro_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          5: begin : gen_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(address_low),
                .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
                .rd_out (macro_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          6: begin : gen_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk_i),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(address_low),
                .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
                .rd_out (macro_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          7: begin : gen_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk_i),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(address_low),
                .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
                .rd_out (macro_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
          default:
          begin : gen_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk_i),
                .ce_in  (chip_enable),
                .we_in  (we_i),
                .addr_in(address_low),
                .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
                .rd_out (macro_rdata[r][c*MacroWidth+:MacroWidth])
            );
          end
        endcase
      end
    end

    // Read select and hold
    always_ff @(posedge clk_i) begin
      read_q <= req_i && !we_i;
      if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= macro_rdata[row_q][Width-1:0];
      end
    end

    assign rdata_o = read_q ? macro_rdata[row_q][Width-1:0] : hold_q;

  end

  // Assertions
`ifndef SYNTHESIS
  if (2 ** AddrWidth != Depth) begin : gen_address_check
    assert property (@(posedge clk_i) req_i |-> addr_i < AddrWidth'(Depth))
    else $error("tmk_ram_sp: address %0d beyond depth %0d", addr_i, Depth);
  end
`endif

endmodule
