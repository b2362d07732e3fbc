// -----------------------------------------------------------------------------
// gdb_ram_sp.sv : single-port RAM wrapper
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_ram_sp #(
    parameter  int unsigned Depth   = 256,
    parameter  int unsigned Width   = 32,
    parameter  bit          OnMacro = 1'b0,
    localparam int unsigned AddrW   = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  import gdb_ram_pkg::*;

  // OnMacro puts an array on macros whatever its size
  if (!OnMacro && (Depth * Width <= FlopMaxBits)) begin : g_flop

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    localparam int unsigned Macro = pick_sp(Depth, Width);
    localparam int unsigned MacroDepth = sp_depth(Macro);
    localparam int unsigned MacroWidth = sp_width(Macro);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = ceil_div(Depth, MacroDepth);
    localparam int unsigned Cols = ceil_div(Width, MacroWidth);
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    logic [      PadW-1:0]           wdata_pad;
    logic [      Rows-1:0][PadW-1:0] rdata_row;
    logic [      RowW-1:0]           row;
    logic [      RowW-1:0]           row_q;
    logic [MacroAddrW-1:0]           macro_addr;

    assign wdata_pad  = PadW'(wdata_i);
    assign macro_addr = MacroAddrW'(addr_i);

    if (Rows > 1) begin : g_rows
      assign row = RowW'(addr_i >> MacroAddrW);
    end else begin : g_one_row
      assign row = '0;
    end

    // Row select follows the read by one cycle, like the data
    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        gdb_ram_sp_cell #(
            .Macro(Macro)
        ) u_cell (
            .clk_i  (clk_i),
            .ce_i   (req_i && (row == RowW'(r))),
            .we_i   (we_i),
            .addr_i (macro_addr),
            .wdata_i(wdata_pad[c*MacroWidth+:MacroWidth]),
            .rdata_o(rdata_row[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    assign rdata_o = Width'(rdata_row[row_q]);

  end

  `GDB_ASSERT_INIT(DepthPositive, Depth > 0)

endmodule
