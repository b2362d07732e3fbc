// -----------------------------------------------------------------------------
// tb_gdb_ctrn.sv : corner turn unit testbench
// -----------------------------------------------------------------------------

`timescale 1ns / 1ps

module tb_gdb_ctrn;
  import gdb_pkg::*;

  localparam int unsigned NumSteps = 8;
  localparam int unsigned Bins = 1 << SubW;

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
  gdb_cplx18_t expected[NumSteps][NumElem][Bins];
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned pulses = 0;
  int unsigned steps_read = 0;
  int unsigned cycle = 0;
  int unsigned offset;
  int unsigned violate;

  always @(posedge clk) cycle <= cycle + 1;

  // About four times a passing run of 11,740 cycles
  localparam int unsigned WatchdogCycles = 47_000;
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
  task automatic write_step_data(input int unsigned step);
    int unsigned order[Bins];
    for (int p = 0; p < Bins; p++) order[p] = p;
    for (int elem = 0; elem < ElemPerGroup; elem++) begin
      order.shuffle();
      for (int p = 0; p < Bins; p++) begin
        @(negedge clk);
        in_valid      = 1'b1;
        in_lane.tag   = step_tag(step);
        in_lane.elem  = 2'(elem);
        in_lane.index = StepW'(order[p]);
        for (int g = 0; g < NumGroups; g++) begin
          in_lane.data[g] = random_sample();
          expected[step][ElemPerGroup*g+elem][bitrev_sub(SubW'(order[p]))] = in_lane.data[g];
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

  task automatic read_step(input int unsigned step, input logic half, input int unsigned reads);
    pattern_e pattern;
    logic [SubW-1:0] fixed;
    pattern = pattern_e'(step % 4);
    fixed   = SubW'($urandom);
    for (int beat = 0; beat < reads; beat++) begin
      request_t request;
      @(negedge clk);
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
      request = pending.pop_front();
      void'(pending_cycle.pop_front());
      for (int e = 0; e < NumElem; e++) begin
        checks += 2;
        if (rd_data[0][e] !== expected[request.step][e][request.sub0]) begin
          errors++;
          if (errors < 10)
            $display(
                "MISMATCH step %0d pipe 0 elem %0d sub %0d: got %h exp %h",
                request.step,
                e,
                request.sub0,
                rd_data[0][e],
                expected[request.step][e][request.sub0]
            );
        end
        if (rd_data[1][e] !== expected[request.step][e][request.sub1]) begin
          errors++;
          if (errors < 10)
            $display(
                "MISMATCH step %0d pipe 1 elem %0d sub %0d: got %h exp %h",
                request.step,
                e,
                request.sub1,
                rd_data[1][e],
                expected[request.step][e][request.sub1]
            );
        end
      end
    end
  end

  // Pulse checks and reader launch
  always @(posedge clk) begin
    if (rdy_valid) begin
      int unsigned step;
      step = pulses;
      pulses++;
      if (rdy.half !== 1'(step % 2) || rdy.tag !== step_tag(step)) begin
        errors++;
        $display("BAD PULSE %0d: half %0d tag %p", step, rdy.half, rdy.tag);
      end
      fork
        automatic int unsigned fork_step = step;
        automatic logic fork_half = rdy.half;
        begin
          int unsigned reads;
          repeat (offset) @(negedge clk);
          reads = (violate == 2 && fork_step == 1) ? NumBeats - 1 : NumBeats;
          read_step(fork_step, fork_half, reads);
        end
      join_none
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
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
        write_step_data(step);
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
    repeat (MaxOffset + NumBeats + 20) @(negedge clk);

    if (pulses != NumSteps) begin
      errors++;
      $display("PULSES %0d, expected %0d", pulses, NumSteps);
    end
    if (steps_read != NumSteps || checks != NumSteps * NumBeats * 2 * NumElem) begin
      errors++;
      $display("READ %0d steps, %0d checks", steps_read, checks);
    end
    $display("ctrn offset %0d: %0d checks, %0d errors", offset, checks, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
