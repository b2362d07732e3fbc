// -----------------------------------------------------------------------------
// gdb_ingress_pkg.sv : ingress lane entry and state types
// -----------------------------------------------------------------------------

package gdb_ingress_pkg;

  import gdb_pkg::*;

  localparam int unsigned LaneFifoDepth = 16;
  localparam int unsigned NumCmul = 2;
  localparam int unsigned ElemPerCmul = NumElem / NumCmul;
  localparam int unsigned CmulSlotW = $clog2(ElemPerCmul);
  // A delay of 64 reads the word written in the same cycle, which the RAM
  // returns as the old sample, so 64 words per element are enough.
  localparam int unsigned HistW = 6;
  localparam int unsigned GapW = 4;

  typedef struct packed {
    logic    strobe;
    gdb_cplx14_t x;
  } gdb_ing_lane_t;

  typedef enum logic [1:0] {
    IngIdle  = 2'd0,
    IngAlign = 2'd1,
    IngRun   = 2'd2
  } gdb_ing_state_e;

endpackage
