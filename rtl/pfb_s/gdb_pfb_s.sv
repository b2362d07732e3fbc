// -----------------------------------------------------------------------------
// gdb_pfb_s.sv : synthesis commutator and feeder output
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_pfb_s
  import gdb_pkg::*;
  import gdb_pfb_s_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           enable_i,
    input  logic                           in_valid_i,
    input  gdb_pair_t                      in_i,
    // Only the coefficient fields of a table write are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  gdb_tbl_wr_t                    tbl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           feed_tvalid_o,
    input  logic                           feed_tready_i,
    output logic          [FeedTdataW-1:0] feed_tdata_o,
    output logic          [FeedTuserW-1:0] feed_tuser_o,
    output logic                           feed_tlast_o,
    output gdb_pfbs_evt_t                  evt_o
);

  // A disable drops the step in flight, so the sample pipeline empties in the
  // same cycle as the step sequencer and no sample of the step is pushed
  // after the enable returns.
  logic flush;
  assign flush = !enable_i;

  // ---------------------------------------------------------------------------
  // History, coefficients and feeder
  // ---------------------------------------------------------------------------
  logic read_valid;
  logic [PfbSBankW-1:0] read_bank;
  logic [PfbSTaps-1:0] read_tap_en;
  gdb_pfbs_word_t [PfbSTransforms-1:0] hist;
  logic [PfbSTaps-1:0][CoefW-1:0] coef;
  logic tap_valid;
  logic [1:0] sum_valid;
  logic [1:0] sum_sat;
  gdb_cplx16_t sample;

  gdb_pfb_s_core u_core (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enable_i),
      .in_valid_i   (in_valid_i),
      .in_i         (in_i),
      .tbl_i        (tbl_i),
      .read_valid_o (read_valid),
      .read_bank_o  (read_bank),
      .read_tap_en_o(read_tap_en),
      .hist_o       (hist),
      .coef_o       (coef),
      .tap_valid_i  (tap_valid),
      .sum_valid_i  (sum_valid),
      .sum_sat_i    (sum_sat),
      .sample_i     (sample),
      .feed_tvalid_o(feed_tvalid_o),
      .feed_tready_i(feed_tready_i),
      .feed_tdata_o (feed_tdata_o),
      .feed_tuser_o (feed_tuser_o),
      .feed_tlast_o (feed_tlast_o),
      .evt_o        (evt_o)
  );

  // ---------------------------------------------------------------------------
  // Taps
  // ---------------------------------------------------------------------------
  gdb_cplx18_t [PfbSTaps-1:0] tap;

  gdb_pfb_s_rot u_rot (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush),
      .valid_i (read_valid),
      .bank_i  (read_bank),
      .tap_en_i(read_tap_en),
      .word_i  (hist),
      .valid_o (tap_valid),
      .tap_o   (tap)
  );

  // ---------------------------------------------------------------------------
  // Sums, I and Q
  // ---------------------------------------------------------------------------
  gdb_pfb_s_sum #(
      .Imag(1'b0)
  ) u_sum_re (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush),
      .valid_i (tap_valid),
      .tap_i   (tap),
      .coef_i  (coef),
      .valid_o (sum_valid[0]),
      .sample_o(sample.i),
      .sat_o   (sum_sat[0])
  );

  gdb_pfb_s_sum #(
      .Imag(1'b1)
  ) u_sum_im (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .flush_i (flush),
      .valid_i (tap_valid),
      .tap_i   (tap),
      .coef_i  (coef),
      .valid_o (sum_valid[1]),
      .sample_o(sample.q),
      .sat_o   (sum_sat[1])
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT(PushAlignedWithSums, sum_valid[0] == sum_valid[1], clk_i, rst_ni)

endmodule
