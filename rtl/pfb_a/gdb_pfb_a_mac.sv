// -----------------------------------------------------------------------------
// gdb_pfb_a_mac.sv : polyphase branch sum for one element group
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_pfb_a_mac
  import gdb_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  in_valid_i,
    input  gdb_cplx16_t [UserTaps-1:0]            in_data_i,
    input  logic        [UserTaps-1:0][CoefW-1:0] in_coef_i,
    output gdb_cplx18_t                           out_data_o,
    output logic        [         1:0]            out_sat_o
);

  localparam int unsigned ProdW = IngW + CoefW;
  localparam int unsigned AccW = ProdW + unsigned'($clog2(UserTaps));
  localparam int unsigned NumPart = 4;
  localparam int unsigned PartTaps = UserTaps / NumPart;
  localparam int unsigned Stages = 4;

  // ---------------------------------------------------------------------------
  // Valid pipeline
  // ---------------------------------------------------------------------------
  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid_i};
    end
  end

  // ---------------------------------------------------------------------------
  // Tap products
  // ---------------------------------------------------------------------------
  logic signed [ProdW-1:0] prod_re_q[UserTaps];
  logic signed [ProdW-1:0] prod_im_q[UserTaps];

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < UserTaps; t++) begin
      prod_re_q[t] <= ProdW'(in_data_i[t].i) * ProdW'($signed(in_coef_i[t]));
      prod_im_q[t] <= ProdW'(in_data_i[t].q) * ProdW'($signed(in_coef_i[t]));
    end
  end

  // ---------------------------------------------------------------------------
  // Partial sums of PartTaps taps
  // ---------------------------------------------------------------------------
  logic signed [AccW-1:0] part_re  [NumPart];
  logic signed [AccW-1:0] part_im  [NumPart];
  logic signed [AccW-1:0] part_re_q[NumPart];
  logic signed [AccW-1:0] part_im_q[NumPart];

  always_comb begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      part_re[p] = '0;
      part_im[p] = '0;
      for (int unsigned t = 0; t < PartTaps; t++) begin
        part_re[p] = part_re[p] + AccW'(prod_re_q[PartTaps*p+t]);
        part_im[p] = part_im[p] + AccW'(prod_im_q[PartTaps*p+t]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumPart; p++) begin
      part_re_q[p] <= part_re[p];
      part_im_q[p] <= part_im[p];
    end
  end

  // ---------------------------------------------------------------------------
  // Branch sum
  // ---------------------------------------------------------------------------
  logic signed [AccW-1:0] sum_re_q, sum_im_q;

  always_ff @(posedge clk_i) begin
    sum_re_q <= (part_re_q[0] + part_re_q[1]) + (part_re_q[2] + part_re_q[3]);
    sum_im_q <= (part_im_q[0] + part_im_q[1]) + (part_im_q[2] + part_im_q[3]);
  end

  // ---------------------------------------------------------------------------
  // Round and saturate
  // ---------------------------------------------------------------------------
  localparam logic signed [AccW-1:0] Half = 2 ** (PfbAShift - 1) - 1;
  localparam logic signed [AccW-1:0] MaxOut = 2 ** (AnaW - 1) - 1;

  function automatic logic [AnaW:0] round_sat(input logic signed [AccW-1:0] value);
    logic signed [AccW-1:0] biased;
    logic signed [AccW-1:0] rounded;
    logic        [AnaW-1:0] result;
    logic                   clamp;
    biased  = value + Half + $signed(AccW'(value[PfbAShift]));
    rounded = biased >>> PfbAShift;
    clamp   = 1'b0;
    result  = rounded[AnaW-1:0];
    if (rounded > MaxOut) begin
      result = AnaW'(MaxOut);
      clamp  = 1'b1;
    end else if (rounded < -MaxOut) begin
      result = AnaW'(-MaxOut);
      clamp  = 1'b1;
    end
    return {clamp, result};
  endfunction

  logic [AnaW:0] res_re, res_im;
  gdb_cplx18_t       out_q;
  logic        [1:0] sat_q;

  assign res_re = round_sat(sum_re_q);
  assign res_im = round_sat(sum_im_q);

  always_ff @(posedge clk_i) begin
    out_q.i <= $signed(res_re[AnaW-1:0]);
    out_q.q <= $signed(res_im[AnaW-1:0]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q <= '0;
    end else begin
      sat_q <= valid_q[Stages-2] ? {res_im[AnaW], res_re[AnaW]} : 2'b00;
    end
  end

  assign out_data_o = out_q;
  assign out_sat_o  = sat_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT(SatOnlyValid, out_sat_o != '0 |-> valid_q[Stages-1], clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(ValidKnown, valid_q, clk_i, rst_ni)

endmodule
