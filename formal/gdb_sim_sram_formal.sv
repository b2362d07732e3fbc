// -----------------------------------------------------------------------------
// gdb_sim_sram_formal.sv : macro memory model for the proofs
// -----------------------------------------------------------------------------

// Stands in for the simulation model of the same name, whose random fill and
// $error call Yosys cannot read. The contents start unconstrained.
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

  logic [Width-1:0] mem[Depth];

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= (mem[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
    if (re_i) begin
      rdata_o <= mem[raddr_i];
    end
  end

  // One-port macros
  if (!TwoPort) begin : g_one_port
    OnePortAccess :
    assert property (@(posedge clk_i) !(we_i && re_i));
  end

endmodule
