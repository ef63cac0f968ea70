// RAM wrapper with one read port and one write port.
module gsk_ram_1r1w #(
    parameter  int unsigned Words = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,   // disables the assertions only
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  // A read and a write of one address in the same cycle return the old contents.

`ifdef GSK_ASAP7_MACROS

  // MACRO CHOICE
  localparam int unsigned FlopBits = 4096;
  localparam int unsigned TileOverhead = 4096;  // periphery cost of one macro, in bit cells
  localparam int unsigned NumMacros = 3;

  function automatic int unsigned macro_words(int unsigned index);
    case (index)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned index);
    case (index)
      0: return 64;
      1: return 64;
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
      if (we_i) mem_q[waddr_i] <= wdata_i;
      if (re_i) rdata_o <= mem_q[raddr_i];
    end

  end else begin : gen_macros
    logic [        MacroAddrW-1:0]                         local_waddr;
    logic [        MacroAddrW-1:0]                         local_raddr;
    logic [              RowW-1:0]                         write_row;
    logic [              RowW-1:0]                         read_row;
    logic [              RowW-1:0]                         read_row_q;
    logic [Columns*MacroWidth-1:0]                         wdata_wide;
    logic [              Rows-1:0][Columns*MacroWidth-1:0] rdata_rows;

    if (Rows > 1) begin : gen_row_select
      assign write_row   = waddr_i[AddrW-1-:RowW];
      assign read_row    = raddr_i[AddrW-1-:RowW];
      assign local_waddr = waddr_i[MacroAddrW-1:0];
      assign local_raddr = raddr_i[MacroAddrW-1:0];
    end else begin : gen_single_row
      assign write_row   = '0;
      assign read_row    = '0;
      assign local_waddr = MacroAddrW'(waddr_i);
      assign local_raddr = MacroAddrW'(raddr_i);
    end

    assign wdata_wide = (Columns * MacroWidth)'(wdata_i);

    always_ff @(posedge clk_i) begin
      if (re_i) read_row_q <= read_row;
    end

    assign rdata_o = Width'(rdata_rows[read_row_q]);

    for (genvar r = 0; r < Rows; r++) begin : gen_rows
      logic write_enable;
      logic read_enable;
      assign write_enable = we_i && (write_row == RowW'(r));
      assign read_enable  = re_i && (read_row == RowW'(r));

      for (genvar c = 0; c < Columns; c++) begin : gen_columns
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;
        assign tile_wdata = wdata_wide[c*MacroWidth+:MacroWidth];
        assign rdata_rows[r][c*MacroWidth+:MacroWidth] = tile_rdata;

        case (Sel)
          0: begin : gen_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .rclk     (clk_i),
                .wen_in   (write_enable),
                .ren_in   (read_enable),
                .waddr_in (local_waddr),
                .raddr_in (local_raddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rdata_out(tile_rdata)
            );
          end
          1: begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .rclk     (clk_i),
                .wen_in   (write_enable),
                .ren_in   (read_enable),
                .waddr_in (local_waddr),
                .raddr_in (local_raddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rdata_out(tile_rdata)
            );
          end
          default:
          begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .rclk     (clk_i),
                .wen_in   (write_enable),
                .ren_in   (read_enable),
                .waddr_in (local_waddr),
                .raddr_in (local_raddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1),
                .rdata_out(tile_rdata)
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
    if (we_i) mem_q[waddr_i] <= wdata_i;
    if (re_i) rdata_o <= mem_q[raddr_i];
  end

`endif

  // ASSERTIONS
`ifndef SYNTHESIS
  write_address_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> 32'(waddr_i) < Words);

  read_address_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> 32'(raddr_i) < Words);
`endif

endmodule
