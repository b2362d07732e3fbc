// -----------------------------------------------------------------------------
// gdb_secded_formal.sv : formal checker harness for the SECDED codes
// -----------------------------------------------------------------------------

module gdb_secded_formal #(
    parameter  int unsigned DataW = 32,
    localparam int unsigned ChkW  = 7,
    localparam int unsigned CodeW = DataW + ChkW,
    localparam int unsigned PosW  = $clog2(CodeW)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [DataW-1:0] data_i,
    input logic [ PosW-1:0] first_i,
    input logic [ PosW-1:0] second_i
);

  // Data columns written out from the code description: the 35 weight-3
  // values ascending, then the first weight-5 value
  localparam logic [35:0][ChkW-1:0] DocColumns = {
    7'd31,
    7'd112,
    7'd104,
    7'd100,
    7'd98,
    7'd97,
    7'd88,
    7'd84,
    7'd82,
    7'd81,
    7'd76,
    7'd74,
    7'd73,
    7'd70,
    7'd69,
    7'd67,
    7'd56,
    7'd52,
    7'd50,
    7'd49,
    7'd44,
    7'd42,
    7'd41,
    7'd38,
    7'd37,
    7'd35,
    7'd28,
    7'd26,
    7'd25,
    7'd22,
    7'd21,
    7'd19,
    7'd14,
    7'd13,
    7'd11,
    7'd7
  };

  // ---------------------------------------------------------------------------
  // Encoder, reference check bits and three decoders
  // ---------------------------------------------------------------------------
  logic [CodeW-1:0] code;
  logic [ ChkW-1:0] doc_check;
  logic [CodeW-1:0] first_flip;
  logic [CodeW-1:0] second_flip;

  logic [DataW-1:0] clean_data;
  logic             clean_sec;
  logic             clean_ded;
  logic [DataW-1:0] single_data;
  logic             single_sec;
  logic             single_ded;
  logic [DataW-1:0] double_data;
  logic             double_sec;
  logic             double_ded;

  gdb_secded_enc #(
      .DataW(DataW)
  ) u_enc (
      .data_i(data_i),
      .code_o(code)
  );

  always_comb begin
    doc_check = '0;
    for (int unsigned d = 0; d < DataW; d++) begin
      if (data_i[d]) begin
        doc_check ^= DocColumns[d];
      end
    end
  end

  assign first_flip  = CodeW'(1) << first_i;
  assign second_flip = CodeW'(1) << second_i;

  gdb_secded_dec #(
      .DataW(DataW)
  ) u_dec_clean (
      .code_i(code),
      .data_o(clean_data),
      .sec_o (clean_sec),
      .ded_o (clean_ded)
  );

  gdb_secded_dec #(
      .DataW(DataW)
  ) u_dec_single (
      .code_i(code ^ first_flip),
      .data_o(single_data),
      .sec_o (single_sec),
      .ded_o (single_ded)
  );

  gdb_secded_dec #(
      .DataW(DataW)
  ) u_dec_double (
      .code_i(code ^ first_flip ^ second_flip),
      .data_o(double_data),
      .sec_o (double_sec),
      .ded_o (double_ded)
  );

  // ---------------------------------------------------------------------------
  // Properties in one-expression form
  // ---------------------------------------------------------------------------
  logic first_legal;
  logic pair_legal;

  assign first_legal = first_i < PosW'(CodeW);
  assign pair_legal  = first_legal && second_i < PosW'(CodeW) && first_i != second_i;

`ifdef FORMAL
  always_comb assume (pair_legal);
`endif

  always_comb begin
    if (rst_ni) begin
      EncoderMatchesDoc : assert (code == {doc_check, data_i});
      CleanPasses : assert (clean_data == data_i && !clean_sec && !clean_ded);
      SingleCorrected : assert (!first_legal || single_data == data_i && single_sec && !single_ded);
      DoubleFlagged : assert (!pair_legal || double_ded && !double_sec);
    end
  end

`ifndef FORMAL

  // ---------------------------------------------------------------------------
  // Concurrent twins for simulation
  // ---------------------------------------------------------------------------
  CleanSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      code == {doc_check, data_i} |-> clean_data == data_i && !clean_sec && !clean_ded);

  SingleSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_legal |-> single_data == data_i && single_sec && !single_ded);

  DoubleSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pair_legal |-> double_ded && !double_sec);

`endif

  // Flagged words carry no checked data
  logic unused_double;
  assign unused_double = ^double_data;

endmodule
