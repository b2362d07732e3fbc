// -----------------------------------------------------------------------------
// gdb_cov_ring.sv : descriptor refusal status cover points
// -----------------------------------------------------------------------------

module gdb_cov_ring (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       push_i,
    input logic [7:0] status_i
);

  // Status words as posted to the ring
  `define GDB_COV_STATUS(name, code) \
    name: cover property (@(posedge clk_i) disable iff (!rst_ni) push_i && status_i == code);

  `GDB_COV_STATUS(cp_status_bad_opcode, 8'h02)
  `GDB_COV_STATUS(cp_status_bad_field, 8'h03)
  `GDB_COV_STATUS(cp_status_enabled, 8'h04)
  `GDB_COV_STATUS(cp_status_bank_busy, 8'h05)
  `GDB_COV_STATUS(cp_status_bin_owned, 8'h06)
  `GDB_COV_STATUS(cp_status_bus_error, 8'h07)
  `GDB_COV_STATUS(cp_status_commit_busy, 8'h08)
  `GDB_COV_STATUS(cp_status_bank_active, 8'h09)
  `GDB_COV_STATUS(cp_status_late, 8'h0A)
  `GDB_COV_STATUS(cp_status_bank_invalid, 8'h0B)
  `GDB_COV_STATUS(cp_status_shadow_ecc, 8'h0C)
  `GDB_COV_STATUS(cp_status_ring_error, 8'h0E)
  `GDB_COV_STATUS(cp_status_mon_busy, 8'h10)

  `undef GDB_COV_STATUS

endmodule
