// -----------------------------------------------------------------------------
// gdb_covar_seq.sv : sample capture and pair sequencer
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_covar_seq
  import gdb_pkg::*;
  import gdb_covar_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             odd_i,
    input  logic            [ CovSlotsW-1:0] slots_i,
    input  logic                             capture_i,
    input  logic            [CovOffsetW-1:0] offset_i,
    input  gdb_cplx24_t     [  NumPipes-1:0] data_i,
    input  logic                             run_i,
    input  logic                             first_i,
    output logic                             valid_o,
    output gdb_covar_pair_t                  pair_o,
    output gdb_cplx24_t                      a_o,
    output gdb_cplx24_t                      b_o,
    output logic                             busy_o
);

  // ---------------------------------------------------------------------------
  // Capture buffer
  // ---------------------------------------------------------------------------
  // Sample a sits at slot position a + odd counted from the even slot of the
  // first named beat
  gdb_cplx24_t [CovMaxSlots-1:0] sample_q;
  logic [CovMaxSlots-1:0] take;

  always_comb begin
    for (int unsigned a = 0; a < CovMaxSlots; a++) begin
      take[a] = capture_i && offset_i == CovOffsetW'((a + 32'(odd_i)) >> 1);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < CovMaxSlots; a++) begin
      if (take[a]) begin
        sample_q[a] <= data_i[1'(a)^odd_i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pair sequence in row order
  // ---------------------------------------------------------------------------
  logic run_q;
  logic first_q;
  logic [CovIndexW-1:0] row_q, col_q, last;
  logic [CovPairW-1:0] index_q;
  logic row_end, run_end;

  assign last    = CovIndexW'(slots_i - 1'b1);
  assign row_end = col_q == last;
  assign run_end = row_end && row_q == last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      first_q <= 1'b0;
      row_q   <= '0;
      col_q   <= '0;
      index_q <= '0;
    end else if (run_i) begin
      run_q   <= 1'b1;
      first_q <= first_i;
      row_q   <= '0;
      col_q   <= '0;
      index_q <= '0;
    end else if (run_q) begin
      run_q   <= !run_end;
      index_q <= index_q + 1'b1;
      if (row_end) begin
        row_q <= row_q + 1'b1;
        col_q <= row_q + 1'b1;
      end else begin
        col_q <= col_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operand stage
  // ---------------------------------------------------------------------------
  logic valid_q;
  gdb_covar_pair_t pair_q;
  gdb_cplx24_t a_q, b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= run_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_q) begin
      pair_q.index    <= index_q;
      pair_q.first    <= first_q;
      pair_q.diagonal <= row_q == col_q;
      a_q             <= sample_q[row_q];
      b_q             <= sample_q[col_q];
    end
  end

  assign valid_o = valid_q;
  assign pair_o  = pair_q;
  assign a_o     = a_q;
  assign b_o     = b_q;
  assign busy_o  = run_q || valid_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT(CaptureOutsideRun, capture_i |-> !run_q, clk_i, rst_ni)
  `GDB_ASSERT(RunWhileIdle, run_i |-> !run_q, clk_i, rst_ni)
  `GDB_ASSERT(SlotsInRange,
              run_q |-> slots_i >= CovSlotsW'(CovMinSlots) && slots_i <= CovSlotsW'(CovMaxSlots),
              clk_i, rst_ni)
  `GDB_ASSERT(PairInRange, run_q |-> row_q <= col_q && index_q < CovPairW'(CovMaxPairs), clk_i,
              rst_ni)
  `GDB_ASSERT_KNOWN(BusyKnown, busy_o, clk_i, rst_ni)

endmodule
