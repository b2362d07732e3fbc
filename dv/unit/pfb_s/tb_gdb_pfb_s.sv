// -----------------------------------------------------------------------------
// tb_gdb_pfb_s.sv : smoke testbench of the synthesis commutator
// -----------------------------------------------------------------------------

module tb_gdb_pfb_s;

  import gdb_pkg::*;

  localparam int unsigned Points = FeedK;
  localparam int unsigned Hop = FeedHop;
  localparam int unsigned Taps = FeedProducts;
  localparam int unsigned Coefs = FeedCoefs;
  localparam int unsigned MaxSteps = 64;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic enable;
  logic in_valid;
  gdb_pair_t in_pair;
  gdb_tbl_wr_t tbl;
  logic feed_tvalid;
  logic feed_tready;
  logic [FeedTdataW-1:0] feed_tdata;
  logic [FeedTuserW-1:0] feed_tuser;
  logic feed_tlast;
  gdb_pfbs_evt_t evt;

  initial clk = 1'b0;
  always #1 clk = !clk;

  gdb_pfb_s dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .enable_i     (enable),
      .in_valid_i   (in_valid),
      .in_i         (in_pair),
      .tbl_i        (tbl),
      .feed_tvalid_o(feed_tvalid),
      .feed_tready_i(feed_tready),
      .feed_tdata_o (feed_tdata),
      .feed_tuser_o (feed_tuser),
      .feed_tlast_o (feed_tlast),
      .evt_o        (evt)
  );

  // ---------------------------------------------------------------------------
  // Reference arithmetic, written from the fixed-point specification
  // ---------------------------------------------------------------------------
  `include "gdb_tb_arith.svh"

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  int g[Coefs];
  int zi[MaxSteps][Points];
  int zq[MaxSteps][Points];
  int num_steps;
  int first_step;

  typedef struct {
    int i;
    int q;
    int user;
    bit last;
  } sample_t;

  sample_t exp_q[$];
  int errors;
  int exp_sat;
  int got_sat;
  int exp_drop;
  int got_drop;
  int checked;
  longint cycle;
  longint done_cycle;
  int latency;

  always @(posedge clk) cycle <= cycle + 1;

  // Feeder samples of step m, in order, for the transforms since first_step
  task automatic expect_step(int m, int frame, int step, int keep);
    for (int n = 0; n < Hop; n++) begin
      longint  acc_i;
      longint  acc_q;
      sample_t s;
      acc_i = 0;
      acc_q = 0;
      for (int j = 0; j < Taps; j++) begin
        int k;
        if (m - j < first_step) break;
        k = n + Hop * (j % 2);
        acc_i += longint'(g[n+Hop*j]) * zi[m-j][k];
        acc_q += longint'(g[n+Hop*j]) * zq[m-j][k];
      end
      s.i = int'(sat(rnd(acc_i, PfbSShift), FeedW, exp_sat));
      s.q = int'(sat(rnd(acc_q, PfbSShift), FeedW, exp_sat));
      s.user = ((frame & 8'hff) << 8) | (step & 8'hff);
      s.last = (n == Hop - 1);
      if (n < keep) exp_q.push_back(s);
    end
    exp_drop += Hop - keep;
  endtask

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------
  `include "gdb_disable_lib.svh"

  function automatic void scramble_input();
    in_pair = gdb_pair_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
  endfunction

  task automatic load_coefs();
    for (int c = 0; c < Coefs; c++) begin
      int pick;
      pick = $urandom_range(199, 0);
      if (pick == 0) g[c] = -131072;
      else if (pick == 1) g[c] = 131071;
      else g[c] = $urandom_range(262142, 0) - 131071;
      @(negedge clk);
      tbl = '0;
      tbl.valid = 1'b1;
      tbl.target = TblPfbS;
      tbl.addr = TblAddrW'(c);
      tbl.data = TblDataW'(g[c] & 32'h3ffff);
    end
    @(negedge clk);
    tbl = '0;
  endtask

  // One inverse FFT output block, amplitude bits in amp
  task automatic drive_transform(int frame, int step, bit start, int amp, int keep = Hop,
                                 int gap = StepCycles - Hop);
    int m;
    int lim;
    bit cal;
    m   = num_steps;
    lim = (1 << amp) - 1;
    // The feeder ignores the set bit, so it is random per step
    cal = 1'($urandom);
    for (int k = 0; k < Points; k++) begin
      zi[m][k] = $urandom_range(2 * lim, 0) - lim;
      zq[m][k] = $urandom_range(2 * lim, 0) - lim;
      if ($urandom_range(49, 0) == 0) zi[m][k] = (k % 2 != 0) ? 131071 : -131071;
    end
    for (int n = 0; n < Hop; n++) begin
      @(negedge clk);
      in_valid = 1'b1;
      in_pair = '0;
      in_pair.tag.cal = cal;
      in_pair.tag.start = start;
      in_pair.tag.frame = FrameW'(frame);
      in_pair.tag.step = StepW'(step);
      in_pair.index = 10'(n);
      in_pair.data[0].i = AnaW'(zi[m][n]);
      in_pair.data[0].q = AnaW'(zq[m][n]);
      in_pair.data[1].i = AnaW'(zi[m][n+Hop]);
      in_pair.data[1].q = AnaW'(zq[m][n+Hop]);
    end
    expect_step(m, frame, step, keep);
    num_steps++;
    for (int c = 0; c < gap; c++) begin
      @(negedge clk);
      in_valid = 1'b0;
      scramble_input();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Feeder sink and checker
  // ---------------------------------------------------------------------------
  int ready_pct;
  bit flush_req;
  int transfers;

  // With cut_drop set, the expectations end at the first edge that takes the
  // enable clear. since_cut counts the edges after the last such edge, and
  // from the second one no saturation event may follow until it is -1 again.
  bit cut_drop;
  int since_cut;

  always @(negedge clk) begin
    feed_tready <= ($urandom_range(99, 0) < ready_pct);
  end

  always @(posedge clk) begin
    got_sat  <= got_sat + int'(evt.sat);
    got_drop <= got_drop + int'(evt.drop);
    if (in_valid && (in_pair.index == 10'(Hop - 1))) done_cycle = cycle;
    if (rst_n && feed_tvalid && (latency < 0)) latency = int'(cycle - done_cycle);
    if (rst_n && feed_tvalid && feed_tready) begin
      transfers <= transfers + 1;
      if (exp_q.size() == 0) begin
        if (errors < 20) begin
          $display("ERROR: unexpected feeder sample (%0d, %0d) user %h last %0d at cycle %0d",
                   int'($signed(feed_tdata[15:0])), int'($signed(feed_tdata[31:16])), feed_tuser,
                   feed_tlast, cycle);
        end
        errors++;
      end else begin
        sample_t s;
        s = exp_q.pop_front();
        checked++;
        if (int'($signed(
                feed_tdata[15:0]
            )) != s.i || int'($signed(
                feed_tdata[31:16]
            )) != s.q || feed_tuser != 16'(s.user) || feed_tlast != s.last) begin
          if (errors < 20) begin
            $display("ERROR: sample %0d: got (%0d, %0d) user %h last %0d, expected (%0d, %0d)",
                     " user %h last %0d", checked - 1, $signed(feed_tdata[15:0]),
                     $signed(feed_tdata[31:16]), feed_tuser, feed_tlast, s.i, s.q, s.user, s.last);
          end
          errors++;
        end
      end
    end
    if (flush_req || (cut_drop && rst_n && !enable)) begin
      exp_q.delete();
      flush_req = 1'b0;
    end
    if (since_cut >= 1 && evt.sat != 0) begin
      $display("ERROR: saturation event %0d cycles after a disable", since_cut + 1);
      errors++;
    end
    if (cut_drop && rst_n && !enable) since_cut = 0;
    else if (since_cut >= 0) since_cut++;
  end

  task automatic wait_empty();
    while (exp_q.size() != 0) @(negedge clk);
    repeat (20) @(negedge clk);
  endtask

  // Counts so far, checked with the pipeline drained before the first
  // disable, because a disable leaves sums in flight that the expectations
  // then skip
  task automatic check_counts(input string where);
    repeat (100) @(negedge clk);
    if (got_sat != exp_sat) begin
      $display("ERROR: saturation count %0d, expected %0d, %s", got_sat, exp_sat, where);
      errors++;
    end
    if (got_drop != exp_drop) begin
      $display("ERROR: drop count %0d, expected %0d, %s", got_drop, exp_drop, where);
      errors++;
    end
  endtask

  // Expectations left behind by a disable are dropped once TVALID is low
  task automatic forget_after_disable();
    while (feed_tvalid) @(negedge clk);
    flush_req = 1'b1;
    @(negedge clk);
    exp_drop = got_drop;
    exp_sat  = got_sat;
  endtask

  // TREADY low, then a disable: the sample shown stays until it is taken,
  // after which TVALID stays low. With reenable set, the enable returns while
  // the sample is still held, and the stale samples behind it must not follow.
  task automatic disable_while_stalled(bit reenable);
    logic [FeedTdataW+FeedTuserW:0] shown;
    int count_before;
    ready_pct = 0;
    repeat (3) @(negedge clk);
    if (!feed_tvalid) begin
      $display("ERROR: no feeder sample shown at the disable");
      errors++;
    end
    shown  = {feed_tlast, feed_tuser, feed_tdata};
    enable = 1'b0;
    for (int c = 0; c < 40; c++) begin
      @(negedge clk);
      if (reenable && c == 10) enable = 1'b1;
      if (!feed_tvalid || {feed_tlast, feed_tuser, feed_tdata} != shown) begin
        $display("ERROR: held feeder sample lost or changed %0d cycles after the disable", c);
        errors++;
        break;
      end
    end
    count_before = transfers;
    ready_pct = 100;
    for (int c = 0; c < 10 && transfers == count_before; c++) @(negedge clk);
    if (transfers != count_before + 1) begin
      $display("ERROR: %0d transfers of the held sample", transfers - count_before);
      errors++;
    end
    count_before = transfers;
    for (int c = 0; c < 60; c++) begin
      @(negedge clk);
      if (feed_tvalid) begin
        $display("ERROR: TVALID set again %0d cycles after the held sample was taken", c);
        errors++;
        break;
      end
    end
    flush_req = 1'b1;
    @(negedge clk);
    exp_drop = got_drop;
    exp_sat = got_sat;
    enable = 1'b1;
    ready_pct = 90;
  endtask

  // A disable of off cycles in the output of a step, at cycles after its last
  // input. Nothing of the cut step may follow, and two steps from an empty
  // history come out exact.
  task automatic cut_in_output(input int frame, input int step, input int at, input int off);
    ready_pct = 100;
    repeat (3) @(negedge clk);
    drive_transform(frame, step, 1'b0, 17, Hop, at);
    cut_drop = 1'b1;
    disable_for(off);
    repeat (3) @(negedge clk);
    cut_drop = 1'b0;
    exp_drop = got_drop;
    exp_sat = got_sat;
    first_step = num_steps;
    drive_transform(frame, step + 1, off % 2 == 0, 17, Hop, 0);
    since_cut = -1;
    drive_transform(frame, step + 2, 1'b0, 12);
    wait_empty();
    ready_pct = 90;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int frame;
    int step;
    errors = 0;
    exp_sat = 0;
    got_sat = 0;
    exp_drop = 0;
    got_drop = 0;
    checked = 0;
    cycle = 0;
    latency = -1;
    num_steps = 0;
    first_step = 0;
    flush_req = 1'b0;
    cut_drop = 1'b0;
    since_cut = -1;
    transfers = 0;
    ready_pct = 100;
    rst_n = 1'b0;
    enable = 1'b0;
    in_valid = 1'b0;
    in_pair = '0;
    tbl = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    got_sat  = 0;
    got_drop = 0;

    $display("case: coefficient load");
    load_coefs();
    enable = 1'b1;
    repeat (10) @(negedge clk);

    // Fill from start, bank wrap, frame boundary
    $display("case: 30 steps from acquisition start");
    frame = 32'h0001_2345;
    step  = 250;
    for (int t = 0; t < 30; t++) begin
      drive_transform(frame, step, t == 0, (t % 5 == 3) ? 17 : 11);
      if (t == 0) ready_pct = 90;
      step++;
      if (step == 256) begin
        step = 0;
        frame++;
      end
    end

    $display("case: back-to-back transforms");
    ready_pct = 100;
    for (int t = 0; t < 3; t++) begin
      drive_transform(frame, step, 1'b0, 11, Hop, 0);
      step++;
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (StepCycles) @(negedge clk);
    ready_pct = 90;

    $display("case: feeder stalled, FIFO overflow");
    wait_empty();
    ready_pct = 0;
    drive_transform(frame, step, 1'b0, 11, FeedFifoDepth, Hop + 64);
    step++;
    ready_pct = 90;
    wait_empty();

    check_counts("before the first disable");

    $display("case: disable and new acquisition");
    drive_transform(frame, step, 1'b0, 11, Hop, 200);
    enable = 1'b0;
    forget_after_disable();
    repeat (20) @(negedge clk);
    enable = 1'b1;
    first_step = num_steps;
    frame = 32'h0000_0042;
    for (int t = 0; t < 4; t++) begin
      drive_transform(frame, t, t == 0, (t == 2) ? 17 : 12);
    end
    wait_empty();

    $display("case: disable with TREADY low, held sample taken, then stop");
    drive_transform(frame, 4, 1'b0, 11, Hop, 100);
    disable_while_stalled(1'b0);
    first_step = num_steps;
    frame = 32'h0000_0043;
    for (int t = 0; t < 3; t++) begin
      drive_transform(frame, t, t == 0, 12);
    end
    wait_empty();

    $display("case: enable back while the held sample waits");
    drive_transform(frame, 3, 1'b0, 11, Hop, 100);
    disable_while_stalled(1'b1);
    first_step = num_steps;
    frame = 32'h0000_0044;
    for (int t = 0; t < 3; t++) begin
      drive_transform(frame, t, t == 0, 12);
    end
    wait_empty();

    $display("case: disables of 1, 2, 3 and 7 cycles in mid-step");
    frame = 32'h0000_0045;
    cut_in_output(frame, 0, 300, 1);
    cut_in_output(frame, 3, 301, 2);
    cut_in_output(frame, 6, 302, 3);
    cut_in_output(frame, 9, 303, 7);
    repeat (100) @(negedge clk);

    if (exp_q.size() != 0) begin
      $display("ERROR: %0d feeder samples never appeared", exp_q.size());
      errors++;
    end
    if (got_sat != exp_sat) begin
      $display("ERROR: saturation count %0d, expected %0d", got_sat, exp_sat);
      errors++;
    end
    if (got_drop != exp_drop) begin
      $display("ERROR: drop count %0d, expected %0d", got_drop, exp_drop);
      errors++;
    end
    if (checked < 30 * Hop) begin
      $display("ERROR: only %0d samples checked", checked);
      errors++;
    end
    $display("samples %0d, saturations %0d, drops %0d, latency %0d cycles", checked, got_sat,
             got_drop, latency);
    if (latency < 0) begin
      $display("ERROR: latency never measured");
      errors++;
    end
    if (errors == 0) $display("PASS tb_gdb_pfb_s");
    else $display("FAIL tb_gdb_pfb_s: %0d errors", errors);
    $finish;
  end

  initial begin
    #2_000_000;
    $fatal(1, "FAIL tb_gdb_pfb_s: timeout");
  end

endmodule
