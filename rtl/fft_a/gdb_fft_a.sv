// -----------------------------------------------------------------------------
// gdb_fft_a.sv : four-lane 256-point analysis FFT
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_fft_a
  import gdb_pkg::*;
  import gdb_fft_a_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           enable_i,
    input  logic          [FftAStages-1:0] scale_i,
    input  logic                           in_valid_i,
    input  gdb_lane4_t                     in_i,
    output logic                           out_valid_o,
    output gdb_lane4_t                     out_o,
    output gdb_ffta_evt_t                  evt_o
);

  localparam int unsigned NumRot = FftAStages / 2 - 1;
  localparam int unsigned NumSat = FftAStages + NumRot;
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
  gdb_fft_a_lanes_t pipe_data;
  logic [FftAStages-1:0] pipe_sched;
  logic tag_valid, tag_pop;
  gdb_stag_t tag_head;
  logic [$clog2(TagDepth + 1)-1:0] tag_count;

  gdb_fft_in #(
      .Stages  (FftAStages),
      .PosW    (PosW),
      .DataW   ($bits(gdb_fft_a_lanes_t)),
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
  logic [FftAStages:0] bf_valid, bf_first;
  gdb_fft_a_lanes_t [FftAStages:0] bf_data;
  logic [FftAStages:0][FftAStages-1:0] bf_sched;
  logic [NumSat-1:0][StageSatW-1:0] stage_sat;

  // Stage s feeds from bf_*[s] and drives bf_*[s+1], rotators sit after odd stages
  logic [NumRot-1:0] rot_valid, rot_first;
  gdb_fft_a_lanes_t [NumRot-1:0] rot_data;

  assign bf_sched[0] = pipe_sched;

  for (genvar s = 0; s < FftAStages; s++) begin : g_stage
    logic stage_valid, stage_first;
    gdb_fft_a_lanes_t stage_data;

    if (s % 2 == 0 && s > 0) begin : g_after_rot
      assign stage_valid = rot_valid[s/2-1];
      assign stage_first = rot_first[s/2-1];
      assign stage_data  = rot_data[s/2-1];
    end else if (s == 0) begin : g_first
      assign stage_valid = pipe_valid;
      assign stage_first = pipe_first;
      assign stage_data  = pipe_data;
    end else begin : g_direct
      assign stage_valid = bf_valid[s];
      assign stage_first = bf_first[s];
      assign stage_data  = bf_data[s];
    end

    gdb_fft_a_bf #(
        .Stage (s),
        .Delay (FftAPoints >> (s + 1)),
        .Rotate(s % 2 == 1)
    ) u_bf (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush),
        .sched_i    (bf_sched[s]),
        .sched_o    (bf_sched[s+1]),
        .in_valid_i (stage_valid),
        .in_first_i (stage_first),
        .in_data_i  (stage_data),
        .out_valid_o(bf_valid[s+1]),
        .out_first_o(bf_first[s+1]),
        .out_data_o (bf_data[s+1]),
        .out_sat_o  (stage_sat[s])
    );

    if (s % 2 == 1 && s < FftAStages - 1) begin : g_rot
      localparam int unsigned Pair = s / 2;

      gdb_fft_a_rot #(
          .Pair(Pair)
      ) u_rot (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .flush_i    (flush),
          .in_valid_i (bf_valid[s+1]),
          .in_first_i (bf_first[s+1]),
          .in_data_i  (bf_data[s+1]),
          .out_valid_o(rot_valid[s/2]),
          .out_first_o(rot_first[s/2]),
          .out_data_o (rot_data[s/2]),
          .out_sat_o  (stage_sat[FftAStages+Pair])
      );
    end
  end

  // bf_*[0] only names the input side of stage 0
  assign bf_valid[0] = pipe_valid;
  assign bf_first[0] = pipe_first;
  assign bf_data[0]  = pipe_data;

  // ---------------------------------------------------------------------------
  // Circular-shift correction and output register
  // ---------------------------------------------------------------------------
  logic [PosW-1:0] out_pos_q;
  logic last_valid;
  logic [PosW-1:0] last_pos;
  logic negate;
  gdb_lane4_t out_d;
  logic out_valid_q;
  gdb_stag_t out_tag_q;
  logic [ElemW-1:0] out_elem_q;
  logic [SubW-1:0] out_index_q;
  gdb_cplx18_t [NumGroups-1:0] out_data_q;

  assign last_valid = bf_valid[FftAStages];
  assign last_pos   = out_pos_q;

  // Bin bitrev_sub(i) is odd exactly when position i lies in the upper half
  assign negate     = tag_head.step[0] && last_pos[$clog2(FftAPoints)-1];
  assign tag_pop    = last_valid && last_pos == LastPos;

  always_comb begin
    out_d       = '0;
    out_d.tag   = tag_head;
    out_d.elem  = last_pos[PosW-1-:ElemW];
    out_d.index = last_pos[SubW-1:0];
    for (int unsigned g = 0; g < NumGroups; g++) begin
      out_d.data[g] = bf_data[FftAStages][g];
      if (negate) begin
        out_d.data[g].i = -bf_data[FftAStages][g].i;
        out_d.data[g].q = -bf_data[FftAStages][g].q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_pos_q   <= '0;
      out_valid_q <= 1'b0;
    end else if (flush) begin
      out_pos_q   <= '0;
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= last_valid;
      if (last_valid) begin
        out_pos_q <= out_pos_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_tag_q   <= '0;
      out_elem_q  <= '0;
      out_index_q <= '0;
    end else begin
      out_tag_q   <= out_d.tag;
      out_elem_q  <= out_d.elem;
      out_index_q <= out_d.index;
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_q <= out_d.data;
  end

  assign out_valid_o = out_valid_q;
  assign out_o.tag   = out_tag_q;
  assign out_o.elem  = out_elem_q;
  assign out_o.index = out_index_q;
  assign out_o.data  = out_data_q;

  // ---------------------------------------------------------------------------
  // Saturation events
  // ---------------------------------------------------------------------------
  logic [EvtW-1:0] sat_d, sat_q;

  always_comb begin
    sat_d = '0;
    for (int unsigned s = 0; s < NumSat; s++) begin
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
  `GDB_ASSERT_KNOWN(SchedKnown, bf_sched[FftAStages], clk_i, rst_ni)
  `GDB_ASSERT(InOrder, in_valid_i |-> {in_i.elem, in_i.index} == in_pos, clk_i, rst_ni)
  `GDB_ASSERT(InContiguous, enable_i && in_valid_i && in_pos != LastPos |=> in_valid_i || !enable_i,
              clk_i, rst_ni)
  `GDB_ASSERT(TagForOutput, last_valid |-> tag_valid, clk_i, rst_ni)
  `GDB_ASSERT(FirstAtStepStart, last_valid |-> (bf_first[FftAStages] == (out_pos_q == '0)), clk_i,
              rst_ni)
  `GDB_ASSERT(
      OutContiguous,
      enable_i && out_valid_o && {out_o.elem, out_o.index} != LastPos |=> out_valid_o || !enable_i,
      clk_i, rst_ni)
  `GDB_ASSERT(OutIdleAtBoundary, !out_valid_o |-> out_pos_q == '0, clk_i, rst_ni)
  `GDB_ASSERT(SatBounded, evt_o.sat <= EvtW'(MaxSatPerCycle), clk_i, rst_ni)
  `GDB_ASSERT(SatOnlyInStep, tag_count == '0 |-> sat_d == '0, clk_i, rst_ni)

  // Flush on disable
  logic idle, quiet;

  assign idle = in_pos == '0 && !pipe_valid && tag_count == '0 && out_pos_q == '0 &&
      !out_valid_o && evt_o.sat == '0;
  assign quiet = !last_valid && !out_valid_o && sat_d == '0;

  `GDB_ASSERT_FLUSH(flush, in_first, idle, quiet, clk_i, rst_ni)

endmodule
