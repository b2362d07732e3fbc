// -----------------------------------------------------------------------------
// gdb_pfb_s_rot.sv : history bank to tap rotation
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_pfb_s_rot
  import gdb_pkg::*;
  import gdb_pfb_s_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                flush_i,
    input  logic                                valid_i,
    input  logic           [     PfbSBankW-1:0] bank_i,
    input  logic           [      PfbSTaps-1:0] tap_en_i,
    input  gdb_pfbs_word_t [PfbSTransforms-1:0] word_i,
    output logic                                valid_o,
    output gdb_cplx18_t    [      PfbSTaps-1:0] tap_o
);

  localparam int unsigned NumBanks = PfbSTransforms;
  localparam int unsigned Stages = PfbSBankW;

  // ---------------------------------------------------------------------------
  // Sample select per bank
  // ---------------------------------------------------------------------------
  // Tap j of step m reads transform m - j from bank (bank_i - j) mod 26. The
  // bank count is even, so the parity of j is bank_i[0] ^ b[0] for bank b, and
  // odd taps take the upper sample n + 1,024.
  gdb_cplx18_t [NumBanks-1:0] pick;

  always_comb begin
    for (int unsigned b = 0; b < NumBanks; b++) begin
      pick[b] = (bank_i[0] ^ b[0]) ? word_i[b].upper : word_i[b].lower;
    end
  end

  // ---------------------------------------------------------------------------
  // Reverse and rotate by the bank of the newest transform
  // ---------------------------------------------------------------------------
  gdb_cplx18_t [Stages:0][NumBanks-1:0] stage;

  for (genvar i = 0; i < NumBanks; i++) begin : g_reverse
    assign stage[0][i] = pick[(NumBanks-i)%NumBanks];
  end

  for (genvar s = 0; s < Stages; s++) begin : g_stage
    localparam int unsigned Shift = (1 << s) % NumBanks;
    for (genvar i = 0; i < NumBanks; i++) begin : g_entry
      assign stage[s+1][i] = bank_i[s] ? stage[s][(i+NumBanks-Shift)%NumBanks] : stage[s][i];
    end
  end

  // ---------------------------------------------------------------------------
  // Tap register with fill mask
  // ---------------------------------------------------------------------------
  logic valid_q;
  gdb_cplx18_t [PfbSTaps-1:0] tap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (flush_i) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      for (int unsigned j = 0; j < PfbSTaps; j++) begin
        tap_q[j] <= tap_en_i[j] ? stage[Stages][j] : '0;
      end
    end
  end

  assign valid_o = valid_q;
  assign tap_o   = tap_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT(BankInRange, valid_i |-> bank_i < PfbSBankW'(NumBanks), clk_i, rst_ni)
  `GDB_ASSERT_KNOWN(ValidKnown, valid_q, clk_i, rst_ni)
  `GDB_ASSERT(FlushToIdle, flush_i |=> !valid_q, clk_i, rst_ni)

endmodule
