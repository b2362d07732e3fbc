// -----------------------------------------------------------------------------
// gdb_cov_bind.sv : cover modules bound into the design
// -----------------------------------------------------------------------------

// ---------------------------------------------------------------------------
// Top level ports
// ---------------------------------------------------------------------------
bind gdb_top gdb_cov_top u_cov_top (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .r_fire_i     (m_axi_rvalid_i && m_axi_rready_o),
    .r_id_i       (m_axi_rid_i),
    .r_resp_i     (m_axi_rresp_i),
    .b_fire_i     (m_axi_bvalid_i && m_axi_bready_o),
    .b_id_i       (m_axi_bid_i),
    .b_resp_i     (m_axi_bresp_i),
    .axil_r_fire_i(s_axil_rvalid_o && s_axil_rready_i),
    .axil_r_resp_i(s_axil_rresp_o),
    .axil_b_fire_i(s_axil_bvalid_o && s_axil_bready_i),
    .axil_b_resp_i(s_axil_bresp_o),
    .traffic_i    (cfg.enable && (sw_valid || casc_out_tvalid_o || feed_tvalid_o))
);

// ---------------------------------------------------------------------------
// Command engine
// ---------------------------------------------------------------------------
bind gdb_cmd gdb_cov_cmd u_cov_cmd (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .late_i        (commit_late),
    .head_i        (position == '0),
    .commit_frame_i(commit_desc_frame),
    .step_start_i  (sched_evt_i.step_start),
    .pos_frame_i   (bfm_pos_i.frame),
    .pos_step_i    (bfm_pos_i.step)
);

bind gdb_cmd_exec gdb_cov_exec u_cov_exec (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .busy_i(state_q != ExecIdle)
);

bind gdb_cmd_ring gdb_cov_ring u_cov_ring (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .push_i  (st_push),
    .status_i(st_new.status)
);

bind gdb_cmd_scrub gdb_cov_scrub u_cov_scrub (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .wb_drop_i    (wb_drop),
    .pending_hit_i(hold_q && ((pending_q & hit_now) != '0)),
    .wb_dropped_i (rsp_i.wb_dropped),
    .shadow_drop_i(sh_drop)
);

// ---------------------------------------------------------------------------
// Datapath units
// ---------------------------------------------------------------------------
bind gdb_ingress gdb_cov_ingress u_cov_ingress (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .sat_i     (cmul_sat),
    .full_i    (|(~fifo_ready & lane_active)),
    .overflow_i(|overflow_lane)
);

bind gdb_pfb_a gdb_cov_pfb_a u_cov_pfb_a (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sat_i (mac_sat)
);

bind gdb_fft_a gdb_cov_fft_a u_cov_fft_a (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sat_i (stage_sat)
);

bind gdb_fdly gdb_cov_fdly u_cov_fdly (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .enable_i   (enable_i),
    .in_valid_i (in_valid_i),
    .in_cal_i   (in_i.tag.cal),
    .in_sub_i   (sub),
    .delay_i    (delay),
    .adopted_i  (cal_i.adopted),
    .adopt_set_i(cal_i.set),
    .clip_i     (clip)
);

bind gdb_bfm gdb_cov_bfm u_cov_bfm (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .decide_i         (decide),
    .head_i           (head),
    .armed_now_i      (armed_now),
    .armed_past_i     (armed_past),
    .announced_i      (announced),
    .announce_agrees_i(announce_agrees),
    .announce_bank_i  (announce_i.bank),
    .active_bank_i    (cfg_i.active_bank),
    .swap_i           (swap),
    .cancel_i         (cancel),
    .missed_i         (missed),
    .degraded_d_i     (degraded_d),
    .degraded_q_i     (degraded_q),
    .read_valid_i     (s2_valid_q),
    .read_active_i    (s2_active_q),
    .read_sub0_i      (s2_map_q[0].user_sub),
    .read_sub1_i      (s2_map_q[1].user_sub),
    .read_beat_i      (s2_ctx_q.beat),
    .sat_i            (dot_sat)
);

bind gdb_csc gdb_cov_csc u_cov_csc (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .tag_err_i      (up_tag_err),
    .beat_err_i     (up_beat_err),
    .skew_ovf_i     (up_skew_ovf),
    .bank_err_i     (count_bank_err),
    .send_pair_i    (send_pair),
    .up_degraded_i  (up.tag.degraded),
    .fire_i         (fire),
    .out_degraded_i (beat.tag.degraded),
    .count_alone_i  (count_alone),
    .send_filler_i  (send_filler),
    .discard_local_i(discard_loc),
    .step_drop_i    (step_drop),
    .absent_i       (absent_q),
    .up_take_i      (up_take),
    .first_waits_i  (absent_q && loc_valid && loc_first && !quiet),
    .sat_i          (sum_fire ? clip : '0)
);

bind gdb_sw gdb_cov_sw u_cov_sw (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .write_i({write && beat_q.map[1].valid, write && beat_q.map[0].valid}),
    .bin0_i (beat_q.map[0].bin),
    .bin1_i (beat_q.map[1].bin),
    .sat_i  (lane_sat)
);

bind gdb_fft_s gdb_cov_fft_s u_cov_fft_s (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sat_i (stage_sat)
);

bind gdb_pfb_s_core gdb_cov_pfb_s u_cov_pfb_s (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sat_i (sum_sat_i),
    .full_i(fifo_count == 10'd512),
    .drop_i(evt_q.drop)
);

bind gdb_mon gdb_cov_mon u_cov_mon (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .done_i  (done_q),
    .status_i(status_q)
);

bind gdb_covar gdb_cov_covar u_cov_covar (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .done_i         (done_q),
    .status_i       (status_q),
    .slots_i        (slots_q),
    .odd_i          (odd_q),
    .samples_zero_i (samples_q == '0),
    .bank_changed_i (bank_changed_q),
    .cal_changed_i  (cal_changed_q),
    .degraded_beat_i(named && beat_i.tag.degraded),
    .entry_stall_i  (entry_valid_o && !entry_ready_i),
    .abort_in_run_i (abort && seq_busy)
);
