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

  // ---------------------------------------------------------------------------
  // Event register
  // ---------------------------------------------------------------------------
  // The events, CNT_CLEAR and the stats controls are all delayed by this
  // register, so every cycle relation between them holds as at the ports. The
  // snapshot is taken one cycle after snap_i.
  gdb_ing_evt_t ing_evt_q;
  gdb_pfba_evt_t pfba_evt_q;
  gdb_ffta_evt_t ffta_evt_q;
  gdb_fdly_evt_t fdly_evt_q;
  gdb_bfm_evt_t bfm_evt_q;
  gdb_csc_evt_t csc_evt_q;
  gdb_sw_evt_t sw_evt_q;
  gdb_ffts_evt_t ffts_evt_q;
  gdb_pfbs_evt_t pfbs_evt_q;
  gdb_scrub_evt_t scrub_evt_q;
  logic refused_q, late_q, cancelled_q, missed_q, shadow_sec_q, shadow_ded_q;
  logic clear_q, snap_pulse_q, snap_clear_q, restore_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ing_evt_q    <= '0;
      pfba_evt_q   <= '0;
      ffta_evt_q   <= '0;
      fdly_evt_q   <= '0;
      bfm_evt_q    <= '0;
      csc_evt_q    <= '0;
      sw_evt_q     <= '0;
      ffts_evt_q   <= '0;
      pfbs_evt_q   <= '0;
      scrub_evt_q  <= '0;
      refused_q    <= 1'b0;
      late_q       <= 1'b0;
      cancelled_q  <= 1'b0;
      missed_q     <= 1'b0;
      shadow_sec_q <= 1'b0;
      shadow_ded_q <= 1'b0;
      clear_q      <= 1'b0;
      snap_pulse_q <= 1'b0;
      snap_clear_q <= 1'b0;
      restore_q    <= 1'b0;
    end else begin
      ing_evt_q    <= ing_evt_i;
      pfba_evt_q   <= pfba_evt_i;
      ffta_evt_q   <= ffta_evt_i;
      fdly_evt_q   <= fdly_evt_i;
      bfm_evt_q    <= bfm_evt_i;
      csc_evt_q    <= csc_evt_i;
      sw_evt_q     <= sw_evt_i;
      ffts_evt_q   <= ffts_evt_i;
      pfbs_evt_q   <= pfbs_evt_i;
      scrub_evt_q  <= scrub_evt_i;
      refused_q    <= refused_i;
      late_q       <= late_i;
      cancelled_q  <= cancelled_i;
      missed_q     <= missed_i;
      shadow_sec_q <= shadow_sec_i;
      shadow_ded_q <= shadow_ded_i;
      clear_q      <= clear_i;
      snap_pulse_q <= snap_i;
      snap_clear_q <= snap_i && snap_clear_i;
      restore_q    <= restore_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  // Increment per counter
  always_comb begin
    inc = '0;
    for (int e = 0; e < NumElem; e++) begin
      inc[e] = IncW'(ing_evt_q.clip[e]);
    end
    inc[CntIngGainSat]   = IncW'(ing_evt_q.gain_sat);
    inc[CntIngMisalign]  = IncW'(ing_evt_q.misalign);
    inc[CntIngOverflow]  = IncW'(unsigned'($countones(ing_evt_q.overflow)));
    inc[CntPfbASat]      = IncW'(pfba_evt_q.sat);
    inc[CntFftASat]      = IncW'(ffta_evt_q.sat);
    inc[CntBfmSat]       = IncW'(bfm_evt_q.sat);
    inc[CntWgtSec]       = IncW'(bfm_evt_q.wgt_sec);
    inc[CntWgtDed]       = IncW'(bfm_evt_q.wgt_ded);
    inc[CntMapSec]       = IncW'(bfm_evt_q.map_sec);
    inc[CntMapDed]       = IncW'(bfm_evt_q.map_ded);
    inc[CntCscSat]       = IncW'(csc_evt_q.sat);
    inc[CntCscTagErr]    = IncW'(csc_evt_q.tag_err);
    inc[CntCscBankErr]   = IncW'(csc_evt_q.bank_err);
    inc[CntCscBeatErr]   = IncW'(csc_evt_q.beat_err);
    inc[CntCscSkewOvf]   = IncW'(csc_evt_q.skew_ovf);
    inc[CntCscAlone]     = IncW'(csc_evt_q.local_alone);
    inc[CntCscStepDrop]  = IncW'(csc_evt_q.step_drop);
    inc[CntCscDegraded]  = IncW'(csc_evt_q.degraded_step);
    inc[CntSwSat]        = IncW'(sw_evt_q.sat);
    inc[CntFftSSat]      = IncW'(ffts_evt_q.sat);
    inc[CntPfbSSat]      = IncW'(pfbs_evt_q.sat);
    inc[CntFeedDrop]     = IncW'(pfbs_evt_q.drop);
    inc[CntCmdRefused]   = IncW'(refused_q);
    inc[CntCmdLate]      = IncW'(late_q);
    inc[CntCmdCancelled] = IncW'(cancelled_q);
    inc[CntCmdMissed]    = IncW'(missed_q);
    inc[CntShadowSec]    = IncW'(shadow_sec_q);
    inc[CntShadowDed]    = IncW'(shadow_ded_q);
    inc[CntScrubSec]     = IncW'(scrub_evt_q.sec);
    inc[CntScrubDed]     = IncW'(scrub_evt_q.ded);
    inc[CntFdlySat]      = IncW'(fdly_evt_q.sat);
    inc[CntCscCalErr]    = IncW'(csc_evt_q.cal_err);
  end

  // Saturating add, with the snapshot added back on a restore
  always_comb begin
    for (int c = 0; c < NumCounters; c++) begin
      base[c] = snap_clear_q ? '0 : count_q[c];
      sum[c]     = (CntW + 2)'(base[c]) + (CntW + 2)'(inc[c]) +
                   (restore_q ? (CntW + 2)'(snap_q[c]) : '0);
      count_d[c] = (sum[c][CntW+1:CntW] != '0) ? '1 : sum[c][CntW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_q) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Snapshot and register read
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= '0;
    end else if (snap_pulse_q) begin
      snap_q <= count_q;
    end
  end

  assign snap_o = snap_q;

  assign data_o = (index_i < 6'(NumCounters)) ? count_q[index_i] : '0;

  for (genvar c = 0; c < NumCounters; c++) begin : g_mono
    `GDB_ASSERT(NeverDecrease, !clear_q && !snap_clear_q |=> count_q[c] >= $past(count_q[c]), clk_i,
                rst_ni)
  end
  `GDB_ASSERT(NoRestoreWithSnap, !(restore_i && snap_i), clk_i, rst_ni)
  `GDB_ASSERT(ClearWithSnap, snap_clear_q |-> snap_pulse_q, clk_i, rst_ni)

endmodule
