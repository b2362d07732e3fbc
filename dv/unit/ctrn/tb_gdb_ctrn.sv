// -----------------------------------------------------------------------------
// tb_gdb_ctrn.sv : corner turn unit testbench
// -----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_gdb_ctrn;
  import gdb_pkg::*;

  localparam int unsigned NumSteps = 8;
  localparam int unsigned Bins = 1 << SubW;
  localparam int unsigned StepWrites = ElemPerGroup * Bins;
  localparam int unsigned StepSlots = 4;
  localparam int unsigned DisableRounds = 30;

  // Read patterns per step
  typedef enum int {
    PatRandom   = 0,
    PatSameSub  = 1,
    PatOneSub   = 2,
    PatEdgeSubs = 3
  } pattern_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable;
  logic in_valid;
  gdb_lane4_t in_lane;
  logic rdy_valid;
  gdb_ctrn_rdy_t rdy;
  logic rd_valid;
  gdb_ctrn_rd_t rd;
  gdb_ctrn_data_t rd_data;

  always #1.5625 clk = !clk;

  gdb_ctrn u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .enable_i   (enable),
      .in_valid_i (in_valid),
      .in_i       (in_lane),
      .rdy_valid_o(rdy_valid),
      .rdy_o      (rdy),
      .rd_valid_i (rd_valid),
      .rd_i       (rd),
      .rd_data_o  (rd_data)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------
  gdb_cplx18_t expected[StepSlots][NumElem][Bins];
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned pulses = 0;
  int unsigned steps_read = 0;
  int unsigned cycle = 0;
  int unsigned offset;
  int unsigned violate;

  // Disable state: gen counts the disables and stops the writer and readers
  int unsigned gen = 0;
  int unsigned off_cycles = 0;
  int unsigned enables = 0;
  bit after_enable = 1'b0;
  int unsigned clean_starts = 0;
  int unsigned late_pulses = 0;
  int unsigned pulses_dropped = 0;
  int unsigned readers_aborted = 0;
  int unsigned requests = 0;
  int unsigned requests_dropped = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // About four times a passing run of 130,240 cycles
  localparam int unsigned WatchdogCycles = 520_000;
  `include "gdb_tb_watchdog.svh"

  function automatic gdb_cplx18_t random_sample();
    gdb_cplx18_t value;
    value.i = AnaW'($urandom);
    value.q = AnaW'($urandom);
    return value;
  endfunction

  // A frame every four steps, with the set bit toggled at each frame start
  function automatic gdb_stag_t step_tag(input int unsigned step);
    gdb_stag_t tag;
    tag.frame = 32'h0001_0000 + step / 4;
    tag.cal   = tag.frame[0];
    tag.start = (step == 0);
    tag.step  = StepW'(step);
    return tag;
  endfunction

  // ---------------------------------------------------------------------------
  // Writer: the analysis FFT order, position order shuffled per element index
  // ---------------------------------------------------------------------------
  int unsigned in_step;

  // Stops at a disable, as the upstream unit drops the step
  task automatic write_step_data(input int unsigned step, input int unsigned write_gen);
    int unsigned order[Bins];
    for (int p = 0; p < Bins; p++) order[p] = p;
    for (int elem = 0; elem < ElemPerGroup; elem++) begin
      order.shuffle();
      for (int p = 0; p < Bins; p++) begin
        @(negedge clk);
        if (gen != write_gen) begin
          in_valid = 1'b0;
          in_lane  = 'x;
          return;
        end
        in_valid      = 1'b1;
        in_step       = step;
        in_lane.tag   = step_tag(step);
        in_lane.elem  = 2'(elem);
        in_lane.index = StepW'(order[p]);
        for (int g = 0; g < NumGroups; g++) begin
          in_lane.data[g] = random_sample();
          expected[step%StepSlots][ElemPerGroup*g+elem][bitrev_sub(SubW'(order[p]))] =
              in_lane.data[g];
        end
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    in_lane  = 'x;
  endtask

  // ---------------------------------------------------------------------------
  // Reader: one step of NumBeats reads, OFFSET cycles after the pulse
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned     step;
    logic            half;
    logic [SubW-1:0] sub0;
    logic [SubW-1:0] sub1;
  } request_t;

  request_t pending[$];
  int unsigned pending_cycle[$];

  function automatic logic [SubW-1:0] pick(input pattern_e pattern, input int unsigned beat,
                                           input int unsigned pipe, input logic [SubW-1:0] fixed);
    case (pattern)
      PatSameSub:  return fixed ^ SubW'(beat);
      PatOneSub:   return fixed;
      PatEdgeSubs: return (((beat + pipe) % 2) == 0) ? SubW'(0) : SubW'(Bins - 1);
      default:     return SubW'($urandom);
    endcase
  endfunction

  task automatic read_step(input int unsigned step, input logic half, input int unsigned reads,
                           input int unsigned read_gen);
    pattern_e pattern;
    logic [SubW-1:0] fixed;
    pattern = pattern_e'(step % 4);
    fixed   = SubW'($urandom);
    for (int beat = 0; beat < reads; beat++) begin
      request_t request;
      @(negedge clk);
      if (gen != read_gen) begin
        rd_valid = 1'b0;
        rd       = 'x;
        readers_aborted++;
        return;
      end
      rd_valid     = 1'b1;
      rd.half      = half;
      rd.sub[0]    = pick(pattern, beat, 0, fixed);
      rd.sub[1]    = (pattern == PatSameSub) ? rd.sub[0] : pick(pattern, beat, 1, fixed);
      request.step = step;
      request.half = half;
      request.sub0 = rd.sub[0];
      request.sub1 = rd.sub[1];
      pending.push_back(request);
      pending_cycle.push_back(cycle);
      requests++;
    end
    @(negedge clk);
    rd_valid = 1'b0;
    rd       = 'x;
    steps_read++;
  endtask

  // Check every request exactly two cycles after it was sampled
  always @(negedge clk) begin
    if (pending.size() > 0 && cycle == pending_cycle[0] + CtrnRdLat) begin
      request_t request;
      int unsigned slot;
      request = pending.pop_front();
      void'(pending_cycle.pop_front());
      slot = request.step % StepSlots;
      for (int e = 0; e < NumElem; e++) begin
        checks += 2;
        if (rd_data[0][e] !== expected[slot][e][request.sub0]) begin
          errors++;
          if (errors < 10)
            $display(
                "MISMATCH step %0d pipe 0 elem %0d sub %0d: got %h exp %h",
                request.step,
                e,
                request.sub0,
                rd_data[0][e],
                expected[slot][e][request.sub0]
            );
        end
        if (rd_data[1][e] !== expected[slot][e][request.sub1]) begin
          errors++;
          if (errors < 10)
            $display(
                "MISMATCH step %0d pipe 1 elem %0d sub %0d: got %h exp %h",
                request.step,
                e,
                request.sub1,
                rd_data[1][e],
                expected[slot][e][request.sub1]
            );
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference fill position and ready pulses
  // ---------------------------------------------------------------------------
  // A step is filled after StepWrites enabled writes from position 0. The end
  // of the first disabled cycle returns the position to 0 and the write half
  // to 0 and drops every step in flight.
  int unsigned filled[$];
  int unsigned fill_pos = 0;
  int unsigned fill_step = 0;
  int unsigned steps_filled = 0;
  logic fill_half = 1'b0;

  always @(posedge clk) begin
    // Pulse checks and reader launch
    if (rst_n && rdy_valid) begin
      if (!enable && off_cycles > 0) begin
        errors++;
        $display("PULSE in disabled cycle %0d", off_cycles + 1);
      end
      if (filled.size() == 0) begin
        errors++;
        $display("PULSE without a filled step: half %0d tag %p", rdy.half, rdy.tag);
      end else begin
        int unsigned step;
        step = filled.pop_front();
        pulses++;
        if (rdy.half !== fill_half || rdy.tag !== step_tag(step)) begin
          errors++;
          $display("BAD PULSE %0d: half %0d tag %p", step, rdy.half, rdy.tag);
        end
        fill_half = !fill_half;
        if (after_enable) clean_starts++;
        after_enable = 1'b0;
        // A pulse of the last enabled cycle belongs to a dropped step
        if (!enable) late_pulses++;
        else
          fork
            automatic int unsigned fork_step = step;
            automatic logic fork_half = rdy.half;
            automatic int unsigned fork_gen = gen;
            begin
              int unsigned reads;
              repeat (offset) @(negedge clk);
              reads = (violate == 2 && fork_step == 1) ? NumBeats - 1 : NumBeats;
              read_step(fork_step, fork_half, reads, fork_gen);
            end
          join_none
      end
    end

    // Fill position
    if (enable && in_valid) begin
      if (fill_pos == 0) fill_step = in_step;
      fill_pos++;
      if (fill_pos == StepWrites) begin
        filled.push_back(fill_step);
        steps_filled++;
        fill_pos = 0;
      end
    end

    // Disable and enable
    if (rst_n && !enable) begin
      if (off_cycles == 0) begin
        gen++;
        pulses_dropped += filled.size();
        requests_dropped += pending.size();
        filled.delete();
        pending.delete();
        pending_cycle.delete();
        fill_pos  = 0;
        fill_half = 1'b0;
      end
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
  int unsigned next_step = NumSteps;

  initial begin
    if (!$value$plusargs("offset=%d", offset)) offset = MaxOffset;
    if (!$value$plusargs("violate=%d", violate)) violate = 0;
    enable   = 1'b0;
    in_valid = 1'b0;
    rd_valid = 1'b0;
    in_lane  = 'x;
    rd       = 'x;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    enable = 1'b1;
    for (int step = 0; step < NumSteps; step++) begin
      fork
        write_step_data(step, gen);
        if (violate == 1 && step == 3) begin
          // read the half under write
          repeat (950) @(negedge clk);
          rd_valid = 1'b1;
          rd.half  = 1'b1;
          rd.sub   = '0;
          @(negedge clk);
          rd_valid = 1'b0;
        end
      join
      repeat (StepCycles - ElemPerGroup * Bins - 1) @(negedge clk);
    end

    // Disables at random points of a step, counted from the start of its
    // fill. Every fourth lands on the last write of the fill and its pulse.
    for (int round = 0; round < DisableRounds; round++) begin
      int unsigned steps, point, length, round_gen;
      steps = $urandom_range(1, 3);
      if (round % 4 == 3) point = StepWrites - 2 + $urandom_range(0, 4);
      else point = $urandom_range(0, StepCycles - 1);
      if (round % 3 == 0) length = 1;
      else if (round % 3 == 1) length = 3;
      else length = $urandom_range(4, 2 * StepCycles);
      round_gen = gen;
      fork
        for (int m = 0; m <= steps && gen == round_gen; m++) begin
          write_step_data(next_step, round_gen);
          next_step++;
          for (int c = 0; c < StepCycles - StepWrites - 1 && gen == round_gen; c++) begin
            @(negedge clk);
          end
        end
        begin
          repeat (steps * StepCycles + point) @(negedge clk);
          enable = 1'b0;
          repeat (length) @(negedge clk);
          enable = 1'b1;
        end
      join
      repeat ($urandom_range(0, 40)) @(negedge clk);
    end

    // Steps after the last enable
    for (int m = 0; m < 3; m++) begin
      write_step_data(next_step, gen);
      next_step++;
      repeat (StepCycles - StepWrites - 1) @(negedge clk);
    end
    repeat (MaxOffset + NumBeats + 20) @(negedge clk);

    if (filled.size() != 0 || pulses + pulses_dropped != steps_filled || pulses < NumSteps) begin
      errors++;
      $display("PULSES %0d and %0d dropped, %0d steps filled", pulses, pulses_dropped,
               steps_filled);
    end
    if (steps_read + readers_aborted + late_pulses != pulses || steps_read < NumSteps ||
        checks != 2 * NumElem * (requests - requests_dropped)) begin
      errors++;
      $display("READ %0d steps, %0d cut, %0d checks", steps_read, readers_aborted, checks);
    end
    // Every enable is followed by a whole step, and most disables cut a read
    if (enables != DisableRounds + 1 || clean_starts != enables ||
        readers_aborted < DisableRounds / 3) begin
      errors++;
      $display("ENABLES %0d, %0d clean starts, %0d reads cut", enables, clean_starts,
               readers_aborted);
    end
    $display("ctrn offset %0d: %0d enables, %0d pulses, %0d dropped, %0d late, %0d reads cut",
             offset, enables, pulses, pulses_dropped, late_pulses, readers_aborted);
    $display("ctrn offset %0d: %0d checks, %0d errors", offset, checks, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
