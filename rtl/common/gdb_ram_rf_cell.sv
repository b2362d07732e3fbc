// -----------------------------------------------------------------------------
// gdb_ram_rf_cell.sv : one ASAP7 two-port fakeregfile macro
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_ram_rf_cell #(
    parameter  int unsigned Macro  = 0,
    localparam int unsigned DepthM = gdb_ram_pkg::rf_depth(Macro),
    localparam int unsigned WidthM = gdb_ram_pkg::rf_width(Macro),
    localparam int unsigned AddrW  = $clog2(DepthM)
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ AddrW-1:0] waddr_i,
    input  logic [WidthM-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ AddrW-1:0] raddr_i,
    output logic [WidthM-1:0] rdata_o
);

  // Whole-word writes only
  localparam logic [WidthM-1:0] FullMask = '1;

  case (Macro)
    0: begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (FullMask)
      );
    end
    1: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (FullMask)
      );
    end
    default:
    begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (FullMask)
      );
    end
  endcase

  `GDB_ASSERT_INIT(MacroKnown, Macro < gdb_ram_pkg::NumRfMacros)

endmodule
