// -----------------------------------------------------------------------------
// gdb_pkg.sv : dimensions, widths, tags and shared types
// -----------------------------------------------------------------------------

package gdb_pkg;

  // ---------------------------------------------------------------------------
  // Dimensions
  // ---------------------------------------------------------------------------
`ifdef GDB_REDUCED
  // Layout configuration, a quarter of the step and of the feeder grid
  localparam int unsigned NumElem = 4;
  localparam int unsigned NumGroups = 1;
  localparam int unsigned NumSlots = 576;
  localparam int unsigned NumTraffic = 512;
  localparam int unsigned UserK = 64;
  localparam int unsigned UserTaps = 4;
  localparam int unsigned FeedK = 512;
  localparam int unsigned FeedTaps = 4;
  localparam int unsigned FeedFifoDepth = 128;
  localparam int unsigned SkewDepth = 16;
  localparam int unsigned MaxOffset = 80;
`else
  localparam int unsigned NumElem = 16;
  localparam int unsigned NumGroups = 4;
  localparam int unsigned NumSlots = 2304;
  localparam int unsigned NumTraffic = 2048;
  localparam int unsigned UserK = 256;
  localparam int unsigned UserTaps = 12;
  localparam int unsigned FeedK = 2048;
  localparam int unsigned FeedTaps = 12;
  localparam int unsigned FeedFifoDepth = 512;
  localparam int unsigned SkewDepth = 64;
  localparam int unsigned MaxOffset = 320;
