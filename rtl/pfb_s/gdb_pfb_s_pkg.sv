// -----------------------------------------------------------------------------
// gdb_pfb_s_pkg.sv : synthesis commutator local types
// -----------------------------------------------------------------------------

package gdb_pfb_s_pkg;

  import gdb_pkg::*;

  localparam int unsigned PfbSTaps = FeedProducts;
  localparam int unsigned PfbSAddrW = $clog2(FeedHop);
  localparam int unsigned PfbSBankW = $clog2(PfbSTransforms);
  localparam int unsigned PfbSFillW = $clog2(PfbSTaps + 1);
  localparam int unsigned PfbSProdW = AnaW + CoefW;
  localparam int unsigned PfbSSumW = PfbSProdW + unsigned'($clog2(PfbSTaps));

  typedef logic signed [PfbSProdW-1:0] gdb_pfbs_prod_t;
  typedef logic signed [PfbSSumW-1:0] gdb_pfbs_sum_t;

  // History word, samples n and n + 1,024 of one transform
  typedef struct packed {
    gdb_cplx18_t upper;
    gdb_cplx18_t lower;
  } gdb_pfbs_word_t;

  // Feeder FIFO entry
  typedef struct packed {
    logic                  last;
    logic [FeedTuserW-1:0] user;
    gdb_cplx16_t           data;
  } gdb_feed_word_t;

endpackage
