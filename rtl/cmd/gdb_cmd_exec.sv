// -----------------------------------------------------------------------------
// gdb_cmd_exec.sv : command checks and execution
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_cmd_exec
  import gdb_pkg::*;
#(
    localparam int unsigned ShadowAddrW = $clog2(NumTraffic)
) (
    input logic clk_i,
    input logic rst_ni,

    // Descriptor in, status out
    input  logic              desc_valid_i,
    input  logic [ 6:0][31:0] desc_i,
    output logic              done_o,
    output logic [ 7:0]       status_o,
    output logic [15:0]       detail_o,

    // Mode
    input  logic                    enabled_i,
    output logic                    enable_block_o,
    input  logic [OffsetFieldW-1:0] hop_latency_i,

    // Tile state owned here
    output logic      [        2:0] position_o,
    output logic      [        3:0] length_o,
    output gdb_role_e               role_o,
    output logic      [OffsetW-1:0] offset_o,
    output logic      [        1:0] bank_valid_o,

    // Commit scheduler
    input  logic              active_bank_i,
    input  logic              commit_pending_i,
    input  logic              commit_late_i,
    input  logic [       1:0] bank_sealed_i,
    output logic              commit_arm_o,
    output logic              commit_apply_o,
    output logic              commit_late_o,
    output logic              commit_bank_o,
    output logic [FrameW-1:0] commit_frame_o,

    // Counter events
    output logic refused_o,
    output logic shadow_sec_o,
    output logic shadow_ded_o,

    // Code injection for maps and shadows
    input  logic                inject_map_i,
    input  logic                inject_shadow_i,
    input  logic [MapCodeW-1:0] inject_mask_i,
    output logic [         1:0] inject_used_o,

    // Table fetch
    output logic                fetch_start_o,
    output logic                fetch_wload_o,
    output logic                fetch_side_o,
    output logic                fetch_bank_o,
    output logic [AxiAddrW-1:0] fetch_addr_o,
    output logic [        13:0] fetch_beats_o,
    output logic [   SlotW-1:0] fetch_first_o,
    input  logic                fetch_done_i,
    input  logic                fetch_error_i,
    input  logic [        12:0] fetch_slots_i,

    // Slot shadow and bin bitmaps
    output logic                   shadow_req_o,
    output logic                   shadow_we_o,
    output logic                   shadow_bank_o,
    output logic [ShadowAddrW-1:0] shadow_addr_o,
    output logic [ShadowCodeW-1:0] shadow_wdata_o,
    input  logic [ShadowCodeW-1:0] shadow_rdata_i,
    output logic [       BinW-1:0] own_bin_o,
    input  logic                   owned_i,
    output logic                   own_set_o,
    output logic                   own_clear_o,
    output logic [       BinW-1:0] own_upd_bin_o,

    // Map and bin table writes
    output gdb_tbl_wr_t tbl_o,

    // Monitor beams
    output logic         mon_start_o,
    output gdb_mon_cmd_t mon_cmd_o,
    input  logic         mon_busy_i,

    // Covariance
    output logic         cov_start_o,
    output gdb_cov_cmd_t cov_cmd_o,
    input  logic         cov_busy_i,

    // Stats snapshot and block write
    output logic                stats_snap_o,
    output logic                stats_clear_o,
    output logic                stats_restore_o,
    output logic                stats_req_o,
    output logic [AxiAddrW-1:0] stats_addr_o,
    input  logic                stats_resp_i,
    input  logic                stats_err_i
);

  localparam int unsigned MonLastFirst = NumSlots - MonSlots;
  localparam int unsigned MonBytes = MonBlockBeats * AxiStrbW;
  localparam int unsigned StatsBytes = StatsBlockBeats * AxiStrbW;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned PageBeats = PageBytes / AxiStrbW;
  localparam int unsigned CovLastSlot = NumSlots - 1;

  gdb_cmd_exec_state_e                      state_q;
  logic                [         6:0][31:0] desc_q;
  logic                                     cmd_enabled_q;
  logic                [CovPairW-1:0]       cov_pairs_q;
  logic                [         7:0]       status_q;
  logic                [        15:0]       detail_q;

  logic                [         2:0]       position_q;
  logic                [         3:0]       length_q;
  gdb_role_e                                role_q;
  logic                [ OffsetW-1:0]       offset_q;
  logic                [         1:0]       bank_valid_q;
  logic [1:0][13:0] fail_lo_q, fail_hi_q;

  logic old_valid_q, sec_q, ded_q, owned_q;
  logic    [      BinW-1:0] old_bin_q;

  // ---------------------------------------------------------------------------
  // Descriptor fields
  // ---------------------------------------------------------------------------
  gdb_op_e                  opcode;
  logic                     rsv_op;
  logic    [           2:0] ch_position;
  logic    [           3:0] ch_length;
  logic    [           1:0] ch_role;
  logic    [          11:0] ch_offset;
  logic    [           1:0] ch_expect;
  logic                     bank;
  logic    [     SlotW-1:0] slot;
  logic    [          12:0] count;
  logic    [          13:0] wl_end;
  logic                     map_valid;
  logic    [      SubW-1:0] map_sub;
  logic    [      BinW-1:0] map_bin;
  logic    [     GainW-1:0] map_gain;
  logic                     monitor;
  logic    [     SlotW-1:0] mon_first;
  logic    [          31:0] mon_addr;
  logic    [          31:0] stats_addr;
  logic                     stats_clear;
  logic                     mon_page_cross;
  logic                     stats_page_cross;
  logic    [SlotFieldW-1:0] cov_first;
  logic    [SlotFieldW-1:0] cov_last;
  logic    [  SlotFieldW:0] cov_span;
  logic    [ CovSlotsW-1:0] cov_slots;
  logic    [          31:0] cov_addr;
  logic    [           8:0] cov_page_sum;

  assign opcode           = gdb_op_e'(desc_q[0][7:0]);
  assign rsv_op           = desc_q[0][31:8] != '0;
  assign ch_position      = desc_q[1][2:0];
  assign ch_length        = desc_q[2][3:0];
  assign ch_role          = desc_q[3][1:0];
  assign ch_offset        = 12'(ch_position) * 12'(hop_latency_i);
  assign bank             = desc_q[1][0];
  assign slot             = desc_q[2][SlotW-1:0];
  assign count            = desc_q[3][12:0];
  assign wl_end           = 14'(slot) + 14'(count);
  assign map_sub          = desc_q[3][SubW-1:0];
  assign map_bin          = desc_q[4][BinW-1:0];
  assign map_gain         = desc_q[5][GainW-1:0];
  assign map_valid        = desc_q[6][0];
  assign monitor          = (slot >= SlotW'(NumTraffic));
  assign mon_first        = desc_q[1][SlotW-1:0];
  assign mon_addr         = desc_q[4];
  assign stats_addr       = desc_q[1];
  assign stats_clear      = desc_q[2][0];

  // A result block is one burst, so it must not cross a 4 kB page
  assign mon_page_cross   = (13'(mon_addr[11:0]) + 13'(MonBytes)) > 13'(PageBytes);
  assign stats_page_cross = (13'(stats_addr[11:0]) + 13'(StatsBytes)) > 13'(PageBytes);

  // cov block of 1 + E beats, E taken from the table at capture
  assign cov_first        = desc_q[1][SlotFieldW-1:0];
  assign cov_last         = desc_q[2][SlotFieldW-1:0];
  assign cov_span         = (SlotFieldW + 1)'(cov_last) - (SlotFieldW + 1)'(cov_first);
  assign cov_slots        = CovSlotsW'(cov_span) + CovSlotsW'(1);
  assign cov_addr         = desc_q[4];
  assign cov_page_sum     = 9'(cov_addr[11:4]) + 9'(cov_pairs_q);

  // Pairs J (J + 1) / 2 by J - 1, a constant table
  function automatic logic [CovMaxSlots-1:0][CovPairW-1:0] cov_pair_table();
    logic [CovMaxSlots-1:0][CovPairW-1:0] table_out;
    for (int unsigned span = 0; span < CovMaxSlots; span++) begin
      table_out[span] = CovPairW'((span + 1) * (span + 2) / 2);
    end
    return table_out;
  endfunction

  localparam logic [CovMaxSlots-1:0][CovPairW-1:0] CovPairs = cov_pair_table();

  // Only the low bits of the span index the table, the checks below cover the rest
  logic [3:0] cov_span_low;
  assign cov_span_low = desc_i[2][3:0] - desc_i[1][3:0];

  always_comb begin
    if (ch_length == 4'd1) begin
      ch_expect = RoleTail;
    end else if (ch_position == 3'd0) begin
      ch_expect = RoleHead;
    end else if (4'(ch_position) == ch_length - 4'd1) begin
      ch_expect = RoleTail;
    end else begin
      ch_expect = RoleMid;
    end
  end

  // ---------------------------------------------------------------------------
  // cov field checks
  // ---------------------------------------------------------------------------
  logic cov_rsv;
  logic cov_few_slots;
  logic cov_many_slots;
  logic cov_past_end;
  logic cov_no_frames;
  logic cov_unaligned;
  logic cov_page_cross;
  logic cov_bad_field;

  assign cov_rsv = rsv_op || desc_q[1][31:SlotFieldW] != '0 || desc_q[2][31:SlotFieldW] != '0 ||
                   desc_q[3][31:CovFramesW] != '0 || desc_q[5] != '0 || desc_q[6] != '0;
  assign cov_few_slots = cov_last <= cov_first;
  assign cov_many_slots = !cov_few_slots && cov_span >= (SlotFieldW + 1)'(CovMaxSlots);
  assign cov_past_end = cov_last > SlotFieldW'(CovLastSlot);
  assign cov_no_frames = desc_q[3][CovFramesW-1:0] == '0;
  assign cov_unaligned = cov_addr[3:0] != '0;

  // Header plus entries end past the page when addr / 16 + 1 + E exceeds 256
  assign cov_page_cross = cov_page_sum >= 9'(PageBeats);
  assign cov_bad_field = cov_rsv || cov_few_slots || cov_many_slots || cov_past_end ||
                         cov_no_frames || cov_unaligned || cov_page_cross;

  // ---------------------------------------------------------------------------
  // Verdict of the checks made before execution
  // ---------------------------------------------------------------------------
  logic                 [7:0] verdict;
  gdb_cmd_exec_action_e       action;
  logic                       mon_busy;
  logic                       cov_busy;

  // The start pulses cover the cycle before gdb_mon and gdb_covar show busy
  assign mon_busy = mon_busy_i || mon_start_o;
  assign cov_busy = cov_busy_i || cov_start_o;

  always_comb begin
    verdict = StOk;
    action  = ActNone;
    case (opcode)
      OpChain: begin
        if (rsv_op || desc_q[1][31:3] != '0 || desc_q[2][31:4] != '0 ||
            desc_q[3][31:2] != '0 || desc_q[4] != '0 || desc_q[5] != '0 || desc_q[6] != '0 ||
            ch_length == 4'd0 || ch_length > 4'(MaxTiles) || ch_role == 2'd3 ||
            4'(ch_position) >= ch_length || ch_role != ch_expect ||
            ch_offset > 12'(MaxOffset)) begin
          verdict = StBadField;
        end else if (cmd_enabled_q) begin
          verdict = StEnabled;
        end else begin
          action = ActChain;
        end
      end

      OpPfbLoad: begin
        if (rsv_op || desc_q[1][31:1] != '0 || desc_q[2][3:0] != '0 ||
            desc_q[3] != '0 || desc_q[4] != '0 || desc_q[5] != '0 || desc_q[6] != '0) begin
          verdict = StBadField;
        end else if (cmd_enabled_q) begin
          verdict = StEnabled;
        end else begin
          action = ActFetchPfb;
        end
      end

      OpWload: begin
        if (rsv_op || desc_q[1][31:1] != '0 || desc_q[2][31:SlotW] != '0 ||
            desc_q[3][31:13] != '0 || desc_q[4][3:0] != '0 ||
            desc_q[5] != '0 || desc_q[6] != '0 ||
            count == '0 || wl_end > 14'(NumSlots)) begin
          verdict = StBadField;
        end else if (cmd_enabled_q && (bank == active_bank_i || bank_sealed_i[bank])) begin
          verdict = StBankBusy;
        end else begin
          action = ActFetchWgt;
        end
      end

      OpMap: begin
        if (rsv_op || desc_q[1][31:1] != '0 || desc_q[2][31:SlotW] != '0 ||
            slot >= SlotW'(NumSlots) || desc_q[3][31:SubW] != '0 ||
            desc_q[4][31:BinW] != '0 || desc_q[5][31:GainW] != '0 ||
            desc_q[6][31:1] != '0) begin
          verdict = StBadField;
        end else if (cmd_enabled_q && (bank == active_bank_i || bank_sealed_i[bank])) begin
          verdict = StBankBusy;
        end else begin
          action = ActMap;
        end
      end

      OpCommit: begin
        if (rsv_op || desc_q[1][31:1] != '0 || desc_q[3] != '0 || desc_q[4] != '0 ||
            desc_q[5] != '0 || desc_q[6] != '0) begin
          verdict = StBadField;
        end else if (commit_pending_i) begin
          verdict = StCommitBusy;
        end else if (bank == active_bank_i) begin
          verdict = StBankActive;
        end else if (cmd_enabled_q && commit_late_i) begin
          verdict = StLate;
        end else if (!bank_valid_q[bank]) begin
          verdict = StBankInvalid;
        end else begin
          action = ActCommit;
        end
      end

      OpMon: begin
        if (rsv_op || desc_q[1][31:SlotW] != '0 || desc_q[2][31:SubW] != '0 ||
            desc_q[3][31:MonFramesW] != '0 || desc_q[5] != '0 || desc_q[6] != '0 ||
            mon_first > SlotW'(MonLastFirst) || desc_q[3][MonFramesW-1:0] == '0 ||
            mon_addr[3:0] != '0 || mon_page_cross) begin
          verdict = StBadField;
        end else if (mon_busy) begin
          verdict = StMonBusy;
        end else begin
          action = ActMon;
        end
      end

      OpStats: begin
        if (rsv_op || desc_q[2][31:1] != '0 || desc_q[3] != '0 || desc_q[4] != '0 ||
            desc_q[5] != '0 || desc_q[6] != '0 || stats_addr[3:0] != '0 ||
            stats_page_cross) begin
          verdict = StBadField;
        end else begin
          action = ActStats;
        end
      end

      OpCov: begin
        if (cov_bad_field) begin
          verdict = StBadField;
        end else if (cov_busy) begin
          verdict = StCovBusy;
        end else begin
          action = ActCov;
        end
      end

      default: verdict = StBadOpcode;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Map code words
  // ---------------------------------------------------------------------------
  logic [MapCodeW-1:0]    map_code;
  logic [ShadowCodeW-1:0] shadow_code;
  logic [ShadowDataW-1:0] shadow_data;
  logic shadow_sec, shadow_ded;
  // Only the valid and bin fields of the old shadow word are used
  /* verilator lint_off UNUSEDSIGNAL */
  gdb_shadow_t   shadow_old;
  /* verilator lint_on UNUSEDSIGNAL */
  gdb_shadow_t   shadow_new;
  gdb_map_word_t map_word;

  assign map_word = map_pack(
      '{valid: map_valid, user_sub: map_sub, bin: map_bin, gain: map_gain}
  );
  assign shadow_new = '{pad: '0, valid: map_valid, bin: MapBinFieldW'(map_bin)};
  assign shadow_old = gdb_shadow_t'(shadow_data);

  gdb_secded_enc #(
      .DataW(MapDataW)
  ) u_map_enc (
      .data_i(map_word),
      .code_o(map_code)
  );
  gdb_secded_enc #(
      .DataW(ShadowDataW)
  ) u_shadow_enc (
      .data_i(shadow_new),
      .code_o(shadow_code)
  );

  gdb_secded_dec #(
      .DataW(ShadowDataW)
  ) u_shadow_dec (
      .code_i(shadow_rdata_i),
      .data_o(shadow_data),
      .sec_o (shadow_sec),
      .ded_o (shadow_ded)
  );

  logic release_old, same_bin;
  assign same_bin    = old_valid_q && (old_bin_q == map_bin);
  assign release_old = old_valid_q && !(map_valid && old_bin_q == map_bin);

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ExecIdle;
      desc_q        <= '0;
      cmd_enabled_q <= 1'b0;
      cov_pairs_q   <= '0;
      status_q      <= StOk;
      detail_q      <= '0;
      position_q    <= '0;
      length_q      <= 4'd1;
      role_q        <= RoleTail;
      offset_q      <= '0;
      bank_valid_q  <= 2'b11;
      fail_lo_q     <= '0;
      fail_hi_q     <= '0;
      old_valid_q   <= 1'b0;
      old_bin_q     <= '0;
      sec_q         <= 1'b0;
      ded_q         <= 1'b0;
      owned_q       <= 1'b0;
    end else begin
      case (state_q)
        ExecIdle: begin
          if (desc_valid_i) begin
            desc_q        <= desc_i;
            cmd_enabled_q <= enabled_i;
            cov_pairs_q   <= CovPairs[cov_span_low];
            state_q       <= ExecDecode;
          end
        end

        ExecDecode: begin
          status_q <= verdict;
          detail_q <= '0;
          state_q  <= ExecFinish;
          case (action)
            ActChain: begin
              position_q <= ch_position;
              length_q   <= ch_length;
              role_q     <= gdb_role_e'(ch_role);
              offset_q   <= OffsetW'(ch_offset);
            end
            ActFetchPfb, ActFetchWgt: state_q <= ExecFetch;
            ActMap: state_q <= monitor ? ExecMapWrite : ExecMapRead;
            ActStats: state_q <= ExecStatsWrite;
            default: ;
          endcase
        end

        ExecFetch: begin
          if (fetch_done_i) begin
            state_q <= ExecFinish;
            if (opcode == OpWload) begin
              detail_q <= 16'(fetch_slots_i);
              if (fetch_error_i) begin
                status_q           <= StBusError;
                bank_valid_q[bank] <= 1'b0;
                if (bank_valid_q[bank]) begin
                  fail_lo_q[bank] <= 14'(slot);
                  fail_hi_q[bank] <= wl_end;
                end else begin
                  if (14'(slot) < fail_lo_q[bank]) fail_lo_q[bank] <= 14'(slot);
                  if (wl_end > fail_hi_q[bank]) fail_hi_q[bank] <= wl_end;
                end
              end else if (14'(slot) <= fail_lo_q[bank] && wl_end >= fail_hi_q[bank]) begin
                bank_valid_q[bank] <= 1'b1;
              end
            end else if (fetch_error_i) begin
              status_q <= StBusError;
            end
          end
        end

        ExecMapRead: state_q <= ExecMapDecode;

        ExecMapDecode: begin
          old_valid_q <= shadow_old.valid;
          old_bin_q   <= BinW'(shadow_old.bin);
          sec_q       <= shadow_sec;
          ded_q       <= shadow_ded;
          owned_q     <= owned_i;
          state_q     <= ExecMapCheck;
        end

        ExecMapCheck: begin
          if (ded_q) begin
            status_q <= StShadowEcc;
            state_q  <= ExecFinish;
          end else if (map_valid && owned_q && !same_bin) begin
            status_q <= StBinOwned;
            state_q  <= ExecFinish;
          end else if (release_old) begin
            state_q <= ExecMapRelease;
          end else if (map_valid) begin
            state_q <= ExecMapClaim;
          end else begin
            state_q <= ExecMapWrite;
          end
        end

        ExecStatsWrite: begin
          if (stats_resp_i) begin
            status_q <= stats_err_i ? StBusError : StOk;
            state_q  <= ExecFinish;
          end
        end

        ExecMapRelease: state_q <= map_valid ? ExecMapClaim : ExecMapWrite;
        ExecMapClaim:   state_q <= ExecMapWrite;
        ExecMapWrite:   state_q <= ExecFinish;
        ExecFinish:     state_q <= ExecIdle;
        default:        state_q <= ExecIdle;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch, shadow and table requests
  // ---------------------------------------------------------------------------
  assign fetch_start_o = (state_q == ExecDecode) &&
                         (action == ActFetchPfb || action == ActFetchWgt);
  assign fetch_wload_o = (action == ActFetchWgt);
  assign fetch_side_o = desc_q[1][0];
  assign fetch_bank_o = bank;
  assign fetch_addr_o = (action == ActFetchWgt) ? desc_q[4] : desc_q[2];
  assign fetch_beats_o = (action == ActFetchWgt) ? {count[11:0], 2'b00} :
                         desc_q[1][0] ? 14'(FeedCoefs / 4) : 14'(UserCoefs / 4);
  assign fetch_first_o = slot;

  logic map_write, inject_map, inject_shadow;
  gdb_tbl_wr_t tbl_q;
  assign map_write      = (state_q == ExecMapWrite);
  assign inject_map     = map_write && inject_map_i;
  assign inject_shadow  = map_write && !monitor && inject_shadow_i;

  assign shadow_req_o   = (state_q == ExecMapRead) || (map_write && !monitor);
  assign shadow_we_o    = map_write;
  assign shadow_bank_o  = bank;
  assign shadow_addr_o  = slot[ShadowAddrW-1:0];
  assign shadow_wdata_o = shadow_code ^ (inject_shadow ? inject_mask_i[ShadowCodeW-1:0] : '0);
  assign inject_used_o  = {inject_shadow, inject_map};

  assign own_bin_o      = map_bin;
  assign own_clear_o    = (state_q == ExecMapRelease);
  assign own_set_o      = (state_q == ExecMapClaim);
  assign own_upd_bin_o  = own_clear_o ? old_bin_q : map_bin;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_q <= '0;
    end else begin
      tbl_q      <= '0;
      tbl_q.bank <= bank;
      case (state_q)
        ExecMapRelease: begin
          tbl_q.valid  <= 1'b1;
          tbl_q.target <= TblBin;
          tbl_q.addr   <= TblAddrW'(old_bin_q);
        end
        ExecMapClaim: begin
          tbl_q.valid  <= 1'b1;
          tbl_q.target <= TblBin;
          tbl_q.addr   <= TblAddrW'(map_bin);
          tbl_q.data   <= TblDataW'({slot[0], 1'b1});
        end
        ExecMapWrite: begin
          tbl_q.valid  <= 1'b1;
          tbl_q.target <= TblMap;
          tbl_q.addr   <= TblAddrW'(slot);
          tbl_q.data   <= TblDataW'(inject_map ? map_code ^ inject_mask_i : map_code);
        end
        default: ;
      endcase
    end
  end

  assign tbl_o = tbl_q;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  logic refusal;
  always_comb begin
    refusal = !(status_q inside {StOk, StBusError, StRingError, StPending});
  end

  assign done_o         = (state_q == ExecFinish);
  assign status_o       = status_q;
  assign detail_o       = detail_q;
  assign refused_o      = done_o && refusal;
  assign shadow_sec_o   = (state_q == ExecMapCheck) && sec_q;
  assign shadow_ded_o   = (state_q == ExecMapCheck) && ded_q;

  // An enabled commit arms the scheduler, a disabled one applies at once
  assign commit_arm_o   = (state_q == ExecDecode) && (action == ActCommit) && cmd_enabled_q;
  assign commit_apply_o = (state_q == ExecDecode) && (action == ActCommit) && !cmd_enabled_q;
  assign commit_late_o  = (state_q == ExecDecode) && (opcode == OpCommit) && (verdict == StLate);
  assign commit_bank_o  = bank;
  assign commit_frame_o = desc_q[2];

  // A command taken while disabled holds off ENABLED until it has finished
  assign enable_block_o = desc_valid_i || (state_q != ExecIdle && !cmd_enabled_q);

  assign position_o     = position_q;
  assign length_o       = length_q;
  assign role_o         = role_q;
  assign offset_o       = offset_q;
  assign bank_valid_o   = bank_valid_q;

  // ---------------------------------------------------------------------------
  // Mon start and stats block
  // ---------------------------------------------------------------------------
  logic         mon_start_q;
  gdb_mon_cmd_t mon_cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mon_start_q <= 1'b0;
      mon_cmd_q   <= '0;
    end else begin
      mon_start_q <= (state_q == ExecDecode) && (action == ActMon);
      if ((state_q == ExecDecode) && (action == ActMon)) begin
        mon_cmd_q <= '{
            first_slot: mon_first,
            sub: desc_q[2][SubW-1:0],
            frames: desc_q[3][MonFramesW-1:0],
            addr: mon_addr
        };
      end
    end
  end

  assign mon_start_o = mon_start_q;
  assign mon_cmd_o   = mon_cmd_q;

  // ---------------------------------------------------------------------------
  // cov start
  // ---------------------------------------------------------------------------
  logic         cov_accept;
  logic         cov_start_q;
  gdb_cov_cmd_t cov_cmd_q;

  assign cov_accept = (state_q == ExecDecode) && (action == ActCov);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cov_start_q <= 1'b0;
      cov_cmd_q   <= '0;
    end else begin
      cov_start_q <= cov_accept;
      if (cov_accept) begin
        cov_cmd_q <= '{
            first_slot: SlotW'(cov_first),
            slots: cov_slots,
            frames: desc_q[3][CovFramesW-1:0],
            addr: cov_addr
        };
      end
    end
  end

  assign cov_start_o = cov_start_q;
  assign cov_cmd_o = cov_cmd_q;

  assign stats_snap_o = (state_q == ExecDecode) && (action == ActStats);
  assign stats_clear_o = stats_clear;
  assign stats_req_o = (state_q == ExecStatsWrite);
  assign stats_addr_o = stats_addr;
  assign stats_restore_o = (state_q == ExecStatsWrite) && stats_resp_i && stats_err_i &&
                           stats_clear;

  `GDB_ASSERT(NoDescriptorWhileBusy, desc_valid_i |-> state_q == ExecIdle, clk_i, rst_ni)
  `GDB_ASSERT(StatsRespWhileWaiting, stats_resp_i |-> state_q == ExecStatsWrite, clk_i, rst_ni)
  `GDB_ASSERT(MonStartOnce, mon_start_o |=> !mon_start_o, clk_i, rst_ni)
  `GDB_ASSERT(CovStartOnce, cov_start_o |=> !cov_start_o, clk_i, rst_ni)
  `GDB_ASSERT(CovSlotsInRange,
              cov_start_o |-> 32'(cov_cmd_o.slots) inside {[CovMinSlots : CovMaxSlots]}, clk_i,
              rst_ni)
  `GDB_ASSERT(CovPairsOfSlots,
              cov_accept |-> 2 * 32'(cov_pairs_q) == 32'(cov_slots) * (32'(cov_slots) + 1), clk_i,
              rst_ni)

endmodule
