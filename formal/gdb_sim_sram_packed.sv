// -----------------------------------------------------------------------------
// gdb_sim_sram_packed.sv : macro memory model with words a proof can read
// -----------------------------------------------------------------------------

// Same behaviour as the model for the other proofs, but the words sit in one
// packed register, so a harness can name any word in its invariants.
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

  logic [Depth-1:0][Width-1:0] mem_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
    if (re_i) begin
      rdata_o <= mem_q[raddr_i];
    end
  end

  // One-port macros
  if (!TwoPort) begin : g_one_port
    OnePortAccess :
    assert property (@(posedge clk_i) !(we_i && re_i));
  end

endmodule
