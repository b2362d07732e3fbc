// -----------------------------------------------------------------------------
// gdb_fft_a_rot.sv : twiddle multiplier between radix-2^2 pairs
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_fft_a_rot
  import gdb_pkg::*;
  import gdb_fft_a_pkg::*;
  import gdb_fft_pkg::*;
#(
    parameter int unsigned Pair = 0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             flush_i,
    input  logic                             in_valid_i,
    input  logic                             in_first_i,
    input  gdb_fft_a_lanes_t                 in_data_i,
    output logic                             out_valid_o,
    output logic                             out_first_o,
    output gdb_fft_a_lanes_t                 out_data_o,
    output logic             [StageSatW-1:0] out_sat_o
);

  localparam int unsigned BlockW = FftALog2 - 2 * Pair;
  localparam int unsigned MaxMultiple = 3 * (2 ** (BlockW - 2) - 1);
  localparam int unsigned ProdW = 2 * AnaW;

  // ---------------------------------------------------------------------------
  // Exponent n3 * (n1 + 2 n2) * 4^Pair
  // ---------------------------------------------------------------------------
  logic [PosW-1:0] pos_d, pos_q;
  logic [PosW-1:0] pos;
  logic n1, n2;
  logic [BlockW-3:0] n3;
  logic [TwAddrW-1:0] multiple, exponent;

  assign pos   = in_first_i ? '0 : pos_q;
  assign pos_d = in_valid_i ? pos + 1'b1 : pos_q;
  assign n1    = pos[BlockW-1];
  assign n2    = pos[BlockW-2];
  assign n3    = pos[BlockW-3:0];

  always_comb begin
    case ({
      n2, n1
    })
      2'd0:    multiple = '0;
      2'd1:    multiple = TwAddrW'(n3);
      2'd2:    multiple = TwAddrW'(n3) << 1;
      default: multiple = TwAddrW'(n3) + (TwAddrW'(n3) << 1);
    endcase
  end

  assign exponent = multiple << (2 * Pair);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
    end else if (flush_i) begin
      pos_q <= '0;
    end else begin
      pos_q <= pos_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Twiddle lookup
  // ---------------------------------------------------------------------------
  gdb_fft_tw_t tw;
  gdb_fft_a_lanes_t data1_q;

  gdb_fft_a_twiddle u_twiddle (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .addr_i(exponent),
      .tw_o  (tw)
  );

  always_ff @(posedge clk_i) begin
    data1_q <= in_data_i;
  end

  // ---------------------------------------------------------------------------
  // Products, sums, rounding
  // ---------------------------------------------------------------------------
  logic [NumGroups-1:0][1:0] clip;
  gdb_fft_a_lanes_t out_data_q;

  for (genvar g = 0; g < NumGroups; g++) begin : g_lane
    logic signed [ProdW-1:0] ii_q, qq_q, iq_q, qi_q;
    logic signed [ProdW:0] re_q, im_q;
    gdb_fft_sat18_t re_sat, im_sat;

    always_ff @(posedge clk_i) begin
      ii_q <= data1_q[g].i * tw.i;
      qq_q <= data1_q[g].q * tw.q;
      iq_q <= data1_q[g].i * tw.q;
      qi_q <= data1_q[g].q * tw.i;
      re_q <= (ProdW + 1)'(ii_q) - (ProdW + 1)'(qq_q);
      im_q <= (ProdW + 1)'(iq_q) + (ProdW + 1)'(qi_q);
    end

    assign re_sat  = round_sat_tw(re_q);
    assign im_sat  = round_sat_tw(im_q);
    assign clip[g] = {im_sat.clip, re_sat.clip};

    always_ff @(posedge clk_i) begin
      out_data_q[g] <= '{q: im_sat.value, i: re_sat.value};
    end
  end

  assign out_data_o = out_data_q;

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  logic [RotLatency-1:0] valid_q, first_q;
  logic [StageSatW-1:0] sat_d, sat_q;

  always_comb begin
    sat_d = '0;
    if (valid_q[RotLatency-2]) begin
      for (int unsigned g = 0; g < NumGroups; g++) begin
        sat_d += StageSatW'(clip[g][0]) + StageSatW'(clip[g][1]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      first_q <= '0;
      sat_q   <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
      first_q <= '0;
      sat_q   <= '0;
    end else begin
      valid_q <= {valid_q[RotLatency-2:0], in_valid_i};
      first_q <= {first_q[RotLatency-2:0], in_valid_i && in_first_i};
      sat_q   <= sat_d;
    end
  end

  assign out_valid_o = valid_q[RotLatency-1];
  assign out_first_o = first_q[RotLatency-1];
  assign out_sat_o   = sat_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT_INIT(PairRange, Pair < FftAStages / 2 - 1)
  `GDB_ASSERT(FirstAtZero, in_valid_i |-> (in_first_i == (pos_q == '0)), clk_i, rst_ni)
  `GDB_ASSERT(IdleAtBoundary, !in_valid_i |-> pos_q == '0, clk_i, rst_ni)
  `GDB_ASSERT(FlushToIdle, flush_i |=> pos_q == '0 && valid_q == '0, clk_i, rst_ni)
  `GDB_ASSERT(ExponentRange, in_valid_i |-> multiple <= TwAddrW'(MaxMultiple), clk_i, rst_ni)

endmodule
