// -----------------------------------------------------------------------------
// gdb_ram_1r1w.sv : one-read one-write RAM wrapper
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_ram_1r1w #(
    parameter  int unsigned Depth = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  import gdb_ram_pkg::*;

  if (Depth * Width <= FlopMaxBits) begin : g_flop

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    localparam int unsigned Macro = pick_rf(Depth, Width);
    localparam int unsigned MacroDepth = rf_depth(Macro);
    localparam int unsigned MacroWidth = rf_width(Macro);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = ceil_div(Depth, MacroDepth);
    localparam int unsigned Cols = ceil_div(Width, MacroWidth);
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    logic [PadW-1:0]           wdata_pad;
    logic [Rows-1:0][PadW-1:0] rdata_row;
    logic [RowW-1:0]           wrow;
    logic [RowW-1:0]           rrow;
    logic [RowW-1:0]           rrow_q;

    assign wdata_pad = PadW'(wdata_i);

    if (Rows > 1) begin : g_rows
      assign wrow = RowW'(waddr_i >> MacroAddrW);
      assign rrow = RowW'(raddr_i >> MacroAddrW);
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q <= rrow;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        gdb_ram_rf_cell #(
            .Macro(Macro)
        ) u_cell (
            .clk_i  (clk_i),
            .we_i   (we_i && (wrow == RowW'(r))),
            .waddr_i(MacroAddrW'(waddr_i)),
            .wdata_i(wdata_pad[c*MacroWidth+:MacroWidth]),
            .re_i   (re_i && (rrow == RowW'(r))),
            .raddr_i(MacroAddrW'(raddr_i)),
            .rdata_o(rdata_row[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    assign rdata_o = Width'(rdata_row[rrow_q]);

  end

  `GDB_ASSERT_INIT(DepthPositive, Depth > 0)

endmodule
