// -----------------------------------------------------------------------------
// gdb_bfm_pkg.sv : beamformer pipeline types
// -----------------------------------------------------------------------------

package gdb_bfm_pkg;

  import gdb_pkg::*;

  localparam int unsigned WordAddrW = $clog2(NumBeats);
  localparam int unsigned ProdW = AnaW + WgtW;
  localparam int unsigned CplxProdW = ProdW + 1;
  localparam int unsigned SumW = CplxProdW + unsigned'($clog2(NumElem));

  // At least CascW + BfmShift bits, so the rounded sum still holds the
  // saturation limit when few elements make the sum narrow
  localparam int unsigned DotW = (SumW > CascW + BfmShift) ? SumW : CascW + BfmShift;

  // Step context carried down the pipeline with every beat
  typedef struct packed {
    logic                  cal;
    logic                  start;
    logic [CascFrameW-1:0] frame;
    logic [StepW-1:0]      step;
    logic [BeatW-1:0]      beat;
    logic                  bank;
    logic                  half;
  } gdb_bfm_ctx_t;

  typedef struct packed {
    logic signed [DotW-1:0] q;
    logic signed [DotW-1:0] i;
  } gdb_bfm_acc_t;

  typedef struct packed {
    logic signed [CplxProdW-1:0] q;
    logic signed [CplxProdW-1:0] i;
  } gdb_bfm_prod_t;

  // Queued scrubber row read
  typedef struct packed {
    logic                 epoch;
    logic                 bank;
    logic [BeatW-1:0]     addr;
    logic [ScrubGapW-1:0] gap;
  } gdb_bfm_scrub_entry_t;

endpackage
