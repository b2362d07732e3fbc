// -----------------------------------------------------------------------------
// gdb_ram_sp_cell.sv : one ASAP7 single-port fakeram macro
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_ram_sp_cell #(
    parameter  int unsigned Macro  = 0,
    localparam int unsigned DepthM = gdb_ram_pkg::sp_depth(Macro),
    localparam int unsigned WidthM = gdb_ram_pkg::sp_width(Macro),
    localparam int unsigned AddrW  = $clog2(DepthM)
) (
    input  logic              clk_i,
    input  logic              ce_i,
    input  logic              we_i,
    input  logic [ AddrW-1:0] addr_i,
    input  logic [WidthM-1:0] wdata_i,
    output logic [WidthM-1:0] rdata_o
);

  case (Macro)
    0: begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk   (clk_i),
          .ce_in (ce_i),
          .we_in (we_i),
          .addr_in(addr_i),
          .wd_in (wdata_i),
          .rd_out(rdata_o)
      );
    end
    1: begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk   (clk_i),
          .ce_in (ce_i),
          .we_in (we_i),
          .addr_in(addr_i),
          .wd_in (wdata_i),
          .rd_out(rdata_o)
      );
    end
    2: begin : g_256x128
      fakeram_256x128 u_macro (
          .clk   (clk_i),
          .ce_in (ce_i),
          .we_in (we_i),
          .addr_in(addr_i),
          .wd_in (wdata_i),
          .rd_out(rdata_o)
      );
    end
    3: begin : g_256x64
      fakeram_256x64 u_macro (
          .clk   (clk_i),
          .ce_in (ce_i),
          .we_in (we_i),
          .addr_in(addr_i),
          .wd_in (wdata_i),
          .rd_out(rdata_o)
      );
    end
    4: begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk   (clk_i),
          .ce_in (ce_i),
          .we_in (we_i),
          .addr_in(addr_i),
          .wd_in (wdata_i),
          .rd_out(rdata_o)
      );
    end
    5: begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk   (clk_i),
          .ce_in (ce_i),
          .we_in (we_i),
          .addr_in(addr_i),
          .wd_in (wdata_i),
          .rd_out(rdata_o)
      );
    end
    6: begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk   (clk_i),
          .ce_in (ce_i),
          .we_in (we_i),
          .addr_in(addr_i),
          .wd_in (wdata_i),
          .rd_out(rdata_o)
      );
    end
    7: begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk   (clk_i),
          .ce_in (ce_i),
          .we_in (we_i),
          .addr_in(addr_i),
          .wd_in (wdata_i),
          .rd_out(rdata_o)
      );
    end
    8: begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk   (clk_i),
          .ce_in (ce_i),
          .we_in (we_i),
          .addr_in(addr_i),
          .wd_in (wdata_i),
          .rd_out(rdata_o)
      );
    end
    9: begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk   (clk_i),
          .ce_in (ce_i),
          .we_in (we_i),
          .addr_in(addr_i),
          .wd_in (wdata_i),
          .rd_out(rdata_o)
      );
    end
    default:
    begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk   (clk_i),
          .ce_in (ce_i),
          .we_in (we_i),
          .addr_in(addr_i),
          .wd_in (wdata_i),
          .rd_out(rdata_o)
      );
    end
  endcase

  `GDB_ASSERT_INIT(MacroKnown, Macro < gdb_ram_pkg::NumSpMacros)

endmodule
