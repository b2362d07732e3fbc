// -----------------------------------------------------------------------------
// gdb_fft_a_bf.sv : single-path delay feedback butterfly stage
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_fft_a_bf
  import gdb_pkg::*;
  import gdb_fft_a_pkg::*;
  import gdb_fft_pkg::*;
#(
    parameter int unsigned Stage  = 0,
    parameter int unsigned Delay  = 128,
    parameter bit          Rotate = 1'b0
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              flush_i,
    input  logic             [FftAStages-1:0] sched_i,
    output logic             [FftAStages-1:0] sched_o,
    input  logic                              in_valid_i,
    input  logic                              in_first_i,
    input  gdb_fft_a_lanes_t                  in_data_i,
    output logic                              out_valid_o,
    output logic                              out_first_o,
    output gdb_fft_a_lanes_t                  out_data_o,
    output logic             [ StageSatW-1:0] out_sat_o
);

  localparam int unsigned PhaseBit = $clog2(Delay);
  localparam int unsigned DataW = $bits(gdb_fft_a_lanes_t);
  localparam int unsigned WordW = DataW + StageSatW;
  localparam logic [PosW-1:0] LastPos = '1;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic [PosW-1:0] pos_d, pos_q;
  logic drain_d, drain_q;
  logic [FftAStages-1:0] sched_q;
  logic advance, phase2, rotate;

  assign advance = in_valid_i || drain_q;
  assign phase2  = pos_q[PhaseBit];

  if (Rotate) begin : g_rotate
    assign rotate = pos_q[PhaseBit+1];
  end else begin : g_no_rotate
    assign rotate = 1'b0;
  end

  // The last input of a step leaves Delay differences behind, so the stage
  // keeps running for Delay cycles without input and then rewinds to 0.
  always_comb begin
    pos_d   = pos_q;
    drain_d = drain_q;
    if (advance) begin
      pos_d = pos_q + 1'b1;
      if (in_valid_i && pos_q == LastPos) begin
        drain_d = 1'b1;
      end
      if (drain_q && pos_q == PosW'(Delay - 1)) begin
        drain_d = 1'b0;
        if (!in_valid_i) begin
          pos_d = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q   <= '0;
      drain_q <= 1'b0;
      sched_q <= '0;
    end else if (flush_i) begin
      pos_q   <= '0;
      drain_q <= 1'b0;
    end else begin
      pos_q   <= pos_d;
      drain_q <= drain_d;
      if (in_valid_i && in_first_i) begin
        sched_q <= sched_i;
      end
    end
  end

  assign sched_o = sched_q;

  // ---------------------------------------------------------------------------
  // Butterfly
  // ---------------------------------------------------------------------------
  gdb_fft_a_word_t line_in, line_out;
  gdb_fft_a_lanes_t sum, diff;
  logic [NumGroups-1:0][1:0] sum_clip, diff_clip;

  for (genvar g = 0; g < NumGroups; g++) begin : g_lane
    logic signed [AnaW:0] y1_re, y1_im;
    gdb_fft_sat18_t sum_re, sum_im, diff_re, diff_im;

    // Multiply by -j without negating in 18 bits
    assign y1_re = rotate ? (AnaW + 1)'(in_data_i[g].q) : (AnaW + 1)'(in_data_i[g].i);
    assign y1_im = rotate ? -(AnaW + 1)'(in_data_i[g].i) : (AnaW + 1)'(in_data_i[g].q);

    assign sum_re = round_sat_bf(
        (AnaW + 2)'(line_out.data[g].i) + (AnaW + 2)'(y1_re), sched_q[Stage]
    );
    assign sum_im = round_sat_bf(
        (AnaW + 2)'(line_out.data[g].q) + (AnaW + 2)'(y1_im), sched_q[Stage]
    );
    assign diff_re = round_sat_bf(
        (AnaW + 2)'(line_out.data[g].i) - (AnaW + 2)'(y1_re), sched_q[Stage]
    );
    assign diff_im = round_sat_bf(
        (AnaW + 2)'(line_out.data[g].q) - (AnaW + 2)'(y1_im), sched_q[Stage]
    );

    assign sum[g] = '{q: sum_im.value, i: sum_re.value};
    assign diff[g] = '{q: diff_im.value, i: diff_re.value};
    assign sum_clip[g] = {sum_im.clip, sum_re.clip};
    assign diff_clip[g] = {diff_im.clip, diff_re.clip};
  end

  function automatic logic [StageSatW-1:0] count_clips(input logic [NumGroups-1:0][1:0] clips);
    logic [StageSatW-1:0] total;
    total = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      total += StageSatW'(clips[g][0]) + StageSatW'(clips[g][1]);
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Feedback delay line
  // ---------------------------------------------------------------------------
  // A difference carries its clip count until it leaves the stage.
  assign line_in = phase2 ?
      '{sat: count_clips(diff_clip), data: diff}
      : '{sat: '0, data: in_data_i};

  gdb_delay #(
      .Depth(Delay),
      .Width(WordW)
  ) u_line (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (advance),
      .data_i(line_in),
      .data_o(line_out)
  );

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  logic out_valid_d, out_first_d;
  logic out_valid_q, out_first_q;
  logic [StageSatW-1:0] out_sat_d, out_sat_q;
  gdb_fft_a_lanes_t out_data_d;
  gdb_fft_a_lanes_t out_data_q;

  // Before the first difference of a step is ready the line holds stale words
  assign out_valid_d = advance && (pos_q >= PosW'(Delay) || drain_q);
  assign out_first_d = advance && pos_q == PosW'(Delay);
  assign out_data_d  = phase2 ? sum : line_out.data;

  always_comb begin
    out_sat_d = '0;
    if (out_valid_d) begin
      out_sat_d = phase2 ? count_clips(sum_clip) : line_out.sat;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_sat_q   <= '0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_sat_q   <= '0;
    end else begin
      out_valid_q <= out_valid_d;
      out_first_q <= out_first_d;
      out_sat_q   <= out_sat_d;
    end
  end

  always_ff @(posedge clk_i) begin
    out_data_q <= out_data_d;
  end

  assign out_valid_o = out_valid_q;
  assign out_first_o = out_first_q;
  assign out_sat_o   = out_sat_q;
  assign out_data_o  = out_data_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT_INIT(DelayPow2, Delay == 2 ** PhaseBit && 2 * Delay <= FftAPoints)
  `GDB_ASSERT(FirstAtZero, in_valid_i |-> (in_first_i == (pos_q == '0)), clk_i, rst_ni)
  `GDB_ASSERT(IdleAtBoundary, !advance |-> pos_q == '0, clk_i, rst_ni)
  `GDB_ASSERT(InputInPhase2, advance && phase2 |-> in_valid_i, clk_i, rst_ni)
  `GDB_ASSERT(DrainInPhase1, drain_q |-> pos_q < PosW'(Delay), clk_i, rst_ni)
  `GDB_ASSERT(FlushToIdle, flush_i |=> pos_q == '0 && !drain_q && !out_valid_o, clk_i, rst_ni)
  `GDB_ASSERT(SatOnlyValid, !out_valid_o |-> out_sat_o == '0, clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(ValidKnown, in_valid_i, clk_i, rst_ni)

endmodule
