// -----------------------------------------------------------------------------
// gdb_covar_pkg.sv : covariance unit types
// -----------------------------------------------------------------------------

package gdb_covar_pkg;

  import gdb_pkg::*;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // A step of J slots spans at most J / 2 + 1 beats
  localparam int unsigned CovMaxBeats = CovMaxSlots / 2 + 1;
  localparam int unsigned CovOffsetW = $clog2(CovMaxBeats + 1);
  localparam int unsigned CovIndexW = $clog2(CovMaxSlots);
  localparam int unsigned CovEntriesW = CovPairW + 1;

  // Each product is split on its second operand into a signed high and an
  // unsigned low part of CovSplitW bits
  localparam int unsigned CovSplitW = 12;
  localparam int unsigned CovPartW = CascW + CovSplitW;
  localparam int unsigned CovHalfW = CovPartW + 1;
  localparam int unsigned CovProdW = 2 * CascW + 1;
  localparam int unsigned CovWordW = 2 * CovAccW;
  localparam int unsigned CovLowW = CovAccW / 2;

  // ---------------------------------------------------------------------------
  // Unit state
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CovIdle  = 3'd0,
    CovArmed = 3'd1,
    CovOpen  = 3'd2,
    CovDrain = 3'd3,
    CovWrite = 3'd4
  } gdb_covar_state_e;

  // ---------------------------------------------------------------------------
  // Pair travelling with its products
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [CovPairW-1:0] index;
    logic                first;
    logic                diagonal;
  } gdb_covar_pair_t;

  // Sums of one pair before the accumulate, two's complement
  typedef struct packed {
    logic signed [CovProdW-1:0] im;
    logic signed [CovProdW-1:0] re;
  } gdb_covar_prod_t;

  // ---------------------------------------------------------------------------
  // Split products
  // ---------------------------------------------------------------------------
  typedef logic signed [CovPartW-1:0] gdb_covar_part_t;
  typedef logic signed [CovHalfW-1:0] gdb_covar_half_t;

  // Halves of one 24 x 24 product
  typedef struct packed {
    gdb_covar_part_t high;
    gdb_covar_part_t low;
  } gdb_covar_split_t;

  // ---------------------------------------------------------------------------
  // Functions
  // ---------------------------------------------------------------------------
  // Entries of a window of J slots
  function automatic logic [CovEntriesW-1:0] cov_pairs(input logic [CovSlotsW-1:0] slots);
    logic [2*CovSlotsW-1:0] product;
    product = (2 * CovSlotsW)'(slots) * (2 * CovSlotsW)'(slots + 1'b1);
    return CovEntriesW'(product >> 1);
  endfunction

  // Slot range and frame count of a started cov, the address is not read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic cov_cmd_ok(input gdb_cov_cmd_t cmd);
    return cmd.slots >= CovSlotsW'(CovMinSlots) && cmd.slots <= CovSlotsW'(CovMaxSlots) &&
        cmd.frames != '0 && 32'(cmd.first_slot) + 32'(cmd.slots) <= NumSlots;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
