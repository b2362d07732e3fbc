// -----------------------------------------------------------------------------
// gdb_fft_s_comm.sv : two-path delay commutator
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_fft_s_comm
  import gdb_pkg::*;
  import gdb_fft_s_pkg::*;
#(
    parameter int unsigned Delay = 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 flush_i,
    input  logic                 in_valid_i,
    input  logic                 in_first_i,
    input  gdb_fft_s_pair_data_t in_data_i,
    output logic                 out_valid_o,
    output logic                 out_first_o,
    output gdb_fft_s_pair_data_t out_data_o
);

  localparam int unsigned SwapBit = $clog2(Delay);
  localparam int unsigned CountW = SwapBit + 1;
  localparam logic [PosW-1:0] LastPos = '1;

  // ---------------------------------------------------------------------------
  // Switch
  // ---------------------------------------------------------------------------
  // The counter runs every cycle so that the last Delay words of a step
  // leave with the switch straight even though no further input arrives.
  logic [CountW-1:0] count_q, count;
  logic swap;

  assign count = (in_valid_i && in_first_i) ? '0 : count_q;
  assign swap  = count[SwapBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (flush_i) begin
      count_q <= '0;
    end else begin
      count_q <= count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Delay lines
  // ---------------------------------------------------------------------------
  gdb_cplx18_t lower_delayed, upper, lower, upper_delayed;
  gdb_fft_s_pair_data_t out_data_q;

  gdb_delay #(
      .Depth(Delay),
      .Width($bits(gdb_cplx18_t))
  ) u_lower (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .data_i(in_data_i[1]),
      .data_o(lower_delayed)
  );

  assign upper = swap ? lower_delayed : in_data_i[0];
  assign lower = swap ? in_data_i[0] : lower_delayed;

  gdb_delay #(
      .Depth(Delay),
      .Width($bits(gdb_cplx18_t))
  ) u_upper (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .en_i  (1'b1),
      .data_i(upper),
      .data_o(upper_delayed)
  );

  always_ff @(posedge clk_i) begin
    out_data_q <= {lower, upper_delayed};
  end

  assign out_data_o = out_data_q;

  // ---------------------------------------------------------------------------
  // Valid, delayed by Delay cycles
  // ---------------------------------------------------------------------------
  logic pending_d, pending_q;
  logic [CountW-1:0] lag_d, lag_q;
  logic [PosW-1:0] out_pos_d, out_pos_q;
  logic active_d, active_q;
  logic out_first_d, out_valid_d;
  logic out_first_q, out_valid_q;

  assign out_first_d = pending_q && lag_q == '0;
  assign out_valid_d = out_first_d || active_q;

  always_comb begin
    pending_d = pending_q;
    lag_d     = lag_q;
    if (pending_q) begin
      if (lag_q == '0) begin
        pending_d = 1'b0;
      end else begin
        lag_d = lag_q - 1'b1;
      end
    end
    if (in_valid_i && in_first_i) begin
      pending_d = 1'b1;
      lag_d     = CountW'(Delay - 1);
    end
  end

  always_comb begin
    out_pos_d = out_pos_q;
    active_d  = active_q;
    if (out_valid_d) begin
      out_pos_d = out_first_d ? PosW'(1) : out_pos_q + 1'b1;
      active_d  = out_first_d || out_pos_q != LastPos;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q   <= 1'b0;
      lag_q       <= '0;
      out_pos_q   <= '0;
      active_q    <= 1'b0;
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
    end else if (flush_i) begin
      pending_q   <= 1'b0;
      lag_q       <= '0;
      out_pos_q   <= '0;
      active_q    <= 1'b0;
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
    end else begin
      pending_q   <= pending_d;
      lag_q       <= lag_d;
      out_pos_q   <= out_pos_d;
      active_q    <= active_d;
      out_valid_q <= out_valid_d;
      out_first_q <= out_first_d;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_first_o = out_first_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT_INIT(DelayPow2, Delay == 2 ** SwapBit && Delay <= FftSPoints / 4)
  `GDB_ASSERT(OnePending, in_valid_i && in_first_i |-> !pending_q, clk_i, rst_ni)
  `GDB_ASSERT(NoOverlap, out_first_d |-> !active_q, clk_i, rst_ni)
  `GDB_ASSERT(InContiguous, in_valid_i && !in_first_i |-> $past(in_valid_i), clk_i, rst_ni)
  `GDB_ASSERT(FlushToIdle, flush_i |=> !pending_q && !active_q && !out_valid_o, clk_i, rst_ni)

endmodule
