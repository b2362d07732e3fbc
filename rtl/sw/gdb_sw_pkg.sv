// -----------------------------------------------------------------------------
// gdb_sw_pkg.sv : channel switch local types
// -----------------------------------------------------------------------------

package gdb_sw_pkg;

  import gdb_pkg::*;

  localparam int unsigned SwHalfBins = FeedK / 2;
  localparam int unsigned SwAddrW = $clog2(SwHalfBins);

  // Bin table entry
  typedef struct packed {
    logic lane;
    logic valid;
  } gdb_sw_bin_t;

  // Closed step handed to the reader
  typedef struct packed {
    logic      half;
    logic      bank;
    gdb_stag_t tag;
  } gdb_sw_step_t;

  // Beamlet write into the switch buffer
  typedef struct packed {
    logic            valid;
    logic            half;
    logic [BinW-1:0] bin;
    gdb_cplx18_t     data;
  } gdb_sw_wr_t;

endpackage
