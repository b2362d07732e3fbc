// -----------------------------------------------------------------------------
// gdb_tb_chain_tile.sv : one chip with its control driver and memory
// -----------------------------------------------------------------------------

module gdb_tb_chain_tile
  import gdb_pkg::*;
#(
    parameter int Index    = 0,
    parameter int NumTiles = 3
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  longint                                       cycle_i,
    input  bit                                           chain_test_i,
    input  bit                                           cut_test_i,
    input  bit                                           cal_test_i,
    input  bit                                           cal_preset_test_i,
    input  bit                                           cal_reset_test_i,
    input  bit                                           cov_test_i,
    input  bit                                           reset_test_i,
    input  longint                                       reset_step_i,
    input  int                                           reset_beat_i,
    input  int                                           hop_i,
    input  int                                           frames_i,
    input  int                                           nmaps_i,
    input  int unsigned                                  preset_i,
    input  int                                           phase_i,
    input  bit                                           head_late_i,
    output bit                                           setup_done_o,
    output bit                                           enabled_o,
    output bit                                           script_done_o,
    output bit                                           finish_done_o,
    output bit                                           late_posted_o,
    output bit                                           cov_checked_o,
    output bit                                           link_cut_o,
    output int                                           commits_o,
    output longint                                       started_o,
    output longint                                       step4_cycle_o,
    output logic                                         irq_o,
    input  logic        [   NumElem-1:0]                 elem_tvalid_i,
    output logic        [   NumElem-1:0]                 elem_tready_o,
    input  logic        [   NumElem-1:0][ElemTdataW-1:0] elem_tdata_i,
    input  logic        [   NumElem-1:0]                 elem_tuser_i,
    input  logic                                         casc_in_tvalid_i,
    output logic                                         casc_in_tready_o,
    input  logic        [CascTdataW-1:0]                 casc_in_tdata_i,
    input  logic        [CascTuserW-1:0]                 casc_in_tuser_i,
    input  logic                                         casc_in_tlast_i,
    output logic                                         casc_out_tvalid_o,
    input  logic                                         casc_out_tready_i,
    output logic        [CascTdataW-1:0]                 casc_out_tdata_o,
    output logic        [CascTuserW-1:0]                 casc_out_tuser_o,
    output logic                                         casc_out_tlast_o,
    output logic                                         feed_tvalid_o,
    input  logic                                         feed_tready_i,
    output logic        [FeedTdataW-1:0]                 feed_tdata_o,
    output logic        [FeedTuserW-1:0]                 feed_tuser_o,
    output logic                                         feed_tlast_o
);

  `include "gdb_chain_dpi.svh"

  localparam bit IsTail = (Index == NumTiles - 1);
  localparam int Role = (NumTiles == 1) ? 2 : (Index == 0 ? 0 : (IsTail ? 2 : 1));

  logic any_cal_test;
  assign any_cal_test = cal_test_i || cal_preset_test_i || cal_reset_test_i;

  // ---------------------------------------------------------------------------
  // Registers and layout
  // ---------------------------------------------------------------------------
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h020;
  localparam logic [11:0] RegIrqEnable = 12'h024;
  localparam logic [11:0] RegFrameCount = 12'h028;
  localparam logic [11:0] RegFramePreset = 12'h02C;
  localparam logic [11:0] RegCommitStatus = 12'h030;
  localparam logic [11:0] RegCommitFrame = 12'h034;
  localparam logic [11:0] RegChain = 12'h038;
  localparam logic [11:0] RegHopLatency = 12'h03C;
  localparam logic [11:0] RegBankValid = 12'h050;
  localparam logic [11:0] RegCalFrame = 12'h06C;
  localparam logic [11:0] RegCalAdopt = 12'h070;
  localparam logic [11:0] RegCalStatus = 12'h074;
  localparam logic [11:0] RegElemGain = 12'h080;
  localparam logic [11:0] RegElemDelay = 12'h0C0;
  localparam logic [11:0] RegCounter = 12'h100;
  localparam logic [11:0] RegElemFdelay = 12'h1C0;
  localparam logic [11:0] RegCovStatus = 12'h078;

  localparam int StatusEnabled = 0;
  localparam int StatusReady = 1;
  localparam int StatusCommitPending = 3;
  localparam int StatusActiveBank = 4;
  localparam int StatusPresetPending = 6;

  localparam int unsigned RingBase = 32'h0001_0000;
  localparam int unsigned RingEntries = 4096;
  localparam int unsigned PfbAddr[2] = '{32'h0010_0000, 32'h0020_0000};
  localparam int unsigned WgtAddr[2] = '{32'h0040_0000, 32'h0050_0000};

  localparam int RemapSlots = 256;

  typedef logic [7:0][31:0] desc_t;

  // ---------------------------------------------------------------------------
  // Descriptors (word 7, the status word, stays zero)
  // ---------------------------------------------------------------------------
  function automatic desc_t desc_of(input gdb_op_e op, input logic [31:0] w1 = '0,
                                    input logic [31:0] w2 = '0, input logic [31:0] w3 = '0,
                                    input logic [31:0] w4 = '0, input logic [31:0] w5 = '0,
                                    input logic [31:0] w6 = '0);
    desc_t d = '0;
    d[0] = 32'(op);
    d[1] = w1;
    d[2] = w2;
    d[3] = w3;
    d[4] = w4;
    d[5] = w5;
    d[6] = w6;
    return d;
  endfunction

  localparam int PhaseSetup = 0;
  localparam int PhaseEnable = 1;
  localparam int PhaseRun = 2;
  localparam int PhaseFinish = 3;


  // ---------------------------------------------------------------------------
  // Chip, control driver and memory
  // ---------------------------------------------------------------------------
  // A tile reset alone is shown no element samples until its element TREADY
  // is back, so the shared lanes never wait for it
  bit tile_rst_n = 1'b1;
  bit tile_up = 1'b1;
  logic chip_rst_n;
  logic [NumElem-1:0] chip_elem_tready;

  assign chip_rst_n    = rst_ni && tile_rst_n;
  assign elem_tready_o = chip_elem_tready | {NumElem{!tile_up}};

  always @(posedge clk_i) begin
    if (!tile_up && chip_rst_n && &chip_elem_tready) tile_up <= 1'b1;
  end

  // The chip enters and leaves reset at the second edge after chip_rst_n
  // changes, and its outputs are checked until it enters
  bit chip_rst_sample_q = 1'b0;
  bit chip_live_q = 1'b0;

  always @(posedge clk_i) begin
    chip_rst_sample_q <= chip_rst_n;
    chip_live_q       <= chip_rst_sample_q;
  end

  gdb_tb_tile u_tile (
      .clk_i            (clk_i),
      .rst_ni           (chip_rst_n),
      .irq_o            (irq_o),
      .elem_tvalid_i    (elem_tvalid_i & {NumElem{tile_up}}),
      .elem_tready_o    (chip_elem_tready),
      .elem_tdata_i     (elem_tdata_i),
      .elem_tuser_i     (elem_tuser_i),
      .casc_in_tvalid_i (casc_in_tvalid_i),
      .casc_in_tready_o (casc_in_tready_o),
      .casc_in_tdata_i  (casc_in_tdata_i),
      .casc_in_tuser_i  (casc_in_tuser_i),
      .casc_in_tlast_i  (casc_in_tlast_i),
      .casc_out_tvalid_o(casc_out_tvalid_o),
      .casc_out_tready_i(casc_out_tready_i),
      .casc_out_tdata_o (casc_out_tdata_o),
      .casc_out_tuser_o (casc_out_tuser_o),
      .casc_out_tlast_o (casc_out_tlast_o),
      .feed_tvalid_o    (feed_tvalid_o),
      .feed_tready_i    (feed_tready_i),
      .feed_tdata_o     (feed_tdata_o),
      .feed_tuser_o     (feed_tuser_o),
      .feed_tlast_o     (feed_tlast_o)
  );

  `define GDB_LIB_MEM u_tile.u_mem
  `define GDB_LIB_DRV u_tile.u_drv
  `include "gdb_cmd_lib.svh"

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  int errors = 0;

  function automatic void fail(input string msg);
    errors++;
    tb_error();
    $display("ERROR: tile %0d: %s", Index, msg);
  endfunction

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    u_tile.u_drv.write(addr, data, resp);
    if (resp != 2'b00) fail($sformatf("write of %h to %h answered %0d", data, addr, resp));
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    u_tile.u_drv.read(addr, data, resp);
    if (resp != 2'b00) fail($sformatf("read of %h answered %0d", addr, resp));
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] mask,
                            input logic [31:0] value, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if (((data ^ value) & mask) != '0) begin
      fail($sformatf(
           "%s: register %h reads %h, expected %h under mask %h", what, addr, data, value, mask));
    end
  endtask

  task automatic wait_status(input int bit_index, input bit value, input longint limit);
    logic [31:0] data;
    longint waited = 0;
    forever begin
      reg_read(GDB_REG_STATUS, data);
      if (data[bit_index] == value) break;
      if (waited > limit) begin
        fail($sformatf("STATUS bit %0d did not reach %0d", bit_index, value));
        break;
      end
      repeat (50) @(posedge clk_i);
      waited += 50;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Command batches
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned      index;
    logic [7:0][31:0] desc;
    int               model_word;
  } queued_t;

  queued_t queued[$];

  // Place a descriptor; model_word holds the status in [7:0] and, for wload, the
  // detail in [31:16]
  function automatic void cmd_queue(input logic [7:0][31:0] desc, input int model_word);
    queued_t q;
    q.index = cmd_place(desc);
    q.desc = desc;
    q.model_word = model_word;
    queued.push_back(q);
  endfunction

  // Hand the batch to the chip, wait for its last status and check them all
  task automatic cmd_flush();
    logic [ 7:0] status;
    logic [15:0] detail;
    if (queued.size() == 0) return;
    cmd_kick();
    cmd_wait(queued[$].index, status, detail);
    foreach (queued[i]) begin
      logic [31:0] word = cmd_status_word(queued[i].index);
      bit with_detail = queued[i].desc[0][7:0] == GDB_OP_WLOAD;
      if (word[7:0] != queued[i].model_word[7:0] ||
          (with_detail && word[31:16] != queued[i].model_word[31:16])) begin
        fail($sformatf(
             "descriptor %0d opcode %h (%h %h %h %h %h %h): status %h, model %h",
             queued[i].index,
             queued[i].desc[0][7:0],
             queued[i].desc[1],
             queued[i].desc[2],
             queued[i].desc[3],
             queued[i].desc[4],
             queued[i].desc[5],
             queued[i].desc[6],
             word,
             queued[i].model_word
             ));
      end
    end
    queued.delete();
  endtask


  // ---------------------------------------------------------------------------
  // Progress seen by the testbench
  // ---------------------------------------------------------------------------
  longint started = -1;
  longint finished = -1;
  longint step4_cycle = 0;

  assign started_o     = started;
  assign step4_cycle_o = step4_cycle;

  // Step a tile's output has begun, from the beats seen so far
  function automatic longint abs_step(input logic [15:0] frame16, input logic [7:0] step);
    logic [15:0] delta = frame16 - preset_i[15:0];
    return longint'(delta) * StepsPerFrame + longint'(step);
  endfunction

  // Commit frame and bank of the hitless run, commit k for frame preset_i + k
  function automatic int unsigned commit_frame(input int k);
    return preset_i + k;
  endfunction

  // -------------------------------------------------------------------------
  // Output checks
  // -------------------------------------------------------------------------
  if (IsTail) begin : g_tail
    // The tail sends its sums to the switch instead of the cascade port
    logic sw_valid;
    gdb_beat_t sw_beat;
    logic [CascTuserW-1:0] sw_tag;
    assign sw_valid = u_tile.u_dut.u_csc.sw_valid_o;
    assign sw_beat  = u_tile.u_dut.u_csc.sw_o;
    assign sw_tag   = sw_beat.tag;

    always @(posedge clk_i) begin
      if (chip_live_q && sw_valid) begin
        void'(ch_check_beat(
            Index,
            32'(sw_beat.data[0].i),
            32'(sw_beat.data[0].q),
            32'(sw_beat.data[1].i),
            32'(sw_beat.data[1].q),
            sw_tag[31:0],
            32'(sw_tag[CascTuserW-1:32]),
            32'(sw_beat.tag.beat == BeatW'(NumBeats - 1))
        ));
        if (sw_beat.tag.beat == '0) begin
          started = abs_step(sw_beat.tag.frame, sw_beat.tag.step);
          if (started == 4) step4_cycle = cycle_i;
        end
      end
      if (chip_live_q && feed_tvalid_o && feed_tready_i) begin
        void'(ch_check_feed(feed_tdata_o, 32'(feed_tuser_o), 32'(feed_tlast_o)));
      end
      if (chip_live_q && casc_out_tvalid_o) begin
        fail($sformatf("tail %0d drives its cascade output", Index));
      end
    end
  end else begin : g_casc
    gdb_ctag_t out_tag;
    assign out_tag = casc_out_tuser_o;

    always @(posedge clk_i) begin
      if (chip_live_q && casc_out_tvalid_o && casc_out_tready_i) begin
        void'(ch_check_beat(
            Index,
            32'(signed'(casc_out_tdata_o[23:0])),
            32'(signed'(casc_out_tdata_o[47:24])),
            32'(signed'(casc_out_tdata_o[71:48])),
            32'(signed'(casc_out_tdata_o[95:72])),
            casc_out_tuser_o[31:0],
            32'(casc_out_tuser_o[CascTuserW-1:32]),
            32'(casc_out_tlast_o)
        ));
        if (out_tag.beat == '0) begin
          started = abs_step(out_tag.frame, out_tag.step);
          if (started == 4) step4_cycle = cycle_i;
        end
        if (casc_out_tlast_o) finished = abs_step(out_tag.frame, out_tag.step);
      end
      if (chip_live_q && feed_tvalid_o) fail($sformatf("tile %0d drives the feeder output", Index));
    end
  end

  // -------------------------------------------------------------------------
  // Maps as this tile's software wrote them
  // -------------------------------------------------------------------------
  int map_sub  [2][NumSlots];
  int map_bin  [2][NumSlots];
  int map_gain [2][NumSlots];
  bit map_valid[2][NumSlots];

  function automatic int gain_of(input int bank, input int slot, input int version);
    int g = 8192 + ((bank * 4099 + slot * 7 + version * 131) * 7919) % 24000;
    return ((slot + version) % 3 == 0) ? -g : g;
  endfunction

  // Traffic slots on distinct bins, monitor slots on any bin
  function automatic void plan_maps(input int bank, input int count);
    for (int s = 0; s < NumSlots; s++) map_valid[bank][s] = 1'b0;
    for (int i = 0; i < count; i++) begin
      int s = (i * NumSlots) / count;
      map_valid[bank][s] = 1'b1;
      map_sub[bank][s] = (s * 37 + bank * 101 + 11) % 256;
      map_bin[bank][s] = (s < NumTraffic) ? (s * ((bank != 0) ? 805 : 1213) + bank * 333) % NumTraffic
                                          : (s * 5) % NumTraffic;
      map_gain[bank][s] = gain_of(bank, s, 0);
    end
  endfunction

  // -------------------------------------------------------------------------
  // Commands, each checked against this tile's model
  // -------------------------------------------------------------------------
  bit running = 1'b0;

  function automatic void cmd(input gdb_desc_t desc, input int gen = 0);
    int model_word = ch_cmd(
        Index,
        int'(desc[0]),
        int'(desc[1]),
        int'(desc[2]),
        int'(desc[3]),
        int'(desc[4]),
        int'(desc[5]),
        int'(desc[6]),
        gen,
        int'(running)
    );
    cmd_queue(desc, model_word);
  endfunction

  function automatic void map_cmd(input int bank, input int s);
    cmd(desc_of(
        OpMap,
        bank,
        s,
        map_sub[bank][s],
        map_bin[bank][s],
        map_gain[bank][s] & 'hFFFF,
        32'(map_valid[bank][s])
        ));
  endfunction

  task automatic load_weights(input int bank, input int gen);
    for (int i = 0; i < NumSlots * NumElem; i++) begin
      u_tile.u_mem.write32(WgtAddr[gen%2] + 4 * i, ch_wgt_word(Index, gen, i));
    end
    cmd(desc_of(OpWload, bank, 0, NumSlots, WgtAddr[gen%2]), gen);
  endtask

  logic [31:0] irq_enable = '0;

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    reg_write(addr, data);
    ch_reg(Index, int'(addr), int'(data));
    if (addr == RegIrqEnable) irq_enable = data;
  endtask

  // COMMIT_STATUS, COMMIT_FRAME, ACTIVE_BANK and the commit interrupts
  task automatic check_commit_state(input string what);
    reg_expect(RegCommitStatus, 32'h7FF, ch_commit_status(Index), {what, ": COMMIT_STATUS"});
    reg_expect(RegCommitFrame, 32'hFFFF_FFFF, ch_commit_frame(Index), {what, ": COMMIT_FRAME"});
    reg_expect(RegStatus, 1 << StatusActiveBank, ch_active_bank(Index) << StatusActiveBank, {
               what, ": ACTIVE_BANK"});
    reg_expect(RegIrqStatus, 32'hC, ch_commit_irq(Index), {what, ": COMMIT_DONE and COMMIT_CANCEL"
               });
    write_reg(RegIrqStatus, 32'hC);
  endtask

  // Commit while enabled. The model judges lateness from the last step this
  // tile has sent, taken before and after the command, and a commit whose
  // two readings disagree was posted too close to its limit to be judged.
  task automatic commit(input int bank, input int unsigned frame, input gdb_status_e planned);
    logic [7:0] status;
    logic [15:0] detail;
    int unsigned index;
    int model_status;
    longint late_step = ch_late_step(Index, int'(frame));
    bit late_before = started + 1 >= late_step;
    bit late_after;
    index = cmd_place(desc_of(OpCommit, bank, frame));
    cmd_kick();
    cmd_wait(index, status, detail);
    // the beamformer can be at most one step ahead of the output seen
    late_after = started + 1 >= late_step;
    if (late_before != late_after) begin
      fail($sformatf("tile %0d: commit for frame %h posted too close to its limit", Index, frame));
    end
    model_status = ch_commit(Index, bank, int'(frame), late_after ? late_step : started);
    if (status != model_status[7:0] || status != planned) begin
      fail($sformatf(
           "tile %0d: commit of bank %0d for frame %h after step %0d: status %h, model %h, planned %h",
           Index,
           bank,
           frame,
           started,
           status,
           model_status[7:0],
           planned
           ));
    end
    $display("[%0d] tile %0d: commit of bank %0d for frame %h after output step %0d: status %h",
             cycle_i, Index, bank, frame, started, status);
  endtask

  // -------------------------------------------------------------------------
  // Script of this tile's software
  // -------------------------------------------------------------------------
  task automatic setup();
    int maps = (chain_test_i || cut_test_i || any_cal_test || cov_test_i || reset_test_i) ? nmaps_i
                                                                                   : NumSlots;
    wait_status(StatusReady, 1'b1, 50_000);
    cmd_ring_init(RingBase, RingEntries);
    write_reg(RegIrqEnable, 32'hC);
    write_reg(RegHopLatency, hop_i);
    cmd(desc_of(OpChain, Index, NumTiles, Role));
    for (int side = 0; side < 2; side++) begin
      for (int i = 0; i < ch_pfb_len(side); i++) begin
        u_tile.u_mem.write32(PfbAddr[side] + 4 * i, ch_pfb_word(side, i));
      end
      cmd(desc_of(OpPfbLoad, side, PfbAddr[side]));
    end
    cmd_flush();
    load_weights(0, 0);
    cmd_flush();
    load_weights(1, 1);
    cmd_flush();
    for (int bank = 0; bank < 2; bank++) begin
      plan_maps(bank, maps);
      if (cov_test_i) cov_maps(bank);
      for (int s = 0; s < NumSlots; s++) if (map_valid[bank][s]) map_cmd(bank, s);
      cmd_flush();
    end
    reg_expect(RegChain, 32'h01FF_03FF, ch_chain(Index), "CHAIN");
    reg_expect(RegBankValid, 32'h3, ch_bank_valid(Index), "BANK_VALID");
  endtask

  task automatic enable();
    write_reg(RegFramePreset, preset_i);
    reg_write(RegCtrl, 32'h3);
    wait_status(StatusEnabled, 1'b1, 100_000);
    running = 1'b1;
  endtask

  task automatic wait_model_step(input longint m);
    while (ch_steps_done() < m) @(posedge clk_i);
  endtask

  task automatic wait_output_step(input longint m);
    while (started < m) @(posedge clk_i);
  endtask

  // Same commit on every tile before its limit, then a commit late at the
  // head that the other tiles accept and cancel
  task automatic run_chain();
    wait_model_step(20 + 6 * Index);
    commit(1, preset_i + 1, StOk);
    wait_model_step(StepsPerFrame + 12);
    wait_output_step(StepsPerFrame + 6);
    check_commit_state("after the swap");
    if (Index == 0) begin
      wait_output_step(2 * StepsPerFrame - 3);
      commit(0, preset_i + 2, StLate);
      late_posted_o = 1'b1;
    end else begin
      wait (head_late_i);
      commit(0, preset_i + 2, StOk);
    end
    wait_model_step(2 * StepsPerFrame + 6);
    wait_output_step(2 * StepsPerFrame + 4);
    check_commit_state("after the late commit");
  endtask

  // Commit k for frame preset_i + k, each after a full wload of the standby
  // bank and a remap of RemapSlots slots to other sub-channels and bins
  task automatic run_hitless();
    for (int k = 1; k < frames_i; k++) begin
      int bank = k % 2;
      int base = (k * 3 * RemapSlots) % NumTraffic;
      int old_bin[RemapSlots];
      longint t0 = cycle_i;
      load_weights(bank, k + 1);
      for (int i = 0; i < RemapSlots; i++) begin
        int s = base + i;
        old_bin[i] = map_bin[bank][s];
        map_valid[bank][s] = 1'b0;
        map_cmd(bank, s);
      end
      for (int i = 0; i < RemapSlots; i++) begin
        int s = base + i;
        map_valid[bank][s] = 1'b1;
        map_bin[bank][s]   = old_bin[(i+1)%RemapSlots];
        map_sub[bank][s]   = (map_sub[bank][s] + 1 + k) % 256;
        map_gain[bank][s]  = gain_of(bank, s, k);
        map_cmd(bank, s);
      end
      cmd_flush();
      if (Index == 0) begin
        $display("[%0d] tile %0d: wload and %0d maps of bank %0d in %0d cycles", cycle_i, Index,
                 2 * RemapSlots, bank, cycle_i - t0);
      end
      commit(bank, commit_frame(k), StOk);
      if (Index == 0) commits_o++;
      wait_model_step(longint'(k) * StepsPerFrame + 4);
      wait_output_step(longint'(k) * StepsPerFrame + 2);
      wait_status(StatusCommitPending, 1'b0, 10 * StepCycles);
      check_commit_state($sformatf("commit %0d", k));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Calibration adoption across the chain
  // ---------------------------------------------------------------------------
  localparam logic [31:0] CalStatusMask = 32'h3FF;
  localparam logic [31:0] IrqCalBoth = 32'h1800;
  localparam logic [31:0] IrqEnableCal = 32'h180C;
  localparam int CalErrCounter = 47;
  localparam int PresetTile = 1;

  // Written in the first cycle after the reset, bits [31:9] ignored
  localparam logic [31:0] ResetFdelay = 32'hCAFE_FF00 | 32'(23 * (Index + 1));

  // CAL_STATUS, the calibration interrupts and counter 47 against the model
  task automatic check_cal_state(input string what, input bit with_counter = 1'b1);
    logic [31:0] data;
    reg_read(RegCalStatus, data);
    $display("[%0d] tile %0d: %s: CAL_STATUS %03h, model %03h", cycle_i, Index, what,
             data & CalStatusMask, ch_cal_status(Index) & CalStatusMask);
    if (((data ^ ch_cal_status(Index)) & CalStatusMask) != '0) begin
      fail($sformatf("%s: CAL_STATUS %03h, model %03h", what, data & CalStatusMask,
                     ch_cal_status(Index) & CalStatusMask));
    end
    reg_expect(RegIrqStatus, IrqCalBoth, ch_commit_irq(Index), {what, ": CAL_DONE and CAL_ERROR"});
    if (irq_o !== |(32'(ch_commit_irq(Index)) & irq_enable)) begin
      fail($sformatf("%s: irq_o %0b with IRQ_ENABLE %h, model IRQ_STATUS %h", what, irq_o,
                     irq_enable, ch_commit_irq(Index)));
    end
    // the chip counts a step when it leaves, so the count is compared only
    // where no mismatch can be in flight
    if (with_counter) begin
      reg_expect(RegCounter + 12'(4 * CalErrCounter), 32'hFFFF_FFFF,
                 32'(ch_counter(Index, CalErrCounter)), {what, ": counter 47"});
    end
    write_reg(RegIrqStatus, IrqCalBoth);
  endtask

  // CAL_STATUS and the calibration interrupts against the interface rules
  task automatic expect_cal_rule(input logic [7:0] code, input bit pending, input bit set,
                                 input bit done, input bit error, input string what);
    logic [31:0] status = {22'b0, set, pending, code};
    logic [31:0] irq = {19'b0, error, done, 11'b0};
    reg_expect(RegCalStatus, CalStatusMask, status, {what, ": CAL_STATUS by the rules"});
    reg_expect(RegIrqStatus, IrqCalBoth, irq, {what, ": CAL_DONE and CAL_ERROR by the rules"});
  endtask

  // Standby gain, delay and fine delay of every lane, different on every tile
  task automatic cal_standby(input int salt, input bit fine_only);
    for (int e = 0; e < NumElem; e++) begin
      logic [15:0] gain_i = 16'(16384 - 131 * ((e + salt) % 5));
      logic [15:0] gain_q = 16'(173 * ((e * 5 + salt) % 7) - 500);
      logic [31:0] fine = 32'((e * 53 + salt * 89 + 17) % 512);
      if (!fine_only) begin
        write_reg(RegElemGain + 12'(4 * e), {gain_q, gain_i});
        write_reg(RegElemDelay + 12'(4 * e), 32'((e + salt) % 4));
        reg_expect(RegElemGain + 12'(4 * e), 32'hFFFF_FFFF, {gain_q, gain_i}, "standby gain");
      end
      write_reg(RegElemFdelay + 12'(4 * e), fine);
      reg_expect(RegElemFdelay + 12'(4 * e), 32'hFFFF_FFFF, fine, "standby fine delay");
    end
  endtask

  task automatic cal_adopt_frame(input int unsigned frame);
    write_reg(RegCalFrame, frame);
    write_reg(RegCalAdopt, 32'h0);
  endtask

  // Every tile adopts at frame preset + 1, a late adoption changes nothing,
  // then the head keeps its set while the others adopt at preset + 2
  task automatic run_cal();
    logic [31:0] mismatches;
    wait_model_step(20 + 6 * Index);
    cal_standby(Index, 1'b0);
    cal_adopt_frame(preset_i + 1);
    expect_cal_rule(StPending, 1'b1, 1'b0, 1'b0, 1'b0, "named frame pending");
    check_cal_state("named frame pending");
    write_reg(RegCalAdopt, 32'h1);
    expect_cal_rule(StCalBusy, 1'b1, 1'b0, 1'b0, 1'b1, "CAL_ADOPT while pending");
    check_cal_state("CAL_ADOPT while pending");

    wait_model_step(StepsPerFrame + 12);
    wait_output_step(StepsPerFrame + 6);
    expect_cal_rule(StOk, 1'b0, 1'b1, 1'b1, 1'b0, "every tile adopted");
    reg_read(RegCounter + 12'(4 * CalErrCounter), mismatches);
    if (mismatches != 0) fail($sformatf("%0d set mismatches with every tile adopted", mismatches));
    check_cal_state("every tile adopted");

    wait_model_step(StepsPerFrame + 20 + 6 * Index);
    cal_adopt_frame(preset_i + 1);
    expect_cal_rule(StLate, 1'b0, 1'b1, 1'b0, 1'b1, "named frame in progress");
    check_cal_state("named frame in progress");
    if (Index != 0) begin
      cal_standby(Index + 7, 1'b1);
      cal_adopt_frame(preset_i + 2);
      expect_cal_rule(StPending, 1'b1, 1'b1, 1'b0, 1'b0, "named frame pending, head not adopting");
      check_cal_state("named frame pending, head not adopting");
    end

    wait_model_step(2 * StepsPerFrame + 30);
    wait_output_step(2 * StepsPerFrame + 24);
    if (Index == 0) expect_cal_rule(StLate, 1'b0, 1'b1, 1'b0, 1'b0, "head kept its set");
    else expect_cal_rule(StOk, 1'b0, 1'b0, 1'b1, 1'b0, "adopted without the head");
    check_cal_state("chain split between the sets", 1'b0);
    cal_adopt_frame(preset_i + 6);
    expect_cal_rule(StPending, 1'b1, Index == 0, 1'b0, 1'b0, "pending before the disable");
    check_cal_state("pending before the disable", 1'b0);
  endtask

  // CAL_STATUS and the calibration interrupts by the rules of the interface
  // document, in the model and then in the chip
  task automatic expect_cal(input string what, input gdb_status_e code, input bit pending,
                            input bit set, input bit done, input bit error,
                            input bit with_counter = 1'b1);
    logic [31:0] status = (32'(set) << 9) | (32'(pending) << 8) | 32'(code);
    logic [31:0] irq_bits = (32'(error) << 12) | (32'(done) << 11);
    if ((ch_cal_status(Index) & CalStatusMask) != status) begin
      fail($sformatf("%s: model CAL_STATUS %03h, %03h expected", what,
                     ch_cal_status(Index) & CalStatusMask, status));
    end
    if ((ch_commit_irq(Index) & IrqCalBoth) != irq_bits) begin
      fail($sformatf("%s: model CAL_DONE and CAL_ERROR %04h, %04h expected", what,
                     ch_commit_irq(Index) & IrqCalBoth, irq_bits));
    end
    check_cal_state(what, with_counter);
  endtask

  // Reset of this tile alone, in the gap after its output step after_step
  task automatic reset_alone(input longint after_step);
    wait (finished >= after_step);
    @(negedge clk_i);
    if (finished != after_step || casc_out_tvalid_o) begin
      fail($sformatf("reset after output step %0d, not in the gap after step %0d", finished,
                     after_step));
    end
    // the model has dropped this tile from the steps past the reset
    if (ch_steps_done() <= after_step + 1) fail("model behind the reset");
    tile_rst_n = 1'b0;
    tile_up = 1'b0;
    running = 1'b0;
    irq_enable = '0;
    ch_tile_reset(Index);
    $display("[%0d] tile %0d: reset alone after output step %0d", cycle_i, Index, after_step);
    repeat (20) @(posedge clk_i);
    @(negedge clk_i);
    tile_rst_n = 1'b1;
  endtask

  // Standby set of every lane at its reset value
  task automatic expect_standby_reset(input string what);
    for (int e = 0; e < NumElem; e++) begin
      reg_expect(RegElemGain + 12'(4 * e), 32'hFFFF_FFFF, 32'h0000_4000, {what, ": gain"});
      reg_expect(RegElemDelay + 12'(4 * e), 32'hFFFF_FFFF, 32'h0, {what, ": delay"});
      reg_expect(RegElemFdelay + 12'(4 * e), 32'hFFFF_FFFF, 32'h0, {what, ": fine delay"});
    end
  endtask

  // Every tile names frame preset + 1, and the mid takes a preset at that
  // frame start, which cancels its adoption. Every tile adopts again at
  // preset + 2, which keeps the sets apart because each adoption toggles the
  // set bit, then the mid alone adopts at preset + 3 and the chain joins.
  task automatic run_cal_preset();
    bit lagging = Index == PresetTile;
    write_reg(RegIrqEnable, IrqEnableCal);
    wait_model_step(20 + 6 * Index);
    cal_standby(Index, 1'b0);
    cal_adopt_frame(preset_i + 1);
    expect_cal("named frame pending", StPending, 1'b1, 1'b0, 1'b0, 1'b0);
    if (lagging) begin
      write_reg(RegFramePreset, preset_i + 1);
      write_reg(RegCtrl, 32'h3);
      reg_expect(RegStatus, 1 << StatusPresetPending, 1 << StatusPresetPending,
                 "PRESET_PENDING while an adoption is pending");
    end

    // split on the named frame
    wait_model_step(StepsPerFrame + 12);
    wait_output_step(StepsPerFrame + 6);
    reg_expect(RegFrameCount, 32'hFFFF_FFFF, preset_i + 1, "FRAME_COUNT in the named frame");
    reg_expect(RegStatus, 1 << StatusPresetPending, 0, "PRESET_PENDING in the named frame");
    if (lagging) expect_cal("preset while pending", StCancelled, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0);
    else expect_cal("adopted beside the preset", StOk, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);

    // every tile again, still split
    wait_model_step(StepsPerFrame + 20 + 6 * Index);
    cal_standby(Index + 7, 1'b1);
    cal_adopt_frame(preset_i + 2);
    expect_cal("every tile pending again", StPending, 1'b1, !lagging, 1'b0, 1'b0, 1'b0);
    wait_model_step(2 * StepsPerFrame + 12);
    wait_output_step(2 * StepsPerFrame + 6);
    expect_cal("every tile adopted again", StOk, 1'b0, lagging, 1'b1, 1'b0, 1'b0);

    // the mid alone
    if (lagging) begin
      wait_model_step(2 * StepsPerFrame + 20);
      cal_standby(Index + 14, 1'b1);
      cal_adopt_frame(preset_i + 3);
      expect_cal("mid pending alone", StPending, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0);
    end
    wait_model_step(3 * StepsPerFrame + 12);
    wait_output_step(3 * StepsPerFrame + 6);
    expect_cal("chain joined", StOk, 1'b0, 1'b0, lagging, 1'b0);
  endtask

  // Every tile names frame preset + 1, then the head is reset alone, which
  // removes its adoption. It is set up again and returns at that frame on
  // set 0 with the reset calibration, so the mid counts one set mismatch per
  // step until the head adopts alone at preset + 2.
  task automatic run_cal_reset();
    bit lagging = Index == 0;
    write_reg(RegIrqEnable, IrqEnableCal);
    wait_model_step(8 + 4 * Index);
    cal_standby(Index, 1'b0);
    cal_adopt_frame(preset_i + 1);
    expect_cal("named frame pending", StPending, 1'b1, 1'b0, 1'b0, 1'b0);

    if (lagging) begin
      longint t0;
      reset_alone(reset_step_i);
      t0 = cycle_i;
      expect_cal("adoption removed by the reset", StPending, 1'b0, 1'b0, 1'b0, 1'b0);
      expect_standby_reset("after the reset");
      setup();
      write_reg(RegIrqEnable, IrqEnableCal);
      write_reg(RegFramePreset, preset_i + 1);
      write_reg(RegCtrl, 32'h3);
      wait_status(StatusEnabled, 1'b1, 100_000);
      running = 1'b1;
      // the frame strobe of the return must still be ahead on every lane
      if (ch_steps_done() >= StepsPerFrame - 1) fail("enabled too late for the named frame");
      reg_expect(RegStatus, 1 << StatusPresetPending, 1 << StatusPresetPending,
                 "PRESET_PENDING before the return");
      $display("[%0d] tile %0d: set up again in %0d cycles, at model step %0d", cycle_i, Index,
               cycle_i - t0, ch_steps_done());
    end

    // split on the named frame
    wait_model_step(StepsPerFrame + 12);
    wait_output_step(StepsPerFrame + 6);
    reg_expect(RegFrameCount, 32'hFFFF_FFFF, preset_i + 1, "FRAME_COUNT in the named frame");
    if (lagging) expect_cal("back on the reset set", StPending, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    else expect_cal("adopted beside the reset", StOk, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);

    // the head alone, on the set it lost
    if (lagging) begin
      wait_model_step(StepsPerFrame + 20);
      cal_standby(Index, 1'b0);
      cal_adopt_frame(preset_i + 2);
      expect_cal("head pending alone", StPending, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0);
    end
    wait_model_step(2 * StepsPerFrame + 12);
    wait_output_step(2 * StepsPerFrame + 6);
    expect_cal("chain joined", StOk, 1'b0, 1'b1, lagging, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Reset of one tile between clock edges
  // ---------------------------------------------------------------------------
  localparam int ResetLowEdges = 8;

  gdb_ctag_t in_tag;
  assign in_tag = casc_in_tuser_i;

  // Reset falls 2 time units after the falling clock edge of a cycle in which
  // the watched beat is shown, on the cascade input or on this tile's own
  // output, and rises 7 time units after a rising edge. The tile must run up
  // to the second rising edge after the fall, so beats shown at those two
  // edges are taken, and its outputs must be idle after that edge.
  task automatic reset_on_beat(input bit on_input, input longint step, input int beat);
    gdb_ctag_t tag;
    logic valid;
    forever begin
      @(negedge clk_i);
      valid = on_input ? casc_in_tvalid_i : casc_out_tvalid_o;
      tag   = on_input ? in_tag : gdb_ctag_t'(casc_out_tuser_o);
      if (valid && abs_step(tag.frame, tag.step) == step && tag.beat == BeatW'(beat)) break;
    end
    // the model has dropped this tile from the steps past the reset
    if (ch_steps_done() <= step + 1) fail("model behind the reset");
    #2;
    tile_rst_n = 1'b0;
    tile_up = 1'b0;
    running = 1'b0;
    irq_enable = '0;
    ch_tile_reset(Index);
    $display("[%0d] tile %0d: reset falls between edges while beat %0d of step %0d is shown",
             cycle_i, Index, beat, step);

    @(negedge clk_i);
    if (!casc_in_tready_o || (!on_input && !casc_out_tvalid_o)) begin
      fail($sformatf("one edge after the reset fall: casc_in_tready_o %0b, casc_out_tvalid_o %0b",
                     casc_in_tready_o, casc_out_tvalid_o));
    end
    @(negedge clk_i);
    if (casc_in_tready_o || casc_out_tvalid_o || feed_tvalid_o) begin
      fail($sformatf("two edges after the reset fall: casc_in_tready_o %0b, casc_out_tvalid_o %0b, feed_tvalid_o %0b",
                     casc_in_tready_o, casc_out_tvalid_o, feed_tvalid_o));
    end
    link_cut_o = 1'b1;

    repeat (ResetLowEdges - 2) @(posedge clk_i);
    #7;
    tile_rst_n = 1'b1;
  endtask

  // Set up again after the reset and acquire from the frame start after
  // frames_ahead frames, on the reset calibration as every other tile
  task automatic rejoin(input int frames_ahead);
    longint t0 = cycle_i;
    setup();
    write_reg(RegFramePreset, preset_i + frames_ahead);
    write_reg(RegCtrl, 32'h3);
    wait_status(StatusEnabled, 1'b1, 100_000);
    running = 1'b1;
    link_cut_o = 1'b0;
    if (ch_steps_done() >= longint'(frames_ahead) * StepsPerFrame - 1) begin
      fail("enabled too late for the frame of the return");
    end
    $display("[%0d] tile %0d: set up again in %0d cycles, at model step %0d", cycle_i, Index,
             cycle_i - t0, ch_steps_done());
  endtask

  // A cut upstream step by the interface rules: one beat error, every local
  // beat past the cut and of the silent steps sent alone, each of those steps
  // degraded on the tail, and no other cascade count. The chip's counters
  // are then compared with the model's.
  task automatic check_cut_counters(input longint cut_step, input int sent);
    longint alone = longint'(NumBeats - sent) + (StepsPerFrame - cut_step - 1) * NumBeats;
    longint degraded = IsTail ? StepsPerFrame - cut_step : 0;
    int counter_index[7] = '{27, 28, 29, 30, 31, 32, 33};
    longint rule[7] = '{0, 0, 1, 0, alone, 0, degraded};
    for (int i = 0; i < 7; i++) begin
      if (ch_counter(Index, counter_index[i]) != rule[i]) begin
        fail($sformatf("after the cut: counter %0d modelled %0d, %0d by the rules",
                       counter_index[i], ch_counter(Index, counter_index[i]), rule[i]));
      end
    end
    $display("[%0d] tile %0d: cut upstream step counted: counter 29 %0d, 31 %0d, 33 %0d", cycle_i,
             Index, ch_counter(Index, 29), ch_counter(Index, 31), ch_counter(Index, 33));
    check_counters();
  endtask

  // The mid is reset while it shows a beat of step reset_step_i and returns
  // at the next frame. The tail checks its view of the cut, then is reset
  // while the mid shows the same beat of that step of the next frame, and
  // returns a frame later.
  task automatic run_reset();
    if (Index == NumTiles - 2) begin
      reset_on_beat(1'b0, reset_step_i, reset_beat_i);
      rejoin(1);
    end else if (IsTail) begin
      wait_model_step(StepsPerFrame + 12);
      wait_output_step(StepsPerFrame + 6);
      check_cut_counters(reset_step_i, reset_beat_i + 2);
      reset_on_beat(1'b1, StepsPerFrame + reset_step_i, reset_beat_i);
      rejoin(2);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Element covariance across the chain
  // ---------------------------------------------------------------------------
  // The mid's window holds eight lanes of the head and eight of its own, the
  // tail's spreads over the three tiles. Each holds one lane on two tiles,
  // whose samples are the same, so that entry equals the lane's power.
  localparam int CovSlots = 16;
  localparam int CovPairs = CovSlots * (CovSlots + 1) / 2;
  localparam int CovFirst = IsTail ? 2101 : 2150;
  localparam int CovSub = 77;
  localparam int unsigned CovAddr = 32'h0060_0000;
  localparam int unsigned CovFill = 32'h5A5A_0000;
  localparam int IrqCovDone = 13;
  localparam int CovModelDone = 3;

  bit runs_cov;
  assign runs_cov = cov_test_i && Index > 0;

  function automatic void cov_plan();
    for (int j = 0; j < CovSlots; j++) begin
      if (IsTail) begin
        ch_cov_slot(CovFirst + j, (j == 15) ? 2 : j % 3, (j == 15) ? 3 : (7 * j + 3) % 16);
      end else begin
        ch_cov_slot(CovFirst + j, (j < 8) ? 0 : 1, (j < 8) ? 2 * j : ((j == 15) ? 0 : 2 * j - 15));
      end
    end
  endfunction

  // Every element slot of both windows on one sub-channel, so that the tiles
  // before the one that runs a window form its samples
  function automatic void cov_maps(input int bank);
    for (int s = NumTraffic; s < NumSlots; s++) begin
      if (ch_cov_owner(s) < 0) continue;
      map_valid[bank][s] = 1'b1;
      map_sub[bank][s] = CovSub;
      map_bin[bank][s] = (s * 5) % NumTraffic;
      map_gain[bank][s] = gain_of(bank, s, 0);
    end
  endfunction

  // Accepted while disabled, so the window is the first frame
  task automatic cov_arm_window();
    int unsigned last = CovFirst + CovSlots - 1;
    int model_word = ch_cov_check(int'(OpCov), CovFirst, int'(last), 1, int'(CovAddr), 0, 0, 0);
    for (int j = 0; j <= CovPairs; j++) begin
      for (int w = 0; w < 4; w++) u_tile.u_mem.write32(CovAddr + 16 * j + 4 * w, CovFill | 32'(4 * j + w));
    end
    cmd_queue(desc_of(OpCov, CovFirst, last, 1, CovAddr), model_word);
    cmd_flush();
    if (model_word[7:0] != StOk) begin
      fail($sformatf("cov of slots %0d to %0d refused by the model with %02h", CovFirst, last,
                     model_word[7:0]));
      return;
    end
    ch_cov_arm(Index, CovFirst, CovSlots, 1);
    reg_expect(RegCovStatus, 32'h100, 32'h100, "COV_BUSY after acceptance");
    u_tile.u_mem.cov_log_clear();
  endtask

  function automatic logic signed [63:0] cov_entry(input int k, input int part);
    int unsigned addr = CovAddr + 16 * (k + 1) + 8 * part;
    return {u_tile.u_mem.read32(addr + 4), u_tile.u_mem.read32(addr)};
  endfunction

  // Block, bursts, COV_STATUS and COV_DONE against the model, then the
  // entries between tiles
  task automatic cov_check_block();
    logic [31:0] data;
    longint waited = 0;
    int len, bursts, seen;
    int bad = 0;
    int between = 0;
    int between_zero = 0;
    int twins = 0;
    int k = 0;
    logic signed [63:0] power[CovSlots];
    forever begin
      reg_read(RegCovStatus, data);
      if (!data[8]) break;
      if (waited > 200_000) begin
        fail("COV_BUSY still set after the run");
        break;
      end
      repeat (200) @(posedge clk_i);
      waited += 200;
    end
    if (ch_cov_state(Index) != CovModelDone) begin
      fail("the model window has not ended");
      return;
    end
    len = ch_cov_block_len(Index);
    bursts = ch_cov_bursts(Index, int'(CovAddr));
    seen = u_tile.u_mem.cov_log_addr.size();
    if (seen != bursts) fail($sformatf("%0d cov bursts, model %0d", seen, bursts));
    for (int n = 0; n < bursts && n < seen; n++) begin
      if (u_tile.u_mem.cov_log_addr[n] != ch_cov_burst_addr(Index, n) ||
          u_tile.u_mem.cov_log_beats[n] != ch_cov_burst_beats(Index, n)) begin
        fail($sformatf("burst %0d at %h of %0d beats, model at %h of %0d beats", n,
                       u_tile.u_mem.cov_log_addr[n], u_tile.u_mem.cov_log_beats[n],
                       ch_cov_burst_addr(Index, n), ch_cov_burst_beats(Index, n)));
      end
    end
    for (int i = 0; i < len; i++) begin
      logic [31:0] word = u_tile.u_mem.read32(CovAddr + 4 * (i / 4));
      int chip_byte = int'(word[8*(i%4)+:8]);
      if (chip_byte != ch_cov_byte(Index, i)) begin
        if (bad < 8) begin
          fail($sformatf("cov block byte %0d is %02h, model %02h", i, chip_byte,
                         ch_cov_byte(Index, i)));
        end
        bad++;
      end
    end
    if (ch_cov_status(Index) != int'(StOk) || ch_cov_samples(Index) != StepsPerFrame ||
        len != 16 * (CovPairs + 1)) begin
      fail($sformatf("model window: status %02h, %0d samples, %0d bytes", ch_cov_status(Index),
                     ch_cov_samples(Index), len));
    end
    reg_expect(RegCovStatus, 32'h1FF, ch_cov_status(Index), "COV_STATUS");
    reg_expect(RegIrqStatus, 32'(1) << IrqCovDone, 32'(1) << IrqCovDone, "COV_DONE");

    for (int a = 0; a < CovSlots; a++) begin
      for (int b = a; b < CovSlots; b++) begin
        if (a == b) power[a] = cov_entry(k, 0);
        k++;
      end
    end
    k = 0;
    for (int a = 0; a < CovSlots; a++) begin
      for (int b = a; b < CovSlots; b++) begin
        int sa = CovFirst + a;
        int sb = CovFirst + b;
        if (ch_cov_owner(sa) != ch_cov_owner(sb)) begin
          logic signed [63:0] re = cov_entry(k, 0);
          logic signed [63:0] im = cov_entry(k, 1);
          between++;
          if (re == 0 && im == 0) begin
            between_zero++;
            fail($sformatf("entry of slots %0d and %0d (tiles %0d and %0d) is zero", sa, sb,
                           ch_cov_owner(sa), ch_cov_owner(sb)));
          end
          if (ch_cov_lane(sa) == ch_cov_lane(sb)) begin
            twins++;
            if (re != power[a] || re != power[b] || im != 0) begin
              fail($sformatf("lane %0d on tiles %0d and %0d: entry re %0d im %0d, powers %0d and %0d",
                             ch_cov_lane(sa), ch_cov_owner(sa), ch_cov_owner(sb), re, im,
                             power[a], power[b]));
            end
          end
        end
        k++;
      end
    end
    $display("[%0d] tile %0d: cov of slots %0d to %0d, status %02h, %0d samples, %0d bursts, %0d bytes differ, %0d cross-tile entries (%0d zero), %0d lanes on two tiles",
             cycle_i, Index, CovFirst, CovFirst + CovSlots - 1, ch_cov_status(Index),
             ch_cov_samples(Index), bursts, bad, between, between_zero, twins);
    if (between == 0 || twins != 1) fail("the window holds no entry between tiles");
    cov_checked_o = 1'b1;
  endtask

  task automatic finish();
    // the model of this tile sees the disable now, not after every tile's
    if (any_cal_test) ch_tile_disable(Index);
    reg_write(RegCtrl, 32'h0);
    running = 1'b0;
    wait_status(StatusEnabled, 1'b0, 10_000);
  endtask

  task automatic check_counters();
    logic [31:0] value;
    for (int i = 0; i < NumCounters; i++) begin
      longint model_value = ch_counter(Index, i);
      reg_read(RegCounter + 12'(4 * i), value);
      if (value != 0 || model_value != 0) begin
        $display("tile %0d counter %2d: chip %0d model %0d", Index, i, value, model_value);
      end
      if (longint'(value) != model_value) begin
        fail($sformatf("tile %0d counter %0d reads %0d, model %0d", Index, i, value, model_value));
      end
    end
  endtask

  initial begin : script
    started = -1;
    // a write in the first cycle after the reset, read back once ready
    if (cal_test_i) begin
      logic [1:0] resp;
      @(posedge rst_ni);
      u_tile.u_drv.write(RegElemFdelay + 12'(4 * Index), ResetFdelay, resp);
      if (resp != 2'b00) fail("ELEM_FDELAY write in the first cycle after reset refused");
      ch_reg(Index, int'(RegElemFdelay) + 4 * Index, int'(ResetFdelay));
      reg_expect(RegElemFdelay + 12'(4 * Index), 32'hFFFF_FFFF, ResetFdelay & 32'h1FF,
                 "ELEM_FDELAY written at reset release");
      $display("[%0d] tile %0d: ELEM_FDELAY[%0d] written at reset release reads %03h", cycle_i,
               Index, Index, ResetFdelay & 32'h1FF);
    end
    wait (phase_i == PhaseSetup && rst_ni && cycle_i > 40);
    // every tile's slots are known before the first weight table is written
    if (runs_cov) cov_plan();
    setup();
    if (runs_cov) cov_arm_window();
    setup_done_o = 1'b1;
    wait (phase_i == PhaseEnable);
    enable();
    enabled_o = 1'b1;
    wait (phase_i == PhaseRun);
    if (chain_test_i) run_chain();
    else if (cal_test_i) run_cal();
    else if (cal_preset_test_i) run_cal_preset();
    else if (cal_reset_test_i) run_cal_reset();
    else if (reset_test_i) run_reset();
    else if (!cut_test_i && !cov_test_i) run_hitless();
    script_done_o = 1'b1;
    wait (phase_i == PhaseFinish);
    finish();
    if (runs_cov) cov_check_block();
    if (cal_test_i) begin
      expect_cal_rule(StCancelled, 1'b0, Index == 0, 1'b0, 1'b1, "disabled while pending");
      check_cal_state("disabled while pending");
    end
    check_counters();
    if (u_tile.u_mem.protocol_errors != 0) fail("memory port rules broken");
    if (u_tile.u_drv.errors != 0) fail($sformatf("%0d control port errors", u_tile.u_drv.errors));
    if (cmd_lib_errors != 0) fail($sformatf("%0d command ring errors", cmd_lib_errors));
    finish_done_o = 1'b1;
  end
endmodule
