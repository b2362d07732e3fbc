// -----------------------------------------------------------------------------
// gdb_cmd_regs.sv : AXI4-Lite control and status registers
// -----------------------------------------------------------------------------

`include "gdb_assert.svh"

module gdb_cmd_regs
  import gdb_pkg::*;
#(
    parameter int unsigned NumIrq = 14
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite subordinate
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,
    // Registers are word aligned, so the byte offset is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AxilAddrW-1:0] s_axil_awaddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,
    input  logic [  AxilDataW-1:0] s_axil_wdata_i,
    input  logic [AxilDataW/8-1:0] s_axil_wstrb_i,
    output logic                   s_axil_bvalid_o,
    input  logic                   s_axil_bready_i,
    output logic [            1:0] s_axil_bresp_o,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  AxilAddrW-1:0] s_axil_araddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,
    output logic [  AxilDataW-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,

    // Enable handshake
    input logic enable_block_i,
    output logic enabled_o,
    output logic [NumEnableCopies-1:0] enable_o,

    // Configuration
    output logic        [     NumElem-1:0]             lane_en_o,
    output gdb_cplx16_t [     NumElem-1:0]             gain_o,
    output logic        [     NumElem-1:0][DelayW-1:0] delay_o,
    output logic        [     NumElem-1:0][ FdlyW-1:0] fdelay_o,
    output logic                                       preset_valid_o,
    output logic        [      FrameW-1:0]             preset_frame_o,
    output logic        [  FftAStages-1:0]             fft_a_scale_o,
    output logic        [  FftSStages-1:0]             fft_s_scale_o,
    output logic        [OffsetFieldW-1:0]             hop_latency_o,
    output logic        [            31:0]             ecc_inject_o,
    input  logic        [             2:0]             ecc_consume_i,
    output logic                                       cnt_clear_o,

    // Ring
    output logic [31:0] ring_base_o,
    output logic [15:0] ring_size_o,
    output logic [15:0] ring_prod_o,
    output logic        ring_cfg_wr_o,
    input  logic [15:0] ring_cons_i,
    input  logic        ring_busy_i,
    input  logic        ring_err_i,
    input  logic [31:0] ring_err_addr_i,

    // Status sources
    input logic                       ready_i,
    input logic                       active_bank_i,
    input logic                       acquired_i,
    input logic          [FrameW-1:0] frame_i,
    input logic                       preset_done_i,
    input logic          [      10:0] commit_status_i,
    input logic          [FrameW-1:0] commit_frame_i,
    input logic          [      31:0] chain_i,
    input logic          [       1:0] bank_valid_i,
    input gdb_ded_log_t               ded_log_i,
    input gdb_mon_stat_t              mon_stat_i,
    input gdb_cov_stat_t              cov_stat_i,

    // Calibration adoption
    output logic                         cal_adopt_o,
    output logic                         cal_next_o,
    output logic            [FrameW-1:0] cal_frame_o,
    input  gdb_cal_status_t              cal_status_i,

    // Scrubber
    output gdb_scrub_ctrl_t scrub_ctrl_o,
    input  gdb_scrub_log_t  scrub_log_i,

    // Interrupts
    input  logic [NumIrq-1:0] irq_set_i,
    output logic              irq_o,

    // Counter read port
    output logic [     5:0] cnt_index_o,
    input  logic [CntW-1:0] cnt_data_i
);

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------
  localparam logic [9:0] RegId = 10'h000 >> 2;
  localparam logic [9:0] RegVersion = 10'h004 >> 2;
  localparam logic [9:0] RegCtrl = 10'h008 >> 2;
  localparam logic [9:0] RegStatus = 10'h00C >> 2;
  localparam logic [9:0] RegRingBase = 10'h010 >> 2;
  localparam logic [9:0] RegRingSize = 10'h014 >> 2;
  localparam logic [9:0] RegRingProd = 10'h018 >> 2;
  localparam logic [9:0] RegRingCons = 10'h01C >> 2;
  localparam logic [9:0] RegIrqStatus = 10'h020 >> 2;
  localparam logic [9:0] RegIrqEnable = 10'h024 >> 2;
  localparam logic [9:0] RegFrameCount = 10'h028 >> 2;
  localparam logic [9:0] RegFramePreset = 10'h02C >> 2;
  localparam logic [9:0] RegCommitStat = 10'h030 >> 2;
  localparam logic [9:0] RegCommitFrame = 10'h034 >> 2;
  localparam logic [9:0] RegChain = 10'h038 >> 2;
  localparam logic [9:0] RegHopLatency = 10'h03C >> 2;
  localparam logic [9:0] RegFftAScale = 10'h040 >> 2;
  localparam logic [9:0] RegFftSScale = 10'h044 >> 2;
  localparam logic [9:0] RegLaneEnable = 10'h048 >> 2;
  localparam logic [9:0] RegEccInject = 10'h04C >> 2;
  localparam logic [9:0] RegBankValid = 10'h050 >> 2;
  localparam logic [9:0] RegWgtErrLog = 10'h054 >> 2;
  localparam logic [9:0] RegMapErrLog = 10'h058 >> 2;
  localparam logic [9:0] RegRingErrAddr = 10'h05C >> 2;
  localparam logic [9:0] RegMonStatus = 10'h060 >> 2;
  localparam logic [9:0] RegScrubCtrl = 10'h064 >> 2;
  localparam logic [9:0] RegScrubErrLog = 10'h068 >> 2;
  localparam logic [9:0] RegCalFrame = 10'h06C >> 2;
  localparam logic [9:0] RegCalAdopt = 10'h070 >> 2;
  localparam logic [9:0] RegCalStatus = 10'h074 >> 2;
  localparam logic [9:0] RegCovStatus = 10'h078 >> 2;
  localparam logic [9:0] RegGainBase = 10'h080 >> 2;
  localparam logic [9:0] RegDelayBase = 10'h0C0 >> 2;
  localparam logic [9:0] RegCntBase = 10'h100 >> 2;
  localparam logic [9:0] RegFdelayBase = 10'h1C0 >> 2;
  localparam logic [9:0] RegFdelayLast = RegFdelayBase + 10'(NumElem - 1);

  localparam logic [31:0] IdValue = 32'h4744_4246;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [31:0] EccMask = 32'h0073_3F3F;
  localparam logic [31:0] ScrubCtrlMask = 32'h0000_FF01;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic aw_full_q, w_full_q, aw_full_d, w_full_d;
  logic awready_q, wready_q, arready_q;
  logic [ 9:0] aw_word_q;
  logic [31:0] w_data_q;
  logic [ 3:0] w_strb_q;
  logic        bvalid_q;
  logic [ 1:0] bresp_q;
  logic        rvalid_q;
  logic [31:0] rdata_q;
  logic [ 1:0] rresp_q;

  logic enable_q, enabled_q, enabled_d, preset_arm_q, cnt_clear_q;
  logic [31:5] ring_base_q;
  logic [15:0] ring_size_q, ring_prod_q;
  logic [NumIrq-1:0] irq_status_q, irq_enable_q;
  logic irq_q;
  logic [31:0] scrub_ctrl_q, scrub_err_log_q;
  logic [            31:0] frame_preset_q;
  logic [OffsetFieldW-1:0] hop_latency_q;
  logic [  FftAStages-1:0] fft_a_scale_q;
  logic [  FftSStages-1:0] fft_s_scale_q;
  logic [     NumElem-1:0] lane_en_q;
  logic [            31:0] ecc_inject_q;
  logic [31:0] wgt_err_log_q, map_err_log_q, ring_err_addr_q;
  logic [NumElem-1:0][      31:0] gain_q;
  logic [NumElem-1:0][DelayW-1:0] delay_q;
  logic [NumElem-1:0][ FdlyW-1:0] fdelay_q;
  logic [       31:0]             cal_frame_q;

  // ---------------------------------------------------------------------------
  // Write channel
  // ---------------------------------------------------------------------------
  logic                           wr_fire;
  logic [31:0] wr_mask, wr_old, wr_new;
  logic       wr_ok;
  logic [9:0] wr_word;

  assign s_axil_awready_o = awready_q;
  assign s_axil_wready_o = wready_q;
  assign s_axil_bvalid_o = bvalid_q;
  assign s_axil_bresp_o = bresp_q;

  assign wr_fire = aw_full_q && w_full_q && (!bvalid_q || s_axil_bready_i);
  assign wr_word = aw_word_q;
  assign wr_mask = {{8{w_strb_q[3]}}, {8{w_strb_q[2]}}, {8{w_strb_q[1]}}, {8{w_strb_q[0]}}};
  assign wr_new = (wr_old & ~wr_mask) | (w_data_q & wr_mask);

  // Channel occupancy after this cycle, so the ready outputs come from flops
  always_comb begin
    aw_full_d = aw_full_q;
    w_full_d  = w_full_q;
    if (s_axil_awvalid_i && s_axil_awready_o) aw_full_d = 1'b1;
    if (s_axil_wvalid_i && s_axil_wready_o) w_full_d = 1'b1;
    if (wr_fire) begin
      aw_full_d = 1'b0;
      w_full_d  = 1'b0;
    end
  end

  // Current value of a writable register, for the strobe merge
  always_comb begin
    wr_old = '0;
    case (wr_word) inside
      RegCtrl: wr_old = {29'b0, 1'b0, preset_arm_q, enable_q};
      RegRingBase: wr_old = {ring_base_q, 5'b0};
      RegRingSize: wr_old = {16'b0, ring_size_q};
      RegRingProd: wr_old = {16'b0, ring_prod_q};
      RegIrqEnable: wr_old = 32'(irq_enable_q);
      RegFramePreset: wr_old = frame_preset_q;
      RegHopLatency: wr_old = 32'(hop_latency_q);
      RegFftAScale: wr_old = 32'(fft_a_scale_q);
      RegFftSScale: wr_old = 32'(fft_s_scale_q);
      RegLaneEnable: wr_old = 32'(lane_en_q);
      RegEccInject: wr_old = ecc_inject_q;
      RegScrubCtrl: wr_old = scrub_ctrl_q;
      RegCalFrame: wr_old = cal_frame_q;
      [RegGainBase : RegGainBase + 10'(NumElem - 1)]: wr_old = gain_q[wr_word[3:0]];
      [RegDelayBase : RegDelayBase + 10'(NumElem - 1)]: wr_old = 32'(delay_q[wr_word[3:0]]);
      [RegFdelayBase : RegFdelayLast]: wr_old = 32'(fdelay_q[wr_word[3:0]]);
      default: wr_old = '0;
    endcase
  end

  // Writable registers and their refusals
  always_comb begin
    wr_ok = 1'b0;
    case (wr_word) inside
      RegCtrl, RegIrqStatus, RegIrqEnable, RegFramePreset, RegHopLatency,
      RegFftAScale, RegFftSScale, RegLaneEnable, RegEccInject, RegWgtErrLog,
      RegMapErrLog, RegScrubCtrl, RegScrubErrLog, RegCalFrame, RegCalAdopt,
      [RegGainBase : RegGainBase + 10'(NumElem - 1)],
      [RegFdelayBase : RegFdelayLast]:
      wr_ok = 1'b1;
      RegRingBase, RegRingSize: wr_ok = !ring_busy_i;
      RegRingProd:
      wr_ok = (wr_new[31:16] == '0) && (wr_new[15:0] < ring_size_q || wr_new[15:0] == '0);
      [RegDelayBase : RegDelayBase + 10'(NumElem - 1)]: wr_ok = (wr_new <= 32'(MaxDelay));
      default: wr_ok = 1'b0;
    endcase
  end

  logic wr_apply;
  assign wr_apply = wr_fire && wr_ok;
  assign ring_cfg_wr_o = wr_apply && (wr_word == RegRingBase || wr_word == RegRingSize);
  assign cal_adopt_o = wr_apply && (wr_word == RegCalAdopt);
  assign cal_next_o = wr_new[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awready_q <= 1'b0;
      wready_q  <= 1'b0;
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      aw_word_q <= '0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      bvalid_q  <= 1'b0;
      bresp_q   <= RespOkay;
    end else begin
      aw_full_q <= aw_full_d;
      w_full_q  <= w_full_d;
      awready_q <= !aw_full_d;
      wready_q  <= !w_full_d;
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_word_q <= s_axil_awaddr_i[AxilAddrW-1:2];
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end
      if (wr_fire) begin
        bvalid_q <= 1'b1;
        bresp_q  <= wr_ok ? RespOkay : RespSlvErr;
      end else if (s_axil_bready_i) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register state
  // ---------------------------------------------------------------------------
  logic [NumIrq-1:0] irq_clear, irq_status_d, irq_enable_d;
  assign irq_clear = (wr_apply && wr_word == RegIrqStatus) ?
                     (w_data_q[NumIrq-1:0] & wr_mask[NumIrq-1:0]) : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_set_i;
  assign irq_enable_d = (wr_apply && wr_word == RegIrqEnable) ? wr_new[NumIrq-1:0] : irq_enable_q;

  // Enable follows the request once no disabled-rules command runs
  always_comb begin
    enabled_d = enabled_q;
    if (!enable_q) begin
      enabled_d = 1'b0;
    end else if (!enable_block_i) begin
      enabled_d = 1'b1;
    end
    if (wr_apply && wr_word == RegCtrl && !wr_new[0]) begin
      enabled_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q        <= 1'b0;
      preset_arm_q    <= 1'b0;
      cnt_clear_q     <= 1'b0;
      ring_base_q     <= '0;
      ring_size_q     <= '0;
      ring_prod_q     <= '0;
      irq_status_q    <= '0;
      irq_enable_q    <= '0;
      frame_preset_q  <= '0;
      hop_latency_q   <= '0;
      fft_a_scale_q   <= '1;
      fft_s_scale_q   <= FftSStages'(11'h007);
      lane_en_q       <= '1;
      ecc_inject_q    <= '0;
      wgt_err_log_q   <= '0;
      map_err_log_q   <= '0;
      ring_err_addr_q <= '0;
      scrub_ctrl_q    <= 32'h0000_0001;
      scrub_err_log_q <= '0;
      irq_q           <= 1'b0;
      cal_frame_q     <= '0;
      for (int e = 0; e < NumElem; e++) begin
        gain_q[e]   <= 32'h0000_4000;
        delay_q[e]  <= '0;
        fdelay_q[e] <= '0;
      end
    end else begin
      cnt_clear_q <= 1'b0;

      if (preset_done_i) begin
        preset_arm_q <= 1'b0;
      end
      // One injection per kind: weights, maps, shadow
      for (int unsigned kind = 0; kind < 3; kind++) begin
        if (ecc_consume_i[kind]) begin
          ecc_inject_q[20+kind] <= 1'b0;
        end
      end
      if (ded_log_i.valid && !ded_log_i.is_map && !wgt_err_log_q[31]) begin
        wgt_err_log_q <= {1'b1, 14'b0, ded_log_i.bank, ded_log_i.elem, SlotFieldW'(ded_log_i.slot)};
      end
      if (ded_log_i.valid && ded_log_i.is_map && !map_err_log_q[31]) begin
        map_err_log_q <= {1'b1, 14'b0, ded_log_i.bank, 4'b0, SlotFieldW'(ded_log_i.slot)};
      end
      if (scrub_log_i.valid && !scrub_err_log_q[31]) begin
        scrub_err_log_q <= {
          1'b1,
          12'b0,
          scrub_log_i.kind,
          scrub_log_i.bank,
          scrub_log_i.elem,
          SlotFieldW'(scrub_log_i.slot)
        };
      end
      if (ring_err_i) begin
        ring_err_addr_q <= ring_err_addr_i;
      end
      irq_status_q <= irq_status_d;
      irq_q        <= |(irq_status_d & irq_enable_d);

      if (wr_apply) begin
        case (wr_word) inside
          RegCtrl: begin
            enable_q <= wr_new[0];
            if (wr_new[1]) preset_arm_q <= 1'b1;
            cnt_clear_q <= wr_new[2];
          end
          RegRingBase: begin
            ring_base_q <= wr_new[31:5];
            ring_prod_q <= '0;
          end
          RegRingSize: begin
            ring_size_q <= wr_new[15:0];
            ring_prod_q <= '0;
          end
          RegRingProd: ring_prod_q <= wr_new[15:0];
          RegIrqEnable: irq_enable_q <= irq_enable_d;
          RegFramePreset: frame_preset_q <= wr_new;
          RegHopLatency: hop_latency_q <= wr_new[OffsetFieldW-1:0];
          RegFftAScale: fft_a_scale_q <= wr_new[FftAStages-1:0];
          RegFftSScale: fft_s_scale_q <= wr_new[FftSStages-1:0];
          RegLaneEnable: lane_en_q <= wr_new[NumElem-1:0];
          RegEccInject: ecc_inject_q <= wr_new & EccMask;
          RegWgtErrLog: wgt_err_log_q <= '0;
          RegMapErrLog: map_err_log_q <= '0;
          RegScrubCtrl: scrub_ctrl_q <= wr_new & ScrubCtrlMask;
          RegScrubErrLog: scrub_err_log_q <= '0;
          RegCalFrame: cal_frame_q <= wr_new;
          [RegGainBase : RegGainBase + 10'(NumElem - 1)]: gain_q[wr_word[3:0]] <= wr_new;
          [RegDelayBase : RegDelayBase + 10'(NumElem - 1)]:
          delay_q[wr_word[3:0]] <= wr_new[DelayW-1:0];
          [RegFdelayBase : RegFdelayLast]: fdelay_q[wr_word[3:0]] <= wr_new[FdlyW-1:0];
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read channel
  // ---------------------------------------------------------------------------
  logic [ 9:0] rd_word;
  logic [31:0] rd_data;
  logic        rd_ok;
  logic [31:0] status;

  logic        rvalid_d;

  assign s_axil_arready_o = arready_q;
  assign s_axil_rvalid_o = rvalid_q;
  assign s_axil_rdata_o = rdata_q;
  assign s_axil_rresp_o = rresp_q;

  assign rd_word = s_axil_araddr_i[AxilAddrW-1:2];
  assign cnt_index_o = 6'(rd_word - RegCntBase);
  assign status = {
    25'b0,
    preset_arm_q,
    acquired_i,
    active_bank_i,
    commit_status_i[8],
    ring_busy_i,
    ready_i,
    enabled_q
  };

  always_comb begin
    rd_ok   = 1'b1;
    rd_data = '0;
    case (rd_word) inside
      RegId:                                            rd_data = IdValue;
      RegVersion:                                       rd_data = VersionValue;
      RegCtrl:                                          rd_data = {30'b0, preset_arm_q, enable_q};
      RegStatus:                                        rd_data = status;
      RegRingBase:                                      rd_data = {ring_base_q, 5'b0};
      RegRingSize:                                      rd_data = {16'b0, ring_size_q};
      RegRingProd:                                      rd_data = {16'b0, ring_prod_q};
      RegRingCons:                                      rd_data = {16'b0, ring_cons_i};
      RegIrqStatus:                                     rd_data = 32'(irq_status_q);
      RegIrqEnable:                                     rd_data = 32'(irq_enable_q);
      RegFrameCount:                                    rd_data = frame_i;
      RegFramePreset:                                   rd_data = frame_preset_q;
      RegCommitStat:                                    rd_data = 32'(commit_status_i);
      RegCommitFrame:                                   rd_data = commit_frame_i;
      RegChain:                                         rd_data = chain_i;
      RegHopLatency:                                    rd_data = 32'(hop_latency_q);
      RegFftAScale:                                     rd_data = 32'(fft_a_scale_q);
      RegFftSScale:                                     rd_data = 32'(fft_s_scale_q);
      RegLaneEnable:                                    rd_data = 32'(lane_en_q);
      RegEccInject:                                     rd_data = ecc_inject_q;
      RegBankValid:                                     rd_data = {30'b0, bank_valid_i};
      RegWgtErrLog:                                     rd_data = wgt_err_log_q;
      RegMapErrLog:                                     rd_data = map_err_log_q;
      RegRingErrAddr:                                   rd_data = ring_err_addr_q;
      RegMonStatus:                                     rd_data = 32'(mon_stat_i);
      RegScrubCtrl:                                     rd_data = scrub_ctrl_q;
      RegScrubErrLog:                                   rd_data = scrub_err_log_q;
      RegCalFrame:                                      rd_data = cal_frame_q;
      RegCalAdopt:                                      rd_data = '0;
      RegCalStatus:                                     rd_data = 32'(cal_status_i);
      RegCovStatus:                                     rd_data = 32'(cov_stat_i);
      [RegGainBase : RegGainBase + 10'(NumElem - 1)]:   rd_data = gain_q[rd_word[3:0]];
      [RegDelayBase : RegDelayBase + 10'(NumElem - 1)]: rd_data = 32'(delay_q[rd_word[3:0]]);
      [RegCntBase : RegCntBase + 10'(NumCounters - 1)]: rd_data = cnt_data_i;
      [RegFdelayBase : RegFdelayLast]:                  rd_data = 32'(fdelay_q[rd_word[3:0]]);
      default:                                          rd_ok = 1'b0;
    endcase
  end

  always_comb begin
    rvalid_d = rvalid_q;
    if (s_axil_arvalid_i && s_axil_arready_o) begin
      rvalid_d = 1'b1;
    end else if (s_axil_rready_i) begin
      rvalid_d = 1'b0;
    end
  end

  // An address is taken only while no read data waits, so ARREADY is a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arready_q <= 1'b0;
      rvalid_q  <= 1'b0;
      rdata_q   <= '0;
      rresp_q   <= RespOkay;
    end else begin
      arready_q <= !rvalid_d;
      rvalid_q  <= rvalid_d;
      if (s_axil_arvalid_i && s_axil_arready_o) begin
        rdata_q <= rd_ok ? rd_data : '0;
        rresp_q <= rd_ok ? RespOkay : RespSlvErr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ENABLED and its copies
  // ---------------------------------------------------------------------------
  // One flop per unit that takes ENABLED, so each drives its own unit only.
  // The keep on each block stops synthesis from merging the identical flops.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enabled_q <= 1'b0;
    end else begin
      enabled_q <= enabled_d;
    end
  end

  for (genvar copy = 0; copy < NumEnableCopies; copy++) begin : g_enable_copy
    logic enable_copy_q;

    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        enable_copy_q <= 1'b0;
      end else begin
        enable_copy_q <= enabled_d;
      end
    end

    assign enable_o[copy] = enable_copy_q;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  // gdb_fdly copies the fine delays one cycle after the ingress adopts gain and
  // delay, so they leave one cycle later and both copies see the same writes.
  logic [NumElem-1:0][FdlyW-1:0] fdelay_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fdelay_out_q <= '0;
    end else begin
      fdelay_out_q <= fdelay_q;
    end
  end

  assign enabled_o      = enabled_q;
  assign lane_en_o      = lane_en_q;
  assign gain_o         = gain_q;
  assign delay_o        = delay_q;
  assign fdelay_o       = fdelay_out_q;
  assign cal_frame_o    = cal_frame_q;
  assign preset_valid_o = preset_arm_q;
  assign preset_frame_o = frame_preset_q;
  assign fft_a_scale_o  = fft_a_scale_q;
  assign fft_s_scale_o  = fft_s_scale_q;
  assign hop_latency_o  = hop_latency_q;
  assign ecc_inject_o   = ecc_inject_q;
  assign cnt_clear_o    = cnt_clear_q;
  assign ring_base_o    = {ring_base_q, 5'b0};
  assign ring_size_o    = ring_size_q;
  assign ring_prod_o    = ring_prod_q;
  assign irq_o          = irq_q;
  assign scrub_ctrl_o   = '{gap: scrub_ctrl_q[15:8], enable: scrub_ctrl_q[0]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `GDB_ASSERT_STABLE_UNTIL_READY(BStable, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o, clk_i,
                                 rst_ni)
  `GDB_ASSERT(ArreadyRegistered, $past(rst_ni) |-> s_axil_arready_o == $past(!rvalid_d), clk_i,
              rst_ni)
  `GDB_ASSERT(AwreadyRegistered, $past(rst_ni) |-> s_axil_awready_o == $past(!aw_full_d), clk_i,
              rst_ni)
  `GDB_ASSERT(WreadyRegistered, $past(rst_ni) |-> s_axil_wready_o == $past(!w_full_d), clk_i,
              rst_ni)
  `GDB_ASSERT(IrqRegistered, $past(rst_ni) |-> irq_o == |$past(irq_status_d & irq_enable_d), clk_i,
              rst_ni)
  `GDB_ASSERT(EnableCopiesMatch, enable_o == {NumEnableCopies{enabled_q}}, clk_i, rst_ni)
  `GDB_ASSERT(OneReadInFlight, s_axil_arready_o |-> !s_axil_rvalid_o, clk_i, rst_ni)
  `GDB_ASSERT_STABLE_UNTIL_READY(RStable, s_axil_rvalid_o, s_axil_rready_i, {
                                 s_axil_rdata_o, s_axil_rresp_o}, clk_i, rst_ni)

endmodule
