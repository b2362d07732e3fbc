// -----------------------------------------------------------------------------
// gdb_tests_cal.svh : fine delay and calibration adoption tests
// -----------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Registers and codes
  // ---------------------------------------------------------------------------
  localparam int unsigned RegFrameCount = 'h028;
  localparam int unsigned RegCalElemDelay = 'h0C0;
  localparam int unsigned StatusAcquired = 5;
  localparam int unsigned StatusPresetPending = 6;

  localparam int unsigned CalPending = 8;
  localparam int unsigned CalActiveSet = 9;
  localparam int unsigned CalInFlight = 10;
  localparam int unsigned CalStatusMask = 32'h3FF;

  localparam int unsigned IrqCalDone = 11;
  localparam int unsigned IrqCalError = 12;
  localparam int unsigned IrqCalBoth = (1 << IrqCalDone) | (1 << IrqCalError);

  localparam int CalSatCounter = 46;
  localparam int CalMaps = 192;
  localparam int CalRunSteps = 12;
  localparam int CalWarmSteps = 24;
  localparam real CalPhaseLimit = 0.5;
  localparam real CalGainLimit = 0.05;

  // Settling after an adoption, in steps from the adoption frame start
  localparam int SettleSteps = 64;
  localparam int SettleBefore = 8;
  localparam int SettleCascLimit = 24;
  localparam int SettleFeedLimit = 48;
  localparam int SettleCascade = 0;
  localparam int SettleFeeder = 1;

  // ---------------------------------------------------------------------------
  // Calibration set seen at the cascade output
  // ---------------------------------------------------------------------------
  // Set bit of beat 0 of every step, and the steps whose beats disagree
  int cal_of_step[int];
  int cal_mixed_steps = 0;

  always @(posedge clk) begin
    if (rst_n && casc_out_tvalid && casc_out_tready) begin
      gdb_ctag_t tag;
      int key;
      tag = casc_out_tuser;
      key = int'(tag.frame) * 256 + int'(tag.step);
      if (tag.beat == '0) cal_of_step[key] = int'(tag.cal);
      else if (cal_of_step.exists(key) && cal_of_step[key] != int'(tag.cal)) cal_mixed_steps++;
    end
  end

  // Every seen step of frame f carried set, and step 0 of frame f + 1 carries
  // set_next unless set_next is negative
  task automatic expect_cal_sets(input int unsigned f, input int set, input int set_next);
    int seen = 0;
    int bad = 0;
    int next_key = int'((f + 1) & 'hFFFF) * 256;
    for (int s = 0; s < StepsPerFrame; s++) begin
      int key = int'(f & 'hFFFF) * 256 + s;
      if (!cal_of_step.exists(key)) continue;
      seen++;
      if (cal_of_step[key] != set) bad++;
    end
    $display("cal sets: %0d steps of frame %0d seen, %0d of them on a set other than %0d", seen,
             f, bad, set);
    if (seen == 0) fail($sformatf("no cascade step of frame %0d seen", f));
    if (bad != 0) fail($sformatf("%0d steps of frame %0d carry a set other than %0d", bad, f, set));
    if (set_next < 0) return;
    if (!cal_of_step.exists(next_key)) begin
      fail($sformatf("step 0 of frame %0d not seen", f + 1));
    end else begin
      $display("cal sets: step 0 of frame %0d on set %0d", f + 1, cal_of_step[next_key]);
      if (cal_of_step[next_key] != set_next) begin
        fail($sformatf("step 0 of frame %0d carries set %0d, expected %0d", f + 1,
                       cal_of_step[next_key], set_next));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Expected CAL_STATUS and interrupts
  // ---------------------------------------------------------------------------
  // CAL_STATUS [9:0] against the rule of the interface document and, unless
  // the chip's in-flight window decided the last write, against the model
  task automatic cal_expect(input int code, input bit adopt_pending, input bit set,
                            input string what, input bit with_model = 1'b1);
    int unsigned data;
    int unsigned expected = (32'(set) << CalActiveSet) | (32'(adopt_pending) << CalPending) |
        32'(code);
    reg_rd(RegCalStatus, data);
    $display("[%0d] %s: CAL_STATUS %03h", cycle, what, data & CalStatusMask);
    if ((data & CalStatusMask) != expected) begin
      fail($sformatf("%s: CAL_STATUS %03h, expected %03h", what, data & CalStatusMask, expected));
    end
    if (with_model && (tb_model_cal_status() & CalStatusMask) != expected) begin
      fail($sformatf("%s: model CAL_STATUS %03h, expected %03h", what,
                     tb_model_cal_status() & CalStatusMask, expected));
    end
  endtask

  // CAL_DONE and CAL_ERROR as expected, then both cleared
  task automatic cal_irq_expect(input bit done, input bit error, input string what,
                                input bit with_model = 1'b1);
    int unsigned data;
    int unsigned expected = (32'(done) << IrqCalDone) | (32'(error) << IrqCalError);
    reg_rd(RegIrqStatus, data);
    if ((data & IrqCalBoth) != expected) begin
      fail($sformatf("%s: IRQ_STATUS %04h, CAL_DONE %0d and CAL_ERROR %0d expected", what, data,
                     done, error));
    end
    if (with_model && (tb_model_irq() & IrqCalBoth) != expected) begin
      fail($sformatf("%s: model IRQ_STATUS %04h, CAL_DONE %0d and CAL_ERROR %0d expected", what,
                     tb_model_irq(), done, error));
    end
    if ((expected != 0) != irq) fail($sformatf("%s: irq_o %0d", what, irq));
    reg_wr(RegIrqStatus, IrqCalBoth);
  endtask

  // CAL_ADOPT during a running acquisition, judged by the model against the
  // chip's frame count read just before
  task automatic cal_adopt_running(input bit next, input int unsigned frame = 0);
    int unsigned count;
    if (!next) reg_wr(RegCalFrame, frame);
    reg_rd(RegFrameCount, count);
    srv(SrvWrite, RegCalAdopt, 32'(next));
    tb_model_reg_at(RegCalAdopt, 32'(next), 1, int'(count));
  endtask

  // Standby set of every lane, read back
  task automatic cal_standby(input int salt, input bit fine_only = 1'b0);
    for (int e = 0; e < NumElem; e++) begin
      int unsigned gain_i = 32'(16384 - 97 * ((e + salt) % 7));
      int unsigned gain_q = 32'(211 * ((e * 3 + salt) % 5) - 400);
      int unsigned gain = {gain_q[15:0], gain_i[15:0]};
      int unsigned delay = 32'((e + salt) % 5);
      int unsigned fine = 32'((e * 41 + salt * 67) % 512);
      if (!fine_only) begin
        reg_wr(RegElemGain + 4 * e, gain);
        reg_wr(RegCalElemDelay + 4 * e, delay);
        reg_expect(RegElemGain + 4 * e, 32'hFFFF_FFFF, gain, "standby gain");
        reg_expect(RegCalElemDelay + 4 * e, 32'hFFFF_FFFF, delay, "standby delay");
      end
      reg_wr(RegElemFdelay + 4 * e, fine);
      reg_expect(RegElemFdelay + 4 * e, 32'hFFFF_FFFF, fine, "standby fine delay");
    end
  endtask

  // Reset, then a write in the first cycle after the release, read back
  task automatic cal_reset_write(input int unsigned addr, input int unsigned data,
                                 input int unsigned readback);
    repeat (3) @(posedge clk);
    u_lanes.lanes_halt();
    rst_n <= 1'b0;
    dp_enabled = 1'b0;
    repeat (20) @(posedge clk);
    tb_model_reset();
    rst_n <= 1'b1;
    srv(SrvRawWrite, addr, data);
    if (srv_resp != 2'b00) begin
      fail($sformatf("write of %h in the first cycle after reset refused", addr));
    end
    tb_model_reg(int'(addr), int'(data));
    reg_expect(addr, 32'hFFFF_FFFF, readback, "register written at reset release");
    $display("[%0d] %h written at reset release reads %h", cycle, addr, readback);
  endtask

  // IN_FLIGHT of an adoption at the frame start of step m spans the first
  // sample of the new set at gdb_fdly, which needs sample 127 of step m and
  // precedes beat 0 of step m at the cascade output. set_at is the last poll
  // that read it set, clear_at the first that read it clear.
  task automatic in_flight_bounds(input longint m, input longint set_at, input longint clear_at,
                                  input string what);
    longint input_end = step_last_cycle[6'(m%64)];
    longint output_start = tb_casc_first_cycle(m);
    $display("%s: IN_FLIGHT set %0d and clear %0d cycles after sample 127 of step %0d, beat 0 %0d",
             what, set_at - input_end, clear_at - input_end, m, output_start - input_end);
    if (set_at <= input_end) begin
      fail($sformatf("%s: IN_FLIGHT clear by cycle %0d, before sample 127 of step %0d at %0d", what,
                     set_at, m, input_end));
    end
    if (clear_at == 0 || clear_at >= output_start) begin
      fail($sformatf("%s: IN_FLIGHT still set at %0d, beat 0 of step %0d left at %0d", what,
                     clear_at, m, output_start));
    end
  endtask

  // Polls CAL_STATUS from before a pending adoption until IN_FLIGHT clears
  task automatic in_flight_poll(output longint set_at, output longint clear_at);
    int unsigned data;
    longint t0 = cycle;
    set_at   = 0;
    clear_at = 0;
    while (cycle - t0 < 4 * StepCycles) begin
      srv_read(RegCalStatus, data);
      if (!data[CalPending] && data[CalInFlight]) set_at = cycle;
      if (!data[CalPending] && !data[CalInFlight]) begin
        clear_at = cycle;
        break;
      end
    end
    if (set_at == 0) fail("IN_FLIGHT never seen after the adoption");
  endtask

  // ---------------------------------------------------------------------------
  // cal-rules: outcomes of CAL_ADOPT on one tile
  // ---------------------------------------------------------------------------
  task automatic test_cal_rules();
    int unsigned data;
    int unsigned frame;
    longint t0, adopted_at, set_at, clear_at;
    bit caught;
    position = 0;
    chain_length = 2;
    is_tail = 1'b0;
    u_lanes.jitter_max = 0;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    cal_reset_write(RegElemFdelay + 4 * 5, 32'hDEAD_BF5B, 32'h15B);
    chip_ready();
    setup_chain();
    setup_pfb();
    setup_weights(0, 0, 0);
    setup_maps(0, CalMaps);
    reg_wr(RegIrqEnable, IrqCalBoth);
    cal_expect(0, 0, 0, "after reset");

    // Disabled: adopted at once, NEXT or not
    cal_standby(1);
    reg_wr(RegCalFrame, 123);
    cal_adopt(1'b0);
    cal_expect(StOk, 0, 1, "adopted while disabled");
    cal_irq_expect(1, 0, "adopted while disabled");

    // Standby writes without an adoption change nothing
    cal_standby(2);
    enable_and_run(CalRunSteps, 0);
    finish_run(CalRunSteps);
    expect_cal_sets(0, 1, -1);
    cal_expect(StOk, 0, 1, "standby written, not adopted");

    // NEXT before the acquisition starts, then busy while pending
    frame = tb_model_next_frame();
    commit_enable(StepsPerFrame + 16, frame, 1'b0, 1'b1);
    cal_adopt(1'b1);
    cal_expect(StPending, 1, 1, "NEXT while enabled");
    cal_adopt(1'b1);
    cal_expect(StCalBusy, 1, 1, "CAL_ADOPT while pending");
    cal_irq_expect(0, 1, "CAL_BUSY while pending");

    // Adopted at the acquisition's frame start, busy while in flight. The
    // model holds no in-flight window between steps, so this write is
    // judged here and not given to it.
    commit_lanes(StepsPerFrame + 16, frame);
    t0 = cycle;
    caught = 1'b0;
    adopted_at = 0;
    set_at = 0;
    clear_at = 0;
    while (cycle - t0 < 4 * StepCycles) begin
      srv_read(RegCalStatus, data);
      if (!data[CalPending] && adopted_at == 0) adopted_at = cycle;
      if (!data[CalPending] && data[CalInFlight] && !caught) begin
        srv(SrvWrite, RegCalAdopt, 1);
        caught = 1'b1;
        srv_read(RegCalStatus, data);
        if (data[7:0] != StCalBusy || data[CalPending] || data[CalActiveSet]) begin
          fail($sformatf("CAL_ADOPT in flight: CAL_STATUS %03h, 013 expected", data & 'h7FF));
        end
      end
      if (caught && data[CalInFlight]) set_at = cycle;
      if (caught && !data[CalInFlight]) begin
        clear_at = cycle;
        break;
      end
    end
    if (!caught) fail("IN_FLIGHT never seen after the adoption at the acquisition start");
    if (clear_at == 0) fail("IN_FLIGHT still set four steps after the acquisition start");
    $display("adoption seen %0d cycles after the lanes started, IN_FLIGHT clear %0d cycles after",
             adopted_at - t0, clear_at - adopted_at);
    cal_irq_expect(1, 1, "in flight", 1'b0);

    // IN_FLIGHT against the port cycles of step 0
    while (tb_steps_done() < 20) @(posedge clk);
    in_flight_bounds(0, set_at, clear_at, "adoption at the acquisition start");

    // A named frame already started is late, the next frame is pending
    reg_rd(RegFrameCount, frame);
    cal_adopt_running(1'b0, frame);
    cal_expect(StLate, 0, 0, "named frame in progress");
    cal_irq_expect(0, 1, "LATE");
    cal_adopt_running(1'b0, frame - 3);
    cal_expect(StLate, 0, 0, "named frame past");
    cal_irq_expect(0, 1, "LATE");
    cal_standby(3, 1'b1);
    cal_adopt_running(1'b0, frame + 1);
    cal_expect(StPending, 1, 0, "named next frame");
    cal_adopt_running(1'b1);
    cal_expect(StCalBusy, 1, 0, "NEXT while a named frame is pending");
    cal_irq_expect(0, 1, "CAL_BUSY");

    // Adopted at step 0 of the named frame, in flight while gdb_fdly still
    // sends the last steps of the old set
    while (tb_steps_done() < StepsPerFrame - 1) @(posedge clk);
    in_flight_poll(set_at, clear_at);
    while (tb_steps_done() < StepsPerFrame + 8) @(posedge clk);
    in_flight_bounds(StepsPerFrame, set_at, clear_at, "adoption at the named frame");
    cal_expect(StOk, 0, 1, "named frame started");
    cal_irq_expect(1, 0, "named frame started");

    // Pending, then cancelled by the disable
    cal_adopt_running(1'b0, frame + 5);
    cal_expect(StPending, 1, 1, "pending before the disable");
    finish_run(StepsPerFrame + 16);
    expect_cal_sets(frame, 0, 1);
    cal_expect(StCancelled, 0, 1, "disabled while pending");
    cal_irq_expect(0, 1, "disabled while pending");

    // Pending, then cancelled by the frame start that takes the preset
    frame = 32'h500;
    commit_enable(CalRunSteps, frame, 1'b1, 1'b1);
    cal_adopt(1'b1);
    cal_expect(StPending, 1, 1, "NEXT before a preset");
    commit_lanes(CalRunSteps, frame);
    while (tb_steps_done() < 4) @(posedge clk);
    reg_expect(RegFrameCount, 32'hFFFF_FFFF, frame, "FRAME_COUNT after the preset");
    cal_expect(StCancelled, 0, 1, "preset while pending");
    cal_irq_expect(0, 1, "preset while pending");
    finish_run(CalRunSteps);
    expect_cal_sets(frame, 1, -1);
    if (cal_mixed_steps != 0) fail($sformatf("%0d steps mix both sets", cal_mixed_steps));
    check_counters();

    // Enabled and not acquired, the frame shown by FRAME_COUNT is pending and
    // then late at the acquisition's first frame start, which is the next one
    frame = tb_model_next_frame();
    commit_enable(CalRunSteps, frame, 1'b0, 1'b1);
    reg_expect(RegFrameCount, 32'hFFFF_FFFF, frame - 1, "FRAME_COUNT before the acquisition");
    reg_wr(RegCalFrame, frame - 1);
    cal_adopt(1'b0);
    cal_expect(StPending, 1, 1, "frame of FRAME_COUNT named before the acquisition");
    cal_irq_expect(0, 0, "frame of FRAME_COUNT named before the acquisition");
    commit_lanes(CalRunSteps, frame);
    while (tb_steps_done() < 4) @(posedge clk);
    cal_expect(StLate, 0, 1, "named frame past at the acquisition start");
    cal_irq_expect(0, 1, "named frame past at the acquisition start");
    finish_run(CalRunSteps);
    expect_cal_sets(frame, 1, -1);
    check_counters();

    // Pending, then removed by a reset
    frame = tb_model_next_frame();
    commit_enable(CalRunSteps, frame, 1'b0, 1'b1);
    cal_adopt(1'b1);
    cal_expect(StPending, 1, 1, "NEXT before a reset");
    cal_reset_write(RegCalFrame, 32'h0001_2345, 32'h0001_2345);
    cal_expect(0, 0, 0, "after the reset");
    chip_ready();
    setup_chain();
    setup_pfb();
    setup_weights(0, 0, 0);
    setup_maps(0, CalMaps);
    cal_irq_expect(0, 0, "after the reset");
    cal_of_step.delete();
    enable_and_run(CalRunSteps, 0);
    finish_run(CalRunSteps);
    expect_cal_sets(0, 0, -1);
    cal_expect(0, 0, 0, "after a run from reset");
    check_counters();

    // Fine delay saturations: unscaled analysis FFT outputs turned off the axes
    reg_wr(RegIrqEnable, IrqCalBoth);
    reg_wr(RegFftAScale, 0);
    cal_standby(4, 1'b1);
    cal_adopt();
    cal_expect(StOk, 0, 1, "adopted for the saturation run");
    cal_irq_expect(1, 0, "adopted for the saturation run");
    frame = tb_model_next_frame();
    enable_and_run(CalRunSteps, frame);
    finish_run(CalRunSteps);
    expect_cal_sets(frame, 1, -1);
    reg_rd(RegCounter + 4 * CalSatCounter, data);
    $display("fine delay saturations: chip %0d, model %0d", data,
             tb_model_counter(CalSatCounter));
    if (data == 0) fail("no fine delay saturation counted at full scale");
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // fdly-align: fine delays against fractional link delays
  // ---------------------------------------------------------------------------
  // Worst phase and amplitude of every element against element 0 over the
  // sub-channels of the scenario, each slot one element on one sub-channel
  task automatic align_measure(input string what, input int steps, output real worst_phase,
                               output real worst_gain);
    int subs = tb_scen_nslots() / NumElem;
    worst_phase = 0.0;
    worst_gain = 0.0;
    for (int j = 0; j < subs; j++) begin
      real sub_phase = 0.0;
      real sub_gain = 0.0;
      int ref_slot = j * NumElem;
      for (int e = 1; e < NumElem; e++) begin
        real phase = tb_cap_phase(ref_slot + e, ref_slot, CalWarmSteps, steps - 1);
        real gain = tb_cap_gain_db(ref_slot + e, ref_slot, CalWarmSteps, steps - 1);
        if (phase < 0) phase = -phase;
        if (gain < 0) gain = -gain;
        if (phase > sub_phase) sub_phase = phase;
        if (gain > sub_gain) sub_gain = gain;
      end
      $display("%s: sub-channel %3d, element 0 at %0.1f LSB, worst %0.3f deg and %0.4f dB", what,
               tb_scen_slot(ref_slot, 1), tb_cap_level(ref_slot, CalWarmSteps, steps - 1),
               sub_phase, sub_gain);
      if (sub_phase > worst_phase) worst_phase = sub_phase;
      if (sub_gain > worst_gain) worst_gain = sub_gain;
    end
    $display("%s: worst phase %0.3f deg, worst amplitude %0.4f dB against element 0", what,
             worst_phase, worst_gain);
  endtask

  task automatic test_fdly_align();
    int steps;
    real phase, gain;
    longint differ;
    position = 0;
    chain_length = 2;
    is_tail = 1'b0;
    tb_init(position, chain_length, seed, StimRandom, 0);
    steps = tb_scenario({cases_dir, "/fdly_align_scenario.txt"});
    if (steps <= CalWarmSteps) fail("fine delay scenario too short");
    chip_reset();
    chip_ready();
    setup_chain();
    setup_pfb();
    reg_wr(RegFftAScale, tb_scen_a_scale());
    reg_wr(RegFftSScale, tb_scen_s_scale());
    setup_weights(0, 0, 2, 1'b0);
    for (int i = 0; i < tb_scen_nslots(); i++) begin
      map_slot(0, tb_scen_slot(i, 0), tb_scen_slot(i, 1), tb_scen_slot(i, 2), tb_scen_slot(i, 3));
    end
    cmd_run();

    // Without fine delays the link delays show
    tb_cap_start(0, tb_scen_nslots());
    enable_and_run(steps, tb_model_next_frame());
    finish_run(steps);
    align_measure("without fine delays", steps, phase, gain);
    if (phase <= CalPhaseLimit) begin
      fail($sformatf("without fine delays the phases agree to %0.3f deg", phase));
    end
    tb_cap_keep();

    // Standby fine delays, not adopted, change no beamlet
    for (int e = 0; e < NumElem; e++) begin
      reg_wr(RegElemFdelay + 4 * e, tb_scen_fdelay(e) & 'h1FF);
      reg_expect(RegElemFdelay + 4 * e, 32'hFFFF_FFFF, tb_scen_fdelay(e) & 'h1FF,
                 "standby fine delay");
    end
    tb_cap_start(0, tb_scen_nslots());
    enable_and_run(steps, tb_model_next_frame());
    finish_run(steps);
    differ = tb_cap_diff(0, steps - 1);
    $display("standby fine delays not adopted: %0d of %0d beamlet samples differ", differ,
             steps * tb_scen_nslots());
    if (differ != 0) fail($sformatf("%0d beamlet samples changed without an adoption", differ));

    // Adopted while disabled, the elements line up
    cal_adopt();
    reg_expect(RegCalStatus, CalStatusMask, 32'h201, "CAL_STATUS after the adoption");
    tb_cap_start(0, tb_scen_nslots());
    enable_and_run(steps, tb_model_next_frame());
    finish_run(steps);
    align_measure("with fine delays", steps, phase, gain);
    if (phase > CalPhaseLimit) begin
      fail($sformatf("phase %0.3f deg from element 0, limit %0.1f", phase, CalPhaseLimit));
    end
    if (gain > CalGainLimit) begin
      fail($sformatf("amplitude %0.4f dB from element 0, limit %0.2f", gain, CalGainLimit));
    end
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // fdly-settle: settling of the outputs after an adoption while running
  // ---------------------------------------------------------------------------
  // Steps adopt_step - SettleBefore to last_step against the reference tile,
  // which ran on the new set from the acquisition start
  task automatic settle_measure(input int kind, input int adopt_step, input int last_step,
                                input int limit, input string what);
    int per_step = kind == SettleFeeder ? FeedHop : NumBeats;
    int settled = 0;
    string shape = "";
    for (int m = adopt_step - SettleBefore; m <= last_step; m++) begin
      if (tb_ref_seen(kind, m) != per_step) begin
        fail($sformatf("%s step %0d: %0d of %0d outputs seen", what, m, tb_ref_seen(kind, m),
                       per_step));
      end
    end

    // The old set must show before the adoption
    for (int m = adopt_step - SettleBefore; m < adopt_step; m++) begin
      if (tb_ref_bad(kind, m) == 0) begin
        fail($sformatf("%s step %0d before the adoption already equals the new set", what, m));
      end
    end

    for (int m = last_step; m >= adopt_step; m--) begin
      if (tb_ref_bad(kind, m) != 0) begin
        settled = m - adopt_step + 1;
        break;
      end
    end
    for (int m = adopt_step; m <= adopt_step + settled && m <= last_step; m++) begin
      shape = {shape, $sformatf(" %0d", tb_ref_bad(kind, m))};
    end
    $display("%s: outputs differing from the new set per step from the adoption:%s", what, shape);
    $display("%s: settled %0d steps after the adoption frame start, limit %0d", what, settled,
             limit);
    if (settled > limit) begin
      fail($sformatf("%s settled %0d steps after the adoption frame start, limit %0d", what,
                     settled, limit));
    end
    if (last_step - adopt_step + 1 - settled < SettleBefore) begin
      fail($sformatf("%s: only %0d settled steps before the end of the run", what,
                     last_step - adopt_step + 1 - settled));
    end
  endtask

  // Old set adopted while disabled, the new set adopted at the second frame.
  // With fine_only set the new set differs from the old in the fine delays
  // alone.
  task automatic settle_run(input bit tail, input bit fine_only = 1'b0);
    int unsigned frame;
    int steps = StepsPerFrame + SettleSteps;
    string what = tail ? "feeder" : "cascade";
    position = 0;
    chain_length = tail ? 1 : 2;
    is_tail = tail;
    out_steps_due = out_steps_seen();
    tb_init(position, chain_length, seed, StimRandom, 1500);
    standard_setup(NumSlots);
    cal_standby(1);
    cal_adopt();
    cal_expect(StOk, 0, 1, {what, ": old set adopted while disabled"});
    cal_standby(2, fine_only);
    tb_ref_start();

    frame = tb_model_next_frame();
    enable_and_run(steps, frame);
    while (tb_steps_done() < 20) @(posedge clk);
    cal_adopt_running(1'b0, frame + 1);
    cal_expect(StPending, 1, 1, {what, ": new set named for the second frame"});
    while (tb_steps_done() < StepsPerFrame + 8) @(posedge clk);
    cal_expect(StOk, 0, 0, {what, ": new set adopted"});
    finish_run(steps);
    if (!tail) expect_cal_sets(frame, 1, 0);
    settle_measure(tail ? SettleFeeder : SettleCascade, StepsPerFrame, steps - 1,
                   tail ? SettleFeedLimit : SettleCascLimit, what);
    check_counters();
  endtask

  task automatic test_fdly_settle();
    settle_run(1'b0);
    settle_run(1'b1);
  endtask

  // Gains and integer delays of both sets equal, fine delays changed
  task automatic test_fdly_settle_fine();
    watchdog = 4_000_000;
    settle_run(1'b0, 1'b1);
    settle_run(1'b1, 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // cal-disable: an adoption in flight ended by a disable
  // ---------------------------------------------------------------------------
  // Clears ENABLE as soon as a read shows the adoption taken and in flight.
  // Returns the cycle of that read (0 when it was not seen) and the cycle of
  // the write response.
  task automatic disable_in_flight(input string what, output longint seen_at,
                                   output longint off_at);
    int unsigned data;
    longint t0 = cycle;
    seen_at = 0;
    off_at  = 0;
    while (cycle - t0 < 2 * StepCycles) begin
      srv_read(RegCalStatus, data);
      if (data[CalPending]) continue;
      if (data[CalInFlight]) seen_at = cycle;
      break;
    end
    $display("[%0d] %s: CAL_STATUS %03h before the disable", cycle, what, data & 'h7FF);
    if (seen_at == 0) begin
      fail($sformatf("%s: IN_FLIGHT not seen before the disable, CAL_STATUS %03h", what,
                     data & 'h7FF));
    end

    // disable
    dp_enabled = 1'b0;
    drv_wr(RegCtrl, 0);
    off_at = cycle;
    tb_model_disable();
    u_lanes.lanes_halt();
  endtask

  // ENABLED clear, so IN_FLIGHT clear, and the adoption's outcome kept
  task automatic disabled_expect(input int code, input bit set, input string what);
    int unsigned data;
    srv_read(RegStatus, data);
    if (data[StatusEnabled]) fail($sformatf("%s: ENABLED still set", what));
    srv_read(RegCalStatus, data);
    $display("[%0d] %s: STATUS.ENABLED clear, CAL_STATUS %03h", cycle, what, data & 'h7FF);
    if (data[CalInFlight]) fail($sformatf("%s: IN_FLIGHT set with ENABLED clear", what));
    if ((tb_model_cal_status() & (1 << CalInFlight)) != 0) begin
      fail($sformatf("%s: model IN_FLIGHT set with ENABLED clear", what));
    end
    cal_expect(code, 0, set, what);
  endtask

  // No CAL_ADOPT outcome counts as a refused, late or cancelled command
  task automatic cal_commit_counters_zero(input string what);
    int unsigned data;
    int index[3] = '{int'(CntCmdRefused), int'(CntCmdLate), int'(CntCmdCancelled)};
    foreach (index[i]) begin
      reg_rd(RegCounter + 4 * index[i], data);
      if (data != 0) fail($sformatf("%s: counter %0d reads %0d", what, index[i], data));
    end
  endtask

  task automatic test_cal_disable();
    int unsigned frame, data, count;
    longint seen_at, off_at, lanes_at, input_end;
    watchdog = 3_000_000;
    position = 0;
    chain_length = 2;
    is_tail = 1'b0;
    u_lanes.jitter_max = 0;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    chip_reset();
    chip_ready();
    setup_chain();
    setup_pfb();
    setup_weights(0, 0, 0);
    setup_maps(0, CalMaps);
    reg_wr(RegIrqEnable, IrqCalBoth);

    // NEXT at the acquisition start, disabled before sample 127 of step 0
    cal_standby(1);
    frame = tb_model_next_frame();
    commit_enable(CalRunSteps, frame, 1'b0, 1'b1);
    cal_adopt(1'b1);
    cal_expect(StPending, 1, 0, "NEXT before the acquisition start");
    cal_irq_expect(0, 0, "NEXT before the acquisition start");
    commit_lanes(CalRunSteps, frame);
    lanes_at = cycle;
    disable_in_flight("acquisition start", seen_at, off_at);
    $display("acquisition start: IN_FLIGHT read %0d and CTRL written %0d cycles after lane start",
             seen_at - lanes_at, off_at - lanes_at);

    // The first sample of the new set needs sample 127 of step 0
    if (tb_steps_done() != 0) fail("acquisition start: step 0 complete before the disable");
    disabled_expect(StOk, 1, "disabled in flight at the acquisition start");
    cal_irq_expect(1, 0, "disabled in flight at the acquisition start");
    cal_commit_counters_zero("disabled in flight at the acquisition start");

    // The next CAL_ADOPT is taken at once
    cal_standby(2);
    reg_wr(RegCalFrame, frame + 7);
    cal_adopt(1'b0);
    disabled_expect(StOk, 0, "CAL_ADOPT after the disable");
    cal_irq_expect(1, 0, "CAL_ADOPT after the disable");

    // The cut acquisition numbered its frame at the strobe, before any step
    if (tb_model_next_frame() != int'(frame + 1)) begin
      fail($sformatf("model numbers the frame after the cut one %0d, expected %0d",
                     tb_model_next_frame(), frame + 1));
    end
    out_steps_due = out_steps_seen();
    frame = tb_model_next_frame();
    enable_and_run(CalRunSteps, frame);
    finish_run(CalRunSteps);
    expect_cal_sets(frame, 0, -1);
    cal_expect(StOk, 0, 0, "run after the acquisition start case");
    check_counters();

    // A named frame in a running acquisition, disabled after sample 127 of
    // its step 0, then CAL_ADOPT as the next access
    cal_standby(3, 1'b1);
    frame = tb_model_next_frame();
    enable_and_run(StepsPerFrame + CalRunSteps, frame);
    while (tb_steps_done() < 20) @(posedge clk);
    cal_adopt_running(1'b0, frame + 1);
    cal_expect(StPending, 1, 0, "named next frame");
    while (tb_steps_done() <= StepsPerFrame) @(posedge clk);
    disable_in_flight("named frame", seen_at, off_at);
    cal_adopt(1'b1);
    input_end = step_last_cycle[6'(StepsPerFrame%64)];
    $display("named frame: IN_FLIGHT read %0d and CTRL written %0d cycles after sample 127",
             seen_at - input_end, off_at - input_end);
    disabled_expect(StOk, 0, "CAL_ADOPT right after the disable in flight");
    cal_irq_expect(1, 0, "CAL_ADOPT right after the disable in flight");
    cal_commit_counters_zero("CAL_ADOPT right after the disable in flight");
    expect_cal_sets(frame, 0, -1);

    // Run on the set of that CAL_ADOPT
    out_steps_due = out_steps_seen();
    frame = frame + 2;
    enable_and_run(CalRunSteps, frame);
    finish_run(CalRunSteps);
    expect_cal_sets(frame, 0, -1);
    cal_expect(StOk, 0, 0, "run after the named frame case");
    if (cal_mixed_steps != 0) fail($sformatf("%0d steps mix both sets", cal_mixed_steps));
    check_counters();

    // FRAME_PRESET taken at the strobe, disabled before step 0 ends
    frame = 32'h0000_0700;
    commit_enable(CalRunSteps, frame, 1'b1, 1'b1);
    commit_lanes(CalRunSteps, frame);
    lanes_at = cycle;
    forever begin
      srv_read(RegStatus, data);
      if (data[StatusAcquired] || cycle - lanes_at > StepCycles) break;
    end
    srv_read(RegFrameCount, count);
    dp_enabled = 1'b0;
    drv_wr(RegCtrl, 0);
    off_at = cycle;
    tb_model_disable();
    u_lanes.lanes_halt();
    drv_wait_status(StatusEnabled, 1'b0, 10_000);
    $display("preset: ACQUIRED %0d, FRAME_COUNT %h, CTRL written %0d cycles after lane start",
             data[StatusAcquired], count, off_at - lanes_at);
    if (!data[StatusAcquired]) fail("preset: ACQUIRED not seen before the disable");
    if (tb_steps_done() != 0) fail("preset: step 0 complete before the disable");
    if (count != frame) fail($sformatf("preset: FRAME_COUNT %h, expected %h", count, frame));
    drv_expect(RegStatus, 1 << StatusPresetPending, 0, "PRESET_PENDING after the preset cut");
    if (tb_model_preset_pending() != 0) fail("preset: model still holds PRESET_ARM");
    if (tb_model_next_frame() != int'(frame + 1)) begin
      fail($sformatf("preset: model numbers the frame after the cut one %0d, expected %0d",
                     tb_model_next_frame(), frame + 1));
    end

    // The next acquisition runs on from the preset frame
    out_steps_due = out_steps_seen();
    frame = tb_model_next_frame();
    enable_and_run(CalRunSteps, frame);
    finish_run(CalRunSteps);
    expect_cal_sets(frame, 0, -1);
    cal_expect(StOk, 0, 0, "run after the preset case");
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task automatic run_cal_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "cal-rules":        `GDB_TB_TEST(test_cal_rules())
      "fdly-align":       `GDB_TB_TEST(test_fdly_align())
      "fdly-settle":      `GDB_TB_TEST(test_fdly_settle())
      "fdly-settle-fine": `GDB_TB_TEST(test_fdly_settle_fine())
      "cal-disable":      `GDB_TB_TEST(test_cal_disable())
      default:            found = 1'b0;
    endcase
  endtask
