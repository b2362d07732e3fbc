// -----------------------------------------------------------------------------
// gdb_delay.sv : enabled delay line of Depth words
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_delay
  import gdb_ram_pkg::*;
#(
    parameter int unsigned Depth = 16,
    parameter int unsigned Width = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             en_i,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  localparam bit UseRam = (Depth * Width > FlopMaxBits);

  if (UseRam) begin : g_ram
    localparam int unsigned AddrW = $clog2(Depth);

    logic [AddrW-1:0] ptr_d, ptr_q;

    // Read one word ahead because the RAM answers a cycle after the address
    assign ptr_d = en_i ? ptr_q + 1'b1 : ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ptr_q <= '0;
      end else begin
        ptr_q <= ptr_d;
      end
    end

    gdb_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (en_i),
        .waddr_i(ptr_q),
        .wdata_i(data_i),
        .re_i   (1'b1),
        .raddr_i(ptr_d),
        .rdata_o(data_o)
    );

    `GDB_ASSERT_INIT(DepthPow2, Depth == 2 ** AddrW)
  end else begin : g_flops
    logic [Depth-1:0][Width-1:0] line_q;

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        line_q[0] <= data_i;
        for (int unsigned word = 1; word < Depth; word++) begin
          line_q[word] <= line_q[word-1];
        end
      end
    end

    assign data_o = line_q[Depth-1];
  end

  `GDB_ASSERT_KNOWN(EnKnown, en_i, clk_i, rst_ni)

endmodule
