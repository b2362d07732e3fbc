// -----------------------------------------------------------------------------
// gdb_tests_tail.svh : tail disabled in mid-step and enabled again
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
  // Dispatch
  // ---------------------------------------------------------------------------
  task automatic run_tail_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "tail-disable": `GDB_TB_TEST(test_tail_disable())
      default:        found = 1'b0;
    endcase
  endtask
