// -----------------------------------------------------------------------------
// gdb_fft_flush_lib.svh : FFT unit testbench disable cases
// -----------------------------------------------------------------------------
//
// Include inside an FFT unit testbench after its step records. The testbench
// provides clk, cycle, enable, in_valid, out_valid, evt, steps, pending,
// out_pos, checked, fail and scramble_input.

// -----------------------------------------------------------------------------
// Disable driver
// -----------------------------------------------------------------------------
`include "gdb_disable_lib.svh"

// Call after the input that cleared the enable. The enable stays clear for
// off more cycles and is set again with no input shown.
task automatic end_cut(input int off);
  for (int c = 0; c < off; c++) begin
    @(negedge clk);
    in_valid = 1'b0;
    scramble_input();
  end
  @(negedge clk);
  in_valid = 1'b0;
  enable   = 1'b1;
endtask

// -----------------------------------------------------------------------------
// Flush checks
// -----------------------------------------------------------------------------
int   cut_steps = 0;
int   cut_beats = 0;

// The enable as the last rising edge took it. Low means that edge flushed.
logic enable_taken = 1'b1;

always @(posedge clk) enable_taken <= enable;

// The flush cuts every pending step, and its outputs are quiet
task automatic take_flush();
  step_rec rec;
  while (pending.size() != 0) begin
    rec = pending.pop_front();
    rec.cut = 1'b1;
    rec.cut_cycle = cycle;
    cut_steps++;
    cut_beats += rec.beats;
  end
  out_pos = 0;
  if (out_valid) fail($sformatf("output in the cycle after a flush at cycle %0d", cycle));
  if (evt.sat != 0) fail($sformatf("saturation event after a flush at cycle %0d", cycle));
endtask

// Saturation events of a cut step are dropped with it
task automatic take_sat(input int owner);
  if (owner < 0) fail($sformatf("saturation event before any step at cycle %0d", cycle));
  else if (steps[owner].cut) fail($sformatf("saturation event of a cut step at cycle %0d", cycle));
  else steps[owner].seen_sat += int'(evt.sat);
endtask

// Saturation counts against the model, a joined run of steps as one, and
// the output beats of every step that was not cut
task automatic check_steps(input string unit, input int step_beats, input int latency,
                           input int expect_cut);
  int seen;
  int model;
  int total;
  string names;

  if (pending.size() != 0) fail($sformatf("%0d steps without complete output", pending.size()));

  seen  = 0;
  model = 0;
  total = 0;
  names = "";
  foreach (steps[j]) begin
    if (steps[j].cut) begin
      seen  = 0;
      model = 0;
      names = "";
      continue;
    end
    seen += steps[j].seen_sat;
    model += steps[j].expect_sat;
    total += steps[j].expect_sat;
    names = {names, steps[j].name};
    if (!steps[j].joined) begin
      if (seen != model) begin
        fail($sformatf("%s: %0d saturations counted, model %0d", names, seen, model));
      end
      seen  = 0;
      model = 0;
      names = "";
    end else begin
      names = {names, " + "};
    end
  end
  $display(
      "%s: %0d steps, %0d cut by a disable, %0d output beats checked (%0d of cut steps), %0d model saturations, latency %0d",
      unit, steps.size(), cut_steps, checked, cut_beats, total, latency);

  foreach (steps[j]) begin
    if (!steps[j].cut && steps[j].beats != step_beats) begin
      fail($sformatf("%s: %0d output beats", steps[j].name, steps[j].beats));
    end
  end
  if (checked != (steps.size() - cut_steps) * step_beats + cut_beats)
    fail("output beat count mismatch");
  if (cut_steps != expect_cut)
    fail($sformatf("%0d steps cut, expected %0d", cut_steps, expect_cut));
endtask
