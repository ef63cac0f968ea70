// Single-port RAM wrapper with a one-cycle read.
module gsk_ram_1rw #(
    parameter  int unsigned Words = 256,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,   // disables the assertions only
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef GSK_ASAP7_MACROS

  // MACRO CHOICE
  // Arrays up to FlopBits stay in flops because the flow takes them directly.
  localparam int unsigned FlopBits = 4096;
  localparam int unsigned TileOverhead = 16384;  // periphery cost of one macro, in bit cells
  localparam int unsigned NumMacros = 10;

  function automatic int unsigned macro_words(int unsigned index);
    case (index)
      0: return 2048;
      1: return 256;
      2: return 64;
      3: return 256;
      4: return 256;
      5: return 128;
      6: return 256;
      7: return 256;
      8: return 512;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned index);
    case (index)
      0: return 39;
      1: return 256;
      2: return 256;
      3: return 128;
      4: return 64;
      5: return 64;
      6: return 32;
      7: return 34;
      8: return 8;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned macro_cost(int unsigned index);
    int unsigned columns;
    int unsigned rows;
    columns = (Width + macro_width(index) - 1) / macro_width(index);
    rows = (Words + macro_words(index) - 1) / macro_words(index);
    return columns * rows * (macro_width(index) * macro_words(index) + TileOverhead);
  endfunction

  function automatic int unsigned best_macro();
    int unsigned best;
    best = 0;
    for (int unsigned index = 1; index < NumMacros; index++) begin
      if (macro_cost(index) < macro_cost(best)) best = index;
    end
    return best;
  endfunction

  localparam int unsigned Sel = best_macro();
  localparam int unsigned MacroWords = macro_words(Sel);
  localparam int unsigned MacroWidth = macro_width(Sel);
  localparam int unsigned MacroAddrW = $clog2(MacroWords);
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Words + MacroWords - 1) / MacroWords;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  if (Words * Width <= FlopBits) begin : gen_flops
    logic [Width-1:0] mem_q[Words];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) mem_q[addr_i] <= wdata_i;
        else rdata_o <= mem_q[addr_i];
      end
    end

  end else begin : gen_macros
    logic [        MacroAddrW-1:0]                         local_addr;
    logic [              RowW-1:0]                         row;
    logic [              RowW-1:0]                         read_row_q;
    logic [Columns*MacroWidth-1:0]                         wdata_wide;
    logic [              Rows-1:0][Columns*MacroWidth-1:0] rdata_rows;

    if (Rows > 1) begin : gen_row_select
      assign row        = addr_i[AddrW-1-:RowW];
      assign local_addr = addr_i[MacroAddrW-1:0];
    end else begin : gen_single_row
      assign row        = '0;
      assign local_addr = MacroAddrW'(addr_i);
    end

    assign wdata_wide = (Columns * MacroWidth)'(wdata_i);

    // The macros hold their output between reads, so only the row select is registered.
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) read_row_q <= row;
    end

    assign rdata_o = Width'(rdata_rows[read_row_q]);

    for (genvar r = 0; r < Rows; r++) begin : gen_rows
      logic row_enable;
      assign row_enable = req_i && (row == RowW'(r));

      for (genvar c = 0; c < Columns; c++) begin : gen_columns
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;
        assign tile_wdata = wdata_wide[c*MacroWidth+:MacroWidth];
        assign rdata_rows[r][c*MacroWidth+:MacroWidth] = tile_rdata;

        case (Sel)
          0: begin : gen_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : gen_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : gen_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : gen_256x128
            fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : gen_256x64
            fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          5: begin : gen_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          6: begin : gen_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          7: begin : gen_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          8: begin : gen_512x8
            fakeram_512x8 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : gen_32x46
            fakeram_32x46 u_macro (
                .clk    (clk_i),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase
      end
    end
  end

`else

  // BEHAVIOUR MODEL
  logic [Width-1:0] mem_q[Words];

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) mem_q[addr_i] <= wdata_i;
      else rdata_o <= mem_q[addr_i];
    end
  end

`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  address_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> 32'(addr_i) < Words);
`endif

endmodule
