// -----------------------------------------------------------------------------
// tb_gdb_ingress.sv : smoke test of the element ingress
// -----------------------------------------------------------------------------

module tb_gdb_ingress;
  import gdb_pkg::*;

  localparam int FrameSamples = StepsPerFrame * SamplesPerStep;
  localparam int FirstStrobe = 20;
  localparam int CfgChange = FirstStrobe + 1000;
  localparam int SecondFrame = FirstStrobe + FrameSamples;
  localparam int EarlyStrobe = SecondFrame + 2000;
  localparam int PresetAt = EarlyStrobe - 500;
  localparam int BurstAt = EarlyStrobe + 1500;
  localparam int RestartStrobe = EarlyStrobe + 2500;
  localparam int LastSample = RestartStrobe + 1000;
  localparam int ResumeAt = LastSample + 20;
  localparam int ResetAt = ResumeAt + 60;
  localparam int ResetStrobe = ResetAt + 100;
  localparam int MultiAt = ResetStrobe + 300;
  localparam int MultiStrobe = MultiAt + 400;
  localparam int FinalSample = MultiStrobe + 500;
  localparam int NumSamples = FinalSample + 8;
  localparam int BurstLane = 3;
  localparam int BurstLen = 20;
  // Lanes that overflow together share skew and phase
  localparam logic [NumElem-1:0] MultiLanes = NumElem'((1 << 7) | (1 << 9) | (1 << 12));
  localparam int MultiRef = 7;
  localparam int OffLane = 5;
  localparam logic [FrameW-1:0] PresetFrame = 32'hFFFF_FFFE;
  localparam int ModelSteps = 4;
  localparam int ModelVectors = ModelSteps * SamplesPerStep;
  // Calibration sets: two drawn at random and the reset values
  localparam int NumSets = 3;
  localparam int SetReset = 2;

  // ---------------------------------------------------------------------------
  // C model
  // ---------------------------------------------------------------------------
  import "DPI-C" function void ing_model_init();
  import "DPI-C" function void ing_model_reg(
    input int offset,
    input int value
  );
  import "DPI-C" function void ing_model_start(input int frame);
  import "DPI-C" function void ing_model_sample(
    input int elem,
    input int sample,
    input int i,
    input int q
  );
  import "DPI-C" function void ing_model_step();
  import "DPI-C" function int ing_model_output(
    input int elem,
    input int sample,
    input int want_q
  );
  import "DPI-C" function longint ing_model_counter(input int index);

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'b0;
  gdb_cfg_t                                   cfg;
  logic         [NumElem-1:0]                 tvalid;
  logic         [NumElem-1:0]                 tready;
  logic         [NumElem-1:0][ElemTdataW-1:0] tdata;
  logic         [NumElem-1:0]                 tuser;
  logic                                       vec_valid;
  gdb_vec_t                                   vec;
  logic                                       acquired;
  logic         [ FrameW-1:0]                 frame;
  logic                                       preset_done;
  gdb_cal_req_t                               cal_req;
  gdb_cal_evt_t                               cal;
  gdb_ing_evt_t                               evt;

  always #5 clk = ~clk;

  gdb_ingress dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .cal_req_i    (cal_req),
      .elem_tvalid_i(tvalid),
      .elem_tready_o(tready),
      .elem_tdata_i (tdata),
      .elem_tuser_i (tuser),
      .vec_valid_o  (vec_valid),
      .vec_o        (vec),
      .acquired_o   (acquired),
      .frame_o      (frame),
      .preset_done_o(preset_done),
      .cal_o        (cal),
      .evt_o        (evt)
  );

  // ---------------------------------------------------------------------------
  // Stimulus data
  // ---------------------------------------------------------------------------
  int     x_i     [   NumElem] [NumSamples];
  int     x_q     [   NumElem] [NumSamples];
  bit     strobe  [NumSamples];
  longint accepted[   NumElem] [NumSamples];
  int     skew    [   NumElem];
  int     phase   [   NumElem];
  int     gain_i  [   NumSets] [   NumElem];
  int     gain_q  [   NumSets] [   NumElem];
  int     delay   [   NumSets] [   NumElem];

  function automatic int draw_sample();
    case ($urandom_range(
        0, 15
    ))
      0:       return -8192;
      1:       return 8191;
      default: return $signed($urandom_range(0, 16383)) - 8192;
    endcase
  endfunction

  function automatic int draw_gain();
    case ($urandom_range(
        0, 5
    ))
      0:       return 32767;
      1:       return -32768;
      2:       return 16384;
      default: return $signed($urandom_range(0, 65535)) - 32768;
    endcase
  endfunction

  initial begin
    for (int k = 0; k < NumSamples; k++) begin
      for (int e = 0; e < NumElem; e++) begin
        x_i[e][k] = draw_sample();
        x_q[e][k] = draw_sample();
        accepted[e][k] = -1;
      end
      strobe[k] = (k == FirstStrobe) || (k == SecondFrame) || (k == EarlyStrobe) ||
          (k == RestartStrobe) || (k == ResetStrobe) || (k == MultiStrobe);
    end
    for (int e = 0; e < NumElem; e++) begin
      skew[e]  = $urandom_range(0, 2);
      phase[e] = $urandom_range(0, CyclesPerSample - 1);
      for (int c = 0; c < SetReset; c++) begin
        gain_i[c][e] = draw_gain();
        gain_q[c][e] = draw_gain();
        delay[c][e]  = (e == 0) ? 0 : (e == 1) ? MaxDelay : $urandom_range(0, MaxDelay);
      end
      // Set 1 swaps the extreme delays of elements 0 and 1
      if (e < 2) delay[1][e] = MaxDelay - delay[0][e];
      gain_i[SetReset][e] = 16384;
      gain_q[SetReset][e] = 0;
      delay[SetReset][e]  = 0;
    end
    for (int e = 0; e < NumElem; e++) begin
      if (MultiLanes[e]) begin
        skew[e]  = skew[MultiRef];
        phase[e] = phase[MultiRef];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference arithmetic
  // ---------------------------------------------------------------------------
  `include "gdb_tb_arith.svh"

  // ---------------------------------------------------------------------------
  // Lane drivers
  // ---------------------------------------------------------------------------
  longint               cycle = 0;
  int                   slot_k                                 [NumElem];
  bit                   driving = 1'b0;
  longint               burst_cycle = -1;
  int                   burst_base = 0;
  int                   burst_acq = -1;
  int                   burst_ref = BurstLane;
  logic   [NumElem-1:0] burst_lanes = NumElem'(1 << BurstLane);
  int                   last_sent                              [NumElem];

  // About four times a passing run of 396,770 cycles
  localparam int unsigned WatchdogCycles = 1_600_000;
  `include "gdb_tb_watchdog.svh"

  always @(negedge clk) begin
    for (int e = 0; e < NumElem; e++) begin
      longint rel;
      int k;
      rel = cycle + 1 - 10 - phase[e];
      tvalid[e] = 1'b0;
      tuser[e] = 1'b0;
      tdata[e] = $urandom;
      slot_k[e] = -1;
      if (driving && rel >= 0 && rel % CyclesPerSample == 0) begin
        k = int'(rel / CyclesPerSample) - skew[e];
        // Samples sent early by the burst are not sent again
        if (burst_lanes[e] && burst_cycle >= 0 && k >= burst_base && k < burst_base + BurstLen) begin
          k = -1;
        end
        if (k >= 0 && k < NumSamples) begin
          tvalid[e] = 1'b1;
          tuser[e] = strobe[k];
          tdata[e][ElemInW-1:0] = ElemInW'(x_i[e][k]);
          tdata[e][16+:ElemInW] = ElemInW'(x_q[e][k]);
          slot_k[e] = k;
        end
      end
      // Burst lanes send their next samples back to back and overflow
      if (burst_lanes[e] && burst_cycle >= 0 && cycle + 1 >= burst_cycle &&
          cycle + 1 < burst_cycle + BurstLen) begin
        k = burst_base + int'(cycle + 1 - burst_cycle);
        tvalid[e] = 1'b1;
        tuser[e] = strobe[k];
        tdata[e][ElemInW-1:0] = ElemInW'(x_i[e][k]);
        tdata[e][16+:ElemInW] = ElemInW'(x_q[e][k]);
        slot_k[e] = k;
      end
      if (tvalid[e]) last_sent[e] = slot_k[e];
    end
  end

  // ---------------------------------------------------------------------------
  // Checker
  // ---------------------------------------------------------------------------
  // Expected active set and set bit of the first frame and of the later ones
  typedef struct {
    int                k0;
    logic [FrameW-1:0] frame;
    int                set0;
    bit                cal0;
    int                set1;
    bit                cal1;
  } acq_t;

  int   dut_i               [NumElem] [ModelVectors];
  int   dut_q               [NumElem] [ModelVectors];
  int   dut_seen = 0;
  acq_t acq_list            [      $];
  acq_t acq;
  bit   acq_valid = 1'b0;
  int   n_vec = 0;
  int   errors = 0;
  int   vectors = 0;
  int   latency = -1;
  int   clip_exp            [NumElem];
  int   clip_got            [NumElem];
  int   sat_exp = 0;
  int   sat_got = 0;
  int   misalign_got = 0;
  int   overflow_got = 0;
  int   overflow_widest = 0;
  bit   rst_seen = 1'b0;
  bit   rst_held = 1'b0;
  int   preset_pulses = 0;
  int   last_k = -1;

  // Calibration outcomes seen on cal_o
  typedef enum int {
    CalNone,
    CalAccepted,
    CalAdopted,
    CalLate,
    CalCancelled
  } cal_kind_e;

  int        cal_count            [CalCancelled+1];
  cal_kind_e cal_last = CalNone;
  longint    cal_last_cycle = -1;
  longint    cal_adopt_cycle = -1;
  bit        cal_set_prev = 1'b0;

  function automatic cal_kind_e cal_kind();
    if (cal.accepted) return CalAccepted;
    if (cal.adopted) return CalAdopted;
    if (cal.late) return CalLate;
    if (cal.cancelled) return CalCancelled;
    return CalNone;
  endfunction

  task automatic check_vector();
    int k, set, frame_index;
    longint last;
    gdb_vtag_t tag;
    if (!vec.start && !acq_valid) return;
    if (vec.start) begin
      if (acq_list.size() == 0) begin
        $display("ERROR: unexpected acquisition start at cycle %0d", cycle);
        errors++;
        return;
      end
      acq = acq_list.pop_front();
      acq_valid = 1'b1;
      n_vec = 0;
    end else begin
      n_vec++;
    end
    k = acq.k0 + n_vec;
    last_k = k;
    frame_index = n_vec / FrameSamples;
    set = (frame_index == 0) ? acq.set0 : acq.set1;
    tag.cal = (frame_index == 0) ? acq.cal0 : acq.cal1;
    tag.frame = acq.frame + FrameW'(frame_index);
    tag.step = StepW'((n_vec / SamplesPerStep) % StepsPerFrame);
    tag.sample = SampleW'(n_vec % SamplesPerStep);
    if (acq.k0 == FirstStrobe && n_vec < ModelVectors) begin
      for (int e = 0; e < NumElem; e++) begin
        dut_i[e][n_vec] = int'(vec.data[e].i);
        dut_q[e][n_vec] = int'(vec.data[e].q);
      end
      dut_seen++;
    end
    if (vec.tag != tag) begin
      $display("ERROR: vector %0d tag %p, expected %p", k, vec.tag, tag);
      errors++;
    end

    // Latency from the last enabled lane
    last = -1;
    for (int e = 0; e < NumElem; e++) begin
      if (cfg.lane_en[e] && accepted[e][k] > last) last = accepted[e][k];
    end
    if (last < 0) begin
      $display("ERROR: vector %0d has no accepted samples", k);
      errors++;
    end else if (burst_cycle >= 0 && acq.k0 == burst_acq && k >= burst_base) begin
      // The burst lanes are off the nominal rate, so the latency is not fixed here
    end else if (latency < 0) begin
      latency = int'(cycle - last);
    end else if (latency != int'(cycle - last)) begin
      $display("ERROR: vector %0d latency %0d, expected %0d", k, cycle - last, latency);
      errors++;
    end

    // An adoption at a frame start lies between its strobe and its first vector
    if ((k == FirstStrobe || k == MultiStrobe) && (cal_adopt_cycle <= last ||
                                                   cal_adopt_cycle >= cycle)) begin
      $display("ERROR: vector %0d: adoption in cycle %0d, strobe taken %0d, vector %0d", k,
               cal_adopt_cycle, last, cycle);
      errors++;
    end

    for (int e = 0; e < NumElem; e++) begin
      int xi, xq, d, yi, yq;
      longint pi, pq;
      xi = 0;
      xq = 0;
      d  = delay[set][e];
      if (cfg.lane_en[e]) begin
        if (x_i[e][k] == -8192 || x_i[e][k] == 8191 || x_q[e][k] == -8192 || x_q[e][k] == 8191)
          clip_exp[e]++;
        if (k - d >= acq.k0) begin
          xi = x_i[e][k-d];
          xq = x_q[e][k-d];
        end
      end
      pi = longint'(xi) * gain_i[set][e] - longint'(xq) * gain_q[set][e];
      pq = longint'(xi) * gain_q[set][e] + longint'(xq) * gain_i[set][e];
      yi = sat(rnd(pi, IngShift), IngW, sat_exp);
      yq = sat(rnd(pq, IngShift), IngW, sat_exp);
      if (int'(vec.data[e].i) != yi || int'(vec.data[e].q) != yq) begin
        if (errors < 20) begin
          $display("ERROR: vector %0d elem %0d: got (%0d, %0d), expected (%0d, %0d)", k, e,
                   vec.data[e].i, vec.data[e].q, yi, yq);
        end
        errors++;
      end
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int e = 0; e < NumElem; e++) begin
        if (tvalid[e] && tready[e] && slot_k[e] >= 0) accepted[e][slot_k[e]] = cycle;
        clip_got[e] += int'(evt.clip[e]);
      end
      sat_got += int'(evt.gain_sat);
      misalign_got += int'(evt.misalign);
      overflow_got += $countones(evt.overflow);
      if ($countones(evt.overflow) > overflow_widest) overflow_widest = $countones(evt.overflow);
      if ((evt.overflow & ~burst_lanes) != '0) begin
        $display("ERROR: overflow %b outside the burst lanes %b", evt.overflow, burst_lanes);
        errors++;
      end
      if (preset_done) begin
        preset_pulses++;
        cfg.preset_valid <= 1'b0;
      end
      if (cal_kind() != CalNone) begin
        cal_count[cal_kind()]++;
        cal_last = cal_kind();
        cal_last_cycle = cycle;
        if (cal.adopted) cal_adopt_cycle = cycle;
      end
      if ($countones({cal.accepted, cal.adopted, cal.late, cal.cancelled}) > 1) begin
        $display("ERROR: several calibration outcomes in cycle %0d: %p", cycle, cal);
        errors++;
      end
      if (cal.set != cal_set_prev && !cal.adopted) begin
        $display("ERROR: set bit changed without an adoption in cycle %0d", cycle);
        errors++;
      end
      cal_set_prev = cal.set;
      if (vec_valid) begin
        vectors++;
        check_vector();
      end
      // TREADY comes from a flop, so it is set one cycle after the reset
      if (rst_seen && tready != '1) begin
        $display("ERROR: TREADY low out of reset");
        errors++;
      end
      if (!rst_seen && tready != '0) begin
        $display("ERROR: TREADY high in the first cycle out of reset");
        errors++;
      end
      rst_seen = 1'b1;
    end else begin
      // The flop starts unknown in simulation, until the first clock in reset
      if (rst_held && tready != '0) begin
        $display("ERROR: TREADY high in reset");
        errors++;
      end
      rst_seen = 1'b0;
      rst_held = 1'b1;
      // Reset makes set 0 active
      cal_set_prev = 1'b0;
    end
  end

  // The first steps of the first acquisition through the C model
  task automatic compare_model();
    int mismatches = 0;
    ing_model_init();
    ing_model_reg('h048, int'(cfg.lane_en));
    for (int e = 0; e < NumElem; e++) begin
      ing_model_reg('h080 + 4 * e, {gain_q[1][e][15:0], gain_i[1][e][15:0]});
      ing_model_reg('h0C0 + 4 * e, delay[1][e]);
    end

    // The model is disabled here, so CAL_ADOPT takes the standby set at once
    ing_model_reg('h070, 0);
    ing_model_start(0);
    for (int m = 0; m < ModelSteps; m++) begin
      for (int e = 0; e < NumElem; e++) begin
        for (int s = 0; s < SamplesPerStep; s++) begin
          int k;
          k = FirstStrobe + SamplesPerStep * m + s;
          ing_model_sample(e, s, x_i[e][k], x_q[e][k]);
        end
      end
      ing_model_step();
      for (int e = 0; e < NumElem; e++) begin
        for (int s = 0; s < SamplesPerStep; s++) begin
          int n;
          n = SamplesPerStep * m + s;
          if (ing_model_output(
                  e, s, 0
              ) != dut_i[e][n] || ing_model_output(
                  e, s, 1
              ) != dut_q[e][n]) begin
            if (mismatches < 10) begin
              $display("ERROR: model vector %0d elem %0d: (%0d, %0d), DUT (%0d, %0d)", n, e,
                       ing_model_output(e, s, 0), ing_model_output(e, s, 1), dut_i[e][n],
                       dut_q[e][n]);
            end
            mismatches++;
          end
        end
      end
    end
    if (dut_seen != ModelVectors) begin
      $display("ERROR: %0d vectors kept for the model comparison", dut_seen);
      errors++;
    end
    if (ing_model_counter(CntIngGainSat) == 0) begin
      $display("ERROR: no gain saturation in the model comparison");
      errors++;
    end
    errors += mismatches;
    $display("ingress: %0d vectors compared with the C model, %0d differ", ModelVectors,
             mismatches);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic wait_sample(int k);
    while (cycle < 10 + longint'(k) * CyclesPerSample) @(negedge clk);
  endtask

  // Standby set written through ELEM_GAIN and ELEM_DELAY
  task automatic set_standby(int c);
    for (int e = 0; e < NumElem; e++) begin
      cfg.gain[e].i = IngW'(gain_i[c][e]);
      cfg.gain[e].q = IngW'(gain_q[c][e]);
      cfg.delay[e]  = DelayW'(delay[c][e]);
    end
  endtask

  // One request, with its outcome in the next cycle
  task automatic cal_request(bit next, logic [FrameW-1:0] target, cal_kind_e wanted, string what);
    cal_req = '{valid: 1'b1, next: next, frame: target};
    @(negedge clk);
    cal_req = '0;
    if (cal_kind() != wanted) begin
      $display("ERROR: %s: outcome %s, expected %s", what, cal_kind().name(), wanted.name());
      errors++;
    end
  endtask

  // A request in the cycle of the next frame start
  task automatic cal_request_at_frame_start(bit next, logic [FrameW-1:0] target, cal_kind_e wanted,
                                            string what);
    do begin
      @(negedge clk);
      #1;
    end while (!dut.frame_start);
    cal_request(next, target, wanted, what);
  endtask

  // Outcome of a pending adoption decided at a frame start since cycle since
  task automatic cal_expect_last(cal_kind_e wanted, longint since, string what);
    if (cal_last != wanted || cal_last_cycle < since) begin
      $display("ERROR: %s: last outcome %s in cycle %0d, expected %s after cycle %0d", what,
               cal_last.name(), cal_last_cycle, wanted.name(), since);
      errors++;
    end
  endtask

  task automatic cal_expect_set(bit set, string what);
    if (cal.set != set) begin
      $display("ERROR: %s: set bit %0b, expected %0b", what, cal.set, set);
      errors++;
    end
  endtask

  task automatic check_counts(int last_exp, int misalign_exp, int overflow_exp);
    if (last_k < last_exp - 4) begin
      $display("ERROR: last vector %0d, expected about %0d", last_k, last_exp);
      errors++;
    end
    for (int e = 0; e < NumElem; e++) begin
      if (clip_got[e] != clip_exp[e]) begin
        $display("ERROR: clip count of element %0d is %0d, expected %0d", e, clip_got[e],
                 clip_exp[e]);
        errors++;
      end
    end
    if (sat_got != sat_exp || sat_exp == 0) begin
      $display("ERROR: gain saturations %0d, expected %0d (must be non-zero)", sat_got, sat_exp);
      errors++;
    end
    if (misalign_got != misalign_exp || overflow_got != overflow_exp) begin
      $display("ERROR: misalign %0d overflow %0d, expected %0d and %0d", misalign_got,
               overflow_got, misalign_exp, overflow_exp);
      errors++;
    end
  endtask

  initial begin
    longint mark;
    for (int e = 0; e < NumElem; e++) begin
      clip_exp[e] = 0;
      clip_got[e] = 0;
    end
    for (int c = 0; c <= CalCancelled; c++) cal_count[c] = 0;
    cfg = '0;
    cfg.lane_en = '1;
    cfg.lane_en[OffLane] = 1'b0;
    cal_req = '0;
    tvalid = '0;
    tuser = '0;
    tdata = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    set_standby(0);
    driving = 1'b1;

    // Samples before the enable and before the strobe are dropped
    wait_sample(10);
    if (vectors != 0 || acquired) begin
      $display("ERROR: output while disabled");
      errors++;
    end

    // While disabled an adoption takes effect at once, whatever the frame
    cal_expect_set(1'b0, "set after reset");
    cal_request(1'b0, 32'd5, CalAdopted, "adopt while disabled");
    cal_expect_set(1'b1, "set after the adoption while disabled");

    // Enabled and not yet acquired, set 1 is adopted at the first frame start
    cfg.enable = 1'b1;
    set_standby(1);
    acq_list.push_back('{k0: FirstStrobe, frame: '0, set0: 1, cal0: 1'b0, set1: 1, cal1: 1'b0
                       });
    repeat (2) @(negedge clk);
    mark = cycle;
    cal_request(1'b1, 32'd0, CalAccepted, "next frame start before the first strobe");

    // Standby writes alone change nothing, frames already started are late
    wait_sample(CfgChange);
    if (!acquired) begin
      $display("ERROR: not acquired after the first strobe");
      errors++;
    end
    cal_expect_last(CalAdopted, mark, "adoption at the first frame start");
    cal_expect_set(1'b0, "set after the first frame start");
    set_standby(0);
    cal_request(1'b0, 32'd0, CalLate, "current frame");
    cal_request(1'b0, 32'hFFFF_FFFF, CalLate, "frame before the current one");

    // The frame start of frame 1 does not see a request of its own cycle
    cal_request_at_frame_start(1'b0, 32'd1, CalLate, "frame 1 named at its frame start");

    // A named frame waits
    wait_sample(SecondFrame + 200);
    cal_request(1'b0, 32'd3, CalAccepted, "frame 3");
    mark = cycle;

    // Preset, then an early strobe on every lane restarts with it
    wait_sample(PresetAt);
    if (frame != 32'd1) begin
      $display("ERROR: frame count %0d, expected 1", frame);
      errors++;
    end
    cfg.preset_valid = 1'b1;
    cfg.preset_frame = PresetFrame;
    acq_list.push_back('{k0: EarlyStrobe, frame: PresetFrame, set0: 1, cal0: 1'b0, set1: 1,
                       cal1: 1'b0});

    // Overflow on one lane stops the run until the next strobe
    wait_sample(BurstAt);
    if (frame != PresetFrame || misalign_got != 1 || preset_pulses != 1) begin
      $display("ERROR: after early strobe frame %0h misalign %0d preset pulses %0d", frame,
               misalign_got, preset_pulses);
      errors++;
    end
    cal_expect_last(CalCancelled, mark, "adoption at a preset frame start");
    burst_base  = last_sent[burst_ref] + 1;
    burst_acq   = EarlyStrobe;
    burst_cycle = cycle + 3;
    acq_list.push_back('{k0: RestartStrobe, frame: PresetFrame + 1, set0: 1, cal0: 1'b0,
                       set1: 1, cal1: 1'b0});
    wait_sample(BurstAt + 50);
    if (acquired || overflow_got != 1 || overflow_widest != 1) begin
      $display("ERROR: overflow %0d, acquired %0b", overflow_got, acquired);
      errors++;
    end

    // Not acquired, so a frame already past waits and is late at the restart
    cal_request(1'b0, PresetFrame, CalAccepted, "past frame while not acquired");
    mark = cycle;

    // Stop the lanes and drain
    wait_sample(LastSample);
    driving = 1'b0;
    repeat (60) @(negedge clk);
    check_counts(LastSample, 1, 1);
    cal_expect_last(CalLate, mark, "past frame at the restart");
    cal_expect_set(1'b0, "set after the late adoption");

    // Resume with a gap in the streams, then reset in mid-traffic. Vectors
    // across the gap are not checked. Numbering starts again at 0.
    acq_valid = 1'b0;
    wait_sample(ResumeAt);
    driving = 1'b1;
    wait_sample(ResetAt);
    rst_n = 1'b0;
    cfg.preset_valid = 1'b0;
    repeat (3) @(negedge clk);
    if (vec_valid || acquired) begin
      $display("ERROR: output in reset");
      errors++;
    end
    rst_n = 1'b1;
    for (int e = 0; e < NumElem; e++) begin
      clip_exp[e] = 0;
      clip_got[e] = 0;
    end
    sat_exp = 0;
    sat_got = 0;
    misalign_got = 0;
    overflow_got = 0;
    acq_list.push_back('{k0: ResetStrobe, frame: '0, set0: SetReset, cal0: 1'b0,
                       set1: SetReset, cal1: 1'b0});

    // Frame 1 waits over the frame start of frame 0
    repeat (8) @(negedge clk);
    mark = cycle;
    cal_request(1'b0, 32'd1, CalAccepted, "frame 1 after reset");
    wait_sample(ResetStrobe + 20);
    if (!acquired || frame != '0) begin
      $display("ERROR: after reset acquired %0b frame %0h", acquired, frame);
      errors++;
    end
    cal_expect_last(CalAccepted, mark, "frame 1 still pending at frame 0");

    // Three lanes overflow in the same cycle and count three
    wait_sample(MultiAt);
    burst_ref = MultiRef;
    burst_base = last_sent[burst_ref] + 1;
    burst_acq = ResetStrobe;
    overflow_widest = 0;
    burst_lanes = MultiLanes;
    burst_cycle = cycle + 3;
    acq_list.push_back('{k0: MultiStrobe, frame: FrameW'(1), set0: 0, cal0: 1'b1, set1: 0,
                       cal1: 1'b1});
    wait_sample(MultiAt + 50);
    if (acquired || overflow_got != $countones(
            MultiLanes
        ) || overflow_widest != $countones(
            MultiLanes
        )) begin
      $display("ERROR: overflow %0d, %0d lanes in one cycle, expected %0d in one, acquired %0b",
               overflow_got, overflow_widest, $countones(MultiLanes), acquired);
      errors++;
    end

    // Adopted at frame 1, then a pending adoption is cancelled by the disable
    wait_sample(MultiStrobe + 100);
    cal_expect_last(CalAdopted, mark, "adoption at frame 1");
    cal_expect_set(1'b1, "set after the named adoption");
    cal_request(1'b1, 32'd0, CalAccepted, "next frame start before the disable");
    mark = cycle;

    // Stop the lanes, drain, then disable
    wait_sample(FinalSample);
    driving = 1'b0;
    repeat (60) @(negedge clk);
    cfg.enable = 1'b0;
    repeat (20) @(negedge clk);
    cal_expect_last(CalCancelled, mark, "pending adoption at the disable");

    // A request in the cycle ENABLED clears is judged as enabled, then cancelled
    cfg.enable = 1'b1;
    repeat (20) @(negedge clk);
    cfg.enable = 1'b0;
    cal_request(1'b1, 32'd0, CalCancelled, "request in the cycle ENABLED clears");
    repeat (4) @(negedge clk);
    cal_expect_set(1'b1, "set after the cancelled adoptions");
    cal_request(1'b1, 32'd0, CalAdopted, "second adoption while disabled");
    cal_expect_set(1'b0, "set after the second adoption while disabled");
    @(negedge clk);
    if (cal_count[CalAccepted] != 5 || cal_count[CalAdopted] != 4 || cal_count[CalLate] != 4 ||
        cal_count[CalCancelled] != 3) begin
      $display("ERROR: outcomes accepted %0d adopted %0d late %0d cancelled %0d, expected 5 4 4 3",
               cal_count[CalAccepted], cal_count[CalAdopted], cal_count[CalLate],
               cal_count[CalCancelled]);
      errors++;
    end
    check_counts(FinalSample, 0, $countones(MultiLanes));
    if (acq_list.size() != 0) begin
      $display("ERROR: %0d acquisitions never started", acq_list.size());
      errors++;
    end
    if (acquired) begin
      $display("ERROR: acquired after disable");
      errors++;
    end
    compare_model();
    if (vectors < 30000) begin
      $display("ERROR: too few vectors (%0d)", vectors);
      errors++;
    end
    $display("ingress: %0d vectors, %0d gain saturations, latency %0d cycles", vectors, sat_got,
             latency);
    if (errors != 0) $fatal(1, "ingress: FAIL with %0d errors", errors);
    $display("ingress: PASS");
    $finish;
  end

endmodule
