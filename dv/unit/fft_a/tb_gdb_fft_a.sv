// -----------------------------------------------------------------------------
// tb_gdb_fft_a.sv : analysis FFT unit testbench
// -----------------------------------------------------------------------------

module tb_gdb_fft_a;

  import gdb_pkg::*;
  import gdb_fft_a_pkg::*;

  import "DPI-C" function int gdb_ref_fft_a(
    input  int in_iq [2*UserK],
    input  int scale,
    input  int step,
    output int out_iq[2*UserK]
  );

  localparam int unsigned Points = FftAPoints;
  localparam int unsigned StepLen = ElemPerGroup * Points;
  localparam int unsigned Gap = StepCycles - StepLen;
  localparam int Full = 131071;

  // Events of a step start no earlier than this after its first input
  localparam int unsigned EvtLead = Points / 2;

  // Steps cut by the disables of the test
  localparam int unsigned ExpectCut = 5;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------
  longint cycle = 0;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b1;
  logic [FftAStages-1:0] scale;
  logic in_valid;
  gdb_lane4_t in_lane;
  logic out_valid;
  gdb_lane4_t out_lane;
  gdb_ffta_evt_t evt;

  always #1 clk = ~clk;

  // Cycles count rising edges, the testbench drives and samples on falling ones
  always @(posedge clk) cycle++;

  // About four times a passing run of 374,439 cycles
  localparam int unsigned WatchdogCycles = 1_500_000;
  `include "gdb_tb_watchdog.svh"

  gdb_fft_a u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .enable_i   (enable),
      .scale_i    (scale),
      .in_valid_i (in_valid),
      .in_i       (in_lane),
      .out_valid_o(out_valid),
      .out_o      (out_lane),
      .evt_o      (evt)
  );

  // ---------------------------------------------------------------------------
  // Step records
  // ---------------------------------------------------------------------------
  class step_rec;
    string     name;
    gdb_stag_t tag;
    int        scale;
    int        expect_iq  [NumGroups][ElemPerGroup][2*Points];
    int        expect_sat;
    int        seen_sat;
    bit        joined;
    longint    start;
    bit        cut;
    longint    cut_cycle;
    int        beats;
  endclass

  step_rec steps[$];
  step_rec pending[$];
  int errors = 0;
  int checked = 0;
  int out_pos = 0;
  int stim[NumGroups][ElemPerGroup][2*Points];

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR: %s", what);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus shapes
  // ---------------------------------------------------------------------------
  function automatic int rand_range(input int amplitude);
    return int'($urandom_range(2 * amplitude)) - amplitude;
  endfunction

  function automatic void fill_random(input int g, input int e, input int amplitude);
    for (int k = 0; k < 2 * Points; k++) stim[g][e][k] = rand_range(amplitude);
  endfunction

  function automatic void fill_const(input int g, input int e, input int re, input int im);
    for (int r = 0; r < Points; r++) begin
      stim[g][e][2*r]   = re;
      stim[g][e][2*r+1] = im;
    end
  endfunction

  function automatic void fill_impulse(input int g, input int e, input int at, input int re,
                                       input int im);
    fill_const(g, e, 0, 0);
    stim[g][e][2*at]   = re;
    stim[g][e][2*at+1] = im;
  endfunction

  function automatic int fit18(input int value);
    return (value > Full) ? Full : (value < -Full - 1) ? -Full - 1 : value;
  endfunction

  function automatic void fill_tone(input int g, input int e, input real bin, input real amplitude);
    for (int r = 0; r < Points; r++) begin
      real angle = 2.0 * 3.14159265358979323846 * bin * r / Points;
      stim[g][e][2*r]   = fit18(int'($floor(amplitude * $cos(angle) + 0.5)));
      stim[g][e][2*r+1] = fit18(int'($floor(amplitude * $sin(angle) + 0.5)));
    end
  endfunction

  function automatic void fill_all_random(input int amplitude);
    for (int g = 0; g < NumGroups; g++) begin
      for (int e = 0; e < ElemPerGroup; e++) fill_random(g, e, amplitude);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  logic [StepW-1:0] step_num = 8'd1;
  logic [FrameW-1:0] frame_num = 32'd7;
  bit first_step = 1'b1;

  // The set bit flips at every step, faster than any adoption, so a tag that
  // leaves with the wrong step is caught
  bit cal_set = 1'b0;

  function automatic void scramble_input();
    in_lane = gdb_lane4_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
  endfunction

  // With cut_at below StepLen the enable clears in the cycle that shows input
  // cut_at, which is the last input shown as gdb_pfb_a does, and stays clear
  // for off cycles.
  task automatic drive_step(input string name, input int sched, input int gap,
                            input int cut_at = StepLen, input int off = 0);
    step_rec rec = new();
    int in_buf[2*Points];
    int out_buf[2*Points];
    rec.name = name;
    rec.scale = sched;
    rec.tag = '{cal: cal_set, start: first_step, frame: frame_num, step: step_num};
    rec.expect_sat = 0;
    rec.seen_sat = 0;
    rec.cut = 1'b0;
    rec.beats = 0;
    // Without the usual gap the events of two steps overlap and are compared together
    rec.joined = gap < int'(Gap);
    for (int g = 0; g < NumGroups; g++) begin
      for (int e = 0; e < ElemPerGroup; e++) begin
        in_buf = stim[g][e];
        rec.expect_sat += gdb_ref_fft_a(in_buf, sched, int'(step_num), out_buf);
        rec.expect_iq[g][e] = out_buf;
      end
    end
    first_step = 1'b0;
    cal_set = !cal_set;
    if (step_num == 8'd255) frame_num++;
    step_num++;

    for (int c = 0; c < StepLen; c++) begin
      @(negedge clk);
      if (c == 0) begin
        rec.start = cycle;
        steps.push_back(rec);
        pending.push_back(rec);
      end
      in_valid = 1'b1;
      in_lane.tag = rec.tag;
      in_lane.elem = 2'(c / Points);
      in_lane.index = 8'(c % Points);
      for (int g = 0; g < NumGroups; g++) begin
        in_lane.data[g].i = 18'(stim[g][c/Points][2*(c%Points)]);
        in_lane.data[g].q = 18'(stim[g][c/Points][2*(c%Points)+1]);
      end
      // The schedule is only sampled with the first input
      scale = (c == 0) ? 8'(sched) : 8'($urandom);
      if (c == cut_at) begin
        enable = 1'b0;
        break;
      end
    end
    if (cut_at < int'(StepLen)) end_cut(off);
    for (int c = 0; c < gap; c++) begin
      @(negedge clk);
      in_valid = 1'b0;
      scramble_input();
      scale = 8'($urandom);
    end
  endtask

  `include "gdb_fft_flush_lib.svh"

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    step_rec rec;
    int e, i, exp_i, exp_q, owner;
    if (rst_n && !enable_taken) begin
      take_flush();
    end else if (rst_n) begin
      if (out_valid) begin
        if (pending.size() == 0) begin
          fail($sformatf("output without a pending step at cycle %0d", cycle));
        end else begin
          rec = pending[0];
          e   = out_pos / Points;
          i   = out_pos % Points;
          if (out_pos == 0 && cycle - rec.start != longint'(FftALatency)) begin
            fail($sformatf("%s: latency %0d, expected %0d", rec.name, cycle - rec.start, FftALatency
                 ));
          end
          if (out_lane.tag != rec.tag || out_lane.elem != 2'(e) || out_lane.index != 8'(i)) begin
            fail($sformatf(
                 "%s: sideband elem %0d index %0d tag %h, expected %0d %0d %h",
                 rec.name,
                 out_lane.elem,
                 out_lane.index,
                 out_lane.tag,
                 e,
                 i,
                 rec.tag
                 ));
          end
          for (int g = 0; g < NumGroups; g++) begin
            exp_i = rec.expect_iq[g][e][2*i];
            exp_q = rec.expect_iq[g][e][2*i+1];
            if (int'(out_lane.data[g].i) != exp_i || int'(out_lane.data[g].q) != exp_q) begin
              fail($sformatf(
                   "%s: lane %0d elem %0d pos %0d: got (%0d, %0d), expected (%0d, %0d)",
                   rec.name,
                   g,
                   e,
                   i,
                   int'(out_lane.data[g].i),
                   int'(out_lane.data[g].q),
                   exp_i,
                   exp_q
                   ));
            end
          end
          checked++;
          rec.beats++;
          out_pos++;
          if (out_pos == StepLen) begin
            out_pos = 0;
            void'(pending.pop_front());
          end
        end
      end else if (out_pos != 0) begin
        fail($sformatf("output gap inside a step at cycle %0d", cycle));
      end
      if (evt.sat != 0) begin
        owner = -1;
        foreach (steps[j]) if (steps[j].start + EvtLead <= cycle) owner = j;
        take_sat(owner);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  initial begin
    int amplitude;
    in_valid = 1'b0;
    in_lane  = '0;
    scale    = '1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Step right after reset, delay lines hold random words
    fill_all_random(Full);
    drive_step("after reset", 8'hff, Gap);

    // Impulses
    for (int g = 0; g < NumGroups; g++) begin
      fill_impulse(g, 0, 0, 1000, -3000);
      fill_impulse(g, 1, 1, Full, Full);
      fill_impulse(g, 2, 37 + g, -Full, 12345);
      fill_impulse(g, 3, 255 - g, 99999, -77777);
    end
    drive_step("impulses scaled", 8'hff, Gap);
    drive_step("impulses unscaled", 8'h00, Gap);
    drive_step("impulses mixed", 8'h5a, Gap);

    // Tones
    for (int g = 0; g < NumGroups; g++) begin
      fill_tone(g, 0, 1.0, 100000.0);
      fill_tone(g, 1, real'(17 + 40 * g), 65000.0);
      fill_tone(g, 2, 128.0, 131071.0);
      fill_tone(g, 3, 3.37 + g, 90000.0);
    end
    drive_step("tones", 8'hff, Gap);
    drive_step("tones odd step", 8'hff, Gap);
    for (int g = 0; g < NumGroups; g++) begin
      for (int e = 0; e < ElemPerGroup; e++) fill_tone(g, e, real'(4 * g + e), 300.0);
    end
    drive_step("small tones unscaled", 8'h00, Gap);

    // Random
    for (int n = 0; n < 8; n++) begin
      fill_all_random(Full >> (2 * n % 17));
      drive_step($sformatf("random %0d", n), 8'($urandom), Gap);
    end

    // Full-scale inputs that saturate
    for (int g = 0; g < NumGroups; g++) begin
      fill_const(g, 0, Full, Full);
      fill_const(g, 1, -Full, Full);
      for (int r = 0; r < Points; r++) begin
        stim[g][2][2*r]   = (r % 2 == 0) ? Full : -Full;
        stim[g][2][2*r+1] = (r % 4 < 2) ? -Full : Full;
      end
      fill_random(g, 3, Full);
      for (int k = 0; k < 2 * Points; k++) stim[g][3][k] = stim[g][3][k] < 0 ? -Full : Full;
    end
    drive_step("full scale unscaled", 8'h00, Gap);
    drive_step("full scale partly scaled", 8'h81, Gap);

    // Most negative code at the input, and driven into odd bins of an odd step
    if (step_num[0] == 1'b0) begin
      fill_all_random(1000);
      drive_step("parity filler", 8'hff, Gap);
    end
    for (int g = 0; g < NumGroups; g++) begin
      fill_impulse(g, 0, 0, -131072, -131072);
      fill_const(g, 1, -131072, -131072);
      fill_tone(g, 2, 1.0, -512.0);
      fill_tone(g, 3, real'(2 * g + 1), -131072.0);
    end
    drive_step("most negative, odd step, unscaled", 8'h00, Gap);
    drive_step("most negative, even step, unscaled", 8'h00, Gap);
    drive_step("most negative, odd step, scaled", 8'hff, Gap);

    // Every schedule
    for (int sched = 0; sched < 256; sched++) begin
      amplitude = Full >> ($urandom_range(10));
      fill_all_random(amplitude);
      drive_step($sformatf("schedule %02h", sched), sched, Gap);
    end

    // Long idle gap, then steps back to back again
    fill_all_random(Full);
    drive_step("before idle", 8'hf0, 3000);
    fill_all_random(Full);
    drive_step("after idle", 8'h0f, Gap);
    fill_all_random(5000);
    drive_step("no gap", 8'h00, 0);
    fill_all_random(Full);
    drive_step("no gap again", 8'h55, 0);
    fill_all_random(Full);
    drive_step("last before the disables", 8'h3c, Gap);

    // Disable in mid-input for a long and for a single cycle, each followed
    // by steps that must start at position 0 with the usual latency
    fill_all_random(Full);
    drive_step("cut in input", 8'hff, 0, 300, 40);
    fill_all_random(Full);
    drive_step("after the long disable", 8'h0f, Gap);
    fill_all_random(Full);
    drive_step("cut for one cycle", 8'h00, 0, 777, 0);
    fill_all_random(Full);
    drive_step("after the one-cycle disable", 8'hf0, Gap + 100);

    // Cut on the first and on the last input of a step
    fill_all_random(Full);
    drive_step("cut on the first input", 8'haa, 0, 0, 3);
    fill_all_random(Full);
    drive_step("cut on the last input", 8'h55, 0, StepLen - 1, 3);
    fill_all_random(Full);
    drive_step("after the edge cuts", 8'h81, Gap);

    // Disable with the last 177 outputs of a step still in the pipeline, then
    // in an idle gap with nothing in flight
    fill_all_random(Full);
    drive_step("cut in output", 8'h00, 100);
    disable_for(10);
    fill_all_random(Full);
    drive_step("after the output cut", 8'hff, Gap + 100);
    disable_for(1);
    fill_all_random(Full);
    drive_step("after an idle disable", 8'h3c, 0);
    fill_all_random(Full);
    drive_step("last", 8'h3c, Gap);

    repeat (FftALatency + 50) @(negedge clk);

    check_steps("fft_a", StepLen, FftALatency, ExpectCut);
    if (errors != 0) $fatal(1, "fft_a: FAIL with %0d errors", errors);
    $display("fft_a: PASS");
    $finish;
  end

endmodule
