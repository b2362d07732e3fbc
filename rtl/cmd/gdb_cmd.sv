// -----------------------------------------------------------------------------
// gdb_cmd.sv : registers, command ring, table fetch and counters
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_cmd
  import gdb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Control port
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,
    input  logic [  AxilAddrW-1:0] s_axil_awaddr_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,
    input  logic [  AxilDataW-1:0] s_axil_wdata_i,
    input  logic [AxilDataW/8-1:0] s_axil_wstrb_i,
    output logic                   s_axil_bvalid_o,
    input  logic                   s_axil_bready_i,
    output logic [            1:0] s_axil_bresp_o,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,
    input  logic [  AxilAddrW-1:0] s_axil_araddr_i,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,
    output logic [  AxilDataW-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,

    // Memory port
    output logic                m_axi_awvalid_o,
    input  logic                m_axi_awready_i,
    output logic [  AxiIdW-1:0] m_axi_awid_o,
    output logic [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic [         7:0] m_axi_awlen_o,
    output logic [         2:0] m_axi_awsize_o,
    output logic [         1:0] m_axi_awburst_o,
    output logic                m_axi_wvalid_o,
    input  logic                m_axi_wready_i,
    output logic [AxiDataW-1:0] m_axi_wdata_o,
    output logic [AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                m_axi_wlast_o,
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    input  logic [  AxiIdW-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,
    output logic                m_axi_arvalid_o,
    input  logic                m_axi_arready_i,
    output logic [  AxiIdW-1:0] m_axi_arid_o,
    output logic [AxiAddrW-1:0] m_axi_araddr_o,
    output logic [         7:0] m_axi_arlen_o,
    output logic [         2:0] m_axi_arsize_o,
    output logic [         1:0] m_axi_arburst_o,
    input  logic                m_axi_rvalid_i,
    output logic                m_axi_rready_o,
    input  logic [  AxiIdW-1:0] m_axi_rid_i,
    input  logic [AxiDataW-1:0] m_axi_rdata_i,
    input  logic [         1:0] m_axi_rresp_i,
    input  logic                m_axi_rlast_i,

    output logic irq_o,

    // Unit configuration and tables
    output gdb_cfg_t    cfg_o,
    output gdb_tbl_wr_t tbl_o,

    // Scrubber rows in gdb_bfm
    output gdb_scrub_req_t scrub_req_o,
    input  gdb_scrub_rsp_t scrub_rsp_i,

    // Ingress state
    input logic        acquired_i,
    input logic [31:0] frame_i,
    input logic        preset_done_i,

    // Unit events
    input gdb_ing_evt_t  ing_evt_i,
    input gdb_pfba_evt_t pfba_evt_i,
    input gdb_ffta_evt_t ffta_evt_i,
    input gdb_fdly_evt_t fdly_evt_i,
    input gdb_bfm_evt_t  bfm_evt_i,
    input gdb_csc_evt_t  csc_evt_i,
    input gdb_sw_evt_t   sw_evt_i,
    input gdb_ffts_evt_t ffts_evt_i,
    input gdb_pfbs_evt_t pfbs_evt_i,
    input gdb_ded_log_t  ded_log_i,

    // Commit scheduler
    output gdb_sched_t     sched_o,
    input  gdb_bfm_pos_t   bfm_pos_i,
    input  gdb_sched_evt_t sched_evt_i,

    // Monitor beams
    output logic                          mon_start_o,
    output gdb_mon_cmd_t                  mon_cmd_o,
    input  gdb_mon_stat_t                 mon_stat_i,
    input  logic                          mon_wr_req_i,
    input  logic           [AxiAddrW-1:0] mon_wr_addr_i,
    input  gdb_mon_block_t                mon_block_i,
    output logic                          mon_wr_done_o,
    output logic                          mon_wr_err_o,
    input  logic                          mon_done_i,

    // Covariance
    output logic           cov_start_o,
    output gdb_cov_cmd_t   cov_cmd_o,
    input  gdb_cov_stat_t  cov_stat_i,
    input  gdb_cov_wr_t    cov_wr_i,
    input  logic           cov_entry_valid_i,
    input  gdb_cov_entry_t cov_entry_i,
    output logic           cov_entry_ready_o,
    output logic           cov_wr_done_o,
    output logic           cov_wr_err_o,
    input  logic           cov_done_i,

    // ENABLED copies, one per unit by gdb_enable_copy_e
    output logic [NumEnableCopies-1:0] enable_o,

    // Calibration adoption
    output gdb_cal_req_t cal_req_o,
    input  gdb_cal_evt_t cal_evt_i,
    input  logic         fdly_valid_i,
    input  logic         fdly_cal_i
);

  localparam int unsigned ShadowAddrW = $clog2(NumTraffic);
  localparam int unsigned MaxReads = 4;
  localparam int unsigned NumIrq = 14;

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  logic enabled, enable_block, ready;
  logic [OffsetFieldW-1:0] hop_latency;
  // ECC_INJECT fields are decoded bit by bit below
  /* verilator lint_off UNUSEDSIGNAL */
  logic [            31:0] ecc_inject;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [             2:0] ecc_consume;
  logic                    cnt_clear;
  logic [            31:0] ring_base;
  logic [15:0] ring_size, ring_prod, ring_cons;
  logic ring_cfg_wr, ring_busy;
  logic        ring_err;
  logic [31:0] ring_err_addr;
  logic cmd_done, cmd_error;
  logic      [        5:0] cnt_index;
  logic      [   CntW-1:0] cnt_data;
  logic      [ NumIrq-1:0] irq_set;

  logic      [        2:0] position;
  logic      [        3:0] length;
  gdb_role_e               role;
  logic      [OffsetW-1:0] offset;
  logic                    active_bank;
  logic      [        1:0] bank_valid;
  logic refused, shadow_sec, shadow_ded;

  logic commit_arm, commit_apply, commit_late, commit_bank;
  logic [FrameW-1:0] commit_desc_frame;
  logic commit_pending, commit_too_late;
  logic [1:0] bank_sealed;
  logic [10:0] commit_status;
  logic [FrameW-1:0] commit_frame;
  logic commit_done, commit_cancel, commit_missed;

  logic              desc_valid;
  logic [ 6:0][31:0] desc;
  logic              exec_done;
  logic [ 7:0]       exec_status;
  logic [15:0]       exec_detail;

  logic fetch_start, fetch_wload, fetch_side, fetch_bank;
  logic [AxiAddrW-1:0] fetch_addr;
  logic [        13:0] fetch_beats;
  logic [   SlotW-1:0] fetch_first;
  logic fetch_busy, fetch_done, fetch_error;
  logic [12:0] fetch_slots;

  logic ring_ar_valid, ring_ar_ready, ring_r_valid;
  logic [AxiAddrW-1:0] ring_ar_addr;
  logic [         7:0] ring_ar_len;

  logic st_valid, st_take, st_resp, st_err;
  logic [AxiAddrW-1:0] st_addr;
  logic [AxiDataW-1:0] st_data;
  logic [AxiStrbW-1:0] st_strb;

  logic stats_snap, stats_clear, stats_restore, stats_req, stats_resp, stats_err;
  logic [AxiAddrW-1:0] stats_addr;
  logic [NumCounters-1:0][CntW-1:0] stats_snapshot;

  gdb_scrub_ctrl_t scrub_ctrl;
  gdb_scrub_evt_t scrub_evt;
  gdb_scrub_log_t scrub_log;
  logic fetch_ar_valid, fetch_ar_ready, fetch_r_valid, fetch_r_ready;
  logic [AxiAddrW-1:0] fetch_ar_addr;
  logic [         7:0] fetch_ar_len;

  gdb_tbl_wr_t sweep_tbl, fetch_tbl, exec_tbl;
  logic                   sweep_clear;
  logic [ShadowAddrW-1:0] sweep_addr;

  logic shadow_req, shadow_we, shadow_bank, owned, own_set, own_clear;
  logic [ShadowAddrW-1:0] shadow_addr;
  logic [ShadowCodeW-1:0] shadow_wdata, shadow_rdata;
  logic [BinW-1:0] own_bin, own_upd_bin;

  logic inject_wgt, inject_map, inject_shadow;
  logic [MapCodeW-1:0] inject_mask;
  logic                fetch_inject_used;
  logic [         1:0] exec_inject_used;

  logic cal_adopt, cal_next, cal_done, cal_error;
  logic [FrameW-1:0] cal_frame;
  gdb_cal_status_t cal_status;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  gdb_cmd_regs #(
      .NumIrq(NumIrq)
  ) u_regs (
      .clk_i,
      .rst_ni,
      .s_axil_awvalid_i,
      .s_axil_awready_o,
      .s_axil_awaddr_i,
      .s_axil_wvalid_i,
      .s_axil_wready_o,
      .s_axil_wdata_i,
      .s_axil_wstrb_i,
      .s_axil_bvalid_o,
      .s_axil_bready_i,
      .s_axil_bresp_o,
      .s_axil_arvalid_i,
      .s_axil_arready_o,
      .s_axil_araddr_i,
      .s_axil_rvalid_o,
      .s_axil_rready_i,
      .s_axil_rdata_o,
      .s_axil_rresp_o,
      .enable_block_i (enable_block),
      .enabled_o      (enabled),
      .enable_o,
      .lane_en_o      (cfg_o.lane_en),
      .gain_o         (cfg_o.gain),
      .delay_o        (cfg_o.delay),
      .fdelay_o       (cfg_o.fdelay),
      .preset_valid_o (cfg_o.preset_valid),
      .preset_frame_o (cfg_o.preset_frame),
      .fft_a_scale_o  (cfg_o.fft_a_scale),
      .fft_s_scale_o  (cfg_o.fft_s_scale),
      .hop_latency_o  (hop_latency),
      .ecc_inject_o   (ecc_inject),
      .ecc_consume_i  (ecc_consume),
      .cnt_clear_o    (cnt_clear),
      .ring_base_o    (ring_base),
      .ring_size_o    (ring_size),
      .ring_prod_o    (ring_prod),
      .ring_cfg_wr_o  (ring_cfg_wr),
      .ring_cons_i    (ring_cons),
      .ring_busy_i    (ring_busy),
      .ring_err_i     (ring_err),
      .ring_err_addr_i(ring_err_addr),
      .ready_i        (ready),
      .active_bank_i  (active_bank),
      .acquired_i,
      .frame_i,
      .preset_done_i,
      .commit_status_i(commit_status),
      .commit_frame_i (commit_frame),
      .chain_i        ({7'b0, OffsetFieldW'(offset), 6'b0, role, length, 1'b0, position}),
      .bank_valid_i   (bank_valid),
      .ded_log_i,
      .mon_stat_i,
      .cov_stat_i,
      .cal_adopt_o    (cal_adopt),
      .cal_next_o     (cal_next),
      .cal_frame_o    (cal_frame),
      .cal_status_i   (cal_status),
      .scrub_ctrl_o   (scrub_ctrl),
      .scrub_log_i    (scrub_log),
      .irq_set_i      (irq_set),
      .irq_o,
      .cnt_index_o    (cnt_index),
      .cnt_data_i     (cnt_data)
  );

  assign cfg_o.enable = enabled;
  assign cfg_o.role = role;
  assign cfg_o.position = position;
  assign cfg_o.length = length;
  assign cfg_o.offset = offset;
  assign cfg_o.active_bank = active_bank;

  assign irq_set = {
    cov_done_i,
    cal_error,
    cal_done,
    scrub_log.valid,
    mon_done_i,
    pfbs_evt_i.drop,
    csc_evt_i.tag_err || csc_evt_i.bank_err || csc_evt_i.beat_err || csc_evt_i.skew_ovf ||
        csc_evt_i.cal_err,
    ring_err,
    bfm_evt_i.map_ded != '0,
    bfm_evt_i.wgt_ded != '0,
    commit_cancel,
    commit_done,
    cmd_error,
    cmd_done
  };

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  gdb_cmd_cnt u_cnt (
      .clk_i,
      .rst_ni,
      .clear_i     (cnt_clear),
      .ing_evt_i,
      .pfba_evt_i,
      .ffta_evt_i,
      .fdly_evt_i,
      .bfm_evt_i,
      .csc_evt_i,
      .sw_evt_i,
      .ffts_evt_i,
      .pfbs_evt_i,
      .refused_i   (refused),
      .late_i      (commit_late),
      .cancelled_i (commit_cancel),
      .missed_i    (commit_missed),
      .shadow_sec_i(shadow_sec),
      .shadow_ded_i(shadow_ded),
      .scrub_evt_i (scrub_evt),
      .snap_i      (stats_snap),
      .snap_clear_i(stats_clear),
      .restore_i   (stats_restore),
      .snap_o      (stats_snapshot),
      .index_i     (cnt_index),
      .data_o      (cnt_data)
  );

  // ---------------------------------------------------------------------------
  // Calibration adoption
  // ---------------------------------------------------------------------------
  gdb_cmd_cal u_cal (
      .clk_i,
      .rst_ni,
      .enabled_i(enabled),
      .adopt_i  (cal_adopt),
      .next_i   (cal_next),
      .frame_i  (cal_frame),
      .req_o    (cal_req_o),
      .evt_i    (cal_evt_i),
      .fdly_valid_i,
      .fdly_cal_i,
      .status_o (cal_status),
      .done_o   (cal_done),
      .error_o  (cal_error)
  );

  // ---------------------------------------------------------------------------
  // Code injection
  // ---------------------------------------------------------------------------
  // A kind bit without a flip bit is still taken, with an all-zero mask
  assign inject_wgt    = ecc_inject[20];
  assign inject_map    = ecc_inject[21];
  assign inject_shadow = ecc_inject[22];
  always_comb begin
    for (int unsigned b = 0; b < MapCodeW; b++) begin
      inject_mask[b] = (ecc_inject[16] && ecc_inject[5:0] == 6'(b)) ^
                       (ecc_inject[17] && ecc_inject[13:8] == 6'(b));
    end
  end
  assign ecc_consume = {exec_inject_used, fetch_inject_used};

  // ---------------------------------------------------------------------------
  // Scrubber
  // ---------------------------------------------------------------------------
  gdb_tbl_wr_t cmd_tbl, scrub_tbl;
  logic scrub_sh_req, scrub_sh_we, scrub_sh_bank;
  logic [ShadowAddrW-1:0] scrub_sh_addr;
  logic [ShadowCodeW-1:0] scrub_sh_wdata, scrub_sh_rdata;

  gdb_cmd_scrub u_scrub (
      .clk_i,
      .rst_ni,
      .ready_i       (ready),
      .ctrl_i        (scrub_ctrl),
      .req_o         (scrub_req_o),
      .rsp_i         (scrub_rsp_i),
      .tbl_i         (cmd_tbl),
      .tbl_o         (scrub_tbl),
      .cmd_req_i     (shadow_req),
      .cmd_we_i      (shadow_we),
      .cmd_bank_i    (shadow_bank),
      .cmd_addr_i    (shadow_addr),
      .shadow_req_o  (scrub_sh_req),
      .shadow_we_o   (scrub_sh_we),
      .shadow_bank_o (scrub_sh_bank),
      .shadow_addr_o (scrub_sh_addr),
      .shadow_wdata_o(scrub_sh_wdata),
      .shadow_rdata_i(scrub_sh_rdata),
      .evt_o         (scrub_evt),
      .log_o         (scrub_log)
  );

  // ---------------------------------------------------------------------------
  // Sweep and shadow
  // ---------------------------------------------------------------------------
  gdb_cmd_sweep u_sweep (
      .clk_i,
      .rst_ni,
      .tbl_o         (sweep_tbl),
      .shadow_clear_o(sweep_clear),
      .shadow_addr_o (sweep_addr),
      .done_o        (ready)
  );

  gdb_cmd_shadow u_shadow (
      .clk_i,
      .rst_ni,
      .clear_i      (sweep_clear),
      .clear_addr_i (sweep_addr),
      .req_i        (shadow_req),
      .we_i         (shadow_we),
      .bank_i       (shadow_bank),
      .addr_i       (shadow_addr),
      .wdata_i      (shadow_wdata),
      .rdata_o      (shadow_rdata),
      .scrub_req_i  (scrub_sh_req),
      .scrub_we_i   (scrub_sh_we),
      .scrub_bank_i (scrub_sh_bank),
      .scrub_addr_i (scrub_sh_addr),
      .scrub_wdata_i(scrub_sh_wdata),
      .scrub_rdata_o(scrub_sh_rdata),
      .own_bank_i   (shadow_bank),
      .own_bin_i    (own_bin),
      .owned_o      (owned),
      .own_set_i    (own_set),
      .own_clear_i  (own_clear),
      .own_upd_bin_i(own_upd_bin)
  );

  // ---------------------------------------------------------------------------
  // Ring
  // ---------------------------------------------------------------------------
  gdb_cmd_ring u_ring (
      .clk_i,
      .rst_ni,
      .ready_i          (ready),
      .base_i           (ring_base),
      .size_i           (ring_size),
      .prod_i           (ring_prod),
      .cfg_wr_i         (ring_cfg_wr),
      .cons_o           (ring_cons),
      .busy_o           (ring_busy),
      .ar_valid_o       (ring_ar_valid),
      .ar_ready_i       (ring_ar_ready),
      .ar_addr_o        (ring_ar_addr),
      .ar_len_o         (ring_ar_len),
      .r_valid_i        (ring_r_valid),
      .r_data_i         (m_axi_rdata_i),
      .r_resp_i         (m_axi_rresp_i),
      .r_last_i         (m_axi_rlast_i),
      .st_valid_o       (st_valid),
      .st_take_i        (st_take),
      .st_addr_o        (st_addr),
      .st_data_o        (st_data),
      .st_strb_o        (st_strb),
      .st_resp_i        (st_resp),
      .st_err_i         (st_err),
      .desc_valid_o     (desc_valid),
      .desc_o           (desc),
      .exec_done_i      (exec_done),
      .exec_status_i    (exec_status),
      .exec_detail_i    (exec_detail),
      .cmd_done_o       (cmd_done),
      .cmd_error_o      (cmd_error),
      .ring_error_o     (ring_err),
      .ring_error_addr_o(ring_err_addr)
  );

  // ---------------------------------------------------------------------------
  // Memory port
  // ---------------------------------------------------------------------------
  gdb_cmd_axi #(
      .MaxReads(MaxReads)
  ) u_axi (
      .clk_i,
      .rst_ni,
      .ring_ar_valid_i (ring_ar_valid),
      .ring_ar_ready_o (ring_ar_ready),
      .ring_ar_addr_i  (ring_ar_addr),
      .ring_ar_len_i   (ring_ar_len),
      .ring_r_valid_o  (ring_r_valid),
      .ring_st_valid_i (st_valid),
      .ring_st_take_o  (st_take),
      .ring_st_addr_i  (st_addr),
      .ring_st_data_i  (st_data),
      .ring_st_strb_i  (st_strb),
      .ring_st_resp_o  (st_resp),
      .ring_st_err_o   (st_err),
      .fetch_ar_valid_i(fetch_ar_valid),
      .fetch_ar_ready_o(fetch_ar_ready),
      .fetch_ar_addr_i (fetch_ar_addr),
      .fetch_ar_len_i  (fetch_ar_len),
      .fetch_r_valid_o (fetch_r_valid),
      .fetch_r_ready_i (fetch_r_ready),
      .stats_snap_i    (stats_snap),
      .stats_req_i     (stats_req),
      .stats_addr_i    (stats_addr),
      .stats_snapshot_i(stats_snapshot),
      .stats_resp_o    (stats_resp),
      .stats_err_o     (stats_err),
      .mon_req_i       (mon_wr_req_i),
      .mon_addr_i      (mon_wr_addr_i),
      .mon_block_i,
      .mon_resp_o      (mon_wr_done_o),
      .mon_err_o       (mon_wr_err_o),
      .cov_wr_i,
      .cov_entry_valid_i,
      .cov_entry_i,
      .cov_entry_ready_o,
      .cov_done_o      (cov_wr_done_o),
      .cov_err_o       (cov_wr_err_o),
      .m_axi_awvalid_o,
      .m_axi_awready_i,
      .m_axi_awid_o,
      .m_axi_awaddr_o,
      .m_axi_awlen_o,
      .m_axi_awsize_o,
      .m_axi_awburst_o,
      .m_axi_wvalid_o,
      .m_axi_wready_i,
      .m_axi_wdata_o,
      .m_axi_wstrb_o,
      .m_axi_wlast_o,
      .m_axi_bvalid_i,
      .m_axi_bready_o,
      .m_axi_bid_i,
      .m_axi_bresp_i,
      .m_axi_arvalid_o,
      .m_axi_arready_i,
      .m_axi_arid_o,
      .m_axi_araddr_o,
      .m_axi_arlen_o,
      .m_axi_arsize_o,
      .m_axi_arburst_o,
      .m_axi_rvalid_i,
      .m_axi_rready_o,
      .m_axi_rid_i,
      .m_axi_rlast_i
  );

  // ---------------------------------------------------------------------------
  // Execution
  // ---------------------------------------------------------------------------
  gdb_cmd_exec u_exec (
      .clk_i,
      .rst_ni,
      .desc_valid_i    (desc_valid),
      .desc_i          (desc),
      .done_o          (exec_done),
      .status_o        (exec_status),
      .detail_o        (exec_detail),
      .enabled_i       (enabled),
      .enable_block_o  (enable_block),
      .hop_latency_i   (hop_latency),
      .position_o      (position),
      .length_o        (length),
      .role_o          (role),
      .offset_o        (offset),
      .bank_valid_o    (bank_valid),
      .active_bank_i   (active_bank),
      .commit_pending_i(commit_pending),
      .commit_late_i   (commit_too_late),
      .bank_sealed_i   (bank_sealed),
      .commit_arm_o    (commit_arm),
      .commit_apply_o  (commit_apply),
      .commit_late_o   (commit_late),
      .commit_bank_o   (commit_bank),
      .commit_frame_o  (commit_desc_frame),
      .refused_o       (refused),
      .shadow_sec_o    (shadow_sec),
      .shadow_ded_o    (shadow_ded),
      .inject_map_i    (inject_map),
      .inject_shadow_i (inject_shadow),
      .inject_mask_i   (inject_mask),
      .inject_used_o   (exec_inject_used),
      .fetch_start_o   (fetch_start),
      .fetch_wload_o   (fetch_wload),
      .fetch_side_o    (fetch_side),
      .fetch_bank_o    (fetch_bank),
      .fetch_addr_o    (fetch_addr),
      .fetch_beats_o   (fetch_beats),
      .fetch_first_o   (fetch_first),
      .fetch_done_i    (fetch_done),
      .fetch_error_i   (fetch_error),
      .fetch_slots_i   (fetch_slots),
      .shadow_req_o    (shadow_req),
      .shadow_we_o     (shadow_we),
      .shadow_bank_o   (shadow_bank),
      .shadow_addr_o   (shadow_addr),
      .shadow_wdata_o  (shadow_wdata),
      .shadow_rdata_i  (shadow_rdata),
      .own_bin_o       (own_bin),
      .owned_i         (owned),
      .own_set_o       (own_set),
      .own_clear_o     (own_clear),
      .own_upd_bin_o   (own_upd_bin),
      .tbl_o           (exec_tbl),
      .mon_start_o,
      .mon_cmd_o,
      .mon_busy_i      (mon_stat_i.busy),
      .cov_start_o,
      .cov_cmd_o,
      .cov_busy_i      (cov_stat_i.busy),
      .stats_snap_o    (stats_snap),
      .stats_clear_o   (stats_clear),
      .stats_restore_o (stats_restore),
      .stats_req_o     (stats_req),
      .stats_addr_o    (stats_addr),
      .stats_resp_i    (stats_resp),
      .stats_err_i     (stats_err)
  );

  // ---------------------------------------------------------------------------
  // Commit scheduler
  // ---------------------------------------------------------------------------
  gdb_cmd_sched u_sched (
      .clk_i,
      .rst_ni,
      .enabled_i    (enabled),
      .head_i       (position == '0),
      .preset_done_i,
      .arm_i        (commit_arm),
      .apply_i      (commit_apply),
      .bank_i       (commit_bank),
      .frame_i      (commit_desc_frame),
      .late_o       (commit_too_late),
      .pending_o    (commit_pending),
      .sealed_o     (bank_sealed),
      .active_bank_o(active_bank),
      .sched_o,
      .pos_i        (bfm_pos_i),
      .evt_i        (sched_evt_i),
      .status_o     (commit_status),
      .frame_o      (commit_frame),
      .done_o       (commit_done),
      .cancel_o     (commit_cancel),
      .missed_o     (commit_missed)
  );

  gdb_cmd_fetch #(
      .MaxOutstanding(MaxReads)
  ) u_fetch (
      .clk_i,
      .rst_ni,
      .start_i      (fetch_start),
      .wload_i      (fetch_wload),
      .side_i       (fetch_side),
      .bank_i       (fetch_bank),
      .addr_i       (fetch_addr),
      .beats_i      (fetch_beats),
      .first_slot_i (fetch_first),
      .busy_o       (fetch_busy),
      .done_o       (fetch_done),
      .error_o      (fetch_error),
      .slots_o      (fetch_slots),
      .ar_valid_o   (fetch_ar_valid),
      .ar_ready_i   (fetch_ar_ready),
      .ar_addr_o    (fetch_ar_addr),
      .ar_len_o     (fetch_ar_len),
      .r_valid_i    (fetch_r_valid),
      .r_ready_o    (fetch_r_ready),
      .r_data_i     (m_axi_rdata_i),
      .r_resp_i     (m_axi_rresp_i),
      .r_last_i     (m_axi_rlast_i),
      .inject_i     (inject_wgt),
      .inject_mask_i(inject_mask[WgtCodeW-1:0]),
      .inject_used_o(fetch_inject_used),
      .tbl_o        (fetch_tbl)
  );

  // ---------------------------------------------------------------------------
  // Table port: sweep, fetch, exec, then scrubber write-backs
  // ---------------------------------------------------------------------------
  gdb_cmd_tbl_arb u_tbl_arb (
      .clk_i,
      .rst_ni,
      .sweep_i(sweep_tbl),
      .fetch_i(fetch_tbl),
      .exec_i (exec_tbl),
      .tbl_o  (cmd_tbl)
  );

  // Every unit takes its table writes from this register
  gdb_tbl_wr_t tbl_d, tbl_q;

  assign tbl_d = cmd_tbl.valid ? cmd_tbl : scrub_tbl;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_q <= '0;
    end else begin
      tbl_q <= tbl_d;
    end
  end

  assign tbl_o = tbl_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // Outputs driven by flops
  `GDB_ASSERT(RreadyFlop, m_axi_rready_o == u_fetch.r_ready_q, clk_i, rst_ni)
  `GDB_ASSERT(AxilAwreadyFlop, s_axil_awready_o == u_regs.awready_q, clk_i, rst_ni)
  `GDB_ASSERT(AxilWreadyFlop, s_axil_wready_o == u_regs.wready_q, clk_i, rst_ni)
  `GDB_ASSERT(AxilBvalidFlop, s_axil_bvalid_o == u_regs.bvalid_q, clk_i, rst_ni)
  `GDB_ASSERT(AxilArreadyFlop, s_axil_arready_o == u_regs.arready_q, clk_i, rst_ni)
  `GDB_ASSERT(AxilRvalidFlop, s_axil_rvalid_o == u_regs.rvalid_q, clk_i, rst_ni)
  `GDB_ASSERT(AxilRdataFlop, s_axil_rdata_o == u_regs.rdata_q, clk_i, rst_ni)
  `GDB_ASSERT(IrqFlop, irq_o == u_regs.irq_q, clk_i, rst_ni)
  `GDB_ASSERT(TableFlop, tbl_o == tbl_q, clk_i, rst_ni)
  `GDB_ASSERT(ScrubMarkFlop, scrub_req_o.wb == u_scrub.wb_mark_q, clk_i, rst_ni)

  // Sweep and fetch order
  `GDB_ASSERT(FetchIdleBetween, fetch_tbl.valid |-> fetch_busy || $past(fetch_busy), clk_i, rst_ni)
  `GDB_ASSERT(SweepFirst, m_axi_arvalid_o |-> ready, clk_i, rst_ni)
  `GDB_ASSERT(TableAfterSweep, (fetch_tbl.valid || exec_tbl.valid) |-> ready, clk_i, rst_ni)

endmodule
