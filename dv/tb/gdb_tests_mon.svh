// -----------------------------------------------------------------------------
// gdb_tests_mon.svh : monitor, stats, weight error and port tests
// -----------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // DPI of the monitor glue
  // ---------------------------------------------------------------------------
  import "DPI-C" function void tbm_init(input int position);
  import "DPI-C" function void tbm_reg(input int offset, input int value);
  import "DPI-C" function int tbm_cmd(input int w0, input int w1, input int w2, input int w3,
                                      input int w4, input int w5, input int w6,
                                      input int tbl_id, input int tbl_avail, input int enabled);
  import "DPI-C" function void tbm_start(input int frame0, input int lane_mask);
  import "DPI-C" function void tbm_up_degraded(input longint first, input longint last);
  import "DPI-C" function void tbm_accept(input int lane, input int tdata, input int tuser);
  import "DPI-C" function void tbm_tick();
  import "DPI-C" function int tbm_mon_check(input int w0, input int w1, input int w2,
                                            input int w3, input int w4, input int w5,
                                            input int w6, input int busy);
  import "DPI-C" function int tbm_stats_check(input int w0, input int w1, input int w2,
                                              input int w3, input int w4, input int w5,
                                              input int w6);
  import "DPI-C" function void tbm_mon_arm(input int first_slot, input int sub, input int frames);
  import "DPI-C" function void tbm_disable();
  import "DPI-C" function int tbm_mon_state();
  import "DPI-C" function int tbm_mon_byte(input int idx);
  import "DPI-C" function real tbm_mon_acc(input int part);
  import "DPI-C" function int tbm_mon_samples();
  import "DPI-C" function int tbm_mon_status();
  import "DPI-C" function void tbm_stats_set(input int idx, input int value);
  import "DPI-C" function int tbm_stats_word(input int idx);
  import "DPI-C" function int tbm_stats_restore(input int snapshot, input int after);

  // ---------------------------------------------------------------------------
  // Registers, bits and addresses
  // ---------------------------------------------------------------------------
  localparam int unsigned RegWgtErrLog = 'h054;
  localparam int unsigned RegMonStatus = 'h060;
  localparam int unsigned RegScrubCtrl = 'h064;
  localparam int unsigned RegScrubErrLog = 'h068;

  // RegFramePreset, CtrlEnable and CtrlPresetArm come with the commit tests
  localparam int unsigned MonBusyBit = 8;
  localparam int unsigned IrqWgtDed = 4;
  localparam int unsigned IrqMonDone = 9;
  localparam int unsigned IrqScrubDed = 10;
  localparam int unsigned EccWeights = 1 << 20;
  localparam int unsigned EccMaps = 1 << 21;
  localparam int unsigned EccShadow = 1 << 22;
  localparam int unsigned EccFlipA = 1 << 16;
  localparam int unsigned EccFlipB = 1 << 17;

  localparam int unsigned MonResultAddr = 32'h0060_0000;
  localparam int unsigned StatsResultAddr = 32'h0070_0000;
  localparam int unsigned MonFirstSlot = 2300;
  localparam int unsigned MonSpareSlot = 2296;
  localparam int unsigned MonSub = 12;

  // ---------------------------------------------------------------------------
  // State of these tests
  // ---------------------------------------------------------------------------
  bit mon_mirror = 1'b0;
  bit feed_rule_on = 1'b0;
  int mon_refused = 0;
  int feed_rule_breaks = 0;
  longint counter_adjust[NumCounters];

  // Accepted samples also feed the model of the monitor glue
  always @(posedge clk) begin
    if (mon_mirror && rst_n) begin
      for (int l = 0; l < NumElem; l++) begin
        if (elem_tvalid[l] && elem_tready[l]) begin
          tbm_accept(l, elem_tdata[l], 32'(elem_tuser[l]));
        end
      end
      tbm_tick();
    end
  end

  // ---------------------------------------------------------------------------
  // Stream rules at the feeder port
  // ---------------------------------------------------------------------------
  logic feed_valid_q = 1'b0;
  logic feed_ready_q = 1'b0;
  logic [FeedTdataW-1:0] feed_data_q = '0;
  logic feed_last_q = 1'b0;

  always @(posedge clk) begin
    if (feed_rule_on && rst_n && feed_valid_q && !feed_ready_q) begin
      if (!feed_tvalid || feed_tdata != feed_data_q || feed_tlast != feed_last_q) begin
        if (feed_rule_breaks == 0) begin
          fail($sformatf("feeder TVALID %0d or TDATA changed before a transfer (was %h, now %h)",
                         feed_tvalid, feed_data_q, feed_tdata));
        end
        feed_rule_breaks++;
      end
    end
    feed_valid_q <= feed_tvalid && rst_n;
    feed_ready_q <= feed_tready;
    feed_data_q  <= feed_tdata;
    feed_last_q  <= feed_tlast;
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite read channel watch
  // ---------------------------------------------------------------------------
  int axil_ar_count = 0;
  int axil_r_count = 0;
  int axil_r_breaks = 0;
  logic axil_rvalid_q = 1'b0;
  logic axil_rready_q = 1'b0;
  logic [AxilDataW-1:0] axil_rdata_q = '0;
  bit axil_watch_on = 1'b0;

  always @(posedge clk) begin
    if (rst_n && axil_watch_on) begin
      if (u_tile.axil_arvalid && u_tile.axil_arready) axil_ar_count++;
      if (u_tile.axil_rvalid && u_tile.axil_rready) axil_r_count++;
      if (axil_rvalid_q && !axil_rready_q && (!u_tile.axil_rvalid || u_tile.axil_rdata != axil_rdata_q)) begin
        if (axil_r_breaks == 0) fail("AXI4-Lite RVALID or RDATA changed while RREADY was low");
        axil_r_breaks++;
      end
    end
    axil_rvalid_q <= u_tile.axil_rvalid && rst_n;
    axil_rready_q <= u_tile.axil_rready;
    axil_rdata_q  <= u_tile.axil_rdata;
  end

  // ---------------------------------------------------------------------------
  // Upstream beats forced degraded (mon7)
  // ---------------------------------------------------------------------------
  bit up_degrade_on = 1'b0;
  int up_degrade_frame = 1;
  int up_degrade_first = 44;
  int up_degrade_last = 47;
  logic [CascTuserW-1:0] up_tuser_forced;

  always_comb begin
    gdb_ctag_t tag;
    tag = casc_in_tuser;
    if (up_degrade_on && int'(tag.frame) == up_degrade_frame &&
        int'(tag.step) >= up_degrade_first && int'(tag.step) <= up_degrade_last) begin
      tag.degraded = 1'b1;
    end
    up_tuser_forced = tag;
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic void adjust_clear();
    for (int i = 0; i < NumCounters; i++) counter_adjust[i] = 0;
    mon_refused = 0;
  endfunction

  // Register write on the chip, both models
  task automatic mon_reg_wr(input int unsigned addr, input int unsigned data);
    reg_wr(addr, data);
    tbm_reg(int'(addr), int'(data));
  endtask

  // Descriptor on the chip and both models
  function automatic void mon_cmd(input int unsigned w0, input int unsigned w1,
                                  input int unsigned w2, input int unsigned w3,
                                  input int unsigned w4, input int unsigned w5,
                                  input int unsigned w6, input int tbl_id = -1,
                                  input int tbl_avail = -1);
    cmd_push(w0, w1, w2, w3, w4, w5, w6, tbl_id, tbl_avail);
    void'(tbm_cmd(int'(w0), int'(w1), int'(w2), int'(w3), int'(w4), int'(w5), int'(w6), tbl_id,
                  tbl_avail, int'(dp_enabled)));
  endfunction

  // mon or stats descriptor, whose status comes from the monitor model
  function automatic void raw_push(input int unsigned w0, input int unsigned w1,
                                   input int unsigned w2, input int unsigned w3,
                                   input int unsigned w4, input int unsigned w5,
                                   input int unsigned w6, input int expected);
    pending_t p;
    int unsigned addr = RingBase + 32 * ring_prod;
    p.w = '{w0, w1, w2, w3, w4, w5, w6, 0};
    for (int i = 0; i < 8; i++) u_tile.u_mem.write32(addr + 4 * i, p.w[i]);
    p.model_value = expected;
    p.index = ring_prod;
    pending.push_back(p);
    ring_prod = (ring_prod + 1) % RingEntries;
    if (expected != StOk && expected != StBusError) begin
      mon_refused++;
      counter_adjust[CntCmdRefused]++;
    end
  endfunction

  function automatic int mon_push(input int unsigned first_slot, input int unsigned sub,
                                  input int unsigned frames, input int unsigned addr,
                                  input bit busy, input int unsigned w0 = OpMon,
                                  input int unsigned w5 = 0, input int unsigned w6 = 0);
    int expected = tbm_mon_check(int'(w0), int'(first_slot), int'(sub), int'(frames), int'(addr),
                                 int'(w5), int'(w6), int'(busy));
    raw_push(w0, first_slot, sub, frames, addr, w5, w6, expected);
    return expected;
  endfunction

  function automatic int stats_push(input int unsigned addr, input int unsigned clear,
                                    input int unsigned w3 = 0, input int expected = -1);
    if (expected < 0) expected = tbm_stats_check(int'(OpStats), int'(addr), int'(clear), int'(w3),
                                                 0, 0, 0);
    raw_push(OpStats, addr, clear, w3, 0, 0, 0, expected);
    return expected;
  endfunction

  // Counters against the model with the adjustments of these tests
  task automatic mon_check_counters(input bit [NumCounters-1:0] skip = '0);
    int unsigned value;
    for (int i = 0; i < NumCounters; i++) begin
      longint expected = tb_model_counter(i) + counter_adjust[i];
      reg_rd(RegCounter + 4 * i, value);
      if (value != 0 || expected != 0) begin
        $display("counter %2d: chip %0d expected %0d%s", i, value, expected,
                 skip[i] ? " (not compared)" : "");
      end
      if (!skip[i] && longint'(value) != expected) begin
        fail($sformatf("counter %0d reads %0d, expected %0d", i, value, expected));
      end
    end
  endtask

  task automatic wait_mon_idle(input longint limit, input string what);
    int unsigned value;
    longint t0 = cycle;
    forever begin
      reg_rd(RegMonStatus, value);
      if (!value[MonBusyBit]) break;
      if (cycle - t0 > limit) begin
        fail($sformatf("%s: MON_BUSY still set after %0d cycles", what, limit));
        break;
      end
      repeat (200) @(posedge clk);
    end
  endtask

  // Result block in memory against the monitor model, MON_STATUS and MON_DONE;
  // a block write that failed leaves memory alone and shows BUS_ERROR
  task automatic mon_check_result(input int unsigned addr, input string what,
                                  input bit bus_error = 1'b0);
    int bad = 0;
    if (tbm_mon_state() != 3) begin
      fail($sformatf("%s: the model window has not ended", what));
      return;
    end
    if (bus_error) begin
      reg_expect(RegMonStatus, 32'h1FF, StBusError, {what, " MON_STATUS"});
      reg_expect(RegIrqStatus, 1 << IrqMonDone, 1 << IrqMonDone, {what, " MON_DONE"});
      reg_wr(RegIrqStatus, 1 << IrqMonDone);
      return;
    end
    for (int i = 0; i < 96; i++) begin
      int unsigned word = u_tile.u_mem.read32(addr + 4 * (i / 4));
      int chip_byte = int'(word[8*(i%4)+:8]);
      int model_byte = tbm_mon_byte(i);
      if (chip_byte != model_byte) begin
        if (bad < 8) begin
          fail($sformatf("%s: result byte %0d is %02h, model %02h", what, i, chip_byte,
                         model_byte));
        end
        bad++;
      end
    end
    $display("%s: status %02h, %0d samples, power %0.6e, model bytes %0d differ", what,
             tbm_mon_status(), tbm_mon_samples(), tbm_mon_acc(0), bad);
    reg_expect(RegMonStatus, 32'h1FF, 32'(tbm_mon_status()), {what, " MON_STATUS"});
    reg_expect(RegIrqStatus, 1 << IrqMonDone, 1 << IrqMonDone, {what, " MON_DONE"});
    reg_wr(RegIrqStatus, 1 << IrqMonDone);
  endtask

  // Block writes of one AWID: count and beats of the last burst
  function automatic void check_block_writes(input int id, input int bursts, input int beats,
                                             input string what);
    if (u_tile.u_mem.wr_bursts_id[id] != bursts || u_tile.u_mem.wr_len_id[id] != beats) begin
      fail($sformatf("%s: %0d bursts with AWID %0d, last of %0d beats; expected %0d of %0d beats",
                     what, u_tile.u_mem.wr_bursts_id[id], id, u_tile.u_mem.wr_len_id[id], bursts, beats));
    end
  endfunction

  // Chip result for the pointing estimate
  function automatic void mon_write_result(input int unsigned addr);
    int fd;
    logic signed [127:0] acc[5];
    string names[5] = '{"power", "ew_re", "ew_im", "ns_re", "ns_im"};
    fd = $fopen({out_dir, "/mon_result.txt"}, "w");
    if (fd == 0) begin
      fail("cannot write mon_result.txt");
      return;
    end
    for (int k = 0; k < 5; k++) begin
      for (int w = 0; w < 4; w++) acc[k][32*w+:32] = u_tile.u_mem.read32(addr + 16 + 16 * k + 4 * w);
    end
    $fdisplay(fd, "status %0d", u_tile.u_mem.read32(addr) & 32'hFF);
    $fdisplay(fd, "samples %0d", u_tile.u_mem.read32(addr + 8));
    for (int k = 0; k < 5; k++) $fdisplay(fd, "%s %0d", names[k], acc[k]);
    $fclose(fd);
    // the model's sums, rounded to doubles, for a check of the estimate alone
    fd = $fopen({out_dir, "/mon_model.txt"}, "w");
    if (fd == 0) begin
      fail("cannot write mon_model.txt");
      return;
    end
    $fdisplay(fd, "status %0d", tbm_mon_status());
    $fdisplay(fd, "samples %0d", tbm_mon_samples());
    for (int k = 0; k < 5; k++) $fdisplay(fd, "%s %0.0f", names[k], tbm_mon_acc(k));
    $fclose(fd);
  endfunction

  // ---------------------------------------------------------------------------
  // Setup of the beacon tests
  // ---------------------------------------------------------------------------
  task automatic mon_setup(input int tiles, input bit both_banks);
    int role;
    int steps;
    position = tiles - 1;
    chain_length = tiles;
    hop = (tiles > 1) ? 40 : 0;
    role = (chain_length == 1) ? 2 : (position == 0 ? 0 : (position == chain_length - 1 ? 2 : 1));
    tb_init(position, chain_length, seed, StimRandom, 0);
    tbm_init(position);
    adjust_clear();
    steps = tb_scenario({out_dir, "/mon_scenario.txt"});
    if (steps <= 0) fail("beacon scenario holds no steps");
    chip_reset();
    axil_watch_on = 1'b1;
    chip_ready();
    setup_chain();
    tbm_reg(RegHopLatency, hop);
    void'(tbm_cmd(OpChain, position, chain_length, role, 0, 0, 0, -1, -1, 0));
    setup_pfb();
    void'(tbm_cmd(OpPfbLoad, 0, PfbUserAddr, 0, 0, 0, 0, TblPfbUser, -1, 0));
    void'(tbm_cmd(OpPfbLoad, 1, PfbFeedAddr, 0, 0, 0, 0, TblPfbFeed, -1, 0));
    mon_reg_wr(RegFftAScale, tb_scen_a_scale());
    mon_reg_wr(RegFftSScale, tb_scen_s_scale());
    setup_weights(0, 0, 2, 1'b0);
    void'(tbm_cmd(OpWload, 0, 0, NumSlots, WgtAddr[0], 0, 0, TblWgtA, -1, 0));
    if (both_banks) begin
      setup_weights(1, 0, 2, 1'b0);
      void'(tbm_cmd(OpWload, 1, 0, NumSlots, WgtAddr[0], 0, 0, TblWgtA, -1, 0));
    end
    for (int i = 0; i < tb_scen_nslots(); i++) begin
      mon_cmd(OpMap, 0, tb_scen_slot(i, 0), tb_scen_slot(i, 1), tb_scen_slot(i, 2),
              tb_scen_slot(i, 3) & 'hFFFF, 1);
    end
    cmd_run();
    mon_mirror = 1'b1;
  endtask

  // Enable with an optional frame preset, lanes started for steps
  task automatic mon_enable(input int frame0, input bit preset);
    if (preset) reg_wr(RegFramePreset, frame0);
    reg_wr(RegCtrl, preset ? (CtrlEnable | CtrlPresetArm) : CtrlEnable);
    wait_status(StatusEnabled, 1'b1, 100_000);
    dp_enabled = 1'b1;
  endtask

  task automatic mon_lanes(input longint steps, input int frame0);
    tb_acq_arm(frame0, 'hFFFF);
    tbm_start(frame0, 'hFFFF);
    u_lanes.lanes_start('hFFFF, 128 * steps - 1);
  endtask

  // ---------------------------------------------------------------------------
  // mon: beacon on a tail of one or of seven, four frames
  // ---------------------------------------------------------------------------
  task automatic test_mon_beacon(input int tiles);
    int frames = 4;
    longint steps = 256 * frames + 4;
    int expected;
    watchdog = 2_500_000;
    mon_setup(tiles, 1'b0);
    reg_wr(RegIrqEnable, 32'h7FF);
    if (tiles > 1) begin
      // four upstream steps of frame 1 arrive with the degraded flag
      force u_tile.u_dut.casc_in_tuser_i = up_tuser_forced;
      up_degrade_on = 1'b1;
      tbm_up_degraded(256 * up_degrade_frame + up_degrade_first,
                      256 * up_degrade_frame + up_degrade_last);
      counter_adjust[CntCscDegraded] = up_degrade_last - up_degrade_first + 1;
    end
    expected = mon_push(MonFirstSlot, MonSub, frames, MonResultAddr, 1'b0);
    cmd_run();
    if (expected == StOk) tbm_mon_arm(MonFirstSlot, MonSub, frames);
    reg_expect(RegMonStatus, 1 << MonBusyBit, 1 << MonBusyBit, "MON_BUSY after acceptance");
    mon_enable(0, 1'b0);
    mon_lanes(steps, 0);
    finish_run(steps);
    tbm_disable();
    wait_mon_idle(50_000, "beacon");
    mon_check_result(MonResultAddr, "beacon");
    mon_write_result(MonResultAddr);
    check_block_writes(AwIdMon, 1, MonBlockBeats, "mon block");
    mon_check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // monrules: field checks, MON_BUSY, ABORTED, commit behind a mon, a window
  // across the commit with a slot on another sub-channel
  // ---------------------------------------------------------------------------
  task automatic test_mon_rules();
    int expected;
    int unsigned addr_a = MonResultAddr;
    int unsigned addr_b = MonResultAddr + 'h100;
    int unsigned addr_c = MonResultAddr + 'h200;
    longint steps = 3 * 256 + 24;
    watchdog = 2_000_000;
    mon_setup(1, 1'b1);
    reg_wr(RegIrqEnable, 32'h7FF);

    // spare slots: the middle one on another sub-channel in bank 0 only
    mon_cmd(OpMap, 0, MonSpareSlot, MonSub, 0, 0, 1);
    mon_cmd(OpMap, 0, MonSpareSlot + 1, MonSub + 1, 0, 0, 1);
    mon_cmd(OpMap, 0, MonSpareSlot + 2, MonSub, 0, 0, 1);
    for (int r = 0; r < 3; r++) begin
      mon_cmd(OpMap, 1, MonSpareSlot + r, MonSub, 0, 0, 1);
      mon_cmd(OpMap, 1, MonFirstSlot + r, MonSub, 0, 0, 1);
    end
    cmd_run();

    // field checks
    void'(mon_push(2302, MonSub, 1, addr_a, 1'b0));
    void'(mon_push(MonFirstSlot, MonSub, 0, addr_a, 1'b0));
    void'(mon_push(MonFirstSlot, MonSub, 1, addr_a + 8, 1'b0));
    void'(mon_push(MonFirstSlot, MonSub, 1, addr_a, 1'b0, OpMon | 'h100));
    void'(mon_push(MonFirstSlot, MonSub | 'h100, 1, addr_a, 1'b0));
    void'(mon_push(MonFirstSlot | 'h1000, MonSub, 1, addr_a, 1'b0));
    void'(mon_push(MonFirstSlot, MonSub, 'h10000, addr_a, 1'b0));
    void'(mon_push(MonFirstSlot, MonSub, 1, addr_a, 1'b0, OpMon, 1));
    void'(mon_push(MonFirstSlot, MonSub, 1, addr_a, 1'b0, OpMon, 0, 1));
    void'(mon_push(MonFirstSlot, MonSub, 1, addr_a + 'hFC0, 1'b0));
    void'(stats_push(StatsResultAddr + 'hF80, 0));
    void'(stats_push(StatsResultAddr + 4, 0));
    void'(stats_push(StatsResultAddr, 2));
    cmd_run();
    reg_expect(RegMonStatus, 1 << MonBusyBit, 0, "MON_BUSY after refused mons");

    // two mons back to back: the second is refused while the first is armed
    expected = mon_push(MonFirstSlot, MonSub, 1, addr_a, 1'b0);
    void'(mon_push(MonSpareSlot, MonSub, 2, addr_b, 1'b1));
    cmd_run();
    if (expected == StOk) tbm_mon_arm(MonFirstSlot, MonSub, 1);
    reg_expect(RegMonStatus, 1 << MonBusyBit, 1 << MonBusyBit, "MON_BUSY while armed");

    // the first ends by the disable, 30 steps into its window, and its
    // block write fails
    u_tile.u_mem.set_error_range(addr_a, addr_a + 96, 1'b0, 1'b1);
    mon_enable('hFFFE, 1'b1);
    mon_lanes(30, 'hFFFE);
    finish_run(30);
    tbm_disable();
    wait_mon_idle(50_000, "aborted mon");
    u_tile.u_mem.clear_errors();
    mon_check_result(addr_a, "aborted mon, block write failed", 1'b1);
    if (u_tile.u_mem.read32(addr_a) != 0) fail("the failed mon block reached memory");

    // second mon accepted, a commit right behind it, window across the swap;
    // frame 0xFFFF follows without a preset, which would cancel the commit
    mon_enable('hFFFF, 1'b0);
    expected = mon_push(MonSpareSlot, MonSub, 2, addr_b, 1'b0);
    mon_cmd(OpCommit, 1, 32'h0001_0000, 0, 0, 0, 0);
    cmd_run();
    if (expected == StOk) tbm_mon_arm(MonSpareSlot, MonSub, 2);
    mon_lanes(steps, 'hFFFF);

    // a third mon while the window runs
    while (tb_steps_done() < 300) @(posedge clk);
    void'(mon_push(MonFirstSlot, MonSub, 1, addr_c, 1'b1));
    cmd_run();
    while (tb_steps_done() < 2 * 256 + 8) @(posedge clk);
    wait_mon_idle(50_000, "mon across a commit");
    mon_check_result(addr_b, "mon across a commit");

    // step 8 of frame 0x10001: a commit for the next frame right behind a
    // mon is on time only if the mon does not hold the ring to the frame end
    expected = mon_push(MonFirstSlot, MonSub, 1, addr_c, 1'b0);
    mon_cmd(OpCommit, 0, 32'h0001_0002, 0, 0, 0, 0);
    cmd_run();
    if (expected == StOk) tbm_mon_arm(MonFirstSlot, MonSub, 1);
    finish_run(steps);
    tbm_disable();
    wait_mon_idle(50_000, "mon ended by the disable after its commit");
    mon_check_result(addr_c, "mon ended by the disable after its commit");
    reg_expect(RegStatus, 1 << StatusActiveBank, 0, "ACTIVE_BANK after the second swap");
    mon_check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // stats: snapshots with and without clear while counters run, bus error
  // ---------------------------------------------------------------------------
  task automatic stats_read_block(input int unsigned addr, output int unsigned block[48]);
    for (int i = 0; i < 48; i++) block[i] = u_tile.u_mem.read32(addr + 4 * i);
  endtask

  task automatic test_stats();
    int unsigned early[48], cleared[48], idle[48];
    int unsigned reads[NumCounters];
    int unsigned value;
    int unsigned addr_early = StatsResultAddr;
    int unsigned addr_clear = StatsResultAddr + 'h100;
    int unsigned addr_idle = StatsResultAddr + 'h200;
    int unsigned addr_fail = StatsResultAddr + 'h300;
    int live_slot = 36;
    int slots = 64;
    longint steps = 24;
    position = 0;
    chain_length = 1;
    tb_init(position, chain_length, seed, StimClip, 0);
    tbm_init(position);
    adjust_clear();
    chip_reset();
    axil_watch_on = 1'b1;
    chip_ready();
    setup_chain();
    setup_pfb();
    setup_weights(0, 0, 1);
    reg_wr(RegScrubCtrl, 0);
    for (int i = 0; i < slots; i++) begin
      map_slot(0, i * 36, (i * 37) % 256, (i * 36 * 7) % NumTraffic, 20000 - 300 * i);
    end
    cmd_run();
    // single-bit error in one weight, double-bit error in another
    reg_wr(RegEccInject, EccWeights | EccFlipA | 5);
    cmd_push(OpWload, 0, live_slot, 1, WgtAddr[0] + 64 * live_slot, 0, 0, TblWgtA);
    cmd_run();
    reg_wr(RegEccInject, EccWeights | EccFlipA | EccFlipB | (30 << 8) | 7);
    cmd_push(OpWload, 0, live_slot + 36, 1, WgtAddr[0] + 64 * (live_slot + 36), 0, 0, TblWgtA);
    cmd_run();
    reg_wr(RegFftAScale, 0);
    reg_wr(RegFftSScale, 0);
    for (int e = 0; e < NumElem / 2; e++) reg_wr(RegElemGain + 4 * e, 32'h7FFF_7FFF);
    cal_adopt();

    // status words and blocks answered out of ID order
    u_tile.u_mem.id_interleave = 1'b1;
    enable_and_run(steps, 0);
    while (tb_steps_done() < 8) @(posedge clk);
    void'(stats_push(addr_early, 0));
    cmd_run();
    while (tb_steps_done() < 14) @(posedge clk);
    void'(stats_push(addr_clear, 1));
    cmd_run();
    finish_run(steps);

    // idle: a snapshot equals the register reads
    for (int i = 0; i < NumCounters; i++) reg_rd(RegCounter + 4 * i, reads[i]);
    void'(stats_push(addr_idle, 0));
    cmd_run();
    stats_read_block(addr_early, early);
    stats_read_block(addr_clear, cleared);
    stats_read_block(addr_idle, idle);
    for (int i = 0; i < NumCounters; i++) tbm_stats_set(i, int'(reads[i]));
    for (int i = 0; i < 48; i++) begin
      if (idle[i] != int'(tbm_stats_word(i))) begin
        fail($sformatf("idle stats word %0d is %0d, register reads give %0d", i, idle[i],
                       tbm_stats_word(i)));
      end
      if (i >= NumCounters && (early[i] != 0 || cleared[i] != 0)) begin
        fail($sformatf("stats word %0d is not zero", i));
      end
    end
    // no event lost across the clear: snapshot plus the count since equals the model
    for (int i = 0; i < NumCounters; i++) begin
      longint model_value = tb_model_counter(i) + counter_adjust[i];
      longint total = longint'(cleared[i]) + longint'(reads[i]);
      if (i == CntCmdRefused || i >= CntScrubSec) continue;
      if (early[i] > cleared[i]) begin
        fail($sformatf("counter %0d: early snapshot %0d above the later one %0d", i, early[i],
                       cleared[i]));
      end
      if (total != model_value) begin
        fail($sformatf("counter %0d: snapshot %0d + %0d since the clear, model %0d", i,
                       cleared[i], reads[i], model_value));
      end
      if (model_value != 0) begin
        $display("counter %2d: snapshot %0d + %0d, model %0d", i, cleared[i], reads[i],
                 model_value);
      end
    end
    if (cleared[CntWgtSec] == 0 || cleared[0] == 0 || cleared[CntWgtDed] == 0) begin
      fail("the snapshot with clear holds no clip or weight error count");
    end

    // a failed block write restores the counts
    u_tile.u_mem.set_error_range(addr_fail, addr_fail + 192, 1'b0, 1'b1);
    void'(stats_push(addr_fail, 1, 0, StBusError));
    cmd_run();
    u_tile.u_mem.clear_errors();
    reg_expect(RegIrqStatus, 1 << IrqCmdError, 1 << IrqCmdError, "CMD_ERROR after the failed stats");
    check_block_writes(AwIdStats, 4, StatsBlockBeats, "stats blocks");
    $display("memory: %0d writes outstanding at most, %0d read ID switches",
             u_tile.u_mem.max_writes_seen, u_tile.u_mem.id_switches);
    u_tile.u_mem.id_interleave = 1'b0;
    for (int i = 0; i < NumCounters; i++) begin
      reg_rd(RegCounter + 4 * i, value);
      if (value != int'(tbm_stats_restore(int'(reads[i]), 0)) && i != CntCmdRefused) begin
        fail($sformatf("counter %0d reads %0d after the failed stats, %0d before", i, value,
                       reads[i]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // wgterr: injected weight faults, then the scrubber
  // ---------------------------------------------------------------------------
  task automatic wload_slot(input int bank, input int sel, input int slot);
    cmd_push(OpWload, bank, slot, 1, WgtAddr[sel] + 64 * slot, 0, 0, TblWgtA + sel);
  endtask

  task automatic test_wgterr();
    int slots = 64;
    int live_slot = 36;
    int standby_slot = 72;
    int sec_weight_slot = 108;
    int sec_map_slot = 144;
    int sec_shadow_slot = 180;
    int ded_map_slot = 2200;
    int unsigned value;
    longint t0;
    longint sweep_cycles;
    longint run_steps = 12;
    longint model_wsec, model_msec, model_ssec;
    position = 0;
    chain_length = 1;
    watchdog = 6_000_000;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    tbm_init(position);
    adjust_clear();
    chip_reset();
    axil_watch_on = 1'b1;
    chip_ready();
    setup_chain();
    setup_pfb();
    setup_weights(0, 0, 0);
    setup_weights(1, 1, 0);
    reg_wr(RegScrubCtrl, 0);
    for (int i = 0; i < slots; i++) begin
      map_slot(0, i * 36, (i * 53) % 256, (i * 36 * 5) % NumTraffic, 16000 + 200 * i);
      map_slot(1, i * 36, (i * 53) % 256, (i * 36 * 5) % NumTraffic, 16000 + 200 * i);
    end
    cmd_run();
    reg_wr(RegIrqEnable, 32'h7FF);

    // double-bit errors in element 0 of a live slot and of a standby slot
    reg_wr(RegEccInject, EccWeights | EccFlipA | EccFlipB | (9 << 8) | 2);
    wload_slot(0, 0, live_slot);
    cmd_run();
    reg_wr(RegEccInject, EccWeights | EccFlipA | EccFlipB | (9 << 8) | 2);
    wload_slot(1, 1, standby_slot);
    cmd_run();
    enable_and_run(run_steps, 0);
    finish_run(run_steps);
    if (!irq) fail("no interrupt after the uncorrectable weight");
    reg_expect(RegIrqStatus, 1 << IrqWgtDed, 1 << IrqWgtDed, "WGT_DED");
    reg_expect(RegWgtErrLog, 32'h8001_FFFF, 32'h8000_0000 | live_slot, "WGT_ERR_LOG");
    mon_check_counters();
    reg_wr(RegWgtErrLog, 0);
    reg_wr(RegIrqStatus, 32'h7FF);

    // single-bit errors in a weight, a map and a shadow word of bank 1, and a
    // double-bit map error, then the scrubber runs under traffic
    reg_wr(RegEccInject, EccWeights | EccFlipA | 11);
    wload_slot(1, 1, sec_weight_slot);
    cmd_run();
    reg_wr(RegEccInject, EccMaps | EccFlipA | 20);
    map_slot(1, sec_map_slot, (sec_map_slot / 36 * 53) % 256, (sec_map_slot * 5) % NumTraffic,
             16000 + 200 * (sec_map_slot / 36));
    cmd_run();
    reg_wr(RegEccInject, EccShadow | EccFlipA | 4);
    map_slot(1, sec_shadow_slot, (sec_shadow_slot / 36 * 53) % 256,
             (sec_shadow_slot * 5) % NumTraffic, 16000 + 200 * (sec_shadow_slot / 36));
    cmd_run();
    reg_wr(RegEccInject, EccMaps | EccFlipA | EccFlipB | (33 << 8) | 1);
    map_slot(1, ded_map_slot, 77, 0, 12345);
    cmd_run();
    reg_wr(RegEccInject, 0);
    reg_wr(RegScrubErrLog, 0);
    reg_wr(RegScrubCtrl, 1);
    t0 = cycle;
    enable_and_run(40, 1);
    finish_run(40);
    forever begin
      reg_rd(RegCounter + 4 * CntScrubSec, value);
      if (value >= 3) break;
      if (cycle - t0 > 2_000_000) begin
        fail($sformatf("the scrubber corrected %0d of 3 words in %0d cycles", value, cycle - t0));
        break;
      end
      repeat (2000) @(posedge clk);
    end
    sweep_cycles = cycle - t0;
    if (value >= 3) begin
      $display("scrubber: three words corrected within %0d cycles", sweep_cycles);
      repeat (int'(sweep_cycles)) @(posedge clk);
    end
    reg_expect(RegCounter + 4 * CntScrubSec, 32'hFFFF_FFFF, 3, "words corrected by the scrubber");
    // three uncorrectable words: the live and the standby weight, the map
    reg_rd(RegCounter + 4 * CntScrubDed, value);
    $display("scrubber: %0d uncorrectable words found", value);
    if (value < 3) fail($sformatf("the scrubber found %0d of 3 uncorrectable words", value));
    reg_rd(RegScrubErrLog, value);
    if (!value[31] ||
        !((value[18:17] == 0 && value[16] == 1'b0 && value[15:0] == 16'(live_slot)) ||
          (value[18:17] == 0 && value[16] == 1'b1 && value[15:0] == 16'(standby_slot)) ||
          (value[18:17] == 1 && value[16] == 1'b1 && value[11:0] == 12'(ded_map_slot)))) begin
      fail($sformatf("SCRUB_ERR_LOG reads %h", value));
    end
    reg_expect(RegIrqStatus, 1 << IrqScrubDed, 1 << IrqScrubDed, "SCRUB_DED");

    // the corrected words are gone: bank 1 runs without corrected reads
    model_wsec = tb_model_counter(CntWgtSec);
    model_msec = tb_model_counter(CntMapSec);
    model_ssec = tb_model_counter(CntShadowSec);
    cmd_push(OpCommit, 1, 0, 0, 0, 0, 0);
    cmd_run();
    enable_and_run(run_steps, 2);
    finish_run(run_steps);
    map_slot(1, sec_shadow_slot, (sec_shadow_slot / 36 * 53) % 256,
             (sec_shadow_slot * 5) % NumTraffic, 16000 + 200 * (sec_shadow_slot / 36));
    cmd_run();
    counter_adjust[CntWgtSec] = -(tb_model_counter(CntWgtSec) - model_wsec);
    counter_adjust[CntMapSec] = -(tb_model_counter(CntMapSec) - model_msec);
    counter_adjust[CntShadowSec] = -(tb_model_counter(CntShadowSec) - model_ssec);
    counter_adjust[CntScrubSec] = 3;
    mon_check_counters(1 << CntScrubDed);
  endtask

  // ---------------------------------------------------------------------------
  // ports: AXI4-Lite reads with RREADY low, interleaved memory IDs, feeder
  // disable, element FIFO overflow on many lanes at once
  // ---------------------------------------------------------------------------
  // Read driven here, RREADY held low for hold cycles after the address;
  // the driver is idle, so releasing the signals hands them back to it
  logic [AxilAddrW-1:0] raw_araddr;

  task automatic raw_read_hold(input int unsigned addr, input int hold, output int unsigned data);
    @(negedge clk);
    // a force takes a static variable only
    raw_araddr = AxilAddrW'(addr);
    force u_tile.axil_araddr = raw_araddr;
    force u_tile.axil_arvalid = 1'b1;
    force u_tile.axil_rready = 1'b0;
    #1;
    while (!u_tile.axil_arready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    force u_tile.axil_arvalid = 1'b0;
    repeat (hold) @(negedge clk);
    force u_tile.axil_rready = 1'b1;
    #1;
    while (!u_tile.axil_rvalid) begin
      @(negedge clk);
      #1;
    end
    data = u_tile.axil_rdata;
    @(negedge clk);
    force u_tile.axil_rready = 1'b0;
    #1;
    release u_tile.axil_araddr;
    release u_tile.axil_arvalid;
    release u_tile.axil_rready;
  endtask

  task automatic test_ports();
    int unsigned value;
    int ar_before, r_before;
    int unsigned overflows;
    position = 0;
    chain_length = 1;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    tbm_init(position);
    adjust_clear();
    chip_reset();
    axil_watch_on = 1'b1;
    chip_ready();
    setup_chain();
    setup_pfb();

    // reads whose data waits on RREADY
    ar_before = axil_ar_count;
    r_before = axil_r_count;
    for (int k = 0; k < 16; k++) begin
      reg_wr(RegElemGain + 4 * k, 32'h1234_0000 + k * 32'h0101);
    end
    for (int k = 0; k < 16; k++) begin
      raw_read_hold(RegElemGain + 4 * k, 1 + k % 5, value);
      if (value != 32'h1234_0000 + k * 32'h0101) begin
        fail($sformatf("ELEM_GAIN[%0d] read %h with RREADY held low", k, value));
      end
    end
    reg_expect(RegId, 32'hFFFF_FFFF, 32'h4744_4246, "ID after the held reads");
    if (axil_ar_count - ar_before != axil_r_count - r_before) begin
      fail($sformatf("%0d read addresses, %0d read data transfers", axil_ar_count - ar_before,
                     axil_r_count - r_before));
    end
    for (int k = 0; k < 16; k++) reg_wr(RegElemGain + 4 * k, 32'h0000_4000);

    // table and ring reads answered out of ID order
    u_tile.u_mem.id_interleave = 1'b1;
    tb_make_weights(0, 0);
    table_to_mem(TblWgtA, WgtAddr[0]);
    cmd_push(OpWload, 0, 0, NumSlots, WgtAddr[0], 0, 0, TblWgtA);
    for (int i = 0; i < 48; i++) map_slot(0, i * 48, (i * 29) % 256, (i * 48 * 3) % NumTraffic, 9000 + i);
    cmd_run();
    $display("memory: %0d read ID switches, %0d writes outstanding at most", u_tile.u_mem.id_switches,
             u_tile.u_mem.max_writes_seen);
    if (u_tile.u_mem.id_switches == 0) fail("no read response changed ID");
    u_tile.u_mem.id_interleave = 1'b0;

    // disable while the feeder stream stalls, after the last step has left
    // the beamformer
    feed_ready_mode = 2;
    feed_rule_on = 1'b1;
    enable_and_run(20, 0);
    while (tb_feed_samples() < 19 * 1024 + 300) @(posedge clk);
    force feed_tready = 1'b0;
    repeat (20) @(posedge clk);
    reg_wr(RegCtrl, 0);
    dp_enabled = 1'b0;
    u_lanes.lanes_halt();
    wait_status(StatusEnabled, 1'b0, 10_000);
    repeat (200) @(posedge clk);
    release feed_tready;
    feed_ready_mode = 0;
    repeat (2000) @(posedge clk);
    $display("feeder: %0d stream rule breaks", feed_rule_breaks);

    // lane 0 stops, the other fifteen fill their FIFOs in the same cycles
    u_lanes.jitter_max = 0;
    for (int l = 0; l < NumElem; l++) u_lanes.lane_skew[l] = 0;
    reg_wr(RegCtrl, CtrlEnable);
    wait_status(StatusEnabled, 1'b1, 100_000);
    dp_enabled = 1'b1;
    tb_acq_arm(1, 'hFFFF);
    u_lanes.lanes_start('hFFFF, 128 * 6 - 1);
    while (tb_steps_done() < 2) @(posedge clk);
    u_lanes.lane_stop[0] = u_lanes.lane_n[0] + 3;
    repeat (128 * 10 * 4) @(posedge clk);
    u_lanes.lanes_halt();
    reg_wr(RegCtrl, 0);
    dp_enabled = 1'b0;
    wait_status(StatusEnabled, 1'b0, 10_000);
    reg_rd(RegCounter + 4 * CntIngOverflow, overflows);
    $display("element FIFO overflows: %0d", overflows);
    if (overflows < NumElem - 1) begin
      fail($sformatf("%0d element FIFO overflows counted, at least %0d lanes overflowed together",
                     overflows, NumElem - 1));
    end
  endtask
