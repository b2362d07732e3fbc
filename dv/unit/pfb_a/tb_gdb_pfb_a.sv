// -----------------------------------------------------------------------------
// tb_gdb_pfb_a.sv : smoke test of the analysis polyphase filter
// -----------------------------------------------------------------------------


module tb_gdb_pfb_a;
  import gdb_pkg::*;

  localparam int unsigned MaxSamples = 64 * SamplesPerStep;
  localparam int ModelShift = -2;
  localparam int ModelSteps = 14;
  localparam int unsigned StepBeats = ElemPerGroup * UserK;
  localparam int unsigned DisableRounds = 36;

  // Out-of-range coefficient indices that share their low bits with an index in range
  localparam int unsigned AliasStride = 1 << $clog2(UserCoefs);
  localparam int unsigned AliasSets = (1 << TblAddrW) / AliasStride - 1;

  // ---------------------------------------------------------------------------
  // C model
  // ---------------------------------------------------------------------------
  import "DPI-C" function void pfba_model_init();
  import "DPI-C" function void pfba_model_coef(
    input int n,
    input int value
  );
  import "DPI-C" function int pfba_model_load();
  import "DPI-C" function void pfba_model_start(input int frame);
  import "DPI-C" function void pfba_model_sample(
    input int elem,
    input int sample,
    input int i,
    input int q
  );
  import "DPI-C" function void pfba_model_step();
  import "DPI-C" function int pfba_model_ingress(
    input int elem,
    input int sample,
    input int want_q
  );
  import "DPI-C" function int pfba_model_branch(
    input int elem,
    input int branch,
    input int want_q
  );
  import "DPI-C" function longint pfba_model_counter(input int index);

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  logic          enable;
  logic          vec_valid;
  gdb_vec_t      vec;
  gdb_tbl_wr_t   tbl;
  logic          out_valid;
  gdb_lane4_t    out;
  gdb_pfba_evt_t evt;

  always #5 clk = ~clk;

  gdb_pfb_a dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .enable_i   (enable),
      .vec_valid_i(vec_valid),
      .vec_i      (vec),
      .tbl_i      (tbl),
      .out_valid_o(out_valid),
      .out_o      (out),
      .evt_o      (evt)
  );

  // ---------------------------------------------------------------------------
  // Reference data
  // ---------------------------------------------------------------------------
  int coef[UserCoefs];
  int y_i [  NumElem] [MaxSamples];
  int y_q [  NumElem] [MaxSamples];

  typedef struct {
    gdb_stag_t tag;
    longint    sent;
    int        exp_i[NumElem][UserK];
    int        exp_q[NumElem][UserK];
    int        sat;
  } step_t;

  step_t  pending        [$];
  int     errors = 0;
  int     checked = 0;
  int     steps_seen = 0;
  longint cycle = 0;
  int     latency = -1;
  int     sat_total = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // About four times a passing run of 228,400 cycles
  localparam int unsigned WatchdogCycles = 920_000;
  `include "gdb_tb_watchdog.svh"

  `include "gdb_tb_arith.svh"

  // u[r] of every element for step m of the running acquisition
  function automatic void reference_step(int m, ref step_t st);
    st.sat = 0;
    for (int e = 0; e < NumElem; e++) begin
      for (int r = 0; r < UserK; r++) begin
        int p = (127 - r + 256) % 256;
        int j = (r < 128) ? 128 * m + r : 128 * m + r - 256;
        longint acc_i = 0, acc_q = 0;
        for (int t = 0; t < UserTaps; t++) begin
          int n = j - 256 * t;
          if (n >= 0) begin
            acc_i += longint'(coef[256*t+p]) * longint'(y_i[e][n]);
            acc_q += longint'(coef[256*t+p]) * longint'(y_q[e][n]);
          end
        end
        st.exp_i[e][r] = sat(rnd(acc_i, PfbAShift), AnaW, st.sat);
        st.exp_q[e][r] = sat(rnd(acc_q, PfbAShift), AnaW, st.sat);
      end
    end
  endfunction

  // The testbench reference and the C model must agree on every branch
  int model_checked = 0;
  int model_sat = 0;

  function automatic void compare_model(int m, ref step_t st);
    pfba_model_step();
    for (int e = 0; e < NumElem; e++) begin
      for (int s = 0; s < SamplesPerStep; s++) begin
        int n = SamplesPerStep * m + s;
        if (pfba_model_ingress(
                e, s, 0
            ) != y_i[e][n] || pfba_model_ingress(
                e, s, 1
            ) != y_q[e][n]) begin
          $display("ERROR: model ingress elem %0d sample %0d differs", e, n);
          errors++;
        end
      end
      for (int r = 0; r < UserK; r++) begin
        model_checked++;
        if (pfba_model_branch(
                e, r, 0
            ) != st.exp_i[e][r] || pfba_model_branch(
                e, r, 1
            ) != st.exp_q[e][r]) begin
          if (errors < 20) begin
            $display("ERROR: model step %0d elem %0d branch %0d: (%0d, %0d), reference (%0d, %0d)",
                     m, e, r, pfba_model_branch(e, r, 0), pfba_model_branch(e, r, 1),
                     st.exp_i[e][r], st.exp_q[e][r]);
          end
          errors++;
        end
      end
    end
    model_sat += st.sat;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic load_coefs();
    for (int n = 0; n < UserCoefs; n++) begin
      int v;
      // Runs of extreme coefficients let full-scale steps saturate
      if (n % UserK < 16) v = 131071;
      else if (n % UserK < 32) v = -131072;
      else if ($urandom_range(0, 9) == 0) v = -131072;
      else v = $signed($urandom_range(0, 262143)) - 131072;
      coef[n] = v;
      pfba_model_coef(n, v);
      @(negedge clk);
      tbl.valid  = 1'b1;
      tbl.target = TblPfbA;
      tbl.addr   = TblAddrW'(n);
      tbl.data   = TblDataW'(v) & TblDataW'(18'h3FFFF);
    end

    // Indices 3,072 and above are out of range and must leave every
    // coefficient as loaded. Each coefficient gets one such index with its own
    // low bits and the inverted value, so a write that slips past the range
    // check lands on a coefficient that the outputs use.
    for (int n = 0; n < UserCoefs; n++) begin
      @(negedge clk);
      tbl.addr = TblAddrW'(n + AliasStride * (1 + n % AliasSets));
      tbl.data = TblDataW'(~coef[n]) & TblDataW'(18'h3FFFF);
    end
    @(negedge clk);
    tbl.addr = TblAddrW'(UserCoefs);
    tbl.data = '1;
    @(negedge clk);
    tbl.addr = '1;
    @(negedge clk);

    // Another target must be ignored
    tbl.target = TblPfbS;
    tbl.addr   = 15'd5;
    @(negedge clk);
    tbl.valid = 1'b0;
  endtask

  int frame_num = 7;
  int step_num = 250;

  // Raised with a disable, so the stimulus stops as the upstream units would
  bit halted = 1'b0;

  // Steps given to the checker and the drops seen by it
  int steps_sent = 0;
  int drops = 0;

  // The set bit changes only at frame starts, here at every one
  function automatic logic cal_of(int frame);
    return 1'(frame);
  endfunction

  // One vector every ten cycles, tags from the caller
  task automatic send_vector(int n, int sample, bit start, int shift);
    @(negedge clk);
    if (halted) return;
    vec_valid      = 1'b1;
    vec.start      = start;
    vec.tag.cal    = cal_of(frame_num);
    vec.tag.frame  = FrameW'(frame_num);
    vec.tag.step   = StepW'(step_num);
    vec.tag.sample = SampleW'(sample);
    for (int e = 0; e < NumElem; e++) begin
      int vi, vq;
      if (shift == ModelShift) begin
        // Raw samples through the model ingress at unit gain and no delay
        int xi, xq, ingress_sat;
        xi = $signed($urandom_range(0, 16383)) - 8192;
        xq = $signed($urandom_range(0, 16383)) - 8192;
        if ($urandom_range(0, 30) == 0) xi = -8192;
        if ($urandom_range(0, 30) == 0) xq = 8191;
        pfba_model_sample(e, sample, xi, xq);
        ingress_sat = 0;
        vi = sat(rnd(longint'(xi) * 16384, IngShift), IngW, ingress_sat);
        vq = sat(rnd(longint'(xq) * 16384, IngShift), IngW, ingress_sat);
      end else if (shift < 0) begin
        vi = 32767;
        vq = -32767;
      end else begin
        vi = ($signed($urandom_range(0, 65534)) - 32767) >>> shift;
        vq = ($signed($urandom_range(0, 65534)) - 32767) >>> shift;
        if ($urandom_range(0, 50) == 0) vi = 32767;
        if ($urandom_range(0, 50) == 0) vq = -32767;
      end
      vec.data[e].i = IngW'(vi);
      vec.data[e].q = IngW'(vq);
      if (n >= 0) begin
        y_i[e][n] = vi;
        y_q[e][n] = vq;
      end
    end
    @(negedge clk);
    vec_valid = 1'b0;
    for (int c = 0; c < CyclesPerSample - 2 && !halted; c++) @(negedge clk);
  endtask

  task automatic send_step(int m, bit first, int shift);
    step_t st;
    int drops_at_start;
    drops_at_start = drops;
    for (int s = 0; s < SamplesPerStep && !halted; s++) begin
      send_vector(SamplesPerStep * m + s, s, first && (s == 0), shift);
      if (s == 0) begin
        st.tag.cal   = cal_of(frame_num);
        st.tag.start = first;
        st.tag.frame = FrameW'(frame_num);
        st.tag.step  = StepW'(step_num);
      end
      // A step that meets a disable before it is queued is already dropped
      if (s == SamplesPerStep - 1 && drops == drops_at_start) begin
        // Sample 127 was presented at the previous negedge
        st.sent = cycle - CyclesPerSample + 1;
        reference_step(m, st);
        if (shift == ModelShift) compare_model(m, st);
        pending.push_back(st);
        steps_sent++;
      end
    end
    step_num = (step_num + 1) % StepsPerFrame;
    if (step_num == 0) frame_num++;
  endtask

  // ---------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------
  step_t cur;
  bit    cur_valid = 1'b0;
  int    cur_beats = 0;
  int    sat_acc;
  int    steps_dropped = 0;
  int    steps_cut = 0;
  int    off_cycles = 0;
  bit    after_enable = 1'b0;
  int    enables = 0;
  int    clean_starts = 0;

  // Steps in flight are dropped: queued ones never start, a running one stops
  function automatic void drop_steps();
    drops++;
    steps_dropped += pending.size();
    if (cur_valid && cur_beats != StepBeats) steps_cut++;
    pending.delete();
    cur_valid = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      // The unit may still show the beat of its last enabled cycle
      if (!enable && off_cycles > 0) begin
        $display("ERROR: output in disabled cycle %0d", off_cycles + 1);
        errors++;
      end
      if (out.elem == 0 && out.index == 0) begin
        if (cur_valid && cur_beats != StepBeats) begin
          $display("ERROR: step %0d ended after %0d beats", steps_seen - 1, cur_beats);
          errors++;
        end
        if (cur_valid && sat_acc != cur.sat) begin
          $display("ERROR: step %0d: saturation count %0d, expected %0d", steps_seen, sat_acc,
                   cur.sat);
          errors++;
        end
        if (pending.size() == 0) begin
          $display("ERROR: output step without a pending step");
          errors++;
          cur_valid = 1'b0;
        end else begin
          cur = pending.pop_front();
          cur_valid = 1'b1;
          cur_beats = 0;
          steps_seen++;
          sat_acc = 0;
          if (after_enable) clean_starts++;
          after_enable = 1'b0;
          if (latency < 0) latency = int'(cycle - cur.sent);
          else if (latency != int'(cycle - cur.sent)) begin
            $display("ERROR: latency %0d, expected %0d", cycle - cur.sent, latency);
            errors++;
          end
          if (out.tag != cur.tag) begin
            $display("ERROR: tag %p, expected %p", out.tag, cur.tag);
            errors++;
          end
        end
      end else if (!cur_valid) begin
        $display("ERROR: beat of elem %0d branch %0d outside a step", out.elem, out.index);
        errors++;
      end
      if (cur_valid) begin
        cur_beats++;
        sat_acc += int'(evt.sat);
        sat_total += int'(evt.sat);
        if (out.tag != cur.tag) begin
          $display("ERROR: tag changed within a step");
          errors++;
        end
        for (int g = 0; g < NumGroups; g++) begin
          int e, r;
          e = 4 * g + int'(out.elem);
          r = int'(out.index);
          checked++;
          if (int'(out.data[g].i) != cur.exp_i[e][r] || int'(out.data[g].q) != cur.exp_q[e][r]) begin
            if (errors < 20) begin
              $display("ERROR: step %0d elem %0d branch %0d: got (%0d, %0d), expected (%0d, %0d)",
                       steps_seen - 1, e, r, $signed(out.data[g].i), $signed(out.data[g].q),
                       cur.exp_i[e][r], cur.exp_q[e][r]);
            end
            errors++;
          end
        end
      end
    end

    // Disable and enable
    if (rst_n && !enable) begin
      if (off_cycles == 0) drop_steps();
      off_cycles++;
    end else if (rst_n && off_cycles > 0) begin
      off_cycles   = 0;
      after_enable = 1'b1;
      enables++;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    enable    = 1'b0;
    vec_valid = 1'b0;
    vec       = '0;
    tbl       = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    pfba_model_init();
    load_coefs();
    if (pfba_model_load() != 1) begin
      $display("ERROR: model refused the coefficient load");
      errors++;
    end

    // Vectors before the first start are ignored
    enable = 1'b1;
    for (int s = 100; s < 128; s++) send_vector(-1, s, 1'b0, 0);

    // Acquisition 1: longer than the bank count, so the banks wrap
    for (int m = 0; m < 30; m++) begin
      send_step(m, m == 0, (m % 5 == 4) ? -1 : (m % 3 == 0) ? 0 : $urandom_range(2, 6));
    end

    // Half a block, then a restart mid-block
    for (int s = 0; s < 60; s++) send_vector(-1, s, 1'b0, 0);
    frame_num = 100;
    step_num  = 0;
    for (int m = 0; m < 27; m++) begin
      send_step(m, m == 0, $urandom_range(0, 5));
    end

    // Disable while a step is being filtered: its output is cut short
    send_step(27, 1'b0, 0);
    repeat (200) @(negedge clk);
    enable = 1'b0;
    repeat (20) @(negedge clk);
    enable    = 1'b1;
    frame_num = 3;
    step_num  = 17;
    for (int m = 0; m < 4; m++) begin
      send_step(m, m == 0, 1);
    end

    // Reset while a step is being filtered, then a new acquisition
    send_step(4, 1'b0, 2);
    repeat (300) @(negedge clk);
    rst_n = 1'b0;
    drop_steps();
    repeat (3) @(negedge clk);
    if (out_valid) begin
      $display("ERROR: output in reset");
      errors++;
    end
    rst_n = 1'b1;
    frame_num = 0;
    step_num = 0;
    for (int m = 0; m < 3; m++) begin
      send_step(m, m == 0, 0);
    end

    // Disables at random points of a step, counted from sample 127 of the
    // step before. ENABLED is held low for at least three cycles, as the
    // register port does, because one low cycle with a beat in it trips
    // OutContiguous.
    for (int round = 0; round < DisableRounds; round++) begin
      int steps, point, length;
      steps = $urandom_range(1, 3);
      if (round % 4 == 3) point = $urandom_range(0, 16);
      else point = $urandom_range(0, StepCycles - 1);
      length    = (round % 3 == 0) ? 3 : $urandom_range(4, 40);
      frame_num = $urandom_range(0, 1000);
      step_num  = $urandom_range(0, StepsPerFrame - 1);
      // Vectors ahead of the start are ignored after a disable
      if (round > 0) repeat ($urandom_range(0, 3)) send_vector(-1, SamplesPerStep - 1, 1'b0, 0);
      fork
        for (int m = 0; m <= steps && !halted; m++) begin
          send_step(m, m == 0, $urandom_range(0, 6));
        end
        begin
          repeat (steps * StepCycles - CyclesPerSample + 1 + point) @(negedge clk);
          enable = 1'b0;
          halted = 1'b1;
          repeat (length) @(negedge clk);
          enable = 1'b1;
          halted = 1'b0;
        end
      join
    end

    // Raw samples also run through the C model
    frame_num = 40;
    step_num  = 254;
    pfba_model_start(frame_num);
    for (int m = 0; m < ModelSteps; m++) begin
      send_step(m, m == 0, ModelShift);
    end
    repeat (1200) @(negedge clk);

    if (model_checked != ModelSteps * NumElem * UserK) begin
      $display("ERROR: %0d branches compared with the model", model_checked);
      errors++;
    end
    if (pfba_model_counter(CntPfbASat) != longint'(model_sat)) begin
      $display("ERROR: model saturation count %0d, reference %0d", pfba_model_counter(CntPfbASat),
               model_sat);
      errors++;
    end

    if (pending.size() != 0) begin
      $display("ERROR: %0d steps never came out", pending.size());
      errors++;
    end
    if (cur_valid && sat_acc != cur.sat) begin
      $display("ERROR: last step: saturation count %0d, expected %0d", sat_acc, cur.sat);
      errors++;
    end
    if (cur_valid && cur_beats != StepBeats) begin
      $display("ERROR: last step ended after %0d beats", cur_beats);
      errors++;
    end
    // A step cut short by a disable or the reset is counted as seen
    if (steps_seen + steps_dropped != steps_sent) begin
      $display("ERROR: %0d steps seen and %0d dropped, %0d sent", steps_seen, steps_dropped,
               steps_sent);
      errors++;
    end
    if (steps_cut < DisableRounds / 3 || clean_starts < DisableRounds / 2) begin
      $display("ERROR: too few disables met a step (%0d cut, %0d clean starts)", steps_cut,
               clean_starts);
      errors++;
    end
    if (sat_total == 0) begin
      $display("ERROR: no saturation was exercised");
      errors++;
    end
    if (checked < 1000) begin
      $display("ERROR: too few outputs checked (%0d)", checked);
      errors++;
    end
    $display("pfb_a: %0d steps, %0d lane outputs checked, %0d saturations, latency %0d cycles",
             steps_seen, checked, sat_total, latency);
    $display("pfb_a: %0d branches agree with the C model", model_checked);
    $display("pfb_a: %0d enables, %0d clean starts, %0d steps cut, %0d dropped before output",
             enables, clean_starts, steps_cut, steps_dropped);
    if (errors != 0) $fatal(1, "pfb_a: FAIL with %0d errors", errors);
    $display("pfb_a: PASS");
    $finish;
  end

endmodule
