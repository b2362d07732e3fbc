// -----------------------------------------------------------------------------
// gdb_tb_chain.sv : chain of real tiles around frame-keyed commits
// -----------------------------------------------------------------------------

module gdb_tb_chain;
  import gdb_pkg::*;

  parameter int NumTiles = 3;

  `include "gdb_chain_dpi.svh"

  localparam int PreStrobe = 5;
  localparam longint FrameSamples = 32768;
  localparam int Amplitude = 1500;

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle count
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Test configuration
  // ---------------------------------------------------------------------------
  string       test_name = "chain";
  string       cases_dir = "dv/tests/cases";
  int          seed = 1;
  int          hop = 16;
  int          frames = 64;
  int          nmaps = 192;
  int unsigned preset = 32'h0001_FFFE;
  longint      total_steps;
  longint      split_steps;
  longint      watchdog;
  int          fails = 0;

  function automatic void fail(input string msg);
    fails++;
    tb_error();
    $display("ERROR: [%0d] %s", cycle, msg);
  endfunction

  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $display("FAIL: %s watchdog at cycle %0d", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------------
  // Element streams, the same sixteen lanes into every tile
  // ---------------------------------------------------------------------------
  logic [NumElem-1:0] elem_tvalid;
  logic [NumElem-1:0][ElemTdataW-1:0] elem_tdata;
  logic [NumElem-1:0] elem_tuser;
  logic [NumTiles-1:0][NumElem-1:0] elem_tready;
  logic [NumElem-1:0] elem_tready_all;

  always_comb begin
    elem_tready_all = '1;
    for (int t = 0; t < NumTiles; t++) elem_tready_all &= elem_tready[t];
  end

  gdb_tb_lanes #(
      .PreStrobe   (PreStrobe),
      .FrameSamples(FrameSamples)
  ) u_lanes (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycle_i (cycle),
      .tvalid_o(elem_tvalid),
      .tready_i(elem_tready_all),
      .tdata_o (elem_tdata),
      .tuser_o (elem_tuser)
  );

  // ---------------------------------------------------------------------------
  // Cascade links: link t feeds tile t, link 0 is idle
  // ---------------------------------------------------------------------------
  logic [NumTiles:0] link_tvalid;
  logic [NumTiles:0] link_tready;
  logic [NumTiles:0][CascTdataW-1:0] link_tdata;
  logic [NumTiles:0][CascTuserW-1:0] link_tuser;
  logic [NumTiles:0] link_tlast;
  logic [NumTiles-1:0] feed_tvalid;
  logic [NumTiles-1:0][FeedTdataW-1:0] feed_tdata;
  logic [NumTiles-1:0][FeedTuserW-1:0] feed_tuser;
  logic [NumTiles-1:0] feed_tlast;
  logic [NumTiles-1:0] irq;
  logic feed_tready;

  assign link_tvalid[0] = 1'b0;
  assign link_tdata[0] = '0;
  assign link_tuser[0] = '0;
  assign link_tlast[0] = 1'b0;
  assign link_tready[NumTiles] = 1'b1;

  always @(posedge clk) feed_tready <= rst_n;

  // ---------------------------------------------------------------------------
  // Progress shared by the tile scripts
  // ---------------------------------------------------------------------------
  localparam int PhaseSetup = 0;
  localparam int PhaseEnable = 1;
  localparam int PhaseRun = 2;
  localparam int PhaseFinish = 3;

  int phase = PhaseSetup;
  bit [NumTiles-1:0] setup_done;
  bit [NumTiles-1:0] enabled;
  bit [NumTiles-1:0] script_done;
  bit [NumTiles-1:0] finish_done;
  bit [NumTiles-1:0] late_posted;
  bit [NumTiles-1:0] cov_checked;
  int commits[NumTiles];
  longint started[NumTiles];
  longint step4_cycle[NumTiles];

  // Every tile takes each sample in the cycle it is offered
  always @(posedge clk) begin
    for (int l = 0; l < NumElem; l++) begin
      if (elem_tvalid[l] && rst_n) begin
        longint m;
        for (int t = 0; t < NumTiles; t++) begin
          if (!elem_tready[t][l]) fail($sformatf("tile %0d lane %0d not ready", t, l));
        end
        if (elem_tready_all[l]) begin
          m = ch_accept(l, elem_tdata[l], 32'(elem_tuser[l]));
          if (m >= 0 && m % 32 == 0) begin
            $display("[%0d] step %0d at the element ports, tail output at step %0d, %0d beats",
                     cycle, m, started[NumTiles-1], ch_beats(NumTiles - 1));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tiles
  // ---------------------------------------------------------------------------
  // link_hold stalls the link from the head to the mid, as a held TREADY
  bit link_hold = 1'b0;

  // calreset: the head is reset alone in the gap after this output step.
  // reset: the mid is reset alone while it shows ResetBeat of this step.
  localparam longint ResetStep = 16;
  localparam int ResetBeat = 600;

  // A tile reset alone cuts its input link. The testbench takes the upstream
  // beats and hides them from the tile until the upstream has ended a step
  // 255 after the tile is enabled again, because the steps that a long-held
  // TREADY drops on the upstream tile are not in the chain model.
  bit [NumTiles-1:0] cut_request;
  bit [NumTiles:0] cut_wait_q = '0;
  logic [NumTiles:0] link_cut;

  always @(posedge clk) begin
    for (int t = 1; t < NumTiles; t++) begin
      gdb_ctag_t tag;
      tag = link_tuser[t];
      if (cut_request[t]) cut_wait_q[t] <= 1'b1;
      else if (link_tvalid[t] && link_tlast[t] && tag.step == 8'd255) cut_wait_q[t] <= 1'b0;
    end
  end

  always_comb begin
    link_cut = cut_wait_q;
    for (int t = 1; t < NumTiles; t++) link_cut[t] = cut_wait_q[t] || cut_request[t];
    link_cut[0] = 1'b0;
    link_cut[NumTiles] = 1'b0;
  end

  for (genvar t = 0; t < NumTiles; t++) begin : g_tile
    gdb_tb_chain_tile #(
        .Index   (t),
        .NumTiles(NumTiles)
    ) u_tile (
        .clk_i            (clk),
        .rst_ni           (rst_n),
        .cycle_i          (cycle),
        .chain_test_i     (test_name == "chain"),
        .cut_test_i       (test_name == "cut"),
        .cal_test_i       (test_name == "cal"),
        .cal_preset_test_i(test_name == "calpreset"),
        .cal_reset_test_i (test_name == "calreset"),
        .cov_test_i       (test_name == "cov"),
        .reset_test_i     (test_name == "reset"),
        .reset_step_i     (ResetStep),
        .reset_beat_i     (ResetBeat),
        .hop_i            (hop),
        .frames_i         (frames),
        .nmaps_i          (nmaps),
        .preset_i         (preset),
        .phase_i          (phase),
        .head_late_i      (late_posted[0]),
        .setup_done_o     (setup_done[t]),
        .enabled_o        (enabled[t]),
        .script_done_o    (script_done[t]),
        .finish_done_o    (finish_done[t]),
        .late_posted_o    (late_posted[t]),
        .cov_checked_o    (cov_checked[t]),
        .link_cut_o       (cut_request[t]),
        .commits_o        (commits[t]),
        .started_o        (started[t]),
        .step4_cycle_o    (step4_cycle[t]),
        .irq_o            (irq[t]),
        .elem_tvalid_i    (elem_tvalid),
        .elem_tready_o    (elem_tready[t]),
        .elem_tdata_i     (elem_tdata),
        .elem_tuser_i     (elem_tuser),
        .casc_in_tvalid_i (link_tvalid[t] && !link_cut[t] && !(t == 1 && link_hold)),
        .casc_in_tready_o (link_tready[t]),
        .casc_in_tdata_i  (link_tdata[t]),
        .casc_in_tuser_i  (link_tuser[t]),
        .casc_in_tlast_i  (link_tlast[t]),
        .casc_out_tvalid_o(link_tvalid[t+1]),
        .casc_out_tready_i((link_tready[t+1] || link_cut[t+1]) && !(t == 0 && link_hold)),
        .casc_out_tdata_o (link_tdata[t+1]),
        .casc_out_tuser_o (link_tuser[t+1]),
        .casc_out_tlast_o (link_tlast[t+1]),
        .feed_tvalid_o    (feed_tvalid[t]),
        .feed_tready_i    (feed_tready),
        .feed_tdata_o     (feed_tdata[t]),
        .feed_tuser_o     (feed_tuser[t]),
        .feed_tlast_o     (feed_tlast[t])
    );
  end

  // ---------------------------------------------------------------------------
  // Head disabled in mid-step while the link to the mid is held
  // ---------------------------------------------------------------------------
  // The link hold stands for a downstream TREADY held low. The mid sees no
  // beat while it lasts, which must stay within the skew the FIFOs absorb.
  localparam longint CutStep = 252;
  localparam int CutBeat = 600;
  localparam int CutHoldLimit = 48;

  gdb_ctag_t head_tag;
  assign head_tag = link_tuser[1];

  task automatic run_cut();
    logic [CascTdataW+CascTuserW:0] held;
    longint t0;
    longint step_seen;
    forever begin
      @(posedge clk);
      step_seen = longint'(16'(head_tag.frame - preset[15:0])) * StepsPerFrame +
          longint'(head_tag.step);
      if (link_tvalid[1] && link_tready[1] && step_seen == CutStep &&
          head_tag.beat == BeatW'(CutBeat - 1)) begin
        break;
      end
    end
    @(negedge clk);
    t0 = cycle;
    link_hold = 1'b1;
    g_tile[0].u_tile.reg_write(12'h008, 32'h0);
    while (g_tile[0].u_tile.u_tile.u_dut.cfg.enable) @(posedge clk);
    repeat (2) @(posedge clk);
    held = {link_tdata[1], link_tuser[1], link_tlast[1]};
    if (!link_tvalid[1] || head_tag.beat != BeatW'(CutBeat)) begin
      fail($sformatf("head shows beat %0d (TVALID %0d) at its disable, beat %0d held expected",
                     head_tag.beat, link_tvalid[1], CutBeat));
    end
    @(negedge clk);
    if (cycle - t0 > CutHoldLimit) fail($sformatf("link held for %0d cycles", cycle - t0));
    link_hold = 1'b0;
    #1;
    if (!link_tvalid[1] || {link_tdata[1], link_tuser[1], link_tlast[1]} != held) begin
      fail("the held beat changed before it was taken");
    end
    $display("[%0d] head disabled in step %0d, beat %0d held for %0d cycles", cycle, CutStep,
             CutBeat, cycle - t0);
    g_tile[0].u_tile.reg_write(12'h008, 32'h1);
    g_tile[0].u_tile.wait_status(0, 1'b1, 10_000);
    if (ch_steps_done() >= StepsPerFrame) fail("head enabled again after the next frame start");
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    longint t0;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("cases=%s", cases_dir));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("hop=%d", hop));
    for (int l = 0; l < NumElem; l++) u_lanes.lane_skew[l] = l % 3;
    total_steps = (test_name == "chain") ? 2 * StepsPerFrame + 8
                : (test_name == "cal") ? 2 * StepsPerFrame + 40
                : (test_name == "calpreset") ? 3 * StepsPerFrame + 40
                : (test_name == "calreset") ? 2 * StepsPerFrame + 40
                : (test_name == "reset") ? 2 * StepsPerFrame + 24
                : (test_name == "cut") ? StepsPerFrame + 24
                : (test_name == "cov") ? StepsPerFrame + 8
                : longint'(frames) * StepsPerFrame + 6;
    watchdog = 3_000_000 + total_steps * StepCycles * 11 / 10;
    ch_init(NumTiles, seed, Amplitude);
    if (ch_load_pfb({cases_dir, "/user_prototype.txt"}, {cases_dir, "/feeder_prototype.txt"}) == 0)
      fail("prototype files unreadable");
    if (test_name == "cut") ch_cut(0, CutStep, CutBeat + 1, StepsPerFrame);
    if (test_name == "calreset") ch_cut(0, ResetStep, NumBeats, StepsPerFrame);
    // the mid's beats shown at the two edges after its reset falls are taken,
    // and the tail's own count of its cut step is left open
    if (test_name == "reset") begin
      ch_cut(NumTiles - 2, ResetStep, ResetBeat + 2, StepsPerFrame);
      ch_cut(NumTiles - 1, StepsPerFrame + ResetStep, -1, 2 * StepsPerFrame);
    end
    #1 rst_n = 1'b0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    t0 = cycle;

    wait (&setup_done);
    $display("[%0d] setup done on %0d tiles in %0d cycles", cycle, NumTiles, cycle - t0);
    phase = PhaseEnable;
    wait (&enabled);
    ch_acq_start(int'(preset));
    u_lanes.lanes_start('hFFFF, 128 * total_steps - 1);
    t0 = cycle;
    phase = PhaseRun;
    if (test_name == "cut") run_cut();

    wait (&script_done);
    while (ch_steps_done() < total_steps) @(posedge clk);
    for (int k = 0; k <= NumTiles; k++) begin
      longint waited;
      waited = 0;
      while (ch_steps_seen(k) < ch_steps_due(k) && waited < 20_000) begin
        @(posedge clk);
        waited++;
      end
      if (ch_steps_seen(k) != ch_steps_due(k)) begin
        fail($sformatf("output %0d: %0d of %0d steps seen", k, ch_steps_seen(k), ch_steps_due(k)));
      end
    end
    $display("[%0d] %0d steps in %0d cycles", cycle, total_steps, cycle - t0);
    repeat (200) @(posedge clk);
    u_lanes.lanes_halt();
    phase = PhaseFinish;
    wait (&finish_done);
    ch_disable();
    ch_final_check();

    for (int t = 0; t < NumTiles - 1; t++) begin
      $display("tile %0d: step 4 leaves %0d cycles after tile %0d's", t + 1,
               step4_cycle[t+1] - step4_cycle[t], t);
    end
    for (int t = 0; t < NumTiles; t++) begin
      $display("tile %0d: %0d beats checked, %0d steps, %0d swaps", t, ch_beats(t), ch_steps_seen(t
               ), ch_swaps(t));
    end
    $display("feeder: %0d samples, %0d steps", ch_feed_samples(), ch_steps_seen(NumTiles));
    $display("announcing steps modelled: %0d", ch_announced_steps());
    if (test_name == "chain") begin
      for (int t = 0; t < NumTiles; t++) begin
        if (ch_swaps(t) != 1)
          fail($sformatf("tile %0d swapped %0d times, once planned", t, ch_swaps(t)));
      end
    end else if (test_name == "cal") begin
      for (int t = 0; t < NumTiles; t++) begin
        $display("tile %0d: %0d calibration set mismatches, %0d degraded steps", t,
                 ch_counter(t, 47), ch_counter(t, 33));
        if (ch_swaps(t) != 0) fail($sformatf("tile %0d swapped banks without a commit", t));
      end
      // The head keeps its set at the last frame, so only the mid sees
      // another set upstream, once per step of that frame, and only the tail
      // counts those steps degraded. Each tile's counters equal its model's.
      split_steps = total_steps - 2 * StepsPerFrame;
      if (ch_counter(0, 47) != 0 || ch_counter(2, 47) != 0 ||
          ch_counter(1, 47) != split_steps) begin
        fail($sformatf("set mismatches %0d, %0d, %0d modelled, 0, %0d, 0 expected",
                       ch_counter(0, 47), ch_counter(1, 47), ch_counter(2, 47), split_steps));
      end
      if (ch_counter(0, 33) != 0 || ch_counter(1, 33) != 0 ||
          ch_counter(2, 33) != split_steps) begin
        fail($sformatf("degraded steps %0d, %0d, %0d modelled, 0, 0, %0d expected",
                       ch_counter(0, 33), ch_counter(1, 33), ch_counter(2, 33), split_steps));
      end
    end else if (test_name == "calpreset" || test_name == "calreset") begin
      longint absent_steps;
      split_steps  = (test_name == "calpreset") ? 2 * StepsPerFrame : StepsPerFrame;
      absent_steps = (test_name == "calreset") ? StepsPerFrame - ResetStep - 1 : 0;
      // mismatches by the interface rules: once per output step at each
      // tile whose upstream carries the other set
      for (int t = 0; t < NumTiles; t++) begin
        longint mismatches;
        mismatches = (t == 1 || (t == 2 && test_name == "calpreset")) ? split_steps : 0;
        $display("tile %0d: %0d calibration set mismatches, %0d degraded steps, %0d beats alone",
                 t, ch_counter(t, 47), ch_counter(t, 33), ch_counter(t, 31));
        if (ch_swaps(t) != 0) fail($sformatf("tile %0d swapped banks without a commit", t));
        if (ch_counter(t, 47) != mismatches) begin
          fail($sformatf("tile %0d: %0d set mismatches modelled, %0d expected", t,
                         ch_counter(t, 47), mismatches));
        end
      end
      if (ch_counter(NumTiles - 1, 33) != split_steps + absent_steps) begin
        fail($sformatf("%0d degraded steps modelled at the tail, %0d expected",
                       ch_counter(NumTiles - 1, 33), split_steps + absent_steps));
      end
      if (ch_counter(1, 31) != absent_steps * NumBeats) begin
        fail($sformatf("%0d beats alone modelled at the mid, %0d expected", ch_counter(1, 31),
                       absent_steps * NumBeats));
      end
      if (test_name == "calreset" && ch_steps_due(0) != total_steps - absent_steps) begin
        fail($sformatf("head due in %0d steps", ch_steps_due(0)));
      end
    end else if (test_name == "cov") begin
      // the mid's and the tail's windows, each checked by its tile
      for (int t = 0; t < NumTiles; t++) begin
        if (cov_checked[t] != (t > 0)) begin
          fail($sformatf("tile %0d: cov block checked %0d", t, cov_checked[t]));
        end
      end
    end else if (test_name == "reset") begin
      // the tiles reset alone count nothing after their return, and the head
      // nothing at all
      longint out_steps;
      out_steps = StepsPerFrame - ResetStep - 1;
      if (ch_steps_due(NumTiles - 2) != total_steps - out_steps) begin
        fail($sformatf("mid due in %0d steps", ch_steps_due(NumTiles - 2)));
      end
      if (ch_steps_due(NumTiles - 1) != total_steps - out_steps - 1) begin
        fail($sformatf("tail due in %0d steps", ch_steps_due(NumTiles - 1)));
      end
      for (int t = 0; t < NumTiles; t++) begin
        for (int i = 27; i <= 33; i++) begin
          if (ch_counter(t, i) != 0) fail($sformatf("tile %0d: counter %0d modelled %0d", t, i,
                                                    ch_counter(t, i)));
        end
      end
    end else if (test_name == "cut") begin
      if (ch_steps_due(0) != total_steps - (StepsPerFrame - CutStep - 1)) begin
        fail($sformatf("head due in %0d steps", ch_steps_due(0)));
      end
    end else begin
      if (commits[0] != frames - 1) begin
        fail($sformatf("%0d commits in the run, one per frame boundary planned", commits[0]));
      end
      for (int t = 0; t < NumTiles; t++) begin
        if (ch_swaps(t) != commits[0]) begin
          fail($sformatf("tile %0d swapped %0d times, %0d commits", t, ch_swaps(t), commits[0]));
        end
      end
    end
    ch_error_summary();
    if (ch_errors() != 0) begin
      $display("FAIL: %s with %0d errors", test_name, ch_errors());
      $fatal(1, "test failed");
    end
    $display("PASS: %s, %0d cycles", test_name, cycle);
    $finish;
  end

endmodule
