// -----------------------------------------------------------------------------
// gdb_top.sv : beamformer and channelizer tile top level
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_top
  import gdb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Element streams
    input  logic [NumElem-1:0]                 elem_tvalid_i,
    output logic [NumElem-1:0]                 elem_tready_o,
    input  logic [NumElem-1:0][ElemTdataW-1:0] elem_tdata_i,
    input  logic [NumElem-1:0]                 elem_tuser_i,

    // Cascade input
    input  logic                  casc_in_tvalid_i,
    output logic                  casc_in_tready_o,
    input  logic [CascTdataW-1:0] casc_in_tdata_i,
    input  logic [CascTuserW-1:0] casc_in_tuser_i,
    input  logic                  casc_in_tlast_i,

    // Cascade output
    output logic                  casc_out_tvalid_o,
    input  logic                  casc_out_tready_i,
    output logic [CascTdataW-1:0] casc_out_tdata_o,
    output logic [CascTuserW-1:0] casc_out_tuser_o,
    output logic                  casc_out_tlast_o,

    // Feeder output
    output logic                  feed_tvalid_o,
    input  logic                  feed_tready_i,
    output logic [FeedTdataW-1:0] feed_tdata_o,
    output logic [FeedTuserW-1:0] feed_tuser_o,
    output logic                  feed_tlast_o,

    // Control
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

    // Memory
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

    // Interrupt
    output logic irq_o
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  logic rst_n;

  gdb_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // ---------------------------------------------------------------------------
  // Unit connections
  // ---------------------------------------------------------------------------
  gdb_cfg_t                             cfg;
  gdb_tbl_wr_t                          tbl;
  gdb_scrub_req_t                       scrub_req;
  gdb_scrub_rsp_t                       scrub_rsp;

  logic                                 acquired;
  logic           [         FrameW-1:0] frame;
  logic                                 preset_done;

  logic                                 vec_valid;
  gdb_vec_t                             vec;
  logic                                 pfba_valid;
  gdb_lane4_t                           pfba_out;
  logic                                 ffta_valid;
  gdb_lane4_t                           ffta_out;
  logic                                 fdly_valid;
  gdb_lane4_t                           fdly_out;
  gdb_cal_req_t                         cal_req;
  gdb_cal_evt_t                         cal_evt;

  logic                                 ctrn_rdy_valid;
  gdb_ctrn_rdy_t                        ctrn_rdy;
  logic                                 ctrn_rd_valid;
  gdb_ctrn_rd_t                         ctrn_rd;
  gdb_ctrn_data_t                       ctrn_rd_data;

  logic                                 beat_valid;
  gdb_beat_t                            beat;
  logic                                 sw_valid;
  gdb_beat_t                            sw_beat;
  logic                                 pair_valid;
  gdb_pair_t                            pair;
  logic                                 ffts_valid;
  gdb_pair_t                            ffts_out;

  gdb_ing_evt_t                         ing_evt;
  gdb_pfba_evt_t                        pfba_evt;
  gdb_ffta_evt_t                        ffta_evt;
  gdb_fdly_evt_t                        fdly_evt;
  gdb_bfm_evt_t                         bfm_evt;
  gdb_csc_evt_t                         csc_evt;
  gdb_sw_evt_t                          sw_evt;
  gdb_ffts_evt_t                        ffts_evt;
  gdb_pfbs_evt_t                        pfbs_evt;
  gdb_ded_log_t                         ded_log;
  gdb_announce_t                        announce;

  logic                                 mon_start;
  gdb_mon_cmd_t                         mon_cmd;
  gdb_mon_stat_t                        mon_stat;
  logic                                 mon_wr_req;
  logic           [       AxiAddrW-1:0] mon_wr_addr;
  gdb_mon_block_t                       mon_block;
  logic                                 mon_wr_done;
  logic                                 mon_wr_err;
  logic                                 mon_done;
  logic                                 mon_beat_valid;
  gdb_sched_t                           sched;
  gdb_bfm_pos_t                         bfm_pos;
  gdb_sched_evt_t                       sched_evt;

  logic                                 cov_start;
  gdb_cov_cmd_t                         cov_cmd;
  gdb_cov_stat_t                        cov_stat;
  gdb_cov_wr_t                          cov_wr;
  logic                                 cov_entry_valid;
  gdb_cov_entry_t                       cov_entry;
  logic                                 cov_entry_ready;
  logic                                 cov_wr_done;
  logic                                 cov_wr_err;
  logic                                 cov_done;

  // ENABLED copies and the configuration of each unit that takes cfg
  logic           [NumEnableCopies-1:0] enable;
  gdb_cfg_t                             cfg_ingress;
  gdb_cfg_t                             cfg_bfm;
  gdb_cfg_t                             cfg_csc;
  gdb_cfg_t                             cfg_sw;

  always_comb begin
    cfg_ingress        = cfg;
    cfg_ingress.enable = enable[EnIngress];
    cfg_bfm            = cfg;
    cfg_bfm.enable     = enable[EnBfm];
    cfg_csc            = cfg;
    cfg_csc.enable     = enable[EnCsc];
    cfg_sw             = cfg;
    cfg_sw.enable      = enable[EnSw];
  end

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  gdb_cmd u_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .s_axil_awvalid_i (s_axil_awvalid_i),
      .s_axil_awready_o (s_axil_awready_o),
      .s_axil_awaddr_i  (s_axil_awaddr_i),
      .s_axil_wvalid_i  (s_axil_wvalid_i),
      .s_axil_wready_o  (s_axil_wready_o),
      .s_axil_wdata_i   (s_axil_wdata_i),
      .s_axil_wstrb_i   (s_axil_wstrb_i),
      .s_axil_bvalid_o  (s_axil_bvalid_o),
      .s_axil_bready_i  (s_axil_bready_i),
      .s_axil_bresp_o   (s_axil_bresp_o),
      .s_axil_arvalid_i (s_axil_arvalid_i),
      .s_axil_arready_o (s_axil_arready_o),
      .s_axil_araddr_i  (s_axil_araddr_i),
      .s_axil_rvalid_o  (s_axil_rvalid_o),
      .s_axil_rready_i  (s_axil_rready_i),
      .s_axil_rdata_o   (s_axil_rdata_o),
      .s_axil_rresp_o   (s_axil_rresp_o),
      .m_axi_awvalid_o  (m_axi_awvalid_o),
      .m_axi_awready_i  (m_axi_awready_i),
      .m_axi_awid_o     (m_axi_awid_o),
      .m_axi_awaddr_o   (m_axi_awaddr_o),
      .m_axi_awlen_o    (m_axi_awlen_o),
      .m_axi_awsize_o   (m_axi_awsize_o),
      .m_axi_awburst_o  (m_axi_awburst_o),
      .m_axi_wvalid_o   (m_axi_wvalid_o),
      .m_axi_wready_i   (m_axi_wready_i),
      .m_axi_wdata_o    (m_axi_wdata_o),
      .m_axi_wstrb_o    (m_axi_wstrb_o),
      .m_axi_wlast_o    (m_axi_wlast_o),
      .m_axi_bvalid_i   (m_axi_bvalid_i),
      .m_axi_bready_o   (m_axi_bready_o),
      .m_axi_bid_i      (m_axi_bid_i),
      .m_axi_bresp_i    (m_axi_bresp_i),
      .m_axi_arvalid_o  (m_axi_arvalid_o),
      .m_axi_arready_i  (m_axi_arready_i),
      .m_axi_arid_o     (m_axi_arid_o),
      .m_axi_araddr_o   (m_axi_araddr_o),
      .m_axi_arlen_o    (m_axi_arlen_o),
      .m_axi_arsize_o   (m_axi_arsize_o),
      .m_axi_arburst_o  (m_axi_arburst_o),
      .m_axi_rvalid_i   (m_axi_rvalid_i),
      .m_axi_rready_o   (m_axi_rready_o),
      .m_axi_rid_i      (m_axi_rid_i),
      .m_axi_rdata_i    (m_axi_rdata_i),
      .m_axi_rresp_i    (m_axi_rresp_i),
      .m_axi_rlast_i    (m_axi_rlast_i),
      .irq_o            (irq_o),
      .cfg_o            (cfg),
      .tbl_o            (tbl),
      .scrub_req_o      (scrub_req),
      .scrub_rsp_i      (scrub_rsp),
      .acquired_i       (acquired),
      .frame_i          (frame),
      .preset_done_i    (preset_done),
      .ing_evt_i        (ing_evt),
      .pfba_evt_i       (pfba_evt),
      .ffta_evt_i       (ffta_evt),
      .fdly_evt_i       (fdly_evt),
      .bfm_evt_i        (bfm_evt),
      .csc_evt_i        (csc_evt),
      .sw_evt_i         (sw_evt),
      .ffts_evt_i       (ffts_evt),
      .pfbs_evt_i       (pfbs_evt),
      .ded_log_i        (ded_log),
      .sched_o          (sched),
      .bfm_pos_i        (bfm_pos),
      .sched_evt_i      (sched_evt),
      .mon_start_o      (mon_start),
      .mon_cmd_o        (mon_cmd),
      .mon_stat_i       (mon_stat),
      .mon_wr_req_i     (mon_wr_req),
      .mon_wr_addr_i    (mon_wr_addr),
      .mon_block_i      (mon_block),
      .mon_wr_done_o    (mon_wr_done),
      .mon_wr_err_o     (mon_wr_err),
      .mon_done_i       (mon_done),
      .cov_start_o      (cov_start),
      .cov_cmd_o        (cov_cmd),
      .cov_stat_i       (cov_stat),
      .cov_wr_i         (cov_wr),
      .cov_entry_valid_i(cov_entry_valid),
      .cov_entry_i      (cov_entry),
      .cov_entry_ready_o(cov_entry_ready),
      .cov_wr_done_o    (cov_wr_done),
      .cov_wr_err_o     (cov_wr_err),
      .cov_done_i       (cov_done),
      .enable_o         (enable),
      .cal_req_o        (cal_req),
      .cal_evt_i        (cal_evt),
      .fdly_valid_i     (fdly_valid),
      .fdly_cal_i       (fdly_out.tag.cal)
  );

  // ---------------------------------------------------------------------------
  // Analysis
  // ---------------------------------------------------------------------------
  gdb_ingress u_ingress (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .cfg_i        (cfg_ingress),
      .cal_req_i    (cal_req),
      .elem_tvalid_i(elem_tvalid_i),
      .elem_tready_o(elem_tready_o),
      .elem_tdata_i (elem_tdata_i),
      .elem_tuser_i (elem_tuser_i),
      .vec_valid_o  (vec_valid),
      .vec_o        (vec),
      .acquired_o   (acquired),
      .frame_o      (frame),
      .preset_done_o(preset_done),
      .cal_o        (cal_evt),
      .evt_o        (ing_evt)
  );

  gdb_pfb_a u_pfb_a (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .enable_i   (enable[EnPfbA]),
      .vec_valid_i(vec_valid),
      .vec_i      (vec),
      .tbl_i      (tbl),
      .out_valid_o(pfba_valid),
      .out_o      (pfba_out),
      .evt_o      (pfba_evt)
  );

  gdb_fft_a u_fft_a (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .enable_i   (enable[EnFftA]),
      .scale_i    (cfg.fft_a_scale),
      .in_valid_i (pfba_valid),
      .in_i       (pfba_out),
      .out_valid_o(ffta_valid),
      .out_o      (ffta_out),
      .evt_o      (ffta_evt)
  );

  gdb_fdly u_fdly (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .enable_i   (enable[EnFdly]),
      .fdelay_i   (cfg.fdelay),
      .cal_i      (cal_evt),
      .in_valid_i (ffta_valid),
      .in_i       (ffta_out),
      .out_valid_o(fdly_valid),
      .out_o      (fdly_out),
      .evt_o      (fdly_evt)
  );

  // ---------------------------------------------------------------------------
  // Beamforming and cascade
  // ---------------------------------------------------------------------------
  gdb_ctrn u_ctrn (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .enable_i   (enable[EnCtrn]),
      .in_valid_i (fdly_valid),
      .in_i       (fdly_out),
      .rdy_valid_o(ctrn_rdy_valid),
      .rdy_o      (ctrn_rdy),
      .rd_valid_i (ctrn_rd_valid),
      .rd_i       (ctrn_rd),
      .rd_data_o  (ctrn_rd_data)
  );

  gdb_bfm u_bfm (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .cfg_i       (cfg_bfm),
      .rdy_valid_i (ctrn_rdy_valid),
      .rdy_i       (ctrn_rdy),
      .rd_valid_o  (ctrn_rd_valid),
      .rd_o        (ctrn_rd),
      .rd_data_i   (ctrn_rd_data),
      .tbl_i       (tbl),
      .beat_valid_o(beat_valid),
      .beat_o      (beat),
      .sched_i     (sched),
      .announce_i  (announce),
      .pos_o       (bfm_pos),
      .sched_evt_o (sched_evt),
      .evt_o       (bfm_evt),
      .ded_log_o   (ded_log),
      .scrub_req_i (scrub_req),
      .scrub_rsp_o (scrub_rsp)
  );

  gdb_csc u_csc (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (cfg_csc),
      .local_valid_i    (beat_valid),
      .local_i          (beat),
      .casc_in_tvalid_i (casc_in_tvalid_i),
      .casc_in_tready_o (casc_in_tready_o),
      .casc_in_tdata_i  (casc_in_tdata_i),
      .casc_in_tuser_i  (casc_in_tuser_i),
      .casc_in_tlast_i  (casc_in_tlast_i),
      .casc_out_tvalid_o(casc_out_tvalid_o),
      .casc_out_tready_i(casc_out_tready_i),
      .casc_out_tdata_o (casc_out_tdata_o),
      .casc_out_tuser_o (casc_out_tuser_o),
      .casc_out_tlast_o (casc_out_tlast_o),
      .sw_valid_o       (sw_valid),
      .sw_o             (sw_beat),
      .mon_valid_o      (mon_beat_valid),
      .announce_o       (announce),
      .evt_o            (csc_evt)
  );

  // ---------------------------------------------------------------------------
  // Monitor beams
  // ---------------------------------------------------------------------------
  // sw_beat is the cascade output register for every role

  gdb_mon u_mon (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .enable_i    (enable[EnMon]),
      .start_i     (mon_start),
      .cmd_i       (mon_cmd),
      .beat_valid_i(mon_beat_valid),
      .beat_i      (sw_beat),
      .wr_req_o    (mon_wr_req),
      .wr_addr_o   (mon_wr_addr),
      .block_o     (mon_block),
      .wr_done_i   (mon_wr_done),
      .wr_err_i    (mon_wr_err),
      .stat_o      (mon_stat),
      .done_o      (mon_done)
  );

  // ---------------------------------------------------------------------------
  // Covariance, on the beats gdb_mon takes
  // ---------------------------------------------------------------------------
  gdb_covar u_covar (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .enable_i     (enable[EnCovar]),
      .start_i      (cov_start),
      .cmd_i        (cov_cmd),
      .beat_valid_i (mon_beat_valid),
      .beat_i       (sw_beat),
      .wr_o         (cov_wr),
      .entry_valid_o(cov_entry_valid),
      .entry_o      (cov_entry),
      .entry_ready_i(cov_entry_ready),
      .wr_done_i    (cov_wr_done),
      .wr_err_i     (cov_wr_err),
      .stat_o       (cov_stat),
      .done_o       (cov_done)
  );

  // ---------------------------------------------------------------------------
  // Synthesis
  // ---------------------------------------------------------------------------
  gdb_sw u_sw (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .cfg_i       (cfg_sw),
      .beat_valid_i(sw_valid),
      .beat_i      (sw_beat),
      .tbl_i       (tbl),
      .out_valid_o (pair_valid),
      .out_o       (pair),
      .evt_o       (sw_evt)
  );

  gdb_fft_s u_fft_s (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .enable_i   (enable[EnFftS]),
      .scale_i    (cfg.fft_s_scale),
      .in_valid_i (pair_valid),
      .in_i       (pair),
      .out_valid_o(ffts_valid),
      .out_o      (ffts_out),
      .evt_o      (ffts_evt)
  );

  gdb_pfb_s u_pfb_s (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .enable_i     (enable[EnPfbS]),
      .in_valid_i   (ffts_valid),
      .in_i         (ffts_out),
      .tbl_i        (tbl),
      .feed_tvalid_o(feed_tvalid_o),
      .feed_tready_i(feed_tready_i),
      .feed_tdata_o (feed_tdata_o),
      .feed_tuser_o (feed_tuser_o),
      .feed_tlast_o (feed_tlast_o),
      .evt_o        (pfbs_evt)
  );

  // ---------------------------------------------------------------------------
  // Port assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT(EnableCopiesEqual, enable == {NumEnableCopies{cfg.enable}}, clk_i, rst_n)

  // A beat or sample shown under the old role stays across a chain command
  // until it is taken, so only a held one may be seen under the new role
  logic is_tail, casc_out_stalled, feed_stalled;
  assign is_tail          = cfg.role == RoleTail;
  assign casc_out_stalled = casc_out_tvalid_o && !casc_out_tready_i;
  assign feed_stalled     = feed_tvalid_o && !feed_tready_i;
  `GDB_ASSERT(TailDrivesNoCascade, is_tail && casc_out_tvalid_o |-> $past(casc_out_stalled), clk_i,
              rst_n)
  `GDB_ASSERT(OnlyTailFeeds, !is_tail && feed_tvalid_o |-> $past(feed_stalled), clk_i, rst_n)

  // Element TREADY comes straight from the ready flops of gdb_ingress
  `GDB_ASSERT(ElemReadyOutOfReset, $past(rst_n) |-> elem_tready_o == '1, clk_i, rst_n)

  // Feeder stream, also across a disable
  logic [FeedTdataW+FeedTuserW:0] feed_word;
  assign feed_word = {feed_tlast_o, feed_tuser_o, feed_tdata_o};
  `GDB_ASSERT_STABLE_UNTIL_READY(FeedHeldUntilReady, feed_tvalid_o, feed_tready_i, feed_word,
                                 clk_i, rst_n)
  `GDB_ASSERT(FeedStopsOnDisable,
              !cfg.enable && (!feed_tvalid_o || feed_tready_i) |=> !feed_tvalid_o, clk_i, rst_n)

  // Cascade output, also across a disable
  logic [CascTdataW+CascTuserW:0] casc_out_word;
  assign casc_out_word = {casc_out_tlast_o, casc_out_tuser_o, casc_out_tdata_o};
  `GDB_ASSERT_STABLE_UNTIL_READY(CascOutHeldUntilReady, casc_out_tvalid_o, casc_out_tready_i,
                                 casc_out_word, clk_i, rst_n)

endmodule
