// -----------------------------------------------------------------------------
// gdb_rst_sync.sv : reset synchronizer for both edges
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [Stages-1:0] sync_q;

  // These flops are the reset source of the tile, so they have no reset of their own
  always_ff @(posedge clk_i) begin
    sync_q <= {sync_q[Stages-2:0], rst_ni};
  end

  assign rst_no = sync_q[Stages-1];

  `GDB_ASSERT_INIT(TwoStagesOrMore, Stages >= 2)

endmodule
