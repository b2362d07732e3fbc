// -----------------------------------------------------------------------------
// gdb_cmd_tbl_arb.sv : command table port source order
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_cmd_tbl_arb
  import gdb_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  gdb_tbl_wr_t sweep_i,
    input  gdb_tbl_wr_t fetch_i,
    input  gdb_tbl_wr_t exec_i,
    output gdb_tbl_wr_t tbl_o
);

  // Sweep, fetch, then exec
  always_comb begin
    tbl_o = '0;
    if (sweep_i.valid) begin
      tbl_o = sweep_i;
    end else if (fetch_i.valid) begin
      tbl_o = fetch_i;
    end else if (exec_i.valid) begin
      tbl_o = exec_i;
    end
  end

  `GDB_ASSERT(OneTableWrite, $onehot0({sweep_i.valid, fetch_i.valid, exec_i.valid}), clk_i, rst_ni)

endmodule
