// -----------------------------------------------------------------------------
// gdb_covar_eqy.sv : gdb_covar under its command source, for eqy
// -----------------------------------------------------------------------------

// gdb_cmd_exec is the only source of the covariance command in the tile, and
// its field checks keep every command within gdb_covar's slot range. The
// other outputs of gdb_cmd_exec depend on the free inputs alone and are left
// open. Its busy input is free as well, which covers the tile's connection
// to stat_o.
module gdb_covar_eqy
  import gdb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Command execution
    input logic                          desc_valid_i,
    input logic [             6:0][31:0] desc_i,
    input logic                          enabled_i,
    input logic [OffsetFieldW-1:0]       hop_latency_i,
    input logic                          active_bank_i,
    input logic                          commit_pending_i,
    input logic                          commit_late_i,
    input logic [             1:0]       bank_sealed_i,
    input logic                          inject_map_i,
    input logic                          inject_shadow_i,
    input logic [    MapCodeW-1:0]       inject_mask_i,
    input logic                          fetch_done_i,
    input logic                          fetch_error_i,
    input logic [            12:0]       fetch_slots_i,
    input logic [ ShadowCodeW-1:0]       shadow_rdata_i,
    input logic                          owned_i,
    input logic                          mon_busy_i,
    input logic                          cov_busy_i,
    input logic                          stats_resp_i,
    input logic                          stats_err_i,

    // Covariance
    input  logic           enable_i,
    input  logic           beat_valid_i,
    input  gdb_beat_t      beat_i,
    output gdb_cov_wr_t    wr_o,
    output logic           entry_valid_o,
    output gdb_cov_entry_t entry_o,
    input  logic           entry_ready_i,
    input  logic           wr_done_i,
    input  logic           wr_err_i,
    output gdb_cov_stat_t  stat_o,
    output logic           done_o
);

  logic         cov_start;
  gdb_cov_cmd_t cov_cmd;

  // ---------------------------------------------------------------------------
  // Command source
  // ---------------------------------------------------------------------------
  gdb_cmd_exec u_exec (
      .clk_i,
      .rst_ni,
      .desc_valid_i,
      .desc_i,
      .done_o         (),
      .status_o       (),
      .detail_o       (),
      .enabled_i,
      .enable_block_o (),
      .hop_latency_i,
      .position_o     (),
      .length_o       (),
      .role_o         (),
      .offset_o       (),
      .bank_valid_o   (),
      .active_bank_i,
      .commit_pending_i,
      .commit_late_i,
      .bank_sealed_i,
      .commit_arm_o   (),
      .commit_apply_o (),
      .commit_late_o  (),
      .commit_bank_o  (),
      .commit_frame_o (),
      .refused_o      (),
      .shadow_sec_o   (),
      .shadow_ded_o   (),
      .inject_map_i,
      .inject_shadow_i,
      .inject_mask_i,
      .inject_used_o  (),
      .fetch_start_o  (),
      .fetch_wload_o  (),
      .fetch_side_o   (),
      .fetch_bank_o   (),
      .fetch_addr_o   (),
      .fetch_beats_o  (),
      .fetch_first_o  (),
      .fetch_done_i,
      .fetch_error_i,
      .fetch_slots_i,
      .shadow_req_o   (),
      .shadow_we_o    (),
      .shadow_bank_o  (),
      .shadow_addr_o  (),
      .shadow_wdata_o (),
      .shadow_rdata_i,
      .own_bin_o      (),
      .owned_i,
      .own_set_o      (),
      .own_clear_o    (),
      .own_upd_bin_o  (),
      .tbl_o          (),
      .mon_start_o    (),
      .mon_cmd_o      (),
      .mon_busy_i,
      .cov_start_o    (cov_start),
      .cov_cmd_o      (cov_cmd),
      .cov_busy_i,
      .stats_snap_o   (),
      .stats_clear_o  (),
      .stats_restore_o(),
      .stats_req_o    (),
      .stats_addr_o   (),
      .stats_resp_i,
      .stats_err_i
  );

  // ---------------------------------------------------------------------------
  // Covariance unit
  // ---------------------------------------------------------------------------
  gdb_covar u_covar (
      .clk_i,
      .rst_ni,
      .enable_i,
      .start_i(cov_start),
      .cmd_i  (cov_cmd),
      .beat_valid_i,
      .beat_i,
      .wr_o,
      .entry_valid_o,
      .entry_o,
      .entry_ready_i,
      .wr_done_i,
      .wr_err_i,
      .stat_o,
      .done_o
  );

endmodule