`endif

  localparam int unsigned ElemPerGroup = NumElem / NumGroups;
  localparam int unsigned NumPipes = 2;
  localparam int unsigned NumBeats = NumSlots / NumPipes;
  localparam int unsigned NumTrafficBeats = NumTraffic / NumPipes;

  localparam int unsigned UserM = UserK / 2;
  localparam int unsigned UserCoefs = UserK * UserTaps;
  localparam int unsigned PfbABanks = 2 * UserTaps + 2;

  localparam int unsigned CyclesPerSample = 10;
  localparam int unsigned SamplesPerStep = UserM;
  localparam int unsigned StepCycles = CyclesPerSample * SamplesPerStep;
  localparam int unsigned StepsPerFrame = 256;

  localparam int unsigned FeedHop = FeedK / 2;
  localparam int unsigned FeedProducts = FeedTaps * FeedK / FeedHop;
  localparam int unsigned FeedCoefs = FeedK * FeedTaps;
  localparam int unsigned PfbSTransforms = 2 * FeedTaps + 2;

  localparam int unsigned FftAStages = $clog2(UserK);
  localparam int unsigned FftSStages = $clog2(FeedK);

  localparam int unsigned MaxDelay = 64;
  localparam int unsigned MaxTiles = 7;
  localparam int unsigned AnnounceSteps = 4;
  localparam int unsigned AnnounceFirstStep = StepsPerFrame - AnnounceSteps;
  localparam int unsigned CommitDoneSteps = 2;
  localparam int unsigned MonSlots = 3;
  localparam int unsigned MonBlockBeats = 6;
  localparam int unsigned StatsBlockBeats = 12;
  localparam int unsigned CovMinSlots = 2;
  localparam int unsigned CovMaxSlots = 16;
  localparam int unsigned CovMaxPairs = CovMaxSlots * (CovMaxSlots + 1) / 2;
  localparam int unsigned CovBurstBeats = 16;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned ElemInW = 14;
  localparam int unsigned IngW = 16;
  localparam int unsigned GainW = 16;
  localparam int unsigned DelayW = 7;
  localparam int unsigned FdlyW = 9;
  localparam int unsigned AnaW = 18;
  localparam int unsigned CoefW = 18;
  localparam int unsigned TwW = 18;
  localparam int unsigned WgtW = 16;
  localparam int unsigned WgtDataW = 2 * WgtW;
  localparam int unsigned WgtCodeW = 39;
  localparam int unsigned MapSubFieldW = 8;
  localparam int unsigned MapBinFieldW = 11;
  localparam int unsigned MapDataW = 1 + MapSubFieldW + MapBinFieldW + GainW;
  localparam int unsigned MapCodeW = 43;
  localparam int unsigned ShadowDataW = 32;
  localparam int unsigned ShadowCodeW = 39;
  localparam int unsigned CascW = 24;
  localparam int unsigned SynW = 18;
  localparam int unsigned FeedW = 16;
  localparam int unsigned FrameW = 32;
  localparam int unsigned CascFrameW = 16;
  localparam int unsigned StepW = 8;
  localparam int unsigned SampleW = $clog2(SamplesPerStep);
  localparam int unsigned BeatW = $clog2(NumBeats);
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned SubW = $clog2(UserK);
  localparam int unsigned ElemW = $clog2(ElemPerGroup);
  localparam int unsigned BinW = $clog2(FeedK);
  localparam int unsigned OffsetW = $clog2(MaxOffset + 1);
  localparam int unsigned CntW = 32;

  // Field widths of the register map, the same in every configuration
  localparam int unsigned SlotFieldW = 12;
  localparam int unsigned ElemFieldW = 4;
  localparam int unsigned OffsetFieldW = 9;
  localparam int unsigned MonFramesW = 16;
  localparam int unsigned MonAccW = 72;
  localparam int unsigned CovFramesW = 8;
  localparam int unsigned CovSlotsW = $clog2(CovMaxSlots + 1);
  localparam int unsigned CovPairW = $clog2(CovMaxPairs);
  localparam int unsigned CovAccW = 64;

  // ---------------------------------------------------------------------------
  // Fixed scaling points (right shifts with convergent rounding)
  // ---------------------------------------------------------------------------
  localparam int unsigned IngShift = 12;
  localparam int unsigned PfbAShift = 17;
  localparam int unsigned TwFrac = 16;
  localparam int unsigned BfmShift = 15;
  localparam int unsigned SwShift = 18;
  localparam int unsigned PfbSShift = 18;

  // ---------------------------------------------------------------------------
  // Fixed latencies between units
  // ---------------------------------------------------------------------------
  localparam int unsigned CtrnRdLat = 2;
  localparam int unsigned FdlyLat = 8;

  // Last sample of a step at the element port to the head's first beat
`ifdef GDB_REDUCED
  localparam int unsigned LatStepOut = 371 + FdlyLat;
