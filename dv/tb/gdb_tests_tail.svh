// -----------------------------------------------------------------------------
// gdb_tests_tail.svh : long and short disables in mid-step
// -----------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Feeder output across the disable
  // ---------------------------------------------------------------------------
  // The sample shown in the first cycle with ENABLED low is the last one of
  // the acquisition. It must stay unchanged until taken, and the next sample
  // shown must be sample 0 of step 0 of the next acquisition.
  localparam int FeedIdle = 0;
  localparam int FeedHeld = 1;
  localparam int FeedDone = 2;

  bit tail_watch = 1'b0;
  int tail_state = FeedIdle;
  bit tail_held = 1'b0;
  bit tail_held_reenabled = 1'b0;
  bit tail_first_seen = 1'b0;
  logic [FeedTuserW-1:0] tail_first_tag = '0;
  logic [FeedTdataW+FeedTuserW:0] tail_payload;
  longint tail_disable_cycle = 0;
  longint tail_taken_cycle = 0;
  int tail_breaks = 0;
  int tail_ready_breaks = 0;
  int tail_casc_out_breaks = 0;
  bit tail_casc_out_watch = 1'b0;
  longint out_samples_base = 0;

  function automatic void tail_arm();
`ifdef GDB_NETLIST
    fail("the feeder cut watch probes the enable of the RTL, which a netlist does not have");
`endif
    tail_state = FeedIdle;
    tail_held = 1'b0;
    tail_held_reenabled = 1'b0;
    tail_first_seen = 1'b0;
    tail_breaks = 0;
    tail_taken_cycle = 0;
    tail_watch = 1'b1;
  endfunction

  always @(posedge clk) begin
    logic [FeedTdataW+FeedTuserW:0] shown;
    shown = {feed_tdata, feed_tuser, feed_tlast};
    if (tail_watch && rst_n) begin
      case (tail_state)
        FeedIdle: begin
          if (review_enable_q && !review_enable) begin
            tail_disable_cycle = cycle;
            tail_payload = shown;
            tail_held = feed_tvalid;
            if (feed_tvalid && !feed_tready) begin
              tail_state = FeedHeld;
            end else begin
              tail_state = FeedDone;
              tail_taken_cycle = cycle;
            end
          end
        end
        FeedHeld: begin
          if (!feed_tvalid || shown != tail_payload) begin
            if (tail_breaks == 0) begin
              fail($sformatf(
                   "held feeder sample changed: TVALID %0d, was %h, now %h",
                   feed_tvalid,
                   tail_payload,
                   shown
                   ));
            end
            tail_breaks++;
          end
          if (review_enable) tail_held_reenabled = 1'b1;
          if (feed_tvalid && feed_tready) begin
            tail_state = FeedDone;
            tail_taken_cycle = cycle;
          end
        end
        default: begin
          if (feed_tvalid && !tail_first_seen) begin
            tail_first_seen = 1'b1;
            tail_first_tag  = feed_tuser;
          end
        end
      endcase
    end
  end

  // Cascade input ready only while enabled, cascade output never valid
  always @(posedge clk) begin
    if (tail_watch && rst_n && !review_enable && casc_in_tready) begin
      if (tail_ready_breaks == 0) fail("casc_in_tready high while ENABLED is low");
      tail_ready_breaks++;
    end
    if (tail_casc_out_watch && rst_n && casc_out_tvalid && tail_casc_out_breaks == 0) begin
      fail("casc_out_tvalid raised on the tail");
      tail_casc_out_breaks++;
    end
  end

  // ---------------------------------------------------------------------------
  // Cut and restart
  // ---------------------------------------------------------------------------
  // Clears the enable once sample cut_sample of output step cut_step has been
  // counted at the feeder, right after an upstream TLAST beat. The upstream
  // tile stops with that step, because it would otherwise have to withdraw a
  // beat the disabled tile does not take. With hold set, feeder TREADY goes
  // low first and the enable is set again while the held sample waits.
  task automatic tail_cut(input int frame0, input int cut_step, input int cut_sample,
                          input bit hold, input int frame_next, input int steps_next);
    longint t0 = cycle;
    longint target = longint'(cut_step) * FeedHop + longint'(cut_sample);
    while (tb_feed_samples() < out_samples_base + target && cycle - t0 < 400_000) @(posedge clk);
    if (tb_feed_samples() < out_samples_base + target) begin
      fail($sformatf("feeder step %0d of frame %0d never reached", cut_step, frame0));
    end
    t0 = cycle;
    while (!(casc_in_tvalid && casc_in_tready && casc_in_tlast) && cycle - t0 < 2 * StepCycles) begin
      @(posedge clk);
    end
    up_halt = 1'b1;
    tail_arm();
    if (hold) begin
      force feed_tready = 1'b0;
      t0 = cycle;
      while (!feed_tvalid && cycle - t0 < StepCycles) @(posedge clk);
    end

    // disable
    reg_wr(RegCtrl, 0);
    dp_enabled = 1'b0;
    tb_model_disable();
    wait_status(StatusEnabled, 1'b0, 10_000);
    u_lanes.lanes_halt();
    if (tail_state == FeedIdle) fail("ENABLED low on the port, not inside the chip");
    if (hold && tail_state != FeedHeld) fail("no feeder sample held while TREADY was low");
    repeat (hold ? 150 : 3 * StepCycles) @(posedge clk);
    if (tail_state == FeedDone && tail_first_seen) begin
      fail($sformatf("feeder sample %h shown while disabled", tail_first_tag));
    end
    out_samples_base = tb_feed_samples() + (tail_state == FeedHeld ? 1 : 0);

    // enable again while the held sample waits. The model starts the new
    // acquisition once the sample is taken, because it still belongs to the
    // old one.
    if (hold) begin
      reg_wr(RegCtrl, 1);
      wait_status(StatusEnabled, 1'b1, 100_000);
      repeat (200) @(posedge clk);
      if (tail_state != FeedHeld) fail("the held feeder sample left before TREADY rose");
      @(negedge clk);
      release feed_tready;
      for (int wait_cycles = 0; wait_cycles < 100 && tail_state != FeedDone; wait_cycles++) begin
        @(posedge clk);
      end
      if (!tail_held_reenabled) fail("the enable was not set again while the sample waited");
    end
    up_halt = 1'b0;
    enable_and_run(steps_next, frame_next);
    if (tail_state != FeedDone) fail("the held feeder sample was not taken");
    $display("[%0d] disable at %0d: feeder sample %h %s, taken at %0d", cycle, tail_disable_cycle,
             tail_payload[FeedTuserW:1], tail_held ? "shown" : "none shown", tail_taken_cycle);

    // the next sample shown starts the new acquisition
    out_steps_due = tb_feed_steps();
    finish_run(steps_next);
    out_samples_base = tb_feed_samples();
    tail_watch = 1'b0;
    if (!tail_first_seen) begin
      fail("no feeder sample after the enable");
    end else if (tail_first_tag != FeedTuserW'({8'(frame_next), 8'd0})) begin
      fail($sformatf(
           "first feeder sample after the enable tagged %h, expected frame %0d step 0",
           tail_first_tag,
           frame_next
           ));
    end
  endtask

  // Tail of two at full traffic: a disable with the feeder held and an
  // enable while the sample waits, then a disable with feeder TREADY four
  // cycles in five and an enable three steps later
  task automatic test_tail_disable();
    position = 1;
    chain_length = 2;
    hop = 40;
    is_tail = 1'b1;
    feed_ready_mode = 2;
    feed_rule_on = 1'b1;
    tail_casc_out_watch = 1'b1;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    standard_setup(NumSlots);
    out_samples_base = 0;

    enable_and_run(40, 0);
    tail_cut(0, 20, 517, 1'b1, 1, 30);

    enable_and_run(40, 2);
    tail_cut(2, 9, 300, 1'b0, 3, 30);

    $display("feeder: %0d stream rule breaks, casc_in_tready high while disabled %0d cycles",
             feed_rule_breaks, tail_ready_breaks);
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Short disables
  // ---------------------------------------------------------------------------
  // A pulse is two CTRL writes driven on the control port here, the second
  // one a gap of cycles after the first has been accepted. Even with no gap
  // the port leaves ENABLED low for blip_low[0] cycles, so shorter pulses are
  // run at that length. The pulse of each gap and the cycles from the first
  // write to the first disabled cycle are measured once, with the datapath
  // idle, and every pulse is then timed from that table.
  localparam int BlipLens = 5;
  localparam int BlipLen[BlipLens] = '{1, 2, 3, 5, 8};
  localparam int BlipGaps = 12;

  // Every case runs in an acquisition of its own, started after a long
  // disable. A pulse is aimed at a cycle offset from the nominal cycle N of
  // local beat 0 (interface section 5) of step blip_step, or at a feeder
  // sample of step 1.
  localparam int unsigned CtrlCntClear = 4;
  localparam int BlipAtBeat = 0;
  localparam int BlipAtFeed = 1;
  localparam int BlipLead = 12;
  localparam int BlipHoldLead = 8;
  localparam int BlipHoldAfter = 6;
  localparam int BlipSteps = 64;
  localparam int BlipNextSteps = 3;
  localparam int BlipLastSteps = 30;

  // Points of a step on the tail and on the head
  localparam int TailPoints = 6;
  localparam int TailKind[TailPoints] = '{
      BlipAtBeat, BlipAtBeat, BlipAtBeat, BlipAtBeat, BlipAtFeed, BlipAtFeed
  };
  localparam int TailAt[TailPoints] = '{-4, 1, 576, 1100, 2, 512};
  localparam int HeadPoints = 7;
  localparam int HeadAt[HeadPoints] = '{-30, -4, -1, 1, 576, 1151, 1220};

  logic [AxilAddrW-1:0] blip_awaddr = AxilAddrW'(RegCtrl);
  logic [AxilDataW-1:0] blip_wdata = '0;
  bit blip_drive = 1'b0;
  int blip_responses = 0;
  int blip_bad_responses = 0;
  int blip_fall_lat = 0;
  int blip_low[BlipGaps];
  int blip_step = 3;
  int blip_count = 0;
  int blip_frame = 0;
  longint blip_feed_base = 0;

  // Enable edges, feeder position and upstream beats
  longint blip_fall_cycle = -1;
  longint blip_rise_cycle = -1;
  logic [FeedTuserW-1:0] blip_feed_tag = '1;
  int blip_feed_index = 0;
  int blip_fall_index = 0;
  longint blip_up_cycle = -1;
  gdb_ctag_t blip_up_tag;

  // First output shown after a new acquisition is armed
  bit blip_watch = 1'b0;
  bit blip_first_seen = 1'b0;
  longint blip_first_cycle = 0;
  logic [CascTuserW-1:0] blip_first_tag = '0;
  int blip_first_index = 0;

  always @(posedge clk) begin
    if (blip_drive && u_tile.axil_bvalid && u_tile.axil_bready) begin
      blip_responses++;
      if (u_tile.axil_bresp != 2'b00) blip_bad_responses++;
    end
    if (rst_n && review_enable_q && !review_enable) begin
      blip_fall_cycle = cycle;
      blip_fall_index = (feed_tuser == blip_feed_tag) ? blip_feed_index + 1 : 0;
    end
    if (rst_n && !review_enable_q && review_enable) blip_rise_cycle = cycle;
    if (blip_watch && rst_n && !blip_first_seen && (is_tail ? feed_tvalid : casc_out_tvalid)) begin
      blip_first_seen  = 1'b1;
      blip_first_cycle = cycle;
      blip_first_tag   = is_tail ? CascTuserW'(feed_tuser) : casc_out_tuser;
      blip_first_index = (feed_tuser == blip_feed_tag) ? blip_feed_index + 1 : 0;
    end
    if (rst_n && feed_tvalid && feed_tready) begin
      blip_feed_index = (feed_tuser == blip_feed_tag) ? blip_feed_index + 1 : 0;
      blip_feed_tag   = feed_tuser;
    end
    if (rst_n && casc_in_tvalid && casc_in_tready) begin
      blip_up_cycle = cycle;
      blip_up_tag   = casc_in_tuser;
    end
  end

  // Outputs of the cut acquisition after its first disabled cycle: beats
  // leaving gdb_bfm and gdb_sw, and feeder samples taken
  bit blip_unit_watch = 1'b0;
  int blip_cut_frame = 0;
  longint blip_unit_fall = 0;
  int blip_bfm_stale = 0;
  int blip_sw_stale = 0;
  int blip_feed_cut = 0;
  longint blip_bfm_stale_cycle = 0;
  longint blip_sw_stale_cycle = 0;
  gdb_ctag_t blip_bfm_stale_tag;
  gdb_stag_t blip_sw_stale_tag;
  int blip_sw_stale_index = 0;

  always @(posedge clk) begin
    if (rst_n && review_enable_q && !review_enable && blip_unit_fall > cycle) blip_unit_fall = cycle;
    if (blip_unit_watch && rst_n && cycle > blip_unit_fall) begin
`ifndef GDB_NETLIST
      if (u_tile.u_dut.u_bfm.beat_valid_o &&
          u_tile.u_dut.u_bfm.beat_o.tag.frame == CascFrameW'(blip_cut_frame)) begin
        if (blip_bfm_stale == 0) begin
          blip_bfm_stale_cycle = cycle;
          blip_bfm_stale_tag   = u_tile.u_dut.u_bfm.beat_o.tag;
        end
        blip_bfm_stale++;
      end
      if (u_tile.u_dut.u_sw.out_valid_o &&
          u_tile.u_dut.u_sw.out_o.tag.frame == FrameW'(blip_cut_frame)) begin
        if (blip_sw_stale == 0) begin
          blip_sw_stale_cycle = cycle;
          blip_sw_stale_tag   = u_tile.u_dut.u_sw.out_o.tag;
          blip_sw_stale_index = int'(u_tile.u_dut.u_sw.out_o.index);
        end
        blip_sw_stale++;
      end
`endif
      if (feed_tvalid && feed_tready && feed_tuser[15:8] == 8'(blip_cut_frame)) blip_feed_cut++;
    end
  end

  // Arms the watch of the cut acquisition before the pulse
  function automatic void blip_unit_arm();
    blip_cut_frame = blip_frame;
    blip_unit_fall = 64'h7FFF_FFFF_FFFF_FFFF;
    blip_bfm_stale = 0;
    blip_sw_stale = 0;
    blip_feed_cut = 0;
    blip_unit_watch = 1'b1;
  endfunction

  // Every output of the cut acquisition after its first disabled cycle, but
  // for the one held there, is an error
  function automatic void blip_unit_check(input string what);
    int held_later = (is_tail && tail_held && tail_taken_cycle > blip_unit_fall) ? 1 : 0;
    blip_unit_watch = 1'b0;
    if (blip_bfm_stale != 0) begin
      fail($sformatf(
           "%s: gdb_bfm sent %0d beats of the cut frame %0d after the disable, the first beat %0d of step %0d in cycle %0d, %0d cycles after the first disabled cycle",
           what, blip_bfm_stale, blip_cut_frame, blip_bfm_stale_tag.beat, blip_bfm_stale_tag.step,
           blip_bfm_stale_cycle, blip_bfm_stale_cycle - blip_unit_fall));
    end
    if (blip_sw_stale != 0) begin
      fail($sformatf(
           "%s: gdb_sw sent %0d bin pairs of the cut frame %0d after the disable, the first index %0d of step %0d in cycle %0d, %0d cycles after the first disabled cycle",
           what, blip_sw_stale, blip_cut_frame, blip_sw_stale_index, blip_sw_stale_tag.step,
           blip_sw_stale_cycle, blip_sw_stale_cycle - blip_unit_fall));
    end
    if (is_tail && blip_feed_cut != held_later) begin
      fail($sformatf("%s: %0d feeder samples of the cut frame %0d taken after the disable, %0d allowed",
                     what, blip_feed_cut, blip_cut_frame, held_later));
    end
  endfunction

  // One write of CTRL. Readies are sampled after the falling edge, as in the
  // driver, and the task returns after the falling edge that follows the
  // transfer of both AW and W.
  task automatic blip_send(input int unsigned data);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    blip_wdata = AxilDataW'(data);
    force u_tile.axil_wdata = blip_wdata;
    force u_tile.axil_awvalid = 1'b1;
    force u_tile.axil_wvalid = 1'b1;
    #1;
    while (!(aw_done && w_done)) begin
      if (!aw_done && u_tile.axil_awready) aw_done = 1'b1;
      if (!w_done && u_tile.axil_wready) w_done = 1'b1;
      @(negedge clk);
      if (aw_done) force u_tile.axil_awvalid = 1'b0;
      if (w_done) force u_tile.axil_wvalid = 1'b0;
      #1;
    end
  endtask

  // Clear and set ENABLE, the second write gap cycles after the first. Called
  // on a falling edge while the control server is idle, so the driver's lines
  // can be taken over and handed back.
  task automatic blip_pulse(input int gap);
    longint t0 = cycle;
    blip_responses = 0;
    blip_bad_responses = 0;
    blip_drive = 1'b1;
    force u_tile.axil_awaddr = blip_awaddr;
    force u_tile.axil_wstrb = 4'hF;
    force u_tile.axil_bready = 1'b1;
    blip_send(0);
    dp_enabled = 1'b0;
    tb_model_reg(RegCtrl, 0);
    tb_model_disable();
    repeat (gap) @(negedge clk);
    blip_send(CtrlEnable);
    tb_model_reg(RegCtrl, CtrlEnable);
    while (blip_responses < 2 && cycle - t0 < 1000) @(negedge clk);
    release u_tile.axil_awaddr;
    release u_tile.axil_wdata;
    release u_tile.axil_wstrb;
    release u_tile.axil_awvalid;
    release u_tile.axil_wvalid;
    release u_tile.axil_bready;
    blip_drive = 1'b0;
    if (blip_responses < 2 || blip_bad_responses != 0) begin
      fail($sformatf("CTRL writes of the pulse: %0d responses, %0d not OKAY", blip_responses,
                     blip_bad_responses));
    end
    while (!review_enable && cycle - t0 < 1000) @(posedge clk);
    if (!review_enable) fail("ENABLED did not rise after the pulse");
    dp_enabled = 1'b1;
    @(negedge clk);
  endtask

  // Pulse of every gap and the latency of the clearing write, the datapath
  // enabled with no lane running
  task automatic blip_calibrate();
    longint t0;
    string lows = "";
`ifdef GDB_NETLIST
    fail("the pulse is timed on the enable of the RTL, which a netlist does not have");
`endif
    reg_wr(RegCtrl, CtrlEnable);
    wait_status(StatusEnabled, 1'b1, 100_000);
    for (int g = 0; g < BlipGaps; g++) begin
      repeat (20) @(posedge clk);
      @(negedge clk);
      t0 = cycle;
      blip_pulse(g);
      blip_low[g] = int'(blip_rise_cycle - blip_fall_cycle);
      if (g == 0) blip_fall_lat = int'(blip_fall_cycle - t0);
      lows = {lows, $sformatf(" %0d", blip_low[g])};
    end
    reg_wr(RegCtrl, 0);
    dp_enabled = 1'b0;
    tb_model_disable();
    wait_status(StatusEnabled, 1'b0, 10_000);
    $display("control port: ENABLED falls %0d cycles after the first write is driven", blip_fall_lat);
    $display("control port: ENABLED low for%s cycles with the second write 0 to %0d cycles later",
             lows, BlipGaps - 1);
    $display("control port: shortest pulse %0d cycles", blip_low[0]);
    if (blip_low[0] < 1 || blip_fall_lat < 1) fail("no pulse seen on the enable");
  endtask

  // Gap for a pulse of len cycles, -1 when the port gives none that short
  function automatic int blip_gap(input int len);
    for (int g = 0; g < BlipGaps; g++) if (blip_low[g] == len) return g;
    return -1;
  endfunction

  function automatic int blip_achieved(input int len);
    return (blip_gap(len) >= 0) ? len : blip_low[0];
  endfunction

  // TREADY of the output low from before the disable until after the enable
  task automatic blip_hold(input bit on);
    if (is_tail) begin
      if (on) force feed_tready = 1'b0;
      else release feed_tready;
    end else begin
      review_hold = on;
    end
  endtask

  // Next acquisition, from the next frame strobe of the running lanes
  task automatic blip_restart(input int steps);
    longint n;
    if (is_tail) begin
      if (tail_first_seen) begin
        fail($sformatf("feeder sample of frame %0d step %0d shown after the last one of the cut",
                       tail_first_tag[15:8], tail_first_tag[7:0]));
      end
      tail_watch = 1'b0;
    end else begin
      review_cut_watch = 1'b0;
    end
    blip_frame++;
    tb_acq_arm(blip_frame, 'hFFFF);
    out_steps_due = out_steps_seen();
    blip_first_seen = 1'b0;
    blip_watch = 1'b1;
    n = (u_lanes.lane_n[0] / FrameSamples + 1) * FrameSamples;
    u_lanes.lanes_jump(n - PreStrobe);
    for (int l = 0; l < NumElem; l++) u_lanes.lane_stop[l] = n + SamplesPerStep * steps - 1;
    up_halt = 1'b0;
  endtask

  // The first output after the enable is beat 0 or sample 0 of step 0 of the
  // new acquisition
  task automatic blip_first(input string what);
    longint t0 = cycle;
    gdb_ctag_t tag;
    while (!blip_first_seen && cycle - t0 < 8 * StepCycles) @(posedge clk);
    blip_watch = 1'b0;
    tag = blip_first_tag;
    if (!blip_first_seen) begin
      fail($sformatf("%s: no output after the enable", what));
    end else if (is_tail && (blip_first_tag[15:0] != {8'(blip_frame), 8'd0} || blip_first_index != 0)) begin
      fail($sformatf(
           "%s: first feeder sample after the enable is sample %0d of frame %0d step %0d at cycle %0d, expected sample 0 of frame %0d step 0",
           what, blip_first_index, blip_first_tag[15:8], blip_first_tag[7:0], blip_first_cycle,
           8'(blip_frame)));
    end else if (!is_tail && (tag.frame != CascFrameW'(blip_frame) || tag.step != '0 ||
                              tag.beat != '0)) begin
      fail($sformatf(
           "%s: first cascade beat after the enable is beat %0d of frame %0d step %0d at cycle %0d, expected beat 0 of frame %0d step 0",
           what, tag.beat, tag.frame, tag.step, blip_first_cycle, blip_frame));
    end
  endtask

  // One short disable in an acquisition of its own: ENABLED low for len
  // cycles, or the shortest pulse the port gives, at the point (kind, at),
  // then a new acquisition of steps steps, run to its end
  task automatic blip_case(input int len, input int kind, input int at, input bit hold,
                           input int steps);
    longint t0;
    longint target;
    longint errors0 = tb_errors();
    int gap = blip_gap(len);
    int expect_low = blip_achieved(len);
    int low;
    string where, shown, what;
    blip_count++;
    if (kind == BlipAtFeed) where = $sformatf("feeder sample %0d of step 1", at);
    else if (at < 0) where = $sformatf("N-%0d of step %0d", -at, blip_step);
    else where = $sformatf("N+%0d of step %0d", at, blip_step);
    what = $sformatf("blip %0d (%0d cycles at %s", blip_count, len, where);
    what = hold ? {what, ", output held)"} : {what, ")"};

    // acquisition to cut, and the point
    reg_wr(RegCtrl, CtrlCntClear);
    enable_and_run(BlipSteps, blip_frame);
    blip_feed_base = tb_feed_samples();
    t0 = cycle;
    if (kind == BlipAtFeed) begin
      while (tb_feed_samples() < blip_feed_base + FeedHop + at && cycle - t0 < 10 * StepCycles) begin
        @(posedge clk);
      end
      target = cycle + BlipLead;
    end else begin
      while (tb_steps_done() <= blip_step && cycle - t0 < 10 * StepCycles) @(posedge clk);
      target = step_last_cycle[blip_step] + longint'(LatStepOut) + longint'(position * hop) + at;
    end
    if (target - BlipHoldLead <= cycle) begin
      fail($sformatf("%s: aimed at cycle %0d, already at %0d", what, target, cycle));
      target = cycle + BlipLead;
    end
    if (tb_steps_done() == 0) fail($sformatf("%s: the acquisition has not started", what));

    // pulse
    while (cycle < target - BlipHoldLead) @(negedge clk);
    if (hold) blip_hold(1'b1);
    while (cycle < target - blip_fall_lat) @(negedge clk);
    if (is_tail) begin
      tail_arm();
      up_halt = 1'b1;
    end else begin
      review_cut_arm();
    end
    blip_unit_arm();
    blip_pulse(gap < 0 ? 0 : gap);
    low = int'(blip_rise_cycle - blip_fall_cycle);
    if (blip_fall_cycle != target || low != expect_low) begin
      fail($sformatf("%s: ENABLED low %0d cycles from cycle %0d, aimed at %0d cycles from %0d",
                     what, low, blip_fall_cycle, expect_low, target));
    end
    if (is_tail ? tail_state == FeedIdle : review_cut_state == CutIdle) begin
      fail($sformatf("%s: the output watch saw no disable", what));
    end

    // the output held across the enable leaves first
    if (hold) begin
      if (is_tail ? tail_state != FeedHeld : review_cut_state != CutHeld) begin
        fail($sformatf("%s: no output held when ENABLED rose", what));
      end
      repeat (BlipHoldAfter) @(posedge clk);
      @(negedge clk);
      blip_hold(1'b0);
    end
    t0 = cycle;
    while ((is_tail ? tail_state != FeedDone : review_cut_state != CutDone) && cycle - t0 < 100) begin
      @(posedge clk);
    end
    if (is_tail) begin
      if (tail_state != FeedDone) fail($sformatf("%s: the held feeder sample was not taken", what));
      if (tail_held) begin
        shown = $sformatf("feeder sample %0d of frame %0d step %0d shown, taken at %0d",
                          blip_fall_index, tail_payload[16:9], tail_payload[8:1], tail_taken_cycle);
      end else begin
        shown = "no feeder sample shown";
      end
      shown = {shown, $sformatf(", last upstream beat %0d taken at %0d", blip_up_tag.beat,
                                blip_up_cycle)};
    end else begin
      if (review_cut_state != CutDone) fail($sformatf("%s: the held cascade beat was not taken", what));
      if (review_cut_held) begin
        shown = $sformatf("cascade beat %0d of frame %0d step %0d shown, taken at %0d",
                          review_cut_tag.beat, review_cut_tag.frame, review_cut_tag.step,
                          review_cut_taken_cycle);
      end else begin
        shown = "no cascade beat shown";
      end
    end
    $display("[%0d] %s: ENABLED low %0d cycles from %0d, %s", cycle, what, low, blip_fall_cycle,
             shown);

    // new acquisition, every output of it against the model
    blip_restart(steps);
    blip_first(what);
    finish_run(steps);
    blip_unit_check(what);
    tb_pending_flush();
    check_counters();
    blip_frame++;
    $display("%s: %0d errors", what, tb_errors() - errors0);
  endtask

  // Every point with every pulse length the port gives, then the shortest
  // and the longest pulse with the output held at two points, the last case
  // followed by BlipLastSteps steps
  task automatic blip_sweep(input int points, input int kind, input int hold_at[2]);
    for (int k = 1; k < BlipLens; k++) begin
      if (blip_achieved(BlipLen[k]) == blip_achieved(BlipLen[k-1])) begin
        $display("pulse of %0d cycles run as %0d, the shortest the control port gives", BlipLen[k-1],
                 blip_achieved(BlipLen[k-1]));
      end
    end
    for (int p = 0; p < points; p++) begin
      for (int k = 0; k < BlipLens; k++) begin
        if (k + 1 < BlipLens && blip_achieved(BlipLen[k]) == blip_achieved(BlipLen[k+1])) continue;
        if (is_tail) blip_case(BlipLen[k], TailKind[p], TailAt[p], 1'b0, BlipNextSteps);
        else blip_case(BlipLen[k], BlipAtBeat, HeadAt[p], 1'b0, BlipNextSteps);
      end
    end
    for (int h = 0; h < 2; h++) begin
      blip_case(blip_achieved(BlipLen[0]), kind, hold_at[h], 1'b1, BlipNextSteps);
      blip_case(BlipLen[BlipLens-1], kind, hold_at[h], 1'b1, h == 1 ? BlipLastSteps : BlipNextSteps);
    end
    $display("%0d short disables, shortest pulse %0d cycles", blip_count, blip_low[0]);
  endtask

  // Tail of two at full traffic, feeder TREADY four cycles in five. The
  // upstream stops with the first write of each pulse, so its beat shown in
  // the last enabled cycle is taken and none is shown in the first disabled
  // one.
  task automatic test_tail_blip();
    position = 1;
    chain_length = 2;
    hop = 40;
    is_tail = 1'b1;
    feed_ready_mode = 2;
    feed_rule_on = 1'b1;
    tail_casc_out_watch = 1'b1;
    blip_step = 5;
    watchdog = 3_000_000;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    standard_setup(NumSlots);
    blip_calibrate();
    blip_sweep(TailPoints, BlipAtFeed, '{3, 700});
    $display("feeder: %0d stream rule breaks, casc_in_tready high while disabled %0d cycles",
             feed_rule_breaks, tail_ready_breaks);
  endtask

  // Head of two at full traffic, cascade TREADY high but for the held beats
  task automatic test_head_blip();
    position = 0;
    chain_length = 2;
    hop = 40;
    is_tail = 1'b0;
    blip_step = 3;
    watchdog = 3_000_000;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    standard_setup(NumSlots);
    blip_calibrate();
    blip_sweep(HeadPoints, BlipAtBeat, '{3, 576});
    $display("%0d beats passed to gdb_mon in all", review_mon_seen);
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task automatic run_tail_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "tail-disable": `GDB_TB_TEST(test_tail_disable())
      "tail-blip":    `GDB_TB_TEST(test_tail_blip())
      "head-blip":    `GDB_TB_TEST(test_head_blip())
      default:        found = 1'b0;
    endcase
  endtask
