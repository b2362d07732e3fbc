// -----------------------------------------------------------------------------
// gdb_fft_in.sv : FFT input register and step tag queue
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_fft_in
  import gdb_pkg::*;
#(
    parameter int unsigned Stages = 8,
    parameter int unsigned PosW = 10,
    parameter int unsigned DataW = 32,
    parameter int unsigned TagDepth = 2,
    localparam int unsigned TagCountW = $clog2(TagDepth + 1)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      flush_i,
    input  logic      [   Stages-1:0] scale_i,
    input  logic                      in_valid_i,
    input  gdb_stag_t                 in_tag_i,
    input  logic      [    DataW-1:0] in_data_i,
    output logic      [     PosW-1:0] pos_o,
    output logic                      first_o,
    output logic                      out_valid_o,
    output logic                      out_first_o,
    output logic      [    DataW-1:0] out_data_o,
    output logic      [   Stages-1:0] sched_o,
    output logic                      tag_valid_o,
    input  logic                      tag_ready_i,
    output gdb_stag_t                 tag_o,
    output logic      [TagCountW-1:0] tag_count_o
);

  // ---------------------------------------------------------------------------
  // Input register and step context
  // ---------------------------------------------------------------------------
  logic [PosW-1:0] pos_q;
  logic first;
  logic valid_q, first_q;
  logic [ DataW-1:0] data_q;
  logic [Stages-1:0] sched_q;

  assign first = in_valid_i && pos_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q   <= '0;
      valid_q <= 1'b0;
      first_q <= 1'b0;
      sched_q <= '0;
    end else if (flush_i) begin
      pos_q   <= '0;
      valid_q <= 1'b0;
      first_q <= 1'b0;
    end else begin
      valid_q <= in_valid_i;
      first_q <= first;
      if (in_valid_i) begin
        pos_q <= pos_q + 1'b1;
      end
      if (first) begin
        sched_q <= scale_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    data_q <= in_data_i;
  end

  assign pos_o       = pos_q;
  assign first_o     = first;
  assign out_valid_o = valid_q;
  assign out_first_o = first_q;
  assign out_data_o  = data_q;
  assign sched_o     = sched_q;

  // ---------------------------------------------------------------------------
  // Step tags
  // ---------------------------------------------------------------------------
  // Tags wait here until the last output of their step
  logic tag_push_ready;

  gdb_fifo #(
      .Depth(TagDepth),
      .Width($bits(gdb_stag_t))
  ) u_tag_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (first),
      .in_ready_o (tag_push_ready),
      .in_data_i  (in_tag_i),
      .out_valid_o(tag_valid_o),
      .out_ready_i(tag_ready_i),
      .out_data_o (tag_o),
      .count_o    (tag_count_o)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT(TagPushRoom, first |-> tag_push_ready, clk_i, rst_ni)

endmodule
