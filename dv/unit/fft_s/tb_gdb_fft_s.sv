// -----------------------------------------------------------------------------
// tb_gdb_fft_s.sv : inverse FFT unit testbench
// -----------------------------------------------------------------------------

module tb_gdb_fft_s;

  import gdb_pkg::*;
  import gdb_fft_s_pkg::*;

  import "DPI-C" function int gdb_ref_fft_s(
    input  int in_iq [2*FeedK],
    input  int scale,
    output int out_iq[2*FeedK]
  );

  localparam int unsigned Points = FftSPoints;
  localparam int unsigned Half = Points / 2;
  localparam int unsigned Gap = StepCycles - Half;
  localparam int Full = 131071;

  // Steps further apart than this are counted one by one
  localparam int unsigned IsoGap = FftSLatency + 16;

  // Steps cut by the disables of the test
  localparam int unsigned ExpectCut = 5;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------
  longint cycle = 0;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b1;
  logic [FftSStages-1:0] scale;
  logic in_valid;
  gdb_pair_t in_pair;
  logic out_valid;
  gdb_pair_t out_pair;
  gdb_ffts_evt_t evt;

  always #1 clk = ~clk;

  // Cycles count rising edges, the testbench drives and samples on falling ones
  always @(posedge clk) cycle++;

  // About four times a passing run of 4,447,617 cycles
  localparam int unsigned WatchdogCycles = 18_000_000;
  `include "gdb_tb_watchdog.svh"

  gdb_fft_s u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .enable_i   (enable),
      .scale_i    (scale),
      .in_valid_i (in_valid),
      .in_i       (in_pair),
      .out_valid_o(out_valid),
      .out_o      (out_pair),
      .evt_o      (evt)
  );

  // ---------------------------------------------------------------------------
  // Step records
  // ---------------------------------------------------------------------------
  class step_rec;
    string     name;
    gdb_stag_t tag;
    int        expect_iq  [2*Points];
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
  int stim[2*Points];

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR: %s", what);
  endtask

  function automatic int bitrev10(input int value);
    int result = 0;
    for (int b = 0; b < 10; b++) result |= ((value >> b) & 1) << (9 - b);
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus shapes
  // ---------------------------------------------------------------------------
  function automatic int rand_range(input int amplitude);
    return int'($urandom_range(2 * amplitude)) - amplitude;
  endfunction

  function automatic int fit18(input int value);
    return (value > Full) ? Full : (value < -Full - 1) ? -Full - 1 : value;
  endfunction

  function automatic void fill_random(input int amplitude);
    for (int k = 0; k < 2 * Points; k++) stim[k] = rand_range(amplitude);
  endfunction

  function automatic void fill_const(input int re, input int im);
    for (int b = 0; b < Points; b++) begin
      stim[2*b]   = re;
      stim[2*b+1] = im;
    end
  endfunction

  function automatic void fill_impulse(input int bin, input int re, input int im);
    fill_const(0, 0);
    stim[2*bin]   = re;
    stim[2*bin+1] = im;
  endfunction

  // Bins of a complex exponential, an impulse at sample at after the transform
  function automatic void fill_chirp(input real at, input real amplitude);
    for (int b = 0; b < Points; b++) begin
      real angle = -2.0 * 3.14159265358979323846 * at * b / Points;
      stim[2*b]   = fit18(int'($floor(amplitude * $cos(angle) + 0.5)));
      stim[2*b+1] = fit18(int'($floor(amplitude * $sin(angle) + 0.5)));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Driver
  // ---------------------------------------------------------------------------
  logic [StepW-1:0] step_num = 8'd0;
  logic [FrameW-1:0] frame_num = 32'd1000;
  bit first_step = 1'b1;

  // The set bit flips at every step, faster than any adoption, so a tag that
  // leaves with the wrong step is caught
  bit cal_set = 1'b0;

  function automatic void scramble_input();
    in_pair = gdb_pair_t'({$urandom, $urandom, $urandom, $urandom});
  endfunction

  // With cut_at below Half the enable clears in the cycle that shows input
  // cut_at, which is the last input shown as gdb_sw does, and stays clear for
  // off cycles.
  task automatic drive_step(input string name, input int sched, input int gap,
                            input int cut_at = Half, input int off = 0);
    step_rec rec = new();
    int out_buf[2*Points];
    rec.name = name;
    rec.tag = '{cal: cal_set, start: first_step, frame: frame_num, step: step_num};
    rec.expect_sat = gdb_ref_fft_s(stim, sched, out_buf);
    rec.expect_iq = out_buf;
    rec.seen_sat = 0;
    rec.cut = 1'b0;
    rec.beats = 0;
    // Events of steps closer than the latency overlap and are compared together
    rec.joined = gap < int'(IsoGap);
    first_step = 1'b0;
    cal_set = !cal_set;
    if (step_num == 8'd255) frame_num++;
    step_num++;

    for (int c = 0; c < Half; c++) begin
      @(negedge clk);
      if (c == 0) begin
        rec.start = cycle;
        steps.push_back(rec);
        pending.push_back(rec);
      end
      in_valid = 1'b1;
      in_pair.tag = rec.tag;
      in_pair.index = 10'(c);
      in_pair.data[0].i = 18'(stim[2*bitrev10(c)]);
      in_pair.data[0].q = 18'(stim[2*bitrev10(c)+1]);
      in_pair.data[1].i = 18'(stim[2*(bitrev10(c)+Half)]);
      in_pair.data[1].q = 18'(stim[2*(bitrev10(c)+Half)+1]);
      // The schedule is only sampled with the first input
      scale = (c == 0) ? 11'(sched) : 11'($urandom);
      if (c == cut_at) begin
        enable = 1'b0;
        break;
      end
    end
    if (cut_at < int'(Half)) end_cut(off);
    for (int c = 0; c < gap; c++) begin
      @(negedge clk);
      in_valid = 1'b0;
      scramble_input();
      scale = 11'($urandom);
    end
  endtask

  `include "gdb_fft_flush_lib.svh"

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    step_rec rec;
    int owner;
    int expect_lo[2];
    int expect_hi[2];
    if (rst_n && !enable_taken) begin
      take_flush();
    end else if (rst_n) begin
      if (out_valid) begin
        if (pending.size() == 0) begin
          fail($sformatf("output without a pending step at cycle %0d", cycle));
        end else begin
          rec = pending[0];
          if (out_pos == 0 && cycle - rec.start != longint'(FftSLatency)) begin
            fail($sformatf("%s: latency %0d, expected %0d", rec.name, cycle - rec.start, FftSLatency
                 ));
          end
          if (out_pair.tag != rec.tag || out_pair.index != 10'(out_pos)) begin
            fail($sformatf(
                 "%s: sideband index %0d tag %h, expected %0d %h",
                 rec.name,
                 out_pair.index,
                 out_pair.tag,
                 out_pos,
                 rec.tag
                 ));
          end
          expect_lo = '{rec.expect_iq[2*out_pos], rec.expect_iq[2*out_pos+1]};
          expect_hi = '{rec.expect_iq[2*(out_pos+Half)], rec.expect_iq[2*(out_pos+Half)+1]};
          if (int'(out_pair.data[0].i) != expect_lo[0] || int'(out_pair.data[0].q) != expect_lo[1]
              || int'(out_pair.data[1].i) != expect_hi[0]
              || int'(out_pair.data[1].q) != expect_hi[1]) begin
            fail($sformatf(
                 "%s: n %0d: got (%0d, %0d) (%0d, %0d), expected (%0d, %0d) (%0d, %0d)",
                 rec.name,
                 out_pos,
                 int'(out_pair.data[0].i),
                 int'(out_pair.data[0].q),
                 int'(out_pair.data[1].i),
                 int'(out_pair.data[1].q),
                 expect_lo[0],
                 expect_lo[1],
                 expect_hi[0],
                 expect_hi[1]
                 ));
          end
          checked++;
          rec.beats++;
          out_pos++;
          if (out_pos == Half) begin
            out_pos = 0;
            void'(pending.pop_front());
          end
        end
      end else if (out_pos != 0) begin
        fail($sformatf("output gap inside a step at cycle %0d", cycle));
      end
      if (evt.sat != 0) begin
        owner = -1;
        foreach (steps[j]) if (steps[j].start < cycle) owner = j;
        take_sat(owner);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  int impulse_bins[5] = '{0, 1, 1023, 1024, 2047};

  initial begin
    in_valid = 1'b0;
    in_pair  = '0;
    scale    = '1;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Step right after reset, delay lines hold random words
    fill_random(Full);
    drive_step("after reset", 11'h7ff, IsoGap);

    // Impulses
    foreach (impulse_bins[n]) begin
      fill_impulse(impulse_bins[n], Full, -Full);
      drive_step($sformatf("impulse %0d unscaled", impulse_bins[n]), 11'h000, IsoGap);
      fill_impulse(impulse_bins[n], 12345, 54321);
      drive_step($sformatf("impulse %0d scaled", impulse_bins[n]), 11'h7ff, IsoGap);
      fill_impulse(impulse_bins[n], -Full - 1, 777);
      drive_step($sformatf("impulse %0d most negative", impulse_bins[n]), 11'h007, IsoGap);
    end

    // Tones
    fill_chirp(0.0, 60.0);
    drive_step("tone 0", 11'h000, IsoGap);
    fill_chirp(1.0, 60.0);
    drive_step("tone 1", 11'h007, IsoGap);
    fill_chirp(1027.0, 30000.0);
    drive_step("tone 1027", 11'h7ff, IsoGap);
    fill_chirp(333.25, 100000.0);
    drive_step("tone 333.25", 11'h7ff, IsoGap);
    fill_const(0, 0);
    for (int b = 0; b < 8; b++) begin
      stim[2*(b*257)]   = 20000 - 5000 * b;
      stim[2*(b*257)+1] = -3000 * b;
    end
    drive_step("eight impulse_bins", 11'h003, IsoGap);

    // Random
    for (int n = 0; n < 8; n++) begin
      fill_random(Full >> (2 * n));
      drive_step($sformatf("random %0d", n), 11'($urandom), IsoGap);
    end

    // Saturation
    fill_const(Full, -Full);
    drive_step("full scale unscaled", 11'h000, IsoGap);
    fill_const(-Full - 1, -Full - 1);
    drive_step("most negative unscaled", 11'h000, IsoGap);
    fill_random(Full);
    for (int k = 0; k < 2 * Points; k++) stim[k] = stim[k] < 0 ? -Full : Full;
    drive_step("full-scale random unscaled", 11'h000, IsoGap);
    drive_step("full-scale random partly scaled", 11'h555, IsoGap);

    // Back to back with the step gap, then without any gap
    for (int n = 0; n < 6; n++) begin
      fill_random(Full >> $urandom_range(12));
      drive_step($sformatf("back to back %0d", n), 11'($urandom), (n >= 3) ? 0 : int'(Gap));
    end
    fill_random(Full);
    drive_step("after no gap", 11'h0f0, IsoGap);

    // Disable in mid-input for a long and for a single cycle, each followed
    // by a step that must start at position 0 with the usual latency
    fill_random(Full);
    drive_step("cut in input", 11'h7ff, 0, 300, 40);
    fill_random(Full);
    drive_step("after the long disable", 11'h0f0, IsoGap);
    fill_random(Full);
    drive_step("cut for one cycle", 11'h000, 0, 700, 0);
    fill_random(Full);
    drive_step("after the one-cycle disable", 11'h00f, IsoGap);

    // Cut on the first and on the last input of a step
    fill_random(Full);
    drive_step("cut on the first input", 11'h555, 0, 0, 3);
    fill_random(Full);
    drive_step("cut on the last input", 11'h2aa, 0, Half - 1, 3);
    fill_random(Full);
    drive_step("after the edge cuts", 11'h7ff, IsoGap);

    // Disable with half the output of a step sent, then in an idle gap with
    // nothing in flight
    fill_random(Full);
    drive_step("cut in output", 11'h000, FftSLatency + Half / 2 - Half);
    disable_for(10);
    fill_random(Full);
    drive_step("after the output cut", 11'h7ff, IsoGap);
    disable_for(1);
    fill_random(Full);
    drive_step("after an idle disable", 11'h3c3, IsoGap);

    // Every schedule
    for (int sched = 0; sched < 2048; sched++) begin
      fill_random(Full >> $urandom_range(11));
      drive_step($sformatf("schedule %03h", sched), sched, IsoGap);
    end

    repeat (50) @(negedge clk);

    check_steps("fft_s", Half, FftSLatency, ExpectCut);
    if (errors != 0) $fatal(1, "fft_s: FAIL with %0d errors", errors);
    $display("fft_s: PASS");
    $finish;
  end

endmodule
