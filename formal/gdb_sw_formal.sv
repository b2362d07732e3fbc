// -----------------------------------------------------------------------------
// gdb_sw_formal.sv : formal checker harness for gdb_sw buffer writes
// -----------------------------------------------------------------------------

module gdb_sw_formal
  import gdb_pkg::*;
(
    input logic                    clk_i,
    // Reset is also read by the disable condition of every property
    /* verilator lint_off SYNCASYNCNET */
    input logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input gdb_cfg_t                cfg_i,
    input logic                    beat_valid_i,
    input gdb_beat_t               beat_i,
    input gdb_tbl_wr_t             tbl_i,
    input logic        [BeatW-1:0] watch_i
);

  logic        out_valid;
  gdb_pair_t   out;
  gdb_sw_evt_t evt;

  gdb_sw u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg_i),
      .beat_valid_i(beat_valid_i),
      .beat_i      (beat_i),
      .tbl_i       (tbl_i),
      .out_valid_o (out_valid),
      .out_o       (out),
      .evt_o       (evt)
  );

  // ---------------------------------------------------------------------------
  // Input beats, registered as the unit registers them
  // ---------------------------------------------------------------------------
  logic                  run;
  logic                  seen_valid_q;
  logic [CascFrameW-1:0] seen_frame_q;
  logic [     StepW-1:0] seen_step_q;
  logic [     BeatW-1:0] seen_beat_q;
  logic                  beat_same_step;

  assign run = cfg_i.enable && (cfg_i.role == RoleTail);
  assign beat_same_step = seen_valid_q && beat_i.tag.frame == seen_frame_q &&
      beat_i.tag.step == seen_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_valid_q <= 1'b0;
      seen_frame_q <= '0;
      seen_step_q  <= '0;
      seen_beat_q  <= '0;
    end else if (!run) begin
      seen_valid_q <= 1'b0;
    end else if (beat_valid_i) begin
      seen_valid_q <= 1'b1;
      seen_frame_q <= beat_i.tag.frame;
      seen_step_q  <= beat_i.tag.step;
      seen_beat_q  <= beat_i.tag.beat;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The cascade delivers the beats of a step in order, with gaps allowed.
  // The watched beat is any traffic beat.
`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb begin
    assume (rst_ni == started_q);
    assume (watch_i < BeatW'(NumTrafficBeats));
    if (run && beat_valid_i && beat_same_step) assume (beat_i.tag.beat > seen_beat_q);
    if (beat_valid_i) assume (beat_i.tag.beat < BeatW'(NumBeats));
  end
  logic [BeatW-1:0] watch_q;
  always_ff @(posedge clk_i) watch_q <= watch_i;
  always_comb if (started_q) assume (watch_i == watch_q);
`endif

  // ---------------------------------------------------------------------------
  // Writes of the watched beat within one run of a step tag
  // ---------------------------------------------------------------------------
  logic             valid_q;
  logic             same_q;
  logic [BeatW-1:0] beat_q;
  logic             watch_write;
  logic             written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      same_q  <= 1'b0;
      beat_q  <= '0;
    end else begin
      valid_q <= run && beat_valid_i;
      same_q  <= beat_same_step;
      beat_q  <= beat_i.tag.beat;
    end
  end

  assign watch_write = u_dut.write && beat_q == watch_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
    end else if (!run) begin
      written_q <= 1'b0;
    end else if (valid_q && !same_q) begin
      written_q <= watch_write;
    end else if (watch_write) begin
      written_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties in one-expression form
  // ---------------------------------------------------------------------------
  WriteIsInputBeat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !u_dut.write || valid_q);

  WriteOncePerStep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(watch_write && same_q && written_q));

`ifndef FORMAL

  // ---------------------------------------------------------------------------
  // Concurrent twins for simulation
  // ---------------------------------------------------------------------------
  WriteIsInputSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.write |-> valid_q);

  WriteOnceSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_write && same_q |-> !written_q);

`endif

  // Outputs outside the checks
  logic unused_out;
  assign unused_out = ^{out_valid, out, evt, seen_beat_q};

endmodule
