// -----------------------------------------------------------------------------
// gdb_tests_review.svh : mon positions, cascade disable, zeroed bins
// -----------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Cascade TREADY stalls
  // ---------------------------------------------------------------------------
  // casc_ready_low written at a clock edge holds TREADY low at the second edge
  // after it, because the sink registers it. A stall started when beat 1,148
  // is first shown therefore lands on beat 1,150 in a running stream.
  localparam int StallBeat = MonFirstSlot / 2 - 2;
  localparam int StallBeatLen = 4;
  localparam int StallPeriod = 97;
  localparam int StallLen = 3;

  bit review_stall_on = 1'b0;
  bit review_hold = 1'b0;
  int review_stall_left = 0;
  logic [CascTuserW-1:0] review_stalled_tag = '0;
  longint review_stall_cycles = 0;
  longint review_mon_stalls[2] = '{0, 0};
  gdb_ctag_t review_out_tag;

  assign review_out_tag = casc_out_tuser;

  always @(posedge clk) begin
    casc_ready_low <= review_hold;
    if (review_stall_on && rst_n) begin
      bit start;
      start = casc_out_tvalid && review_out_tag.beat == BeatW'(StallBeat) &&
          casc_out_tuser != review_stalled_tag;
      if (start) review_stalled_tag <= casc_out_tuser;
      review_stall_left <= start ? StallBeatLen - 1 : (review_stall_left > 0 ?
          review_stall_left - 1 : 0);
      if (start || review_stall_left > 0 || (cycle % StallPeriod) < StallLen) begin
        casc_ready_low <= 1'b1;
      end
      if (casc_out_tvalid && !casc_out_tready) begin
        review_stall_cycles++;
        if (review_out_tag.beat == BeatW'(MonFirstSlot / 2)) review_mon_stalls[0]++;
        if (review_out_tag.beat == BeatW'(MonFirstSlot / 2 + 1)) review_mon_stalls[1]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // mon on any position of a chain
  // ---------------------------------------------------------------------------
  task automatic review_mon_setup(input int pos, input int tiles);
    int role;
    int steps;
    position = pos;
    chain_length = tiles;
    hop = (tiles > 1) ? 40 : 0;
    is_tail = (pos == tiles - 1);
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
    for (int i = 0; i < tb_scen_nslots(); i++) begin
      mon_cmd(OpMap, 0, tb_scen_slot(i, 0), tb_scen_slot(i, 1), tb_scen_slot(i, 2), tb_scen_slot(
              i, 3) & 'hFFFF, 1);
    end
    cmd_run();
    mon_mirror = 1'b1;
  endtask

  // Beacon of seven tiles seen at position pos, the window over two frames;
  // stall drops the cascade TREADY on the monitored beats and periodically
  task automatic test_review_mon(input int pos, input bit stall);
    int frames = 2;
    longint steps = 256 * frames + 4;
    int expected;
    watchdog = 1_500_000;
    review_mon_setup(pos, 7);
    reg_wr(RegIrqEnable, 32'h7FF);
    if (pos > 0 && !stall) skew_mode = 1;
    review_stall_on = stall;
    expected = mon_push(MonFirstSlot, MonSub, frames, MonResultAddr, 1'b0);
    cmd_run();
    if (expected != StOk) fail($sformatf("mon refused by the model with %h", expected));
    tbm_mon_arm(MonFirstSlot, MonSub, frames);
    reg_expect(RegMonStatus, 1 << MonBusyBit, 1 << MonBusyBit, "MON_BUSY after acceptance");
    mon_enable(0, 1'b0);
    mon_lanes(steps, 0);
    finish_run(steps);
    tbm_disable();
    review_stall_on = 1'b0;
    wait_mon_idle(50_000, "beacon");
    mon_check_result(MonResultAddr, "beacon");
    if (tbm_mon_samples() != 256 * frames) begin
      fail($sformatf(
           "the model integrated %0d samples, %0d expected", tbm_mon_samples(), 256 * frames));
    end
    check_block_writes(AwIdMon, 1, MonBlockBeats, "mon block");
    mon_check_counters();
    if (stall) begin
      $display("cascade TREADY low for %0d cycles with a beat shown, %0d on beat 1150, %0d on 1151",
               review_stall_cycles, review_mon_stalls[0], review_mon_stalls[1]);
      if (review_mon_stalls[0] < longint'(256 * frames) || review_mon_stalls[1] == 0) begin
        fail("the stalls missed the monitored beats");
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cascade output across the disable
  // ---------------------------------------------------------------------------
  // From the first cycle with ENABLED low, the beat shown then must stay
  // unchanged until taken, and no beat may follow it
  localparam int CutIdle = 0;
  localparam int CutHeld = 1;
  localparam int CutDone = 2;

  bit review_cut_watch = 1'b0;
  bit review_enable_q = 1'b0;
  int review_cut_state = CutIdle;
  bit review_cut_held = 1'b0;
  logic [CascTdataW+CascTuserW:0] review_cut_payload;
  gdb_ctag_t review_cut_tag;
  longint review_cut_disable_cycle = 0;
  longint review_cut_taken_cycle = 0;
  int review_cut_breaks = 0;
  int review_cut_extra = 0;
  gdb_ctag_t review_last_tag;

  // Enable of the chip and the beat valid from gdb_csc to gdb_mon, probed
  // from the RTL. A netlist has no such probe, so the cut watch fails there
  // rather than never starting.
  logic review_enable;
  logic review_mon_valid;
  int review_mon_held = 0;
  longint review_mon_seen = 0;
`ifndef GDB_NETLIST
  assign review_enable = u_tile.u_dut.cfg.enable;
  assign review_mon_valid = u_tile.u_dut.u_csc.mon_valid_o;
`else
  assign review_enable = 1'b1;
  assign review_mon_valid = 1'b0;
`endif

  function automatic void review_cut_arm();
`ifdef GDB_NETLIST
    fail("the cut watch probes the enable of the RTL, which a netlist does not have");
`endif
    review_cut_state = CutIdle;
    review_cut_held = 1'b0;
    review_cut_breaks = 0;
    review_cut_extra = 0;
    review_cut_taken_cycle = 0;
    review_mon_held = 0;
    review_cut_watch = 1'b1;
  endfunction

  always @(posedge clk) begin
    logic [CascTdataW+CascTuserW:0] shown;
    shown = {casc_out_tdata, casc_out_tuser, casc_out_tlast};
    if (review_cut_watch && rst_n) begin
      case (review_cut_state)
        CutIdle: begin
          if (review_enable_q && !review_enable) begin
            review_cut_disable_cycle = cycle;
            review_cut_payload = shown;
            review_cut_tag = casc_out_tuser;
            review_cut_held = casc_out_tvalid;
            if (casc_out_tvalid && !casc_out_tready) begin
              review_cut_state = CutHeld;
              // a held beat 0 follows the last beat of the step before
              if (review_cut_tag.beat == '0 ?
                  review_last_tag.beat != BeatW'(NumBeats - 1) :
                  (review_cut_tag.beat != review_last_tag.beat + 1'b1 ||
                   review_cut_tag.step != review_last_tag.step)) begin
                fail($sformatf(
                     "held beat %0d of step %0d follows beat %0d of step %0d",
                     review_cut_tag.beat,
                     review_cut_tag.step,
                     review_last_tag.beat,
                     review_last_tag.step
                     ));
              end
            end else begin
              review_cut_state = CutDone;
              review_cut_taken_cycle = cycle;
            end
          end
        end
        CutHeld: begin
          if (!casc_out_tvalid || shown != review_cut_payload) begin
            if (review_cut_breaks == 0) begin
              fail($sformatf(
                   "held cascade beat changed: TVALID %0d, was %h, now %h",
                   casc_out_tvalid,
                   review_cut_payload,
                   shown
                   ));
            end
            review_cut_breaks++;
          end
          // gdb_mon takes no beat while the held one waits, nor the held one
          if (review_mon_valid) begin
            if (review_mon_held == 0) begin
              fail($sformatf("beat %h passed to gdb_mon while a beat was held", casc_out_tuser));
            end
            review_mon_held++;
          end
          if (casc_out_tvalid && casc_out_tready) begin
            review_cut_state = CutDone;
            review_cut_taken_cycle = cycle;
          end
        end
        default: begin
          if (casc_out_tvalid) begin
            if (review_cut_extra == 0) begin
              fail($sformatf(
                   "cascade beat %h shown after the last beat of the cut step", casc_out_tuser));
            end
            review_cut_extra++;
          end
        end
      endcase
    end
    if (casc_out_tvalid && casc_out_tready) review_last_tag = casc_out_tuser;
    if (review_mon_valid && rst_n) review_mon_seen++;
    review_enable_q <= review_enable;
  end

  // Runs an acquisition from frame frame0 until beat of step has left the
  // cascade output, then holds TREADY low if hold is set. In a running stream
  // the third beat after it is the first one held.
  task automatic review_run_to(input int frame0, input int step, input int beat, input bit hold);
    longint t0;
    enable_and_run(64, frame0);
    t0 = cycle;
    forever begin
      @(posedge clk);
      if (casc_out_tvalid && casc_out_tready && review_out_tag.frame == 16'(frame0) &&
          review_out_tag.step == 8'(step) && review_out_tag.beat == BeatW'(beat)) begin
        break;
      end
      if (cycle - t0 > 200_000) begin
        fail($sformatf("beat %0d of frame %0d step %0d never left", beat, frame0, step));
        break;
      end
    end
    @(negedge clk);
    review_hold = hold;
  endtask

  // Clears the enable and checks the cut; TREADY stays low for hold_cycles
  // after ENABLED is seen low, with an enable set again in between if reenable
  task automatic review_cut(input int hold_cycles, input bit reenable, input int frame_next);
    review_cut_arm();
    repeat (13) @(posedge clk);
    reg_wr(RegCtrl, 0);
    dp_enabled = 1'b0;
    tb_model_disable();
    wait_status(StatusEnabled, 1'b0, 10_000);
    u_lanes.lanes_halt();
    if (review_cut_state == CutIdle) fail("ENABLED low on the port, not inside the chip");
    repeat (hold_cycles) @(posedge clk);
    if (reenable) begin
      reg_wr(RegCtrl, 1);
      wait_status(StatusEnabled, 1'b1, 100_000);
      dp_enabled = 1'b1;
      repeat (hold_cycles) @(posedge clk);
    end
    if (review_hold && review_cut_state != CutHeld) begin
      fail("no beat held while TREADY was low at the disable");
    end
    @(negedge clk);
    review_hold = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 100 && review_cut_state != CutDone; wait_cycles++) begin
      @(posedge clk);
    end
    if (review_cut_state != CutDone) fail("the held cascade beat was not taken");
    $display("[%0d] disable at %0d: beat %0d of step %0d %s, taken at %0d, %0d beats to gdb_mon",
             cycle, review_cut_disable_cycle, review_cut_tag.beat, review_cut_tag.step,
             review_cut_held ? "shown" : "none shown", review_cut_taken_cycle, review_mon_held);
    if (reenable) begin
      // the new acquisition must start at beat 0, checked by the scoreboard
      review_cut_watch = 1'b0;
      out_steps_due = tb_casc_steps();
      tb_acq_arm(frame_next, 'hFFFF);
      u_lanes.lanes_start('hFFFF, 128 * 12 - 1);
      finish_run(12);
    end else begin
      repeat (4 * StepCycles) @(posedge clk);
      review_cut_watch = 1'b0;
      if (review_cut_extra != 0) fail($sformatf("%0d beats after the cut", review_cut_extra));
    end
  endtask

  // Head of two: a disable with TREADY low in mid-step, a disable with TREADY
  // high, and an enable set again while the beat waits
  task automatic test_review_casc_disable();
    position = 0;
    chain_length = 2;
    hop = 40;
    is_tail = 1'b0;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    standard_setup(384);

    review_run_to(0, 6, 516, 1'b1);
    review_cut(400, 1'b0, 0);

    review_run_to(1, 9, 700, 1'b0);
    review_cut(0, 1'b0, 0);

    // The TLAST beat 1,151 is the one held, three beats after beat 1,148
    review_run_to(2, 4, 1148, 1'b1);
    review_cut(300, 1'b1, 3);
    $display("%0d beats passed to gdb_mon in all", review_mon_seen);
    if (review_mon_seen == 0) fail("the beat valid to gdb_mon never rose");
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Map word with a double-bit error in the active bank
  // ---------------------------------------------------------------------------
  // The slot first writes its bin for 30 steps, so a bin that kept its last
  // sample would differ from the model's zero at the feeder output. Runs are
  // long enough for the filter banks to fill, because the synthesis output
  // of a step weighs the last 24 transforms.
  task automatic test_review_mapzero();
    int slot = 10;
    int bin = 1234;
    int steps = 30;
    int bad_steps = 30;
    int unsigned value;
    position = 0;
    chain_length = 1;
    is_tail = 1'b1;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    standard_setup(128);
    while (tb_model_bin_owner(0, bin) >= 0) bin++;
    reg_wr(RegScrubCtrl, 0);
    reg_wr(RegIrqEnable, 1 << IrqMapDed);
    map_slot(0, slot, 7, bin, 20000);
    cmd_run();
    enable_and_run(steps, 0);
    finish_run(steps);
    if (tb_zeroed_steps(bin) != 0) fail("the model zeroed the bin before the error");

    // the same map word again, with two bits flipped
    reg_wr(RegEccInject, EccMaps | EccFlipA | EccFlipB | (17 << 8) | 3);
    map_slot(0, slot, 7, bin, 20000);
    cmd_run();
    reg_wr(RegEccInject, 0);
    enable_and_run(bad_steps, 1);
    finish_run(bad_steps);
    if (tb_zeroed_steps(bin) != longint'(bad_steps)) begin
      fail($sformatf(
           "bin %0d zeroed in %0d of %0d steps by the model", bin, tb_zeroed_steps(bin), bad_steps
           ));
    end
    if (!irq) fail("no interrupt after the uncorrectable map word");
    reg_expect(RegIrqStatus, 1 << IrqMapDed, 1 << IrqMapDed, "MAP_DED");
    reg_expect(RegMapErrLog, 32'h8001_0FFF, 32'h8000_0000 | slot, "MAP_ERR_LOG");
    reg_wr(RegIrqStatus, 1 << IrqMapDed);
    reg_wr(RegMapErrLog, 0);

    // rewritten: the bin carries the slot again
    map_slot(0, slot, 7, bin, 20000);
    cmd_run();
    enable_and_run(steps, 2);
    finish_run(steps);
    if (tb_zeroed_steps(bin) != longint'(bad_steps)) fail("bin zeroed after the rewrite");
    reg_rd(RegIrqStatus, value);
    if (value[IrqMapDed]) fail("uncorrectable map word reported after the rewrite");
    $display("bin %0d: zero in %0d steps, every feeder sample against the model", bin,
             tb_zeroed_steps(bin));
    if (tb_feed_rms() < 2.0) begin
      fail($sformatf("feeder RMS %0.2f LSB is too low to show a zeroed bin", tb_feed_rms()));
    end
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task automatic run_review_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "mon-head":     `GDB_TB_TEST(test_review_mon(0, 1'b0))
      "mon-mid":      `GDB_TB_TEST(test_review_mon(3, 1'b0))
      "mon-stall":    `GDB_TB_TEST(test_review_mon(1, 1'b1))
      "casc-disable": `GDB_TB_TEST(test_review_casc_disable())
      "mapzero":      `GDB_TB_TEST(test_review_mapzero())
      default:        found = 1'b0;
    endcase
  endtask
