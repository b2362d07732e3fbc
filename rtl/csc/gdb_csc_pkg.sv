// -----------------------------------------------------------------------------
// gdb_csc_pkg.sv : cascade unit types
// -----------------------------------------------------------------------------

package gdb_csc_pkg;

  import gdb_pkg::*;

  // FIFO room beyond the 64 beats of skew, because lane jitter and the step
  // start spread of a few cycles come on top of the skew a tile may see
  localparam int unsigned CscFifoDepth = SkewDepth + 16;

  // Beat order key: frame, step, beat number
  localparam int unsigned KeyW = CascFrameW + StepW + BeatW;

  typedef struct packed {
    gdb_ctag_t                  tag;
    gdb_cplx24_t [NumPipes-1:0] data;
  } gdb_csc_up_t;

  typedef struct packed {
    logic                  valid;
    logic [CascFrameW-1:0] frame;
    logic [StepW-1:0]      step;
  } gdb_csc_step_t;

  typedef struct packed {
    gdb_beat_t                  beat;
    gdb_cplx24_t [NumPipes-1:0] up;
    logic                       use_up;
  } gdb_csc_pair_t;

endpackage
