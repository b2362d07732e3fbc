// -----------------------------------------------------------------------------
// gdb_csc_order_formal_tb.sv : marked local steps for the gdb_csc order harness
// -----------------------------------------------------------------------------

module gdb_csc_order_formal_tb
  import gdb_pkg::*;
;

  localparam int unsigned Steps = 3;
  localparam int unsigned Skew = 20;
  localparam int unsigned Gap = StepCycles - NumBeats;

  logic                         clk;
  logic                         rst_n;
  gdb_cfg_t                     cfg_tail;
  gdb_cfg_t                     cfg_mid;
  logic                         local_valid;
  gdb_beat_t                    local_beat;
  logic                         up_valid;
  gdb_ctag_t                    up_tag;
  logic        [CascTdataW-1:0] up_data;
  logic                         up_last;
  logic                         out_ready;
  int unsigned                  watch_index;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Tail, and a mid tile with a stalling downstream
  // ---------------------------------------------------------------------------
  gdb_csc_formal #(
      .Order(1'b1)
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

  gdb_csc_formal #(
      .Order(1'b1)
  ) u_mid (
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
  // Local steps, one beat marked as watched
  // ---------------------------------------------------------------------------
  initial begin
    watch_index       = $urandom_range(0, Steps * NumBeats - 1);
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
        int unsigned index;
        index = step * NumBeats + beat;
        @(negedge clk);
        local_valid              = 1'b1;
        local_beat               = '0;
        local_beat.start         = (step == 0);
        local_beat.tag.step      = StepW'(step);
        local_beat.tag.beat      = BeatW'(beat);
        local_beat.map[0].bin[0] = (index == watch_index);
        local_beat.data          = {$urandom, $urandom, $urandom};
      end
      @(negedge clk);
      local_valid = 1'b0;
      repeat (Gap - 1) @(negedge clk);
    end
    repeat (6 * Skew) @(negedge clk);
    if (!u_tail.watch_left || !u_mid.watch_left) begin
      $fatal(1, "gdb_csc_order_formal_tb: watched beat %0d did not leave (tail %0d, mid %0d)",
             watch_index, u_tail.watch_q, u_mid.watch_q);
    end
    $display("gdb_csc_order_formal_tb: beat %0d watched, left once and in order on both tiles",
             watch_index);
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
        up_valid    = !(step == 1 && beat == 500);
        up_tag      = '0;
        up_tag.step = StepW'(step);
        up_tag.beat = BeatW'(beat);
        up_last     = (beat == NumBeats - 1);
        up_data     = {$urandom, $urandom, $urandom};
      end
      @(negedge clk);
      up_valid = 1'b0;
      repeat (Gap - 1) @(negedge clk);
    end
  end

  // Downstream of the mid tile stalls now and then
  always @(negedge clk) begin
    out_ready <= ($urandom_range(0, 9) < 9);
  end

endmodule
