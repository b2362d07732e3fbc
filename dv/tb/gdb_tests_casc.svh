// -----------------------------------------------------------------------------
// gdb_tests_casc.svh : cascade tag breaks and role changes
// -----------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Upstream beat tagged with the next step
  // ---------------------------------------------------------------------------
  // Upstream lag of every step, half the skew room: 32 beats, 8 reduced
  localparam int TagLag = (NumBeats > 288) ? 32 : 8;
  localparam int TagErrCounter = 27;
  localparam int TagCases = 3;
  localparam int TagStep[TagCases] = '{6, 12, 18};
  localparam int TagSteps = 22;

  // Degraded beats per output step of frame 0
  int tag_degraded[int];
  int tag_beats[int];

  always @(posedge clk) begin
    if (rst_n && casc_out_tvalid && casc_out_tready) begin
      gdb_ctag_t tag;
      int key;
      tag = casc_out_tuser;
      key = int'(tag.step);
      if (tag.frame == '0) begin
        if (!tag_beats.exists(key)) begin
          tag_beats[key] = 0;
          tag_degraded[key] = 0;
        end
        tag_beats[key]++;
        if (tag.degraded) tag_degraded[key]++;
      end
    end
  end

  function automatic void expect_degraded(input int step, input int count);
    int seen = tag_beats.exists(step) ? tag_beats[step] : 0;
    if (seen != NumBeats) begin
      fail($sformatf("output step %0d incomplete: %0d beats", step, seen));
    end else if (tag_degraded[step] != count) begin
      fail($sformatf(
           "output step %0d: %0d degraded beats, %0d expected", step, tag_degraded[step], count));
    end
  endfunction

  // Position 1 of 3. In each case one upstream beat of step s carries step
  // s + 1 with the right frame. The rest of step s goes alone and degraded,
  // and step s + 1 pairs whole.
  task automatic test_casc_tagstep(input int beat0, input int beat1, input int beat2);
    int bad_beat[TagCases] = '{beat0, beat1, beat2};
    position = 1;
    chain_length = 3;
    hop = StepCycles / 32;
    is_tail = 1'b0;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    standard_setup(NumSlots / 6);
    for (int m = 0; m < TagSteps; m++) up_lead[m] = -TagLag;
    tag_beats.delete();
    tag_degraded.delete();
    enable_and_run(TagSteps, 0);
    for (int c = 0; c < TagCases; c++) begin
      int s = TagStep[c];
      tb_up_fault(s, bad_beat[c], FaultTag, ((s ^ (s + 1)) & 'hFF) << 16);
    end

    for (int c = 0; c < TagCases; c++) begin
      int unsigned value;
      longint model_value;
      int s = TagStep[c];
      while (tb_casc_steps() < s + 2 && tb_steps_done() < s + 5) @(posedge clk);
      reg_rd(RegCounter + 4 * TagErrCounter, value);
      model_value = tb_model_counter(TagErrCounter);
      $display("[%0d] step %0d beat %0d tagged %0d: counter 27 chip %0d model %0d", cycle, s,
               bad_beat[c], s + 1, value, model_value);
      if (longint'(value) != model_value || value != c + 1) begin
        fail($sformatf(
             "counter 27 after step %0d reads %0d, model %0d, %0d expected",
             s,
             value,
             model_value,
             c + 1
             ));
      end
      expect_degraded(s, NumBeats - bad_beat[c]);
      expect_degraded(s + 1, 0);
    end
    finish_run(TagSteps);
    for (int m = 0; m < TagSteps; m++) begin
      bit named = 1'b0;
      foreach (TagStep[c]) if (TagStep[c] == m || TagStep[c] + 1 == m) named = 1'b1;
      if (!named) expect_degraded(m, 0);
    end
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Role change with a beat or sample held
  // ---------------------------------------------------------------------------
  localparam int RoleHoldCycles = 300;
  localparam int RoleQuietCycles = 4 * StepCycles;

  // The port that is not driving must stay quiet from the disable on
  bit role_watch = 1'b0;
  bit role_feed_quiet = 1'b0;
  int role_breaks = 0;

  always @(posedge clk) begin
    if (role_watch && rst_n && (role_feed_quiet ? feed_tvalid : casc_out_tvalid)) begin
      string port;
      port = role_feed_quiet ? "feeder" : "cascade output";
      if (role_breaks == 0) fail({port, " TVALID raised after the role change"});
      role_breaks++;
    end
  end

  // Runs the chain command of position pos of len
  task automatic role_chain(input int pos, input int len);
    position = pos;
    chain_length = len;
    hop = (len > 1) ? 40 : 0;
    setup_chain();
    $display("[%0d] chain position %0d of %0d", cycle, pos, len);
  endtask

  // Head of two, a beat held on the cascade output across a disable and a
  // chain to the tail of one
  task automatic test_role_casc();
    position = 0;
    chain_length = 2;
    hop = 40;
    is_tail = 1'b0;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    standard_setup(NumSlots / 6);

    review_run_to(0, 6, NumBeats / 2, 1'b1);
    review_cut_arm();
    role_breaks = 0;
    role_feed_quiet = 1'b1;
    role_watch = 1'b1;
    repeat (13) @(posedge clk);
    reg_wr(RegCtrl, 0);
    dp_enabled = 1'b0;
    tb_model_disable();
    wait_status(StatusEnabled, 1'b0, 10_000);
    u_lanes.lanes_halt();
    if (review_cut_state != CutHeld) fail("no cascade beat held while TREADY was low");

    role_chain(0, 1);
    repeat (RoleHoldCycles) @(posedge clk);
    if (review_cut_state != CutHeld) fail("the held cascade beat left before TREADY rose");
    @(negedge clk);
    review_hold = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 100 && review_cut_state != CutDone; wait_cycles++) begin
      @(posedge clk);
    end
    if (review_cut_state != CutDone) fail("the held cascade beat was not taken");
    $display("[%0d] disable at %0d: beat %0d of step %0d held, taken at %0d", cycle,
             review_cut_disable_cycle, review_cut_tag.beat, review_cut_tag.step,
             review_cut_taken_cycle);
    repeat (RoleQuietCycles) @(posedge clk);
    review_cut_watch = 1'b0;
    role_watch = 1'b0;
    if (review_cut_extra != 0) fail($sformatf("%0d beats after the held one", review_cut_extra));
    check_counters();
  endtask

  // Tail of one, a sample held on the feeder port across a disable and a
  // chain to the head of two
  task automatic test_role_feed();
    longint t0;
    position = 0;
    chain_length = 1;
    hop = 0;
    is_tail = 1'b1;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    standard_setup(NumSlots / 6);

    enable_and_run(64, 0);
    t0 = cycle;
    while (tb_feed_samples() < 3 * FeedHop + FeedHop / 2 && cycle - t0 < 200_000) @(posedge clk);
    if (tb_feed_samples() < 3 * FeedHop + FeedHop / 2) fail("feeder step 3 never reached");
    tail_arm();
    role_breaks = 0;
    role_feed_quiet = 1'b0;
    role_watch = 1'b1;
    force feed_tready = 1'b0;
    t0 = cycle;
    while (!feed_tvalid && cycle - t0 < StepCycles) @(posedge clk);
    reg_wr(RegCtrl, 0);
    dp_enabled = 1'b0;
    tb_model_disable();
    wait_status(StatusEnabled, 1'b0, 10_000);
    u_lanes.lanes_halt();
    if (tail_state != FeedHeld) fail("no feeder sample held while TREADY was low");

    role_chain(0, 2);
    repeat (RoleHoldCycles) @(posedge clk);
    if (tail_state != FeedHeld) fail("the held feeder sample left before TREADY rose");
    @(negedge clk);
    release feed_tready;
    for (int wait_cycles = 0; wait_cycles < 100 && tail_state != FeedDone; wait_cycles++) begin
      @(posedge clk);
    end
    if (tail_state != FeedDone) fail("the held feeder sample was not taken");
    $display("[%0d] disable at %0d: feeder sample %h held, taken at %0d", cycle,
             tail_disable_cycle, tail_payload[FeedTuserW:1], tail_taken_cycle);
    repeat (RoleQuietCycles) @(posedge clk);
    tail_watch = 1'b0;
    role_watch = 1'b0;
    if (tail_first_seen) fail($sformatf("feeder sample %h after the held one", tail_first_tag));
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task automatic run_casc_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "casc-tagstep":       `GDB_TB_TEST(test_casc_tagstep(16, NumBeats / 2, NumBeats - 1))
      "casc-tagstep-first": `GDB_TB_TEST(test_casc_tagstep(1, 2, 3))
      "role-casc":          `GDB_TB_TEST(test_role_casc())
      "role-feed":          `GDB_TB_TEST(test_role_feed())
      default:              found = 1'b0;
    endcase
  endtask