`else
  localparam int unsigned LatStepOut = 1343 + FdlyLat;
`endif

  // ---------------------------------------------------------------------------
  // Bus widths
  // ---------------------------------------------------------------------------
  localparam int unsigned AxiAddrW = 32;
  localparam int unsigned AxiDataW = 128;
  localparam int unsigned AxiStrbW = AxiDataW / 8;
  localparam int unsigned AxiIdW = 4;
  localparam int unsigned AxilAddrW = 12;
  localparam int unsigned AxilDataW = 32;
  localparam int unsigned ElemTdataW = 32;
  localparam int unsigned CascTdataW = 4 * CascW;
  localparam int unsigned FeedTdataW = 2 * FeedW;
  localparam int unsigned FeedTuserW = 16;

  // ---------------------------------------------------------------------------
  // Complex samples
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic signed [ElemInW-1:0] q;
    logic signed [ElemInW-1:0] i;
  } gdb_cplx14_t;

  typedef struct packed {
    logic signed [IngW-1:0] q;
    logic signed [IngW-1:0] i;
  } gdb_cplx16_t;

  typedef struct packed {
    logic signed [AnaW-1:0] q;
    logic signed [AnaW-1:0] i;
  } gdb_cplx18_t;

  typedef struct packed {
    logic signed [CascW-1:0] q;
    logic signed [CascW-1:0] i;
  } gdb_cplx24_t;

  // ---------------------------------------------------------------------------
  // Enumerations
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RoleHead = 2'd0,
    RoleMid  = 2'd1,
    RoleTail = 2'd2
  } gdb_role_e;

  typedef enum logic [7:0] {
    OpChain   = 8'h01,
    OpPfbLoad = 8'h02,
    OpWload   = 8'h03,
    OpMap     = 8'h04,
    OpCommit  = 8'h05,
    OpMon     = 8'h06,
    OpStats   = 8'h07,
    OpCov     = 8'h08
  } gdb_op_e;

  typedef enum logic [7:0] {
    StPending     = 8'h00,
    StOk          = 8'h01,
    StBadOpcode   = 8'h02,
    StBadField    = 8'h03,
    StEnabled     = 8'h04,
    StBankBusy    = 8'h05,
    StBinOwned    = 8'h06,
    StBusError    = 8'h07,
    StCommitBusy  = 8'h08,
    StBankActive  = 8'h09,
    StLate        = 8'h0A,
    StBankInvalid = 8'h0B,
    StShadowEcc   = 8'h0C,
    StUnsupported = 8'h0D,
    StRingError   = 8'h0E,
    StCancelled   = 8'h0F,
    StMonBusy     = 8'h10,
    StAborted     = 8'h11,
    StMapMismatch = 8'h12,
    StCalBusy     = 8'h13,
    StCovBusy     = 8'h14
  } gdb_status_e;

  typedef enum logic [2:0] {
    TblPfbA = 3'd0,
    TblPfbS = 3'd1,
    TblWgt  = 3'd2,
    TblMap  = 3'd3,
    TblBin  = 3'd4
  } gdb_tbl_target_e;

  // ---------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------
  // cal is the calibration set in use, toggled at each adoption. Verible
  // takes the field name sample for the covergroup method and misaligns the
  // struct, so its format is kept by hand.
  // verilog_format: off
  typedef struct packed {
    logic               cal;
    logic [FrameW-1:0]  frame;
    logic [StepW-1:0]   step;
    logic [SampleW-1:0] sample;
  } gdb_vtag_t;
  // verilog_format: on

  // start marks the first step of an acquisition
  typedef struct packed {
    logic              cal;
    logic              start;
    logic [FrameW-1:0] frame;
    logic [StepW-1:0]  step;
  } gdb_stag_t;

  // Cascade TUSER, frame in the low bits
  typedef struct packed {
    logic                  cal;
    logic                  degraded;
    logic                  swap_bank;
    logic                  swap;
    logic                  bank;
    logic [BeatW-1:0]      beat;
    logic [StepW-1:0]      step;
    logic [CascFrameW-1:0] frame;
  } gdb_ctag_t;

  localparam int unsigned CascTuserW = $bits(gdb_ctag_t);

  // ---------------------------------------------------------------------------
  // Map entry and beats
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic             valid;
    logic [SubW-1:0]  user_sub;
    logic [BinW-1:0]  bin;
    logic [GainW-1:0] gain;
  } gdb_map_t;

  // Stored map word, with the fields of the full configuration in every one
  typedef struct packed {
    logic                    valid;
    logic [MapSubFieldW-1:0] user_sub;
    logic [MapBinFieldW-1:0] bin;
    logic [GainW-1:0]        gain;
  } gdb_map_word_t;

  function automatic gdb_map_word_t map_pack(input gdb_map_t map);
    gdb_map_word_t word;
    word.valid    = map.valid;
    word.user_sub = MapSubFieldW'(map.user_sub);
    word.bin      = MapBinFieldW'(map.bin);
    word.gain     = map.gain;
    return word;
  endfunction

  function automatic gdb_map_t map_unpack(input gdb_map_word_t word);
    gdb_map_t map;
    map.valid    = word.valid;
    map.user_sub = SubW'(word.user_sub);
    map.bin      = BinW'(word.bin);
    map.gain     = word.gain;
    return map;
  endfunction

  // Slot-bin shadow word held by gdb_cmd, padded to the weight code's data width
  typedef struct packed {
    logic [ShadowDataW-MapBinFieldW-2:0] pad;
    logic                                valid;
    logic [MapBinFieldW-1:0]             bin;
  } gdb_shadow_t;

  // One cascade beat: index 0 is the even slot, index 1 the odd slot
  typedef struct packed {
    logic                       start;
    gdb_ctag_t                  tag;
    gdb_map_t [NumPipes-1:0]    map;
    gdb_cplx24_t [NumPipes-1:0] data;
  } gdb_beat_t;

  // Swap announcement latched by the cascade
  typedef struct packed {
    logic                  valid;
    logic                  bank;
    logic [CascFrameW-1:0] frame;
  } gdb_announce_t;

  // ---------------------------------------------------------------------------
  // Streams between units
  // ---------------------------------------------------------------------------
  // start marks sample 0 of the first step of an acquisition
  typedef struct packed {
    logic                      start;
    gdb_vtag_t                 tag;
    gdb_cplx16_t [NumElem-1:0] data;
  } gdb_vec_t;

  typedef struct packed {
    gdb_stag_t                   tag;
    logic [ElemW-1:0]            elem;
    logic [SubW-1:0]             index;
    gdb_cplx18_t [NumGroups-1:0] data;
  } gdb_lane4_t;

  typedef struct packed {
    logic      half;
    gdb_stag_t tag;
  } gdb_ctrn_rdy_t;

  typedef struct packed {
    logic                          half;
    logic [NumPipes-1:0][SubW-1:0] sub;
  } gdb_ctrn_rd_t;

  typedef gdb_cplx18_t [NumPipes-1:0][NumElem-1:0] gdb_ctrn_data_t;

  typedef struct packed {
    gdb_stag_t         tag;
    logic [BinW-2:0]   index;
    gdb_cplx18_t [1:0] data;
  } gdb_pair_t;

  // ---------------------------------------------------------------------------
  // Configuration from gdb_cmd
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                           enable;
    logic [NumElem-1:0]             lane_en;
    gdb_cplx16_t [NumElem-1:0]      gain;
    logic [NumElem-1:0][DelayW-1:0] delay;
    logic [NumElem-1:0][FdlyW-1:0]  fdelay;
    logic                           preset_valid;
    logic [FrameW-1:0]              preset_frame;
    logic [FftAStages-1:0]          fft_a_scale;
    logic [FftSStages-1:0]          fft_s_scale;
    gdb_role_e                      role;
    logic [2:0]                     position;
    logic [3:0]                     length;
    logic [OffsetW-1:0]             offset;
    logic                           active_bank;
  } gdb_cfg_t;

  // Copies of the ENABLED flop, one per unit that takes it
  typedef enum logic [3:0] {
    EnIngress = 4'd0,
    EnPfbA    = 4'd1,
    EnFftA    = 4'd2,
    EnFdly    = 4'd3,
    EnCtrn    = 4'd4,
    EnBfm     = 4'd5,
    EnCsc     = 4'd6,
    EnMon     = 4'd7,
    EnCovar   = 4'd8,
    EnSw      = 4'd9,
    EnFftS    = 4'd10,
    EnPfbS    = 4'd11
  } gdb_enable_copy_e;

  localparam int unsigned NumEnableCopies = 12;

  // ---------------------------------------------------------------------------
  // Element calibration adoption
  // ---------------------------------------------------------------------------
  // Adopt request from gdb_cmd, one cycle per accepted CAL_ADOPT write
  typedef struct packed {
    logic              valid;
    logic              next;
    logic [FrameW-1:0] frame;
  } gdb_cal_req_t;

  // Adoption outcome pulses from gdb_ingress, and the set in use as a level
  typedef struct packed {
    logic accepted;
    logic adopted;
    logic late;
    logic cancelled;
    logic set;
  } gdb_cal_evt_t;

  // CAL_STATUS register
  typedef struct packed {
    logic        in_flight;
    logic        set;
    logic        pending;
    gdb_status_e code;
  } gdb_cal_status_t;

  // ---------------------------------------------------------------------------
  // Table port from gdb_cmd
  // ---------------------------------------------------------------------------
  localparam int unsigned TblAddrW = 15;
  localparam int unsigned TblSelW = 5;
  localparam int unsigned TblDataW = MapCodeW;

  typedef struct packed {
    logic                valid;
    gdb_tbl_target_e     target;
    logic                bank;
    logic                sweep;
    logic [TblAddrW-1:0] addr;
    logic [TblSelW-1:0]  sel;
    logic [TblDataW-1:0] data;
  } gdb_tbl_wr_t;

  // ---------------------------------------------------------------------------
  // Event increments toward the counter bank
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [NumElem-1:0] clip;
    logic [2:0]         gain_sat;
    logic               misalign;
    logic [NumElem-1:0] overflow;
  } gdb_ing_evt_t;

  typedef struct packed {logic [3:0] sat;} gdb_pfba_evt_t;

  typedef struct packed {logic [6:0] sat;} gdb_ffta_evt_t;

  typedef struct packed {logic [3:0] sat;} gdb_fdly_evt_t;

  typedef struct packed {
    logic [2:0] sat;
    logic [5:0] wgt_sec;
    logic [5:0] wgt_ded;
    logic [1:0] map_sec;
    logic [1:0] map_ded;
  } gdb_bfm_evt_t;

  // First uncorrectable error of a cycle, for the location logs
  typedef struct packed {
    logic                  valid;
    logic                  is_map;
    logic                  bank;
    logic [SlotW-1:0]      slot;
    logic [ElemFieldW-1:0] elem;
  } gdb_ded_log_t;

  typedef struct packed {
    logic [2:0] sat;
    logic       tag_err;
    logic       bank_err;
    logic       beat_err;
    logic       skew_ovf;
    logic       local_alone;
    logic       step_drop;
    logic       degraded_step;
    logic       cal_err;
  } gdb_csc_evt_t;

  typedef struct packed {logic [2:0] sat;} gdb_sw_evt_t;

  typedef struct packed {logic [6:0] sat;} gdb_ffts_evt_t;

  typedef struct packed {
    logic [1:0] sat;
    logic       drop;
  } gdb_pfbs_evt_t;

  // ---------------------------------------------------------------------------
  // Counter indices (register map and stats block order)
  // ---------------------------------------------------------------------------
  typedef enum logic [5:0] {
    CntIngGainSat   = 6'd16,
    CntIngMisalign  = 6'd17,
    CntIngOverflow  = 6'd18,
    CntPfbASat      = 6'd19,
    CntFftASat      = 6'd20,
    CntBfmSat       = 6'd21,
    CntWgtSec       = 6'd22,
    CntWgtDed       = 6'd23,
    CntMapSec       = 6'd24,
    CntMapDed       = 6'd25,
    CntCscSat       = 6'd26,
    CntCscTagErr    = 6'd27,
    CntCscBankErr   = 6'd28,
    CntCscBeatErr   = 6'd29,
    CntCscSkewOvf   = 6'd30,
    CntCscAlone     = 6'd31,
    CntCscStepDrop  = 6'd32,
    CntCscDegraded  = 6'd33,
    CntSwSat        = 6'd34,
    CntFftSSat      = 6'd35,
    CntPfbSSat      = 6'd36,
    CntFeedDrop     = 6'd37,
    CntCmdRefused   = 6'd38,
    CntCmdLate      = 6'd39,
    CntCmdCancelled = 6'd40,
    CntCmdMissed    = 6'd41,
    CntShadowSec    = 6'd42,
    CntShadowDed    = 6'd43,
    CntScrubSec     = 6'd44,
    CntScrubDed     = 6'd45,
    CntFdlySat      = 6'd46,
    CntCscCalErr    = 6'd47
  } gdb_cnt_e;

  localparam int unsigned NumCounters = 48;

  // ---------------------------------------------------------------------------
  // AXI4 write IDs
  // ---------------------------------------------------------------------------
  localparam logic [AxiIdW-1:0] AwIdRing = AxiIdW'(0);
  localparam logic [AxiIdW-1:0] AwIdStats = AxiIdW'(1);
  localparam logic [AxiIdW-1:0] AwIdMon = AxiIdW'(2);
  localparam logic [AxiIdW-1:0] AwIdCov = AxiIdW'(3);

  // ---------------------------------------------------------------------------
  // Commit scheduler between gdb_cmd and gdb_bfm
  // ---------------------------------------------------------------------------
  // Armed commit, held by gdb_cmd until the beamformer reports its outcome
  typedef struct packed {
    logic              armed;
    logic              bank;
    logic [FrameW-1:0] frame;
  } gdb_sched_t;

  // Step the beamformer reads, updated in the cycle it starts the step
  typedef struct packed {
    logic              valid;
    logic [FrameW-1:0] frame;
    logic [StepW-1:0]  step;
  } gdb_bfm_pos_t;

  // Decision point outcomes, single-cycle pulses
  typedef struct packed {
    logic step_start;
    logic swapped;
    logic cancelled;
    logic missed;
  } gdb_sched_evt_t;

  // ---------------------------------------------------------------------------
  // Monitor beams
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [SlotW-1:0]      first_slot;
    logic [SubW-1:0]       sub;
    logic [MonFramesW-1:0] frames;
    logic [AxiAddrW-1:0]   addr;
  } gdb_mon_cmd_t;

  // Result block, six 128-bit beats, beat 0 in the low bits
  typedef struct packed {
    logic [127:0]          ns_im;
    logic [127:0]          ns_re;
    logic [127:0]          ew_im;
    logic [127:0]          ew_re;
    logic [127:0]          power;
    logic [31:0]           degraded;
    logic [31:0]           samples;
    logic [15:0]           pad1;
    logic [CascFrameW-1:0] first_frame;
    logic [22:0]           pad0;
    logic                  bank_changed;
    gdb_status_e           status;
  } gdb_mon_block_t;

  typedef struct packed {
    logic        busy;
    gdb_status_e status;
  } gdb_mon_stat_t;

  // ---------------------------------------------------------------------------
  // Covariance
  // ---------------------------------------------------------------------------
  // Accepted cov descriptor, slots is J = last - first + 1
  typedef struct packed {
    logic [SlotW-1:0]      first_slot;
    logic [CovSlotsW-1:0]  slots;
    logic [CovFramesW-1:0] frames;
    logic [AxiAddrW-1:0]   addr;
  } gdb_cov_cmd_t;

  // Header beat of the result block, byte 0 in the low bits
  typedef struct packed {
    logic [31:0]           degraded;
    logic [31:0]           samples;
    logic [CascFrameW-1:0] first_frame;
    logic [15:0]           first_slot;
    logic [7:0]            pad1;
    logic [7:0]            slots;
    logic [5:0]            pad0;
    logic                  cal_changed;
    logic                  bank_changed;
    gdb_status_e           status;
  } gdb_cov_header_t;

  // Entry beat of the result block, re in bytes 0 to 7
  typedef struct packed {
    logic signed [CovAccW-1:0] im;
    logic signed [CovAccW-1:0] re;
  } gdb_cov_entry_t;

  // Result write request, held from the window's end until its response
  typedef struct packed {
    logic                valid;
    logic [AxiAddrW-1:0] addr;
    logic [CovPairW:0]   entries;
    gdb_cov_header_t     header;
  } gdb_cov_wr_t;

  typedef struct packed {
    logic        busy;
    gdb_status_e status;
  } gdb_cov_stat_t;

  // ---------------------------------------------------------------------------
  // Scrubber
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ScrubWgt    = 2'd0,
    ScrubMap    = 2'd1,
    ScrubShadow = 2'd2
  } gdb_scrub_kind_e;

  // SCRUB_CTRL fields
  typedef struct packed {
    logic [7:0] gap;
    logic       enable;
  } gdb_scrub_ctrl_t;

  // Words corrected and found uncorrectable in a cycle
  typedef struct packed {
    logic [5:0] sec;
    logic [5:0] ded;
  } gdb_scrub_evt_t;

  // First uncorrectable word of a cycle, for SCRUB_ERR_LOG
  typedef struct packed {
    logic                  valid;
    gdb_scrub_kind_e       kind;
    logic                  bank;
    logic [SlotW-1:0]      slot;
    logic [ElemFieldW-1:0] elem;
  } gdb_scrub_log_t;

  // ---------------------------------------------------------------------------
  // Scrubber row access between gdb_cmd and gdb_bfm
  // ---------------------------------------------------------------------------
  localparam int unsigned ScrubQueueDepth = 4;
  localparam int unsigned ScrubGapW = 8;

  // Row read request, and the mark of a table port write-back in the same cycle
  typedef struct packed {
    logic                 valid;
    logic                 epoch;
    logic                 bank;
    logic [BeatW-1:0]     addr;
    logic [ScrubGapW-1:0] gap;
    logic                 wb;
  } gdb_scrub_req_t;

  // Row read data, one cycle after the read, and the outcome of a write-back
  typedef struct packed {
    logic                                           valid;
    logic                                           epoch;
    logic                                           bank;
    logic [BeatW-1:0]                               addr;
    logic [NumPipes-1:0][MapCodeW-1:0]              map;
    logic [NumPipes-1:0][NumElem-1:0][WgtCodeW-1:0] wgt;
    logic                                           wb_done;
    logic                                           wb_dropped;
  } gdb_scrub_rsp_t;

  // ---------------------------------------------------------------------------
  // Command unit
  // ---------------------------------------------------------------------------
  // Execution states
  typedef enum logic [3:0] {
    ExecIdle,
    ExecDecode,
    ExecFetch,
    ExecMapRead,
    ExecMapDecode,
    ExecMapCheck,
    ExecMapRelease,
    ExecMapClaim,
    ExecMapWrite,
    ExecStatsWrite,
    ExecFinish
  } gdb_cmd_exec_state_e;

  // Action of a checked descriptor
  typedef enum logic [3:0] {
    ActNone,
    ActChain,
    ActFetchPfb,
    ActFetchWgt,
    ActMap,
    ActCommit,
    ActMon,
    ActStats,
    ActCov
  } gdb_cmd_exec_action_e;

  // Prefetched descriptor
  typedef struct packed {
    logic             error;
    logic [6:0][31:0] words;
  } gdb_cmd_ring_entry_t;

  // Posted status word
  typedef struct packed {
    logic [15:0] index;
    logic [7:0]  status;
    logic [15:0] detail;
  } gdb_cmd_ring_status_t;

  // Write burst sources
  typedef enum logic [1:0] {
    SrcRing,
    SrcStats,
    SrcMon,
    SrcCov
  } gdb_cmd_wr_source_e;

  // ---------------------------------------------------------------------------
  // Bit reversal
  // ---------------------------------------------------------------------------
  function automatic logic [SubW-1:0] bitrev_sub(input logic [SubW-1:0] value);
    for (int b = 0; b < SubW; b++) bitrev_sub[b] = value[SubW-1-b];
  endfunction

  function automatic logic [BinW-2:0] bitrev_half_bin(input logic [BinW-2:0] value);
    for (int b = 0; b < BinW - 1; b++) bitrev_half_bin[b] = value[BinW-2-b];
  endfunction

endpackage
