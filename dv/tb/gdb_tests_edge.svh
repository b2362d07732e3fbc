// -----------------------------------------------------------------------------
// gdb_tests_edge.svh : commit edge cycles and cascade lag tests
// -----------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  // The frame the acquisition starts with in the edge cycle tests
  localparam int unsigned EdgeFrame0 = 40;

  // Step of the calibration commit, in the first frame
  localparam longint EdgeCalStep = 20;

  // Cycles left without a control port access after a doorbell
  localparam int EdgeQuiet = 600;

  // Lag of an upstream step behind the local beats' nominal time, past the
  // local wait of 79 cycles with a margin, and within the skew. A step sent
  // 236 cycles late makes the next one 108 cycles late and the one after on
  // time.
  localparam int LagStart = 236;
  localparam int LagPast = 100;
  localparam int LagWithin = 64;

  // Lags around the local wait: up to 72 every beat pairs, and from 73 the
  // local FIFO fills and only the beats still queued at the step end pair.
  // The first of those waits 79 cycles at a lag of 151 and leaves alone at
  // 152. Step 10 k lags by WaitLag[k - 1], and nine steps within the skew
  // follow it.
  localparam int WaitLags = 16;
  localparam int WaitLag[WaitLags] = '{
      72, 73, 74, 75, 76, 77, 78, 79, 151, 152, 153, 154, 155, 156, 157, 158
  };

  // Upstream steps cut short after WaitCut[k] beats and sent one cycle
  // late, so their last beat is taken 1,279 - WaitCut[k] cycles before the
  // next local beat 0 reaches the head. That beat leaves at once from a gap
  // of 257, one cycle after reaching the head at 256, and 76 cycles after,
  // with 79 beats in the local FIFO, at 181 and below. The next upstream step
  // returns CutReturn cycles late, and only a beat 0 that leaves up to its
  // first take, from a gap of 192 (cut 1,087), changes the pairing.
  localparam int WaitCuts = 8;
  localparam int WaitCut[WaitCuts] = '{1022, 1023, 1060, 1087, 1088, 1097, 1098, 1099};
  localparam int CutReturn = 64;
  localparam int WaitSteps = 10 * (WaitLags + WaitCuts) + 10;

  // ---------------------------------------------------------------------------
  // Step position probe
  // ---------------------------------------------------------------------------
  // The beamformer's step position and the armed commit it reads time the
  // doorbells and confirm that they hit. Expected values come from the model.
  longint edge_start[longint];
  longint edge_armed_cycle = -1;
  longint edge_prod_cycle = -1;
  int unsigned edge_frame0 = 0;
  gdb_bfm_pos_t edge_pos_q = '0;
  logic edge_armed_q = 1'b0;

  // A gate-level netlist has no beamformer ports, so the tests that need the
  // probes cannot run there.
