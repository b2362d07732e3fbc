// -----------------------------------------------------------------------------
// gdb_own_formal.sv : feeder bin ownership checker harness
// -----------------------------------------------------------------------------

module gdb_own_formal
  import gdb_pkg::*;
#(
    localparam int unsigned ShadowAddrW = $clog2(NumTraffic)
) (
    input logic                                     clk_i,
    // Reset is also read by the disable condition of every property
    /* verilator lint_off SYNCASYNCNET */
    input logic                                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                     desc_valid_i,
    input logic [             6:0][           31:0] desc_i,
    input logic                                     enabled_i,
    input logic                                     active_bank_i,
    input logic                                     commit_pending_i,
    input logic                                     commit_late_i,
    input logic [             1:0]                  bank_sealed_i,
    input logic [OffsetFieldW-1:0]                  hop_latency_i,
    input logic                                     mon_busy_i,
    input logic                                     stats_resp_i,
    input logic                                     stats_err_i,
    input logic                                     ar_ready_i,
    input logic                                     r_valid_i,
    input logic [    AxiDataW-1:0]                  r_data_i,
    input logic [             1:0]                  r_resp_i,
    input logic                                     r_last_i,
    input logic                                     watch_bank_i,
    input logic [             1:0][ShadowAddrW-1:0] watch_slot_i,
    input logic [        BinW-1:0]                  watch_bin_i
);

  // ---------------------------------------------------------------------------
  // Units that hold ownership
  // ---------------------------------------------------------------------------
  logic exec_done, fetch_start, fetch_wload, fetch_side, fetch_bank;
  logic [AxiAddrW-1:0] fetch_addr;
  logic [13:0] fetch_beats;
  logic [SlotW-1:0] fetch_first;
  logic fetch_busy, fetch_done, fetch_error;
  logic [12:0] fetch_slots;
  logic shadow_req, shadow_we, shadow_bank, owned, own_set, own_clear;
  logic [ShadowAddrW-1:0] shadow_addr;
  logic [ShadowCodeW-1:0] shadow_wdata, shadow_rdata;
  logic [BinW-1:0] own_bin, own_upd_bin;
  logic sweep_clear, ready;
  logic [ShadowAddrW-1:0] sweep_addr;
  logic ar_valid, r_ready;
  logic [AxiAddrW-1:0] ar_addr;
  logic [7:0] ar_len;
  gdb_tbl_wr_t sweep_tbl, fetch_tbl, exec_tbl, tbl, port_q;
  logic [7:0] status;
  logic [15:0] detail;
  logic enable_block;
  logic [2:0] position;
  logic [3:0] length;
  gdb_role_e role;
  logic [OffsetW-1:0] offset;
  logic [1:0] bank_valid, inject_used;
  logic commit_arm, commit_apply, commit_late, commit_bank;
  logic [FrameW-1:0] commit_frame;
  logic refused, shadow_sec, shadow_ded, mon_start;
  gdb_mon_cmd_t mon_cmd;
  logic stats_snap, stats_clear, stats_restore, stats_req, fetch_inject_used;
  logic [AxiAddrW-1:0] stats_addr;
  logic [NumPipes-1:0][MapCodeW-1:0] map_rdata;
  logic [NumPipes-1:0][NumElem-1:0][WgtCodeW-1:0] wgt_rdata;
  gdb_scrub_rsp_t scrub_rsp;
  gdb_sw_pkg::gdb_sw_bin_t [1:0] bin_rdata;
  logic [ShadowCodeW-1:0] scrub_rdata;

  gdb_cmd_exec u_exec (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .desc_valid_i    (desc_valid_i),
      .desc_i          (desc_i),
      .done_o          (exec_done),
      .status_o        (status),
      .detail_o        (detail),
      .enabled_i       (enabled_i),
      .enable_block_o  (enable_block),
      .hop_latency_i   (hop_latency_i),
      .position_o      (position),
      .length_o        (length),
      .role_o          (role),
      .offset_o        (offset),
      .bank_valid_o    (bank_valid),
      .active_bank_i   (active_bank_i),
      .commit_pending_i(commit_pending_i),
      .commit_late_i   (commit_late_i),
      .bank_sealed_i   (bank_sealed_i),
      .commit_arm_o    (commit_arm),
      .commit_apply_o  (commit_apply),
      .commit_late_o   (commit_late),
      .commit_bank_o   (commit_bank),
      .commit_frame_o  (commit_frame),
      .refused_o       (refused),
      .shadow_sec_o    (shadow_sec),
      .shadow_ded_o    (shadow_ded),
      .inject_map_i    (1'b0),
      .inject_shadow_i (1'b0),
      .inject_mask_i   ('0),
      .inject_used_o   (inject_used),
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
      .mon_start_o     (mon_start),
      .mon_cmd_o       (mon_cmd),
      .mon_busy_i      (mon_busy_i),
      .stats_snap_o    (stats_snap),
      .stats_clear_o   (stats_clear),
      .stats_restore_o (stats_restore),
      .stats_req_o     (stats_req),
      .stats_addr_o    (stats_addr),
      .stats_resp_i    (stats_resp_i),
      .stats_err_i     (stats_err_i)
  );

  gdb_cmd_sweep u_sweep (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tbl_o         (sweep_tbl),
      .shadow_clear_o(sweep_clear),
      .shadow_addr_o (sweep_addr),
      .done_o        (ready)
  );

  // The scrubber is held off
  gdb_cmd_shadow u_shadow (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (sweep_clear),
      .clear_addr_i (sweep_addr),
      .req_i        (shadow_req),
      .we_i         (shadow_we),
      .bank_i       (shadow_bank),
      .addr_i       (shadow_addr),
      .wdata_i      (shadow_wdata),
      .rdata_o      (shadow_rdata),
      .scrub_req_i  (1'b0),
      .scrub_we_i   (1'b0),
      .scrub_bank_i (1'b0),
      .scrub_addr_i ('0),
      .scrub_wdata_i('0),
      .scrub_rdata_o(scrub_rdata),
      .own_bank_i   (shadow_bank),
      .own_bin_i    (own_bin),
      .owned_o      (owned),
      .own_set_i    (own_set),
      .own_clear_i  (own_clear),
      .own_upd_bin_i(own_upd_bin)
  );

  gdb_cmd_fetch #(
      .MaxOutstanding(4)
  ) u_fetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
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
      .ar_valid_o   (ar_valid),
      .ar_ready_i   (ar_ready_i),
      .ar_addr_o    (ar_addr),
      .ar_len_o     (ar_len),
      .r_valid_i    (r_valid_i),
      .r_ready_o    (r_ready),
      .r_data_i     (r_data_i),
      .r_resp_i     (r_resp_i),
      .r_last_i     (r_last_i),
      .inject_i     (1'b0),
      .inject_mask_i('0),
      .inject_used_o(fetch_inject_used),
      .tbl_o        (fetch_tbl)
  );

  // The table port of gdb_cmd and its output register, without the scrubber
  gdb_cmd_tbl_arb u_tbl_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .sweep_i(sweep_tbl),
      .fetch_i(fetch_tbl),
      .exec_i (exec_tbl),
      .tbl_o  (tbl)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_q <= '0;
    end else begin
      port_q <= tbl;
    end
  end

  gdb_bfm_tables u_tables (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tbl_i      (port_q),
      .map_re_i   (1'b0),
      .map_bank_i (1'b0),
      .map_addr_i ('0),
      .map_rdata_o(map_rdata),
      .wgt_re_i   ('0),
      .wgt_bank_i (1'b0),
      .wgt_addr_i ('0),
      .wgt_rdata_o(wgt_rdata),
      .scrub_req_i('0),
      .scrub_rsp_o(scrub_rsp)
  );

  gdb_sw_tbl u_bins (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .tbl_i     (port_q),
      .rd_en_i   (1'b0),
      .rd_bank_i (1'b0),
      .rd_addr_i ('0),
      .rd_entry_o(bin_rdata)
  );

  // ---------------------------------------------------------------------------
  // Watched words: two slots of one bank
  // ---------------------------------------------------------------------------
  // The RAMs are stateless in the proof, so the harness keeps the shadow and
  // map words of the watched slots from the writes it sees at their ports.
  gdb_cmd_exec_state_e                              exec_state;
  logic                                             exec_bank;
  logic                [SlotW-1:0]                  exec_slot;
  logic                                             exec_map_valid;
  logic                [ BinW-1:0]                  exec_map_bin;
  logic                [      1:0]                  exec_watch;

  logic                [      1:0]                  shadow_seen_q;
  logic                [      1:0][ShadowCodeW-1:0] shadow_word_q;
  logic                [      1:0]                  map_seen_q;
  logic                [      1:0][   MapCodeW-1:0] map_word_q;
  logic                [      1:0]                  read_watch_q;
  logic                                             read_other_q;

  assign exec_state     = u_exec.state_q;
  assign exec_bank      = u_exec.bank;
  assign exec_slot      = u_exec.slot;
  assign exec_map_valid = u_exec.map_valid;
  assign exec_map_bin   = u_exec.map_bin;

  for (genvar w = 0; w < 2; w++) begin : g_watch_cmd
    assign exec_watch[w] = exec_bank == watch_bank_i && exec_slot == SlotW'(watch_slot_i[w]);
  end

  // Shadow words and the reads of the command engine
  logic tw_valid;
  logic tw_sweep;
  gdb_tbl_wr_t tw;
  assign tw_valid = u_tables.tw_valid_q;
  assign tw_sweep = u_tables.tw_sweep;
  assign tw       = u_tables.tw_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_seen_q <= '0;
      map_seen_q    <= '0;
      read_watch_q  <= '0;
      read_other_q  <= 1'b0;
    end else begin
      read_watch_q <= '0;
      read_other_q <= 1'b0;
      if (shadow_req && !shadow_we) begin
        read_watch_q <= {2{shadow_bank == watch_bank_i}} &
            {shadow_addr == watch_slot_i[1], shadow_addr == watch_slot_i[0]};
        read_other_q <= shadow_bank == watch_bank_i && shadow_addr != watch_slot_i[0] &&
            shadow_addr != watch_slot_i[1];
      end
      for (int unsigned w = 0; w < 2; w++) begin
        if (sweep_clear && sweep_addr == watch_slot_i[w]) begin
          shadow_seen_q[w] <= 1'b1;
        end else if (shadow_req && shadow_we && shadow_bank == watch_bank_i &&
                     shadow_addr == watch_slot_i[w]) begin
          shadow_seen_q[w] <= 1'b1;
        end
        if (tw_sweep && tw.addr == TblAddrW'(watch_slot_i[w] >> 1)) begin
          map_seen_q[w] <= 1'b1;
        end else if (tw_valid && !tw.sweep && tw.target == TblMap && tw.bank == watch_bank_i &&
                     tw.addr == TblAddrW'(watch_slot_i[w])) begin
          map_seen_q[w] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < 2; w++) begin
      if (sweep_clear && sweep_addr == watch_slot_i[w]) begin
        shadow_word_q[w] <= '0;
      end else if (shadow_req && shadow_we && shadow_bank == watch_bank_i &&
                   shadow_addr == watch_slot_i[w]) begin
        shadow_word_q[w] <= shadow_wdata;
      end
      if (tw_sweep && tw.addr == TblAddrW'(watch_slot_i[w] >> 1)) begin
        map_word_q[w] <= '0;
      end else if (tw_valid && !tw.sweep && tw.target == TblMap && tw.bank == watch_bank_i &&
                   tw.addr == TblAddrW'(watch_slot_i[w])) begin
        map_word_q[w] <= tw.data[MapCodeW-1:0];
      end
    end
  end

  // Map words seen with the writes still on their way to the RAM
  logic [1:0][MapCodeW-1:0] map_code;
  logic [1:0] exec_map_pend, port_map_pend, tw_map_pend;

  for (genvar w = 0; w < 2; w++) begin : g_map_pend
    assign exec_map_pend[w] = exec_tbl.valid && exec_tbl.target == TblMap &&
        exec_tbl.bank == watch_bank_i && exec_tbl.addr == TblAddrW'(watch_slot_i[w]);
    assign port_map_pend[w] = port_q.valid && !port_q.sweep && port_q.target == TblMap &&
        port_q.bank == watch_bank_i && port_q.addr == TblAddrW'(watch_slot_i[w]);
    assign tw_map_pend[w] = tw_valid && !tw.sweep && tw.target == TblMap &&
        tw.bank == watch_bank_i && tw.addr == TblAddrW'(watch_slot_i[w]);
    assign map_code[w] = exec_map_pend[w] ? exec_tbl.data[MapCodeW-1:0] :
        port_map_pend[w] ? port_q.data[MapCodeW-1:0] :
        tw_map_pend[w] ? tw.data[MapCodeW-1:0] : map_word_q[w];
  end

  // ---------------------------------------------------------------------------
  // Decoded words
  // ---------------------------------------------------------------------------
  gdb_shadow_t [1:0] shadow;
  gdb_map_t [1:0] map;
  logic [1:0] shadow_clean, map_clean;

  for (genvar w = 0; w < 2; w++) begin : g_code
    logic [ShadowCodeW-1:0] shadow_recode;
    logic [MapCodeW-1:0] map_recode;

    assign shadow[w] = gdb_shadow_t'(shadow_word_q[w][ShadowDataW-1:0]);
    assign map[w]    = map_unpack(gdb_map_word_t'(map_code[w][MapDataW-1:0]));

    gdb_secded_enc #(
        .DataW(ShadowDataW)
    ) u_shadow_enc (
        .data_i(shadow_word_q[w][ShadowDataW-1:0]),
        .code_o(shadow_recode)
    );
    gdb_secded_enc #(
        .DataW(MapDataW)
    ) u_map_enc (
        .data_i(map_code[w][MapDataW-1:0]),
        .code_o(map_recode)
    );

    assign shadow_clean[w] = shadow_recode == shadow_word_q[w];
    assign map_clean[w]    = map_recode == map_code[w];
  end

  // Shadow word returned for a read of another slot of the watched bank
  logic [ShadowDataW-1:0] other_data;
  gdb_shadow_t other;
  logic other_sec, other_ded;

  gdb_secded_dec #(
      .DataW(ShadowDataW)
  ) u_other_dec (
      .code_i(shadow_rdata),
      .data_o(other_data),
      .sec_o (other_sec),
      .ded_o (other_ded)
  );
  assign other = gdb_shadow_t'(other_data);

  // ---------------------------------------------------------------------------
  // Ownership state of the watched bank
  // ---------------------------------------------------------------------------
  logic [1:0] owner_of_watched, lane_ok, busy, holds;
  logic [FeedK-1:0] owner;
  gdb_sw_pkg::gdb_sw_bin_t bin_entry;
  logic exec_bin_pend;

  assign owner = u_shadow.owner_q[watch_bank_i];

  // Bin table entry of a bin, with the writes of the command engine still on
  // their way: the engine's table register, the port register, then the bin
  // table's write register.
  function automatic gdb_sw_pkg::gdb_sw_bin_t bin_table(input logic [BinW-1:0] bin);
    if (exec_tbl.valid && exec_tbl.target == TblBin && exec_tbl.bank == watch_bank_i &&
        exec_tbl.addr == TblAddrW'(bin)) begin
      return gdb_sw_pkg::gdb_sw_bin_t'(exec_tbl.data[1:0]);
    end
    if (port_q.valid && port_q.target == TblBin && port_q.bank == watch_bank_i &&
        port_q.addr == TblAddrW'(bin)) begin
      return gdb_sw_pkg::gdb_sw_bin_t'(port_q.data[1:0]);
    end
    if (u_bins.wr_en_q && u_bins.wr_bank_q == watch_bank_i && u_bins.wr_bin_q == bin) begin
      return u_bins.wr_data_q;
    end
    return u_bins.entry_q[watch_bank_i][bin[BinW-1]][bin[BinW-2:0]];
  endfunction

  assign bin_entry = bin_table(watch_bin_i);

  for (genvar w = 0; w < 2; w++) begin : g_owner
    gdb_sw_pkg::gdb_sw_bin_t entry;
    assign entry = bin_table(shadow[w].bin);
    // Between release and the shadow write the slot's own bin may be free
    assign busy[w] = exec_watch[w] && exec_state inside {ExecMapClaim, ExecMapWrite};
    assign holds[w] = shadow_seen_q[w] && shadow[w].valid;
    assign owner_of_watched[w] = owner[shadow[w].bin];
    assign lane_ok[w] = entry.valid && entry.lane == watch_slot_i[w][0];
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Descriptors come one at a time after the sweep, as the ring hands them
  // over. Table reads are answered for the bursts issued, with any data and
  // any response, SLVERR included. ECC injection and the scrubber are off.
  logic [2:0] bursts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q <= '0;
    end else begin
      bursts_q <= bursts_q + 3'(ar_valid && ar_ready_i) - 3'(r_valid_i && r_ready && r_last_i);
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;
  logic watch_bank_q;
  logic [1:0][ShadowAddrW-1:0] watch_slot_q;
  logic [BinW-1:0] watch_bin_q;

  always_ff @(posedge clk_i) begin
    started_q    <= 1'b1;
    watch_bank_q <= watch_bank_i;
    watch_slot_q <= watch_slot_i;
    watch_bin_q  <= watch_bin_i;
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (started_q) begin
      assume (watch_bank_i == watch_bank_q);
      assume (watch_slot_i == watch_slot_q);
      assume (watch_bin_i == watch_bin_q);
    end
    assume (watch_slot_i[0] != watch_slot_i[1]);
    if (desc_valid_i) assume (ready && exec_state == ExecIdle);
    if (stats_resp_i) assume (exec_state == ExecStatsWrite);
    if (r_valid_i) assume (bursts_q != '0);
    if (read_watch_q[0]) assume (shadow_rdata == shadow_word_q[0]);
    if (read_watch_q[1]) assume (shadow_rdata == shadow_word_q[1]);
    if (read_other_q && !other_ded) assume (32'(other.bin) < FeedK);
    if (read_other_q && !other_ded && other.valid) begin
      assume (!(holds[0] && other.bin == shadow[0].bin));
      assume (!(holds[1] && other.bin == shadow[1].bin));
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Properties in one-expression form
  // ---------------------------------------------------------------------------
  // Exclusive ownership in the map words, the shadow and the bin table
  MapExclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(map_seen_q[0] && map_seen_q[1] && map[0].valid && map[1].valid &&
        map[0].bin == map[1].bin));

  ShadowExclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(holds[0] && holds[1] && shadow[0].bin == shadow[1].bin));

  BinTableMatchesOwner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bin_entry.valid == owner[watch_bin_i]);

  // Supporting invariants
  SweptWordsSeen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ready || (shadow_seen_q == 2'b11 && map_seen_q == 2'b11));

  SweepEnds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_sweep.index_q <= (ShadowAddrW + 1)'(NumTraffic) &&
      u_sweep.done_q == (u_sweep.index_q == (ShadowAddrW + 1)'(NumTraffic)) &&
      (u_sweep.live_q || u_sweep.index_q == '0));

  // The map word sweep is one cycle behind in the port register and two in
  // the table write register
  SweepMapPipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (port_q.valid && port_q.sweep) ==
      (u_sweep.index_q != '0 && u_sweep.index_q <= (ShadowAddrW + 1)'(NumBeats)) &&
      (!(port_q.valid && port_q.sweep) || port_q.addr == TblAddrW'(u_sweep.index_q - 1'b1)) &&
      tw_sweep == (u_sweep.index_q >= (ShadowAddrW + 1)'(2) &&
                   u_sweep.index_q <= (ShadowAddrW + 1)'(NumBeats + 1)) &&
      (!tw_sweep || tw.addr == TblAddrW'(u_sweep.index_q - (ShadowAddrW + 1)'(2))));

  // Table writes of the command engine follow its map states
  ExecTableWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !exec_tbl.valid || (!exec_tbl.sweep && exec_tbl.bank == exec_bank &&
      ((exec_tbl.target == TblBin && exec_tbl.addr < TblAddrW'(FeedK) &&
        exec_state inside {ExecMapClaim, ExecMapWrite}) ||
       (exec_tbl.target == TblMap && exec_state == ExecFinish))));

  // Bin writes on their way hold the release or the claim of the command
  ExecBinWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(exec_tbl.valid && exec_tbl.target == TblBin) ||
      ((exec_state == ExecMapWrite && exec_map_valid) ?
       (exec_tbl.addr == TblAddrW'(exec_map_bin) && exec_tbl.data[1:0] == {exec_slot[0], 1'b1}) :
       (exec_tbl.addr == TblAddrW'(u_exec.old_bin_q) && exec_tbl.data[1:0] == 2'b00)));

  PortBinPipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(port_q.valid && port_q.target == TblBin) || (!port_q.sweep &&
      port_q.bank == exec_bank && (
      (exec_state == ExecMapWrite && port_q.addr == TblAddrW'(u_exec.old_bin_q) &&
       port_q.data[1:0] == 2'b00) ||
      (exec_state == ExecFinish && exec_map_valid && port_q.addr == TblAddrW'(exec_map_bin) &&
       port_q.data[1:0] == {exec_slot[0], 1'b1}) ||
      (exec_state == ExecFinish && !exec_map_valid &&
       port_q.addr == TblAddrW'(u_exec.old_bin_q) && port_q.data[1:0] == 2'b00))));

  BinWritePipe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_bins.wr_en_q || (u_bins.wr_bank_q == exec_bank && (
      (exec_state == ExecFinish && u_bins.wr_bin_q == u_exec.old_bin_q &&
       u_bins.wr_data_q == 2'b00) ||
      (exec_state == ExecIdle && exec_map_valid && u_bins.wr_bin_q == exec_map_bin &&
       u_bins.wr_data_q == {exec_slot[0], 1'b1}) ||
      (exec_state == ExecIdle && !exec_map_valid && u_bins.wr_bin_q == u_exec.old_bin_q &&
       u_bins.wr_data_q == 2'b00))));

  LoadTableWrite :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fetch_tbl.valid || !fetch_tbl.sweep);

  SweepSeen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      shadow_seen_q[0] == (u_sweep.index_q > (ShadowAddrW + 1)'(watch_slot_i[0])) &&
      shadow_seen_q[1] == (u_sweep.index_q > (ShadowAddrW + 1)'(watch_slot_i[1])) &&
      map_seen_q[0] == (u_sweep.index_q > (ShadowAddrW + 1)'(watch_slot_i[0] >> 1) + 2) &&
      map_seen_q[1] == (u_sweep.index_q > (ShadowAddrW + 1)'(watch_slot_i[1] >> 1) + 2));

  SweptWordsZero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready || ((!map_seen_q[0] || map_code[0] == '0) && (!map_seen_q[1] || map_code[1] == '0) &&
      (!shadow_seen_q[0] || shadow_word_q[0] == '0) &&
      (!shadow_seen_q[1] || shadow_word_q[1] == '0)));

  CleanCodes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!shadow_seen_q[0] || shadow_clean[0]) && (!shadow_seen_q[1] || shadow_clean[1]) &&
      (!map_seen_q[0] || map_clean[0]) && (!map_seen_q[1] || map_clean[1]));

  ShadowBinInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!shadow_seen_q[0] || 32'(shadow[0].bin) < FeedK) &&
      (!shadow_seen_q[1] || 32'(shadow[1].bin) < FeedK));

  MapMatchesShadow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(shadow_seen_q[0] && map_seen_q[0]) || (map[0].valid == shadow[0].valid &&
        (!map[0].valid || map[0].bin == shadow[0].bin))) &&
      (!(shadow_seen_q[1] && map_seen_q[1]) || (map[1].valid == shadow[1].valid &&
        (!map[1].valid || map[1].bin == shadow[1].bin))));

  OwnerHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!holds[0] || busy[0] || (owner_of_watched[0] && lane_ok[0])) &&
      (!holds[1] || busy[1] || (owner_of_watched[1] && lane_ok[1])));

  OldWordCaptured :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(exec_state inside {[ExecMapCheck : ExecMapWrite]}) ||
      ((!exec_watch[0] || !shadow_seen_q[0] || (!u_exec.ded_q &&
        u_exec.old_valid_q == shadow[0].valid && u_exec.old_bin_q == shadow[0].bin)) &&
       (!exec_watch[1] || !shadow_seen_q[1] || (!u_exec.ded_q &&
        u_exec.old_valid_q == shadow[1].valid && u_exec.old_bin_q == shadow[1].bin))));

  OtherOldWord :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(exec_state inside {[ExecMapCheck : ExecMapClaim]} &&
        exec_bank == watch_bank_i && exec_watch == 2'b00 && !u_exec.ded_q &&
        u_exec.old_valid_q) ||
      ((!holds[0] || u_exec.old_bin_q != shadow[0].bin) &&
       (!holds[1] || u_exec.old_bin_q != shadow[1].bin)));

  ReadTracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (exec_state != ExecMapDecode || (read_watch_q == exec_watch &&
        read_other_q == (exec_bank == watch_bank_i && exec_watch == 2'b00))) &&
      (!(exec_state inside {[ExecMapRead : ExecMapClaim]}) ||
       !u_exec.monitor));

  OwnedCaptured :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exec_state != ExecMapCheck || exec_bank != watch_bank_i ||
      u_exec.owned_q == owner[exec_map_bin]);

  ClaimOfFreeBin :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exec_bank != watch_bank_i ||
      !((exec_state == ExecMapRelease && exec_map_valid) || exec_state == ExecMapClaim) ||
      !owner[exec_map_bin] || u_exec.same_bin);

  // Map states follow the checks of MapCheck
  ExecMapStates :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (exec_state != ExecFetch || u_exec.opcode inside {OpPfbLoad, OpWload}) &&
      (exec_state != ExecStatsWrite || u_exec.opcode == OpStats) &&
      (!(exec_state inside {[ExecMapRead : ExecMapWrite]}) ||
       u_exec.opcode == OpMap) &&
      (!(exec_state inside {[ExecMapRead : ExecMapClaim]}) ||
       !u_exec.monitor) &&
      (!(exec_state inside {[ExecMapRelease : ExecMapWrite]}) || u_exec.monitor ||
       (!u_exec.ded_q && (!exec_map_valid || !u_exec.owned_q || u_exec.same_bin))) &&
      (exec_state != ExecMapRelease || u_exec.release_old) &&
      (exec_state != ExecMapClaim || exec_map_valid));

  // Which table writes a map has in flight, from its state and outcome
  logic map_done, map_release, map_claim, map_bin_write;
  assign map_done      = u_exec.opcode == OpMap && status == StOk;
  assign map_release   = !u_exec.monitor && u_exec.release_old;
  assign map_claim     = !u_exec.monitor && exec_map_valid;
  assign map_bin_write = map_release || map_claim;

  // First cycle after a command, with its last bin write in the bin table register
  logic finish_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_q <= 1'b0;
    end else begin
      finish_q <= exec_state == ExecFinish;
    end
  end

  ExecTablePending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(exec_state inside {[ExecMapRead : ExecMapWrite]}) ||
       status == StOk) &&
      (exec_state != ExecMapClaim || exec_tbl.valid == map_release) &&
      (exec_state != ExecMapWrite || exec_tbl.valid == map_bin_write) &&
      (exec_state != ExecFinish || exec_tbl.valid == map_done) &&
      (exec_state != ExecMapWrite || (port_q.valid && port_q.target == TblBin) ==
       (map_release && map_claim)) &&
      (exec_state != ExecFinish || (port_q.valid && port_q.target == TblBin) ==
       (map_done && map_bin_write)) &&
      (exec_state != ExecFinish || u_bins.wr_en_q == (map_done && map_release && map_claim)) &&
      (exec_state != ExecIdle || u_bins.wr_en_q == (finish_q && map_done && map_bin_write)) &&
      (!finish_q || exec_state == ExecIdle));

  // The bitmap has taken the release and the claim of the running map
  OwnerUpdated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exec_bank != watch_bank_i ||
      (!(exec_state inside {ExecMapClaim, ExecMapWrite} && map_release) ||
       !owner[u_exec.old_bin_q]) &&
      (!(exec_state == ExecMapWrite && map_claim) || owner[exec_map_bin]));

  // No other watched slot holds the bin a map claims
  ClaimNotHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exec_bank != watch_bank_i || !(exec_state inside {[ExecMapRelease : ExecMapWrite]}) ||
      !map_claim ||
      ((exec_watch[0] || !holds[0] || shadow[0].bin != exec_map_bin) &&
       (exec_watch[1] || !holds[1] || shadow[1].bin != exec_map_bin)));

  LoadWritesWeights :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fetch_tbl.valid || fetch_tbl.target inside {TblWgt, TblPfbA, TblPfbS});

  FetchInLoad :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(fetch_busy || fetch_tbl.valid || fetch_done) || exec_state == ExecFetch);

  FetchState :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!fetch_tbl.valid || u_fetch.active_q) && (!fetch_done || !u_fetch.active_q));

  SweepAlone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready || (exec_state == ExecIdle && !exec_tbl.valid && !fetch_busy && !fetch_tbl.valid &&
      (!port_q.valid || port_q.sweep) && (!tw_valid || tw.sweep) && !u_bins.wr_en_q &&
      !finish_q));

  BurstCount :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bursts_q == 3'(u_fetch.outstanding_q));

`ifndef FORMAL

  // ---------------------------------------------------------------------------
  // Concurrent twins for simulation
  // ---------------------------------------------------------------------------
  MapExclusiveSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      map_seen_q[0] && map_seen_q[1] && map[0].valid && map[1].valid |->
      map[0].bin != map[1].bin);

  ShadowExclusiveSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      holds[0] && holds[1] |-> shadow[0].bin != shadow[1].bin);

  BinTableSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      own_set && shadow_bank == watch_bank_i && own_upd_bin == watch_bin_i |=>
      bin_entry.valid && owner[watch_bin_i] ##3 u_bins.entry_q[watch_bank_i][watch_bin_i[BinW-1]][
      watch_bin_i[BinW-2:0]].valid);

  ReleaseFreesSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      own_clear && shadow_bank == watch_bank_i && own_upd_bin == watch_bin_i |=>
      !owner[watch_bin_i] ##3 !u_bins.entry_q[watch_bank_i][watch_bin_i[BinW-1]][
      watch_bin_i[BinW-2:0]].valid);

  MapWriteReachesRamSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exec_state == ExecMapWrite && exec_watch[0] |-> ##4 map_word_q[0] == $past(
      exec_tbl.data[MapCodeW-1:0], 3
  ));

  OwnedRefusedSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      exec_state == ExecMapCheck && exec_map_valid && u_exec.owned_q && !u_exec.same_bin &&
      !u_exec.ded_q |=> exec_state == ExecFinish && status == StBinOwned);

`endif

  // Outputs outside the checks
  logic unused_out;
  assign unused_out = ^{exec_done, status, detail, enable_block, position, length, role, offset,
                        bank_valid, inject_used, commit_arm, commit_apply, commit_late,
                        commit_bank, commit_frame, refused, shadow_sec, shadow_ded, mon_start,
                        mon_cmd, stats_snap, stats_clear, stats_restore, stats_req, stats_addr,
                        fetch_inject_used, ar_addr, ar_len, map_rdata, wgt_rdata, scrub_rsp,
                        bin_rdata, scrub_rdata, fetch_slots, other_sec, exec_map_valid};

endmodule
