// -----------------------------------------------------------------------------
// gdb_csc_formal_tb.sv : skewed local and upstream steps for the gdb_csc harness
// -----------------------------------------------------------------------------

module gdb_csc_formal_tb
  import gdb_pkg::*;
;

  localparam int unsigned Steps = 3;
  localparam int unsigned Skew = 20;
  localparam int unsigned Gap = StepCycles - NumBeats;

  logic                       clk;
  logic                       rst_n;
  gdb_cfg_t                   cfg_tail;
  gdb_cfg_t                   cfg_mid;
  logic                       local_valid;
  gdb_beat_t                  local_beat;
  logic                       up_valid;
  gdb_ctag_t                  up_tag;
  logic      [CascTdataW-1:0] up_data;
  logic                       up_last;
  logic                       out_ready;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Tail with a progress bound, mid tile with a stalling downstream
  // ---------------------------------------------------------------------------
  gdb_csc_formal #(
      .WaitBound(72)
  ) u_tail (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg_tail),
      .local_valid_i    (local_valid),
      .local_i          (local_beat),
      .casc_in_tvalid_i (up_valid),
      .casc_in_tdata_i  (up_data),
      .casc_in_tuser_i  (up_tag),
      .casc_in_tlast_i  (up_last),
      .casc_out_tready_i(1'b1)
  );

  gdb_csc_formal u_mid (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg_mid),
      .local_valid_i    (local_valid),
      .local_i          (local_beat),
      .casc_in_tvalid_i (up_valid),
      .casc_in_tdata_i  (up_data),
      .casc_in_tuser_i  (up_tag),
      .casc_in_tlast_i  (up_last),
      .casc_out_tready_i(out_ready)
  );

  // ---------------------------------------------------------------------------
  // Local steps: every beat in consecutive cycles
  // ---------------------------------------------------------------------------
  initial begin
    rst_n             = 1'b0;
    cfg_tail          = '0;
    cfg_tail.role     = RoleTail;
    cfg_tail.position = 3'd1;
    cfg_mid           = '0;
    cfg_mid.role      = RoleMid;
    cfg_mid.position  = 3'd1;
    local_valid       = 1'b0;
    local_beat        = '0;
    repeat (3) @(negedge clk);
    rst_n           = 1'b1;
    cfg_tail.enable = 1'b1;
    cfg_mid.enable  = 1'b1;
    repeat (4) @(negedge clk);
    for (int unsigned step = 0; step < Steps; step++) begin
      for (int unsigned beat = 0; beat < NumBeats; beat++) begin
        @(negedge clk);
        local_valid          = 1'b1;
        local_beat.start     = (step == 0);
        local_beat.tag.frame = '0;
        local_beat.tag.step  = StepW'(step);
        local_beat.tag.beat  = BeatW'(beat);
        local_beat.map       = {$urandom, $urandom, $urandom};
        local_beat.data      = {$urandom, $urandom, $urandom};
      end
      @(negedge clk);
      local_valid = 1'b0;
      repeat (Gap - 1) @(negedge clk);
    end
    repeat (3 * Skew) @(negedge clk);
    if (tail_beats != Steps * NumBeats) begin
      $fatal(1, "gdb_csc_formal_tb: %0d beats left the tail, %0d expected", tail_beats,
             Steps * NumBeats);
    end
    $display("gdb_csc_formal_tb: %0d steps, %0d beats out, no assertion failed", Steps, tail_beats);
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Upstream steps, late by Skew cycles, one beat lost in the second step
  // ---------------------------------------------------------------------------
  initial begin
    up_valid = 1'b0;
    up_tag   = '0;
    up_data  = '0;
    up_last  = 1'b0;
    repeat (7 + Skew) @(negedge clk);
    for (int unsigned step = 0; step < Steps; step++) begin
      for (int unsigned beat = 0; beat < NumBeats; beat++) begin
        @(negedge clk);
        up_valid     = !(step == 1 && beat == 500);
        up_tag.frame = '0;
        up_tag.step  = StepW'(step);
        up_tag.beat  = BeatW'(beat);
        up_last      = (beat == NumBeats - 1);
        up_data      = {$urandom, $urandom, $urandom};
      end
      @(negedge clk);
      up_valid = 1'b0;
      repeat (Gap - 1) @(negedge clk);
    end
  end

  // Beats out of the tail
  int unsigned tail_beats = 0;

  always @(posedge clk) begin
    if (u_tail.sw_valid) tail_beats <= tail_beats + 1;
  end

  // Downstream of the mid tile stalls now and then
  always @(negedge clk) begin
    out_ready <= ($urandom_range(0, 9) < 9);
  end

endmodule