`ifndef GDB_NETLIST
  always @(posedge clk) begin
    gdb_bfm_pos_t pos;
    pos = u_tile.u_dut.u_bfm.pos_o;
    if (rst_n && pos.valid &&
        (!edge_pos_q.valid || pos.step != edge_pos_q.step || pos.frame != edge_pos_q.frame)) begin
      edge_start[longint'(pos.frame-edge_frame0)*StepsPerFrame+longint'(pos.step)] = cycle;
    end
    edge_pos_q = rst_n ? pos : '0;
    if (rst_n && u_tile.u_dut.u_bfm.sched_i.armed && !edge_armed_q) edge_armed_cycle = cycle;
    edge_armed_q = rst_n && u_tile.u_dut.u_bfm.sched_i.armed;
  end
`endif

  always @(posedge clk) begin
    if (rst_n && u_tile.axil_awvalid && u_tile.axil_awready && u_tile.axil_awaddr == AxilAddrW'(RegRingProd)) begin
      edge_prod_cycle = cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Doorbell at a given cycle
  // ---------------------------------------------------------------------------
  typedef struct {
    longint call;
    longint prod;
    longint fetch;
    longint armed;
    int unsigned status;
  } edge_ring_t;

  // Cycles from the doorbell call to the execution, to the RING_PROD
  // handshake and to the last beat of the descriptor fetch
  longint edge_lat = -1;
  longint edge_prod_lat = -1;
  longint edge_fetch_lat = -1;

  task automatic edge_doorbell(input int bank, input int unsigned frame, input longint call,
                               output edge_ring_t r);
    int unsigned addr = RingBase + 32 * ring_prod;
    int unsigned cons;
    longint t0;
    u_tile.u_mem.write32(addr, OpCommit);
    u_tile.u_mem.write32(addr + 4, bank);
    u_tile.u_mem.write32(addr + 8, frame);
    for (int w = 3; w < 8; w++) u_tile.u_mem.write32(addr + 4 * w, 0);
    ring_prod = (ring_prod + 1) % RingEntries;
    if (cycle >= call) fail($sformatf("doorbell due at %0d, already at %0d", call, cycle));
    while (cycle < call) @(posedge clk);
    r.call = cycle;
    edge_armed_cycle = -1;
    edge_prod_cycle = -1;
    drv_wr(RegRingProd, ring_prod);
    while (cycle < r.call + EdgeQuiet) @(posedge clk);
    t0 = cycle;
    forever begin
      srv_read(RegRingCons, cons);
      if (cons[15:0] == ring_prod[15:0]) break;
      if (cycle - t0 > 50_000) begin
        fail("commit descriptor not consumed");
        break;
      end
      repeat (20) @(posedge clk);
    end
    r.prod   = edge_prod_cycle;
    r.fetch  = ring_fetch_cycle;
    r.armed  = edge_armed_cycle;
    r.status = u_tile.u_mem.read32(addr + 28);
  endtask

  // On-time commit in step m of the first frame. Its arming shows the
  // execution cycle, which sets the latencies the edge commits are aimed
  // with.
  task automatic edge_calibrate(input int bank, input int unsigned frame, input longint m);
    edge_ring_t r;
    int st_model;
    longint start;
    at_step(m, 300);
    edge_doorbell(bank, frame, cycle + 2, r);
    if (r.armed < 0) begin
      fail("calibration commit never armed");
    end else begin
      edge_lat = r.armed - 1 - r.call;
      edge_prod_lat = r.prod - r.call;
      edge_fetch_lat = r.fetch - r.call;
      start = edge_start.exists(m) ? edge_start[m] : -1;
      if (start < 0 || r.armed - 1 < start || r.armed - 1 >= start + StepCycles - BfmLead) begin
        fail($sformatf("calibration commit executed at %0d, outside step %0d", r.armed - 1, m));
      end
    end
    $display("[%0d] calibration: doorbell at %0d, RING_PROD +%0d, fetch +%0d, executed +%0d",
             cycle, r.call, edge_prod_lat, edge_fetch_lat, edge_lat);
    st_model = tb_model_commit(bank, int'(frame), 1, frame_of(m), int'(m % StepsPerFrame));
    if (st_model != int'(r.status[7:0])) begin
      fail($sformatf("calibration commit: status %h, model %h", r.status, st_model));
    end
    expect_commit_regs("after the calibration commit");
    tb_dut_release();
  endtask

  // Commit executed offset cycles from the start of step m_lim (0: in the
  // cycle the step starts, -1: in the cycle before). The start is predicted
  // from the element input of the same step at the distance seen two steps
  // before, and the hit is confirmed afterwards.
  task automatic edge_commit(input int bank, input int unsigned frame, input longint m_lim,
                             input int offset, output int st_chip);
    edge_ring_t r;
    longint gap, gap_prev, start_pred, target, pos;
    int st_model;
    while (tb_steps_done() < m_lim) @(posedge clk);
    if (tb_dut_hold(m_lim) == 0) fail($sformatf("model already past step %0d", m_lim));
    while (tb_steps_done() <= m_lim) @(posedge clk);
    if (!edge_start.exists(m_lim - 2) || !edge_start.exists(m_lim - 3)) begin
      fail($sformatf("no step start seen before step %0d", m_lim));
      st_chip = -1;
      tb_dut_release();
      return;
    end
    gap = edge_start[m_lim-2] - step_last_cycle[6'((m_lim-2)%64)];
    gap_prev = edge_start[m_lim-3] - step_last_cycle[6'((m_lim-3)%64)];
    if (gap != gap_prev) begin
      fail($sformatf("step start %0d and %0d cycles after the element input", gap_prev, gap));
    end
    start_pred = step_last_cycle[6'(m_lim%64)] + gap;
    target = start_pred + longint'(offset);
    edge_doorbell(bank, frame, target - edge_lat, r);
    st_chip = int'(r.status[7:0]);
    $display("[%0d] commit bank %0d frame %0d aimed at %0d, step %0d started at %0d: status %h",
             cycle, bank, frame, target, m_lim, edge_start.exists(m_lim) ? edge_start[m_lim] : -1,
             r.status);

    // the stimulus hit the cycle
    if (!edge_start.exists(m_lim) || edge_start[m_lim] != start_pred) begin
      fail($sformatf("step %0d did not start at the predicted cycle %0d", m_lim, start_pred));
    end
    if (r.prod - r.call != edge_prod_lat || r.fetch - r.call != edge_fetch_lat) begin
      fail($sformatf(
           "doorbell timing RING_PROD +%0d, fetch +%0d, calibrated +%0d, +%0d",
           r.prod - r.call,
           r.fetch - r.call,
           edge_prod_lat,
           edge_fetch_lat
           ));
    end
    if (r.armed >= 0 && r.armed - 1 != target) begin
      fail($sformatf("commit executed at %0d, aimed at %0d", r.armed - 1, target));
    end

    // the model decides from the step the execution cycle falls in
    pos = (offset < 0) ? m_lim - 1 : m_lim;
    st_model = tb_model_commit(
        bank,
        int'(frame),
        1,
        int'(edge_frame0) + int'(pos / StepsPerFrame),
        int'(pos % StepsPerFrame)
    );
    if (st_model != st_chip) begin
      fail($sformatf(
           "commit bank %0d frame %0d executed %0d cycles from the start of step %0d: status %h, model %h",
           bank,
           frame,
           offset,
           m_lim,
           st_chip,
           st_model
           ));
    end
    tb_dut_release();
    expect_commit_regs("after the edge commit");
  endtask

  // ---------------------------------------------------------------------------
  // Commit edge cycle tests
  // ---------------------------------------------------------------------------
  // Position pos of seven. A calibration commit swaps to bank 1 at frame 41,
  // then a commit to bank 0 for frame 42 executes offset cycles from the
  // limiting step start: step 252 of frame 41 on the head, step 0 of frame
  // 42 (the decision point) on the other tiles. The chain announces the
  // return to bank 0 when announce is set.
  task automatic test_sched_cycle(input int pos, input int offset, input bit announce);
    longint steps = 2 * StepsPerFrame + 8;
    longint m_lim = StepsPerFrame + ((pos == 0) ? 252 : StepsPerFrame);
    int st;
    int next_bank;
    commit_setup(pos, MaxTiles);
    u_tile.u_mem.set_backpressure(100);
    u_lanes.jitter_max = 0;
    for (int l = 0; l < NumElem; l++) u_lanes.lane_skew[l] = 0;
    edge_frame0 = EdgeFrame0;
    commit_enable(steps, EdgeFrame0);
    if (pos > 0 && tb_up_commit(1, int'(EdgeFrame0 + 1), AllUpstream) != StOk) begin
      fail("upstream refused the calibration commit");
    end
    edge_calibrate(1, EdgeFrame0 + 1, EdgeCalStep);

    // the chain's return to bank 0, once its first swap has completed
    if (pos > 0 && announce) begin
      while (tb_steps_done() < StepsPerFrame + 16) @(posedge clk);
      if (tb_up_commit(0, int'(EdgeFrame0 + 2), AllUpstream) != StOk) begin
        fail("upstream refused the commit for frame 42");
      end
    end
    edge_commit(0, EdgeFrame0 + 2, m_lim, offset, st);
    finish_run(steps);
    next_bank = (st == StOk) ? 0 : 1;
    if (pos < MaxTiles - 1) begin
      expect_casc_banks(EdgeFrame0, 0, 1);
      expect_casc_banks(EdgeFrame0 + 1, 1, next_bank);
    end
    expect_commit_regs("after the run");
    check_counters();
  endtask

  // ---------------------------------------------------------------------------
  // Upstream steps lagging past the local wait
  // ---------------------------------------------------------------------------
  // The model pairs the cascade beats by their cycles: each upstream beat's
  // take at the cascade input, and each local beat's nominal cycle
  // (interface section 5), which holds exactly with every lane sending a
  // sample each ten cycles. Cycle of beat 0 of each step on both.
  longint lag_up_first[longint];
  longint lag_local_first[longint];

  // up_m holds still in a cycle in which a beat 0 is taken
  always @(posedge clk) begin
    if (rst_n && casc_timed && casc_in_tvalid && casc_in_tready) begin
      gdb_ctag_t tag;
      tag = casc_in_tuser;
      if (tag.beat == '0) lag_up_first[up_m] = cycle;
    end
  end

  task automatic casc_timing();
    u_lanes.jitter_max = 0;
    for (int l = 0; l < NumElem; l++) u_lanes.lane_skew[l] = 0;
    tb_casc_timed(int'(LatStepOut) + position * hop);
    casc_timed = 1'b1;
    lag_up_first.delete();
    lag_local_first.delete();
  endtask

  always @(posedge clk) begin
    if (rst_n && casc_timed && tb_steps_done() > 0 &&
        !lag_local_first.exists(tb_steps_done() - 1)) begin
      lag_local_first[tb_steps_done()-1] =
          step_last_cycle[6'((tb_steps_done()-1)%64)] + longint'(LatStepOut) +
          longint'(position * hop);
    end
  end

  // Every step that both streams sent lags by at most LagWithin cycles,
  // except those named, which lag by lo to hi cycles
  function automatic void expect_lags(input longint named[$], input int lo[$], input int hi[$]);
    int checked = 0;
    foreach (lag_local_first[m]) begin
      longint lag;
      int k = -1;
      if (!lag_up_first.exists(m)) continue;
      foreach (named[j]) if (named[j] == m) k = j;
      lag = lag_up_first[m] - lag_local_first[m];
      checked++;
      if (k >= 0 && (lag < lo[k] || lag > hi[k])) begin
        fail($sformatf("upstream step %0d lags %0d cycles, not %0d to %0d", m, lag, lo[k], hi[k]));
      end
      if (k < 0 && lag > LagWithin) begin
        fail($sformatf("upstream step %0d lags %0d cycles, past the skew", m, lag));
      end
      if (k >= 0) $display("upstream step %0d lags its local step by %0d cycles", m, lag);
    end
    foreach (named[k]) begin
      if (!lag_up_first.exists(named[k]) || !lag_local_first.exists(named[k])) begin
        fail($sformatf("lagging step %0d not seen on both streams", named[k]));
      end
    end
    if (checked < lag_local_first.size() - 4) begin
      fail($sformatf("only %0d of %0d steps seen on both streams", checked,
                     lag_local_first.size()));
    end
  endfunction

  // Counter 31 against the model once step m and the five after it have
  // left, with no later step sending a beat alone by then
  task automatic expect_alone_after(input longint m);
    int unsigned value;
    while (tb_steps_done() < m + 6) @(posedge clk);
    reg_rd(RegCounter + 4 * CntCscAlone, value);
    $display("counter 31 after step %0d: chip %0d model %0d", m, value,
             tb_model_counter(int'(CntCscAlone)));
    if (longint'(value) != tb_model_counter(int'(CntCscAlone))) begin
      fail($sformatf("counter 31 after step %0d reads %0d, model %0d", m, value,
                     tb_model_counter(int'(CntCscAlone))));
    end
  endtask

  // Position 3. Upstream steps 30 and 252 start 236 cycles late, so 30, 31,
  // 252 and 253 lag past the local wait and 32 and 254 come back within the
  // skew. Step 10 carries frame 40 on every beat, an older step that pairs
  // with nothing. The tile swaps at frame 42. Every beat and counter 31 are
  // checked against the model's pairing by beat timing.
  task automatic test_sched_casc_lag();
    int unsigned frame = 42;
    // The commit's status is checked through the banks and registers below
    /* verilator lint_off UNUSEDSIGNAL */
    int st;
    /* verilator lint_on UNUSEDSIGNAL */
    longint steps = StepsPerFrame + 8;
    longint past[$] = '{30, 31, 252, 253};
    int lo[$] = '{LagPast, LagPast, LagPast, LagPast};
    int hi[$] = '{LagStart + 8, LagStart + 8, LagStart + 8, LagStart + 8};
    commit_setup(3, MaxTiles);
    casc_timing();
    commit_enable(steps, frame - 1);
    tb_up_fault(10, -1, FaultTag, 1);
    up_lead[30]  = -LagStart;
    up_lead[252] = -LagStart;
    if (tb_up_commit(1, int'(frame), AllUpstream) != StOk) fail("upstream refused");
    expect_alone_after(10);
    expect_alone_after(31);
    commit_exec(1, frame, 100, 300, 1'b0, st);
    expect_alone_after(253);
    finish_run(steps);
    expect_casc_banks(frame - 1, 0, 1);
    expect_commit_regs("after the run");
    check_counters();
    expect_lags(past, lo, hi);
  endtask

  // Position 3, one upstream step at each lag of WaitLag, exactly, then
  // each cut of WaitCut, every beat and counter 31 against the model
  task automatic test_sched_casc_wait();
    longint named[$];
    int lags[$];
    commit_setup(3, MaxTiles, 1'b0);
    casc_timing();
    commit_enable(WaitSteps, 41);
    foreach (WaitLag[k]) begin
      // the upstream beat is taken in the cycle after its job starts
      up_lead[10*(k+1)] = 1 - WaitLag[k];
      named.push_back(longint'(10 * (k + 1)));
      lags.push_back(WaitLag[k]);
    end

    // cut step, then its return
    foreach (WaitCut[k]) begin
      longint m = longint'(10 * (WaitLags + k + 1));
      up_cut[m] = WaitCut[k];
      tb_up_fault(m, WaitCut[k], FaultShort, 0);
      up_lead[m+1] = 1 - CutReturn;
      named.push_back(m + 1);
      lags.push_back(CutReturn);
    end
    foreach (named[k]) expect_alone_after(named[k]);
    finish_run(WaitSteps);
    check_counters();
    expect_lags(named, lags, lags);
  endtask

  // ---------------------------------------------------------------------------
  // Element FIFO overflows from the stimulus
  // ---------------------------------------------------------------------------
  // Once the stopped lane's last sample has left the FIFOs in a vector,
  // every other enabled lane holds its next 16 samples, and the 17th finds
  // the FIFO full. The overflow that comes first makes the ingress acquire
  // again, so only the lanes whose 17th sample is accepted in that same
  // cycle are counted.
  int ovf_lane = 0;
  int ovf_acq = -1;
  longint ovf_seen[NumElem];
  longint ovf_at[longint];

  always @(negedge clk) begin
    if (ovf_acq >= 0 && tb_acq_id() == ovf_acq) begin
      for (int l = 0; l < NumElem; l++) begin
        longint n;
        n = tb_lane_count(l);
        if (n > ovf_seen[l]) ovf_at[longint'(l)*(longint'(1)<<40)+n-1] = cycle - 1;
        ovf_seen[l] = n;
      end
    end
  end

  function automatic void watch_overflow(input int lane);
    ovf_lane = lane;
    ovf_acq  = tb_acq_id();
    ovf_at.delete();
    for (int l = 0; l < NumElem; l++) ovf_seen[l] = tb_lane_count(l);
  endfunction

  // Cycles in which the lanes of mask first find their FIFO full, reported
  // to the model in cycle order before the acquisition is armed again. The
  // model gives counter 18, which lanes-overflow compares.
  bit ovf_check = 1'b0;

  task automatic report_overflow(input int mask);
    longint last = ovf_seen[ovf_lane] - 1;
    longint full_at[NumElem];
    longint first = -1;
    int lanes = 0;
    for (int l = 0; l < NumElem; l++) begin
      longint key = longint'(l) * (longint'(1) << 40) + last + 17;
      full_at[l] = -1;
      if (!mask[l] || l == ovf_lane) continue;
      if (!ovf_at.exists(key)) begin
        fail($sformatf("lane %0d never sent sample %0d", l, last + 17));
        continue;
      end
      full_at[l] = ovf_at[key];
      if (first < 0 || full_at[l] < first) first = full_at[l];
    end
    for (longint c = first; first >= 0 && c <= first + 32; c++) begin
      for (int l = 0; l < NumElem; l++) begin
        if (full_at[l] != c) continue;
        tb_model_lane_full(l, c);
        if (c == first) lanes++;
        $display("lane %0d finds its FIFO full at cycle %0d (%0d after the first)", l, c,
                 c - first);
      end
    end
    $display("lane %0d stopped after sample %0d, %0d lanes overflow first at cycle %0d", ovf_lane,
             last, lanes, first);
    ovf_acq = -1;
  endtask

  task automatic expect_overflow();
    int unsigned value;
    reg_rd(RegCounter + 4 * CntIngOverflow, value);
    $display("counter 18 reads %0d, model %0d", value, tb_model_counter(CntIngOverflow));
    if (ovf_check && longint'(value) != tb_model_counter(CntIngOverflow)) begin
      fail($sformatf("counter 18 reads %0d, model %0d", value, tb_model_counter(CntIngOverflow)));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------
  task automatic run_edge_test(input string name, output bit found);
    watchdog = 2_500_000;
    found = 1'b1;
    case (name)
      "sched-cycle-head-late":   `GDB_TB_TEST(test_sched_cycle(0, 0, 1'b0))
      "sched-cycle-head-ontime": `GDB_TB_TEST(test_sched_cycle(0, -1, 1'b0))
      "sched-cycle-mid":         `GDB_TB_TEST(test_sched_cycle(3, -1, 1'b1))
      "sched-cycle-tail":        `GDB_TB_TEST(test_sched_cycle(6, -1, 1'b1))
      "sched-cycle-mid-late":    `GDB_TB_TEST(test_sched_cycle(3, 0, 1'b1))
      "sched-casc-lag":          `GDB_TB_TEST(test_sched_casc_lag())
      "sched-casc-wait":         `GDB_TB_TEST(test_sched_casc_wait())
      "lanes-overflow": begin
        ovf_check = 1'b1;
        `GDB_TB_TEST(test_lanes())
      end
      default:                   found = 1'b0;
    endcase
  endtask
