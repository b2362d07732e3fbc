// -----------------------------------------------------------------------------
// gdb_sim_sram.sv : simulation model of the ASAP7 memory macros
// -----------------------------------------------------------------------------

// Contents start random, so nothing in the design may read a word before
// writing it. With +gdb_sram_x_fill they start at X instead, so a read of a
// word never written returns X in a four-state simulator.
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

  // Filled at time zero and then written by the clocked port, so the port is
  // a plain always block rather than always_ff
  logic [Width-1:0] mem[Depth];

  initial begin
    if ($test$plusargs("gdb_sram_x_fill")) begin
      for (int unsigned word = 0; word < Depth; word++) begin
        mem[word] = 'x;
      end
    end else begin
      for (int unsigned word = 0; word < Depth; word++) begin
        for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
          mem[word][bit_index] = 1'($urandom);
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (we_i) begin
      mem[waddr_i] <= (mem[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
    if (re_i) begin
      rdata_o <= mem[raddr_i];
    end
  end

  // A one-port macro never reads and writes in one cycle
  if (!TwoPort) begin : g_one_port
    always_ff @(posedge clk_i) begin
      if (we_i && re_i) begin
        $error("%m: read and write in one cycle on a single-port macro");
      end
    end
  end

endmodule
