// -----------------------------------------------------------------------------
// gdb_sim_sram_free.sv : stateless macro model for the proofs
// -----------------------------------------------------------------------------

// Holds no words. The read data is left undriven and the proof script makes
// it a free value in every cycle, so a harness states what a read returns.
module gdb_sim_sram #(
    parameter  int unsigned Depth   = 64,
    parameter  int unsigned Width   = 32,
    parameter  bit          TwoPort = 1'b0,
    localparam int unsigned AddrW   = $clog2(Depth)
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  logic unused_port;
  assign unused_port = ^{clk_i, we_i, waddr_i, wdata_i, wmask_i, re_i, raddr_i, TwoPort};

endmodule
