// -----------------------------------------------------------------------------
// tb_gdb_fdly.sv : fine delay unit testbench
// -----------------------------------------------------------------------------

module tb_gdb_fdly;

  import gdb_pkg::*;

  import "DPI-C" function void gdb_model_fdly(
    input  int xi,
    input  int xq,
    input  int sub,
    input  int fdelay,
    output int zi,
    output int zq,
    output int sat_count
  );

  localparam int unsigned StepLen = ElemPerGroup * UserK;
  localparam int Full = 2 ** (AnaW - 1) - 1;
  localparam int DelayMin = -(2 ** (FdlyW - 1));
  localparam int DelayMax = 2 ** (FdlyW - 1) - 1;
  localparam int NumEdge = 5;
  localparam int EdgeDelays[NumEdge] = '{DelayMin, -1, 0, 1, DelayMax};

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT
  // ---------------------------------------------------------------------------
  longint cycle = 0;
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b1;
  logic [NumElem-1:0][FdlyW-1:0] fdelay;
  gdb_cal_evt_t cal;
  logic in_valid;
  gdb_lane4_t in_lane;
  logic out_valid;
  gdb_lane4_t out_lane;
  gdb_fdly_evt_t evt;

  always #1 clk = ~clk;

  // Cycles count rising edges, the testbench drives and samples on falling ones
  always @(posedge clk) cycle++;

  // About four times a passing run of 35,916 cycles at full size
  localparam int unsigned WatchdogCycles = 130_000;
  `include "gdb_tb_watchdog.svh"

gdb_fdly u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .enable_i   (enable),
      .fdelay_i   (fdelay),
      .cal_i      (cal),
      .in_valid_i (in_valid),
      .in_i       (in_lane),
      .out_valid_o(out_valid),
      .out_o      (out_lane),
      .evt_o      (evt)
  );

  // ---------------------------------------------------------------------------
  // Expected beats, keyed by the cycle in which they leave
  // ---------------------------------------------------------------------------
  typedef struct {
    string                       name;
    gdb_stag_t                   tag;
    logic [ElemW-1:0]            elem;
    logic [SubW-1:0]             index;
    gdb_cplx18_t [NumGroups-1:0] data;
    int                          sat;
  } beat_t;

  beat_t expect_beats[longint];
  int errors = 0;
  int checked = 0;
  int sent = 0;
  int dropped = 0;
  int sat_total = 0;
  int sat_both = 0;
  int adoptions = 0;
  int used_set[2] = '{0, 0};
  int edge_hits[NumEdge] = '{0, 0, 0, 0, 0};

  // Delays of both sets as the interface rule gives them, the set in use and
  // the set named by the samples' tags, which lags the adoption while the
  // analysis bank still delivers samples of the old set
  int sets[2][NumElem];
  logic cur_set = 1'b0;
  logic tag_set = 1'b0;
  bit tag_lags = 1'b0;

  // Samples of the old set behind an adoption, and those of them whose
  // expectation differs from a rotation by the newly adopted set
  int old_after_adopt = 0;
  int old_discerning = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("ERROR: %s", what);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus shapes
  // ---------------------------------------------------------------------------
  typedef enum int {
    DataRandom,
    DataSmall,
    DataFull,
    DataCorner
  } data_e;

  function automatic int rand_range(input int amplitude);
    return int'($urandom_range(2 * amplitude)) - amplitude;
  endfunction

  function automatic int rand_delay();
    return int'($urandom_range(DelayMax - DelayMin)) + DelayMin;
  endfunction

  function automatic void make_sample(input data_e shape, output int re, output int im);
    case (shape)
      DataSmall: begin
        re = rand_range(300);
        im = rand_range(300);
      end
      DataFull: begin
        re = $urandom_range(1) != 0 ? Full : -Full;
        im = $urandom_range(1) != 0 ? Full : -Full;
      end
      DataCorner: begin
        // Most negative code, zero and full scale on either component
        case ($urandom_range(
            3
        ))
          0: re = -Full - 1;
          1: re = 0;
          2: re = Full;
          default: re = -Full;
        endcase
        case ($urandom_range(
            3
        ))
          0: im = -Full - 1;
          1: im = 0;
          2: im = Full;
          default: im = -Full;
        endcase
      end
      default: begin
        re = rand_range(Full);
        im = rand_range(Full);
      end
    endcase
  endfunction

  // The standby set on fdelay_i changes at random until an adoption copies it
  function automatic void scramble_standby();
    for (int e = 0; e < NumElem; e++) fdelay[e] = FdlyW'(rand_delay());
  endfunction

  // ---------------------------------------------------------------------------
  // Driver, one call per falling edge
  // ---------------------------------------------------------------------------
  gdb_stag_t step_tag = '0;

  // Drives one cycle. With adopt the standby values in standby are copied
  // into the set that the next samples name.
  task automatic drive(input string name, input bit valid, input int elem, input int index,
                       input data_e shape, input bit on = 1'b1, input bit adopt = 1'b0,
                       input int standby[NumElem] = '{default: 0});
    beat_t beat;
    int re, im, zi, zq, count, element, delay, ni, nq, ncount;
    @(negedge clk);
    enable = on;
    in_valid = valid;
    in_lane.tag = step_tag;
    in_lane.tag.cal = tag_set;
    in_lane.elem = ElemW'(elem);
    in_lane.index = SubW'(index);
    cal = '0;
    cal.set = cur_set;
    scramble_standby();

    // A disable drops every beat that has not left yet
    if (!on) begin
      longint in_flight[$];
      foreach (expect_beats[c]) if (c > cycle) in_flight.push_back(c);
      foreach (in_flight[j]) expect_beats.delete(in_flight[j]);
      dropped += in_flight.size();
    end

    beat.name  = name;
    beat.tag   = in_lane.tag;
    beat.elem  = in_lane.elem;
    beat.index = in_lane.index;
    beat.sat   = 0;
    for (int g = 0; g < NumGroups; g++) begin
      make_sample(shape, re, im);
      in_lane.data[g].i = AnaW'(re);
      in_lane.data[g].q = AnaW'(im);
      element = g * ElemPerGroup + elem;
      delay = sets[tag_set][element];
      gdb_model_fdly(re, im, int'(bitrev_sub(SubW'(index))), delay, zi, zq, count);
      beat.data[g].i = AnaW'(zi);
      beat.data[g].q = AnaW'(zq);
      beat.sat += count;
      if (valid && on) begin
        for (int j = 0; j < NumEdge; j++) if (delay == EdgeDelays[j]) edge_hits[j]++;
        if (count == 2) sat_both++;
      end
      if (valid && on && tag_lags && tag_set != cur_set) begin
        gdb_model_fdly(re, im, int'(bitrev_sub(SubW'(index))), sets[cur_set][element], ni, nq,
                       ncount);
        if (ni != zi || nq != zq || ncount != count) old_discerning++;
      end
    end

    if (valid && on) begin
      expect_beats[cycle+FdlyLat] = beat;
      sent++;
      used_set[tag_set]++;
      if (tag_lags && tag_set != cur_set) old_after_adopt++;
    end

    if (adopt) begin
      cur_set = !cur_set;
      cal.adopted = 1'b1;
      cal.set = cur_set;
      for (int e = 0; e < NumElem; e++) begin
        fdelay[e] = FdlyW'(standby[e]);
        sets[cur_set][e] = standby[e];
      end
      if (!tag_lags) tag_set = cur_set;
      adoptions++;
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) drive("idle", 1'b0, 0, 0, DataRandom);
  endtask

  // One step in FFT output order, cut by a disable of off cycles at beat cut_at
  task automatic send_step(input string name, input data_e shape, input int gap = 0,
                           input int cut_at = -1, input int off = 0);
    for (int n = 0; n < int'(StepLen); n++) begin
      if (n == cut_at) begin
        for (int c = 0; c < off; c++) drive(name, 1'b1, n / UserK, n % UserK, shape, 1'b0);
      end
      drive(name, 1'b1, n / UserK, n % UserK, shape);
    end
    step_tag.start = 1'b0;
    if (step_tag.step == 8'd255) step_tag.frame++;
    step_tag.step++;
    idle(gap);
  endtask

  // Copies standby into the other set in an idle cycle
  task automatic adopt_idle(input int standby[NumElem]);
    drive("adopt", 1'b0, 0, 0, DataRandom, 1'b1, 1'b1, standby);
  endtask

  // Last beat of a step on the old set in the adoption cycle, the next step
  // on the new set right behind it
  task automatic send_step_adopt(input string name, input data_e shape, input int standby[NumElem]);
    for (int n = 0; n < int'(StepLen); n++) begin
      drive(name, 1'b1, n / UserK, n % UserK, shape, 1'b1, n == int'(StepLen) - 1, standby);
    end
    step_tag.start = 1'b0;
    step_tag.step++;
  endtask

  // Adoption at beat adopt_at of a step whose later beats still name the old
  // set, then the next step on the new set
  task automatic send_step_lagging(input string name, input int adopt_at,
                                   input int standby[NumElem]);
    tag_lags = 1'b1;
    for (int n = 0; n < int'(StepLen); n++) begin
      drive(name, 1'b1, n / UserK, n % UserK, DataRandom, 1'b1, n == adopt_at, standby);
    end
    tag_lags = 1'b0;
    tag_set  = cur_set;
    step_tag.start = 1'b0;
    step_tag.step++;
  endtask

  // ---------------------------------------------------------------------------
  // Interface violations, each of which must fail its assertion
  // ---------------------------------------------------------------------------
  int violation = 0;

  // 1: an adoption writes the set of the sample shown in the same cycle.
  // 2: an adoption pulse that leaves the set bit unchanged.
  task automatic violate(input int kind);
    int standby[NumElem];
    for (int e = 0; e < NumElem; e++) standby[e] = rand_delay();
    drive("before the violation", 1'b1, 0, 5, DataRandom);
    if (kind == 2) idle(FdlyLat + 1);
    @(negedge clk);
    in_valid = kind == 1;
    in_lane.tag.cal = !cur_set;
    cal.adopted = 1'b1;
    cal.set = kind == 1 ? !cur_set : cur_set;
    for (int e = 0; e < NumElem; e++) fdelay[e] = FdlyW'(standby[e]);
    @(negedge clk);
    in_valid = 1'b0;
    cal = '0;
    cal.set = cur_set;
    repeat (FdlyLat + 4) @(negedge clk);
    $display("fdly: violation %0d driven", kind);
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    beat_t beat;
    if (rst_n) begin
      if (out_valid) begin
        if (!expect_beats.exists(cycle)) begin
          fail($sformatf("output beat at cycle %0d not expected", cycle));
        end else begin
          beat = expect_beats[cycle];
          if (out_lane.tag != beat.tag || out_lane.elem != beat.elem ||
              out_lane.index != beat.index) begin
            fail($sformatf(
                 "%s: cycle %0d tag %h elem %0d index %0d, expected %h %0d %0d",
                 beat.name,
                 cycle,
                 out_lane.tag,
                 out_lane.elem,
                 out_lane.index,
                 beat.tag,
                 beat.elem,
                 beat.index
                 ));
          end
          for (int g = 0; g < NumGroups; g++) begin
            if (out_lane.data[g] != beat.data[g]) begin
              fail($sformatf(
                   "%s: cycle %0d lane %0d elem %0d index %0d: got (%0d, %0d), expected (%0d, %0d)",
                   beat.name,
                   cycle,
                   g,
                   beat.elem,
                   beat.index,
                   int'(out_lane.data[g].i),
                   int'(out_lane.data[g].q),
                   int'(beat.data[g].i),
                   int'(beat.data[g].q)
                   ));
            end
          end
          if (int'(evt.sat) != beat.sat) begin
            fail($sformatf(
                 "%s: cycle %0d saturations %0d, expected %0d", beat.name, cycle, evt.sat, beat.sat
                 ));
          end
          sat_total += beat.sat;
          checked++;
          expect_beats.delete(cycle);
        end
      end else begin
        if (expect_beats.exists(cycle)) begin
          fail($sformatf("%s: no output beat at cycle %0d", expect_beats[cycle].name, cycle));
          expect_beats.delete(cycle);
        end
        if (evt.sat != '0) fail($sformatf("saturations without a beat at cycle %0d", cycle));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  initial begin
    int standby[NumElem];
    int last_adopt;
    in_valid = 1'b0;
    in_lane  = '0;
    cal      = '0;
    fdelay   = '0;
    step_tag = '{cal: 1'b0, start: 1'b1, frame: 32'd3, step: 8'd250};
    for (int s = 0; s < 2; s++) for (int e = 0; e < NumElem; e++) sets[s][e] = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Both sets are zero after reset, set 1 before any adoption has written it
    send_step("zero after reset", DataRandom, 3);
    tag_set = 1'b1;
    send_step("set 1 zero after reset", DataCorner, 3);
    tag_set = 1'b0;
    send_step("zero corners", DataCorner, 0);
    if ($value$plusargs("violate=%d", violation)) violate(violation);

    // Edge delays, every element on each of them and every sub-channel
    for (int j = 0; j < NumEdge; j++) begin
      for (int e = 0; e < NumElem; e++) standby[e] = EdgeDelays[(e+j)%NumEdge];
      adopt_idle(standby);
      send_step($sformatf("edge delays %0d", j), DataRandom, 2);
    end

    // Random delays and data
    for (int n = 0; n < 4; n++) begin
      for (int e = 0; e < NumElem; e++) standby[e] = rand_delay();
      adopt_idle(standby);
      send_step($sformatf("random %0d", n), n % 2 != 0 ? DataSmall : DataRandom, 1);
    end

    // Full scale, clamped whenever the turn is off the axes
    for (int n = 0; n < 3; n++) begin
      for (int e = 0; e < NumElem; e++) standby[e] = rand_delay();
      adopt_idle(standby);
      send_step($sformatf("full scale %0d", n), DataFull, 0);
      send_step($sformatf("corners %0d", n), DataCorner, 0);
    end

    // Adoption in the cycle of the last beat of a step, back to back
    for (int n = 0; n < 3; n++) begin
      for (int e = 0; e < NumElem; e++) standby[e] = rand_delay();
      send_step_adopt($sformatf("adopt on the last beat %0d", n), DataRandom, standby);
    end
    send_step("after the last-beat adoptions", DataFull, 4);

    // Samples of the old set still arriving after an adoption, from the first
    // beat and from the middle of a step
    for (int n = 0; n < 2; n++) begin
      for (int e = 0; e < NumElem; e++) standby[e] = rand_delay();
      send_step_lagging($sformatf("old set behind the adoption %0d", n), n * int'(StepLen) / 2,
                        standby);
    end
    send_step("new set after the lagging tags", DataRandom, 2);

    // Disables in mid-step for one and for five cycles, on the first beat,
    // and with the last beats of a step in flight
    send_step("cut for one cycle", DataRandom, 0, 100, 1);
    send_step("cut for five cycles", DataRandom, 0, 333, 5);
    send_step("cut on the first beat", DataFull, 0, 0, 2);
    send_step("cut in output", DataRandom, 0);
    idle(FdlyLat - 3);
    repeat (2) drive("disabled", 1'b0, 0, 0, DataRandom, 1'b0);
    send_step("after the output cut", DataRandom, 2);

    // Adoption while disabled, then zero delays again
    for (int e = 0; e < NumElem; e++) standby[e] = 0;
    drive("disabled", 1'b0, 0, 0, DataRandom, 1'b0);
    drive("adopt disabled", 1'b0, 0, 0, DataRandom, 1'b0, 1'b1, standby);
    drive("disabled", 1'b0, 0, 0, DataRandom, 1'b0);
    send_step("zero after the disabled adoption", DataCorner, 0);
    for (int e = 0; e < NumElem; e++) standby[e] = rand_delay();
    adopt_idle(standby);
    send_step("random after the disabled adoption", DataRandom, 0);

    // Random valid gaps, adoptions and disables. Adoptions are at least
    // FdlyLat cycles apart, so no beat of the set being written is in flight.
    last_adopt = 0;
    for (int n = 0; n < 2 * int'(StepLen); n++) begin
      int pick;
      pick = $urandom_range(99);
      if (pick < 3 && n - last_adopt > int'(FdlyLat)) begin
        last_adopt = n;
        for (int e = 0; e < NumElem; e++) standby[e] = rand_delay();
        drive("random adopt", 1'b1, $urandom_range(ElemPerGroup - 1), $urandom_range(UserK - 1),
              DataRandom, 1'b1, 1'b1, standby);
      end else if (pick < 5) begin
        drive("random disable", $urandom_range(1) != 0, 0, 0, DataRandom, 1'b0);
      end else begin
        drive("random", pick < 70, $urandom_range(ElemPerGroup - 1), $urandom_range(UserK - 1),
              data_e'($urandom_range(3)));
      end
    end
    send_step("last", DataRandom, 0);
    idle(FdlyLat + 4);

    // Results
    if (expect_beats.size() != 0) fail($sformatf("%0d beats never left", expect_beats.size()));
    if (checked != sent - dropped)
      fail($sformatf("%0d beats checked of %0d", checked, sent - dropped));
    if (sat_total == 0 || sat_both == 0) fail("no saturation, or none on both I and Q");
    if (used_set[0] == 0 || used_set[1] == 0) fail("a delay set was never used");
    if (dropped == 0) fail("no beat was dropped by a disable");
    if (old_after_adopt == 0 || old_discerning == 0) begin
      fail($sformatf("%0d beats of the old set after an adoption, %0d samples telling sets apart",
                     old_after_adopt, old_discerning));
    end
    foreach (edge_hits[j]) begin
      if (edge_hits[j] == 0) fail($sformatf("delay %0d never used", EdgeDelays[j]));
    end
    $display("fdly: %0d beats checked, %0d dropped, %0d saturations, %0d adoptions, %0d cycles",
             checked, dropped, sat_total, adoptions, cycle);
    $display("fdly: %0d beats of the old set after an adoption, %0d samples telling the sets apart",
             old_after_adopt, old_discerning);
    if (errors != 0) $fatal(1, "fdly: FAIL with %0d errors", errors);
    $display("fdly: PASS");
    $finish;
  end

endmodule
