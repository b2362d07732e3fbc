// -----------------------------------------------------------------------------
// gdb_cmd_cnt.sv : saturating event counter bank
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_cmd_cnt
  import gdb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input gdb_ing_evt_t   ing_evt_i,
    input gdb_pfba_evt_t  pfba_evt_i,
    input gdb_ffta_evt_t  ffta_evt_i,
    input gdb_fdly_evt_t  fdly_evt_i,
    input gdb_bfm_evt_t   bfm_evt_i,
    input gdb_csc_evt_t   csc_evt_i,
    input gdb_sw_evt_t    sw_evt_i,
    input gdb_ffts_evt_t  ffts_evt_i,
    input gdb_pfbs_evt_t  pfbs_evt_i,
    input logic           refused_i,
    input logic           late_i,
    input logic           cancelled_i,
    input logic           missed_i,
    input logic           shadow_sec_i,
    input logic           shadow_ded_i,
    input gdb_scrub_evt_t scrub_evt_i,

    // Stats snapshot, clear and restore after a failed block write
    input  logic                             snap_i,
    input  logic                             snap_clear_i,
    input  logic                             restore_i,
    output logic [NumCounters-1:0][CntW-1:0] snap_o,

    input  logic [     5:0] index_i,
    output logic [CntW-1:0] data_o
);

  localparam int unsigned IncW = 8;

  logic [NumCounters-1:0][IncW-1:0] inc;
  logic [NumCounters-1:0][CntW-1:0] count_q;
  logic [NumCounters-1:0][CntW-1:0] count_d;
  logic [NumCounters-1:0][CntW+1:0] sum;
  logic [NumCounters-1:0][CntW-1:0] snap_q;
  logic [NumCounters-1:0][CntW-1:0] base;

  // Increment per counter
  always_comb begin
    inc = '0;
    for (int e = 0; e < NumElem; e++) begin
      inc[e] = IncW'(ing_evt_i.clip[e]);
    end
    inc[CntIngGainSat]   = IncW'(ing_evt_i.gain_sat);
    inc[CntIngMisalign]  = IncW'(ing_evt_i.misalign);
    inc[CntIngOverflow]  = IncW'(unsigned'($countones(ing_evt_i.overflow)));
    inc[CntPfbASat]      = IncW'(pfba_evt_i.sat);
    inc[CntFftASat]      = IncW'(ffta_evt_i.sat);
    inc[CntBfmSat]       = IncW'(bfm_evt_i.sat);
    inc[CntWgtSec]       = IncW'(bfm_evt_i.wgt_sec);
    inc[CntWgtDed]       = IncW'(bfm_evt_i.wgt_ded);
    inc[CntMapSec]       = IncW'(bfm_evt_i.map_sec);
    inc[CntMapDed]       = IncW'(bfm_evt_i.map_ded);
    inc[CntCscSat]       = IncW'(csc_evt_i.sat);
    inc[CntCscTagErr]    = IncW'(csc_evt_i.tag_err);
    inc[CntCscBankErr]   = IncW'(csc_evt_i.bank_err);
    inc[CntCscBeatErr]   = IncW'(csc_evt_i.beat_err);
    inc[CntCscSkewOvf]   = IncW'(csc_evt_i.skew_ovf);
    inc[CntCscAlone]     = IncW'(csc_evt_i.local_alone);
    inc[CntCscStepDrop]  = IncW'(csc_evt_i.step_drop);
    inc[CntCscDegraded]  = IncW'(csc_evt_i.degraded_step);
    inc[CntSwSat]        = IncW'(sw_evt_i.sat);
    inc[CntFftSSat]      = IncW'(ffts_evt_i.sat);
    inc[CntPfbSSat]      = IncW'(pfbs_evt_i.sat);
    inc[CntFeedDrop]     = IncW'(pfbs_evt_i.drop);
    inc[CntCmdRefused]   = IncW'(refused_i);
    inc[CntCmdLate]      = IncW'(late_i);
    inc[CntCmdCancelled] = IncW'(cancelled_i);
    inc[CntCmdMissed]    = IncW'(missed_i);
    inc[CntShadowSec]    = IncW'(shadow_sec_i);
    inc[CntShadowDed]    = IncW'(shadow_ded_i);
    inc[CntScrubSec]     = IncW'(scrub_evt_i.sec);
    inc[CntScrubDed]     = IncW'(scrub_evt_i.ded);
    inc[CntFdlySat]      = IncW'(fdly_evt_i.sat);
    inc[CntCscCalErr]    = IncW'(csc_evt_i.cal_err);
  end

  // Saturating add, with the snapshot added back on a restore
  always_comb begin
    for (int c = 0; c < NumCounters; c++) begin
      base[c] = (snap_i && snap_clear_i) ? '0 : count_q[c];
      sum[c]     = (CntW + 2)'(base[c]) + (CntW + 2)'(inc[c]) +
                   (restore_i ? (CntW + 2)'(snap_q[c]) : '0);
      count_d[c] = (sum[c][CntW+1:CntW] != '0) ? '1 : sum[c][CntW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // Snapshot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= '0;
    end else if (snap_i) begin
      snap_q <= count_q;
    end
  end

  assign snap_o = snap_q;

  assign data_o = (index_i < 6'(NumCounters)) ? count_q[index_i] : '0;

  for (genvar c = 0; c < NumCounters; c++) begin : g_mono
    `GDB_ASSERT(NeverDecrease,
                !clear_i && !(snap_i && snap_clear_i) |=> count_q[c] >= $past(count_q[c]), clk_i,
                rst_ni)
  end
  `GDB_ASSERT(NoRestoreWithSnap, !(restore_i && snap_i), clk_i, rst_ni)

endmodule
