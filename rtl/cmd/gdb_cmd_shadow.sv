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

    // Scrubber access, only in cycles without a command access
    input  logic                   scrub_req_i,
    input  logic                   scrub_we_i,
    input  logic                   scrub_bank_i,
    input  logic [      AddrW-1:0] scrub_addr_i,
    input  logic [ShadowCodeW-1:0] scrub_wdata_i,
    output logic [ShadowCodeW-1:0] scrub_rdata_o,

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
  logic                        scrub_bank_q;
  logic [1:0][      FeedK-1:0] owner_q;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic req, we, cmd, scrub;
    logic [AddrW-1:0] addr;
    logic [ShadowCodeW-1:0] wdata;

    assign cmd   = req_i && bank_i == 1'(b);
    assign scrub = scrub_req_i && scrub_bank_i == 1'(b);
    assign req   = clear_i || cmd || scrub;
    assign we    = clear_i || (cmd ? we_i : scrub_we_i);
    assign addr  = clear_i ? clear_addr_i : cmd ? addr_i : scrub_addr_i;
    assign wdata = clear_i ? '0 : cmd ? wdata_i : scrub_wdata_i;

    gdb_ram_sp #(
        .Depth(NumTraffic),
        .Width(ShadowCodeW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_bank_q <= 1'b0;
    end else if (scrub_req_i) begin
      scrub_bank_q <= scrub_bank_i;
    end
  end

  assign scrub_rdata_o = rdata[scrub_bank_q];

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
  `GDB_ASSERT(NoScrubInSweep, clear_i |-> !scrub_req_i, clk_i, rst_ni)
  `GDB_ASSERT(ScrubYields, req_i |-> !scrub_req_i, clk_i, rst_ni)

endmodule
