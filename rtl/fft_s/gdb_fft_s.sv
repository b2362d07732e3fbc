// -----------------------------------------------------------------------------
// gdb_fft_s.sv : 2,048-point inverse FFT, two samples per cycle
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_fft_s
  import gdb_pkg::*;
  import gdb_fft_s_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           enable_i,
    input  logic          [FftSStages-1:0] scale_i,
    input  logic                           in_valid_i,
    input  gdb_pair_t                      in_i,
    output logic                           out_valid_o,
    output gdb_pair_t                      out_o,
    output gdb_ffts_evt_t                  evt_o
);

  localparam int unsigned EvtW = $bits(evt_o.sat);
  localparam logic [PosW-1:0] LastPos = '1;

  // A disable drops the step in flight, so every control flop returns to
  // its reset state and the next step starts at position 0.
  logic flush;
  assign flush = !enable_i;

  // ---------------------------------------------------------------------------
  // Input register and step tags
  // ---------------------------------------------------------------------------
  logic [PosW-1:0] in_pos;
  logic in_first, pipe_valid, pipe_first;
  gdb_fft_s_pair_data_t pipe_data;
  logic [FftSStages-1:0] pipe_sched;
  logic tag_valid, tag_pop;
  gdb_stag_t tag_head;
  logic [$clog2(TagDepth + 1)-1:0] tag_count;

  gdb_fft_in #(
      .Stages  (FftSStages),
      .PosW    (PosW),
      .DataW   ($bits(gdb_fft_s_pair_data_t)),
      .TagDepth(TagDepth)
  ) u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .scale_i    (scale_i),
      .in_valid_i (in_valid_i),
      .in_tag_i   (in_i.tag),
      .in_data_i  (in_i.data),
      .pos_o      (in_pos),
      .first_o    (in_first),
      .out_valid_o(pipe_valid),
      .out_first_o(pipe_first),
      .out_data_o (pipe_data),
      .sched_o    (pipe_sched),
      .tag_valid_o(tag_valid),
      .tag_ready_i(tag_pop),
      .tag_o      (tag_head),
      .tag_count_o(tag_count)
  );

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------
  // Stage s reads stage_*[s] and drives bf_*[s], commutator s re-pairs
  // bf_*[s] on index bit s + 1 into stage_*[s+1]
  logic [FftSStages-1:0] stage_valid, stage_first, bf_valid, bf_first;
  gdb_fft_s_pair_data_t [FftSStages-1:0] stage_data, bf_data;
  logic [  FftSStages:0][FftSStages-1:0] sched;
  logic [FftSStages-1:0][ StageSatW-1:0] stage_sat;

  assign stage_valid[0] = pipe_valid;
  assign stage_first[0] = pipe_first;
  assign stage_data[0]  = pipe_data;
  assign sched[0]       = pipe_sched;

  for (genvar s = 0; s < FftSStages; s++) begin : g_stage
    gdb_fft_s_bf #(
        .Stage(s)
    ) u_bf (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush),
        .sched_i    (sched[s]),
        .sched_o    (sched[s+1]),
        .in_valid_i (stage_valid[s]),
        .in_first_i (stage_first[s]),
        .in_data_i  (stage_data[s]),
        .out_valid_o(bf_valid[s]),
        .out_first_o(bf_first[s]),
        .out_data_o (bf_data[s]),
        .out_sat_o  (stage_sat[s])
    );

    if (s < FftSStages - 1) begin : g_comm
      gdb_fft_s_comm #(
          .Delay(2 ** s)
      ) u_comm (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (flush),
          .in_valid_i (bf_valid[s]),
          .in_first_i (bf_first[s]),
          .in_data_i  (bf_data[s]),
          .out_valid_o(stage_valid[s+1]),
          .out_first_o(stage_first[s+1]),
          .out_data_o (stage_data[s+1])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  localparam int unsigned Last = FftSStages - 1;

  logic [PosW-1:0] out_pos_q;
  logic out_valid_q;
  gdb_pair_t out_d;
  gdb_stag_t out_tag_q;
  logic [BinW-2:0] out_index_q;
  gdb_fft_s_pair_data_t out_data_q;

  assign tag_pop = bf_valid[Last] && out_pos_q == LastPos;

  always_comb begin
    out_d       = '0;
    out_d.tag   = tag_head;
    out_d.index = out_pos_q;
    out_d.data  = bf_data[Last];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_pos_q   <= '0;
      out_valid_q <= 1'b0;
    end else if (flush) begin
      out_pos_q   <= '0;
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= bf_valid[Last];
      if (bf_valid[Last]) begin
        out_pos_q <= out_pos_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_tag_q   <= '0;
      out_index_q <= '0;
    end else begin
      out_tag_q   <= out_d.tag;
      out_index_q <= out_d.index;
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_q <= out_d.data;
  end

  assign out_valid_o = out_valid_q;
  assign out_o.tag   = out_tag_q;
  assign out_o.index = out_index_q;
  assign out_o.data  = out_data_q;

  // ---------------------------------------------------------------------------
  // Saturation events
  // ---------------------------------------------------------------------------
  logic [EvtW-1:0] sat_d, sat_q;

  always_comb begin
    sat_d = '0;
    for (int unsigned s = 0; s < FftSStages; s++) begin
      sat_d += EvtW'(stage_sat[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q <= '0;
    end else if (flush) begin
      sat_q <= '0;
    end else begin
      sat_q <= sat_d;
    end
  end

  assign evt_o.sat = sat_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT_INIT(SatFits, MaxSatPerCycle < 2 ** EvtW)
  `GDB_ASSERT_KNOWN(InValidKnown, in_valid_i, clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(SchedKnown, sched[FftSStages], clk_i, rst_ni)
  `GDB_ASSERT(InOrder, in_valid_i |-> in_i.index == in_pos, clk_i, rst_ni)
  `GDB_ASSERT(InContiguous, enable_i && in_valid_i && in_pos != LastPos |=> in_valid_i || !enable_i,
              clk_i, rst_ni)
  `GDB_ASSERT(TagForOutput, bf_valid[Last] |-> tag_valid, clk_i, rst_ni)
  `GDB_ASSERT(FirstAtStepStart, bf_valid[Last] |-> (bf_first[Last] == (out_pos_q == '0)), clk_i,
              rst_ni)
  `GDB_ASSERT(OutContiguous,
              enable_i && out_valid_o && out_o.index != LastPos |=> out_valid_o || !enable_i,
              clk_i, rst_ni)
  `GDB_ASSERT(OutIdleAtBoundary, !out_valid_o |-> out_pos_q == '0, clk_i, rst_ni)
  `GDB_ASSERT(SatBounded, evt_o.sat <= EvtW'(MaxSatPerCycle), clk_i, rst_ni)
  `GDB_ASSERT(SatOnlyInStep, tag_count == '0 |-> sat_d == '0, clk_i, rst_ni)

  // Flush on disable
  logic idle, quiet;

  assign idle = in_pos == '0 && !pipe_valid && tag_count == '0 && out_pos_q == '0 &&
      !out_valid_o && evt_o.sat == '0;
  assign quiet = !bf_valid[Last] && !out_valid_o && sat_d == '0;

  `GDB_ASSERT_FLUSH(flush, in_first, idle, quiet, clk_i, rst_ni)

endmodule
