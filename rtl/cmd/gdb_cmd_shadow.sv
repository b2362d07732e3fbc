// -----------------------------------------------------------------------------
// gdb_cmd_shadow.sv : slot shadow RAMs and bin ownership bitmaps
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_cmd_shadow
  import gdb_pkg::*;
#(
    localparam int unsigned AddrW = $clog2(NumTraffic)
) (
    input logic clk_i,
    input logic rst_ni,

    // Sweep: both banks at once
    input logic             clear_i,
    input logic [AddrW-1:0] clear_addr_i,

    // Command access to one bank
    input  logic                   req_i,
    input  logic                   we_i,
    input  logic                   bank_i,
    input  logic [      AddrW-1:0] addr_i,
    input  logic [ShadowCodeW-1:0] wdata_i,
    output logic [ShadowCodeW-1:0] rdata_o,

    // Bitmaps
    input  logic            own_bank_i,
    input  logic [BinW-1:0] own_bin_i,
    output logic            owned_o,
    input  logic            own_set_i,
    input  logic            own_clear_i,
    input  logic [BinW-1:0] own_upd_bin_i
);

  logic [1:0][ShadowCodeW-1:0] rdata;
  logic                        bank_q;
  logic [1:0][ NumTraffic-1:0] owner_q;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic req, we;
    logic [AddrW-1:0] addr;

    assign req  = clear_i || (req_i && bank_i == 1'(b));
    assign we   = clear_i || we_i;
    assign addr = clear_i ? clear_addr_i : addr_i;

    gdb_ram_sp #(
        .Depth(NumTraffic),
        .Width(ShadowCodeW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(clear_i ? '0 : wdata_i),
        .rdata_o(rdata[b])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= 1'b0;
    end else if (req_i) begin
      bank_q <= bank_i;
    end
  end

  assign rdata_o = rdata[bank_q];

  // Ownership bitmaps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q <= '0;
    end else if (own_set_i || own_clear_i) begin
      owner_q[own_bank_i][own_upd_bin_i] <= own_set_i;
    end
  end

  assign owned_o = owner_q[own_bank_i][own_bin_i];

  `GDB_ASSERT(SetOrClear, !(own_set_i && own_clear_i), clk_i, rst_ni)
  `GDB_ASSERT(NoAccessInSweep, clear_i |-> !req_i, clk_i, rst_ni)

endmodule
