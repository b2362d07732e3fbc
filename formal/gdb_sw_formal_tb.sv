// -----------------------------------------------------------------------------
// gdb_sw_formal_tb.sv : in-order beat drive for the gdb_sw harness
// -----------------------------------------------------------------------------

module gdb_sw_formal_tb
  import gdb_pkg::*;
;

  localparam int unsigned Steps = 6;

  logic                    clk;
  logic                    rst_n;
  gdb_cfg_t                cfg;
  logic                    beat_valid;
  gdb_beat_t               beat;
  gdb_tbl_wr_t             tbl;
  logic        [BeatW-1:0] watch;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  gdb_sw_formal u_harness (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       (cfg),
      .beat_valid_i(beat_valid),
      .beat_i      (beat),
      .tbl_i       (tbl),
      .watch_i     (watch)
  );

  // ---------------------------------------------------------------------------
  // Steps with skipped beats, gaps and the odd idle close
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned next_beat;
    rst_n      = 1'b0;
    cfg        = '0;
    cfg.role   = RoleTail;
    beat_valid = 1'b0;
    beat       = '0;
    tbl        = '0;
    watch      = BeatW'($urandom_range(0, 15));
    repeat (3) @(negedge clk);
    rst_n      = 1'b1;
    cfg.enable = 1'b1;
    for (int unsigned step = 0; step < Steps; step++) begin
      next_beat = 0;
      while (next_beat < NumBeats) begin
        @(negedge clk);
        beat_valid = ($urandom_range(0, 9) < 8);
        if (beat_valid) begin
          beat.tag.frame = CascFrameW'(step / 2);
          beat.tag.step  = StepW'(step);
          beat.tag.beat  = BeatW'(next_beat);
          beat.map       = {$urandom, $urandom};
          beat.data      = {$urandom, $urandom, $urandom};
          next_beat += ($urandom_range(0, 7) == 0) ? 2 : 1;
        end
      end
      @(negedge clk);
      beat_valid = 1'b0;
      if (step == 2) repeat (StepCycles + 20) @(negedge clk);
    end
    @(negedge clk);
    beat_valid = 1'b0;
    repeat (3000) @(negedge clk);
    $display("gdb_sw_formal_tb: %0d steps, no assertion failed", Steps);
    $finish;
  end

endmodule
