// -----------------------------------------------------------------------------
// tb_cmd.sv : unit testbench of gdb_cmd
// -----------------------------------------------------------------------------

module tb_cmd;
  import gdb_pkg::*;

  import "DPI-C" function longint unsigned gdb_ref_secded_encode(
    input longint unsigned data,
    input int data_w
  );

  localparam int unsigned FrameCycles = StepCycles * StepsPerFrame;
  localparam logic [31:0] RingBase = 32'h1000_0000;
  localparam logic [31:0] TableBase = 32'h2000_0000;
  localparam logic [31:0] WloadBase = 32'h3000_0840;
  localparam logic [31:0] ResultBase = 32'h4000_0000;
  localparam logic [31:0] BigRingBase = 32'h5000_0000;
  localparam logic [31:0] EdgeRingBase = 32'h6000_0FA0;

  localparam logic [11:0] RegMonStatus = 12'h060;
  localparam logic [11:0] RegScrubCtrl = 12'h064;
  localparam logic [11:0] RegScrubErrLog = 12'h068;
  localparam int unsigned IrqMonDone = 9;
  localparam int unsigned IrqScrubDed = 10;
  localparam logic [11:0] RegCalFrame = 12'h06C;
  localparam logic [11:0] RegCalAdopt = 12'h070;
  localparam logic [11:0] RegCalStatus = 12'h074;
  localparam logic [11:0] RegElemFdelay = 12'h1C0;
  localparam int unsigned IrqCalDone = 11;
  localparam int unsigned IrqCalError = 12;
  localparam logic [11:0] RegCovStatus = 12'h078;
  localparam int unsigned IrqCovDone = 13;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk_i = ~clk_i;

  longint unsigned cycle = 0;
  always @(posedge clk_i) cycle <= cycle + 1;

  logic s_axil_awvalid, s_axil_awready, s_axil_wvalid, s_axil_wready;
  logic s_axil_bvalid, s_axil_bready, s_axil_arvalid, s_axil_arready;
  logic s_axil_rvalid, s_axil_rready;
  logic [AxilAddrW-1:0] s_axil_awaddr, s_axil_araddr;
  logic [31:0] s_axil_wdata, s_axil_rdata;
  logic [3:0] s_axil_wstrb;
  logic [1:0] s_axil_bresp, s_axil_rresp;

  logic m_axi_awvalid, m_axi_awready, m_axi_wvalid, m_axi_wready, m_axi_wlast;
  logic m_axi_bvalid, m_axi_bready, m_axi_arvalid, m_axi_arready;
  logic m_axi_rvalid, m_axi_rready, m_axi_rlast;
  logic [AxiIdW-1:0] m_axi_awid, m_axi_bid, m_axi_arid, m_axi_rid;
  logic [AxiAddrW-1:0] m_axi_awaddr, m_axi_araddr;
  logic [7:0] m_axi_awlen, m_axi_arlen;
  logic [2:0] m_axi_awsize, m_axi_arsize;
  logic [1:0] m_axi_awburst, m_axi_arburst, m_axi_bresp, m_axi_rresp;
  logic [AxiDataW-1:0] m_axi_wdata, m_axi_rdata;
  logic           [AxiStrbW-1:0] m_axi_wstrb;

  logic                          irq;
  gdb_cfg_t                      cfg;
  gdb_tbl_wr_t                   tbl;
  logic                          acquired = 1'b0;
  logic           [        31:0] frame = '0;
  logic                          preset_done = 1'b0;
  gdb_ing_evt_t                  ing_evt = '0;
  gdb_pfba_evt_t                 pfba_evt = '0;
  gdb_ffta_evt_t                 ffta_evt = '0;
  gdb_fdly_evt_t                 fdly_evt = '0;
  gdb_bfm_evt_t                  bfm_evt = '0;
  gdb_csc_evt_t                  csc_evt = '0;
  gdb_sw_evt_t                   sw_evt = '0;
  gdb_ffts_evt_t                 ffts_evt = '0;
  gdb_pfbs_evt_t                 pfbs_evt = '0;
  gdb_ded_log_t                  ded_log = '0;
  gdb_sched_t                    sched;
  gdb_bfm_pos_t                  bfm_pos = '0;
  gdb_sched_evt_t                sched_evt = '0;
  gdb_scrub_req_t                scrub_req;
  gdb_scrub_rsp_t                scrub_rsp;

  logic mon_start, mon_wr_done, mon_wr_err;
  gdb_mon_cmd_t                  mon_cmd;
  gdb_mon_stat_t                 mon_stat = '0;
  logic                          mon_wr_req = 1'b0;
  logic           [AxiAddrW-1:0] mon_wr_addr = '0;
  gdb_mon_block_t                mon_block = '0;
  logic                          mon_done = 1'b0;
  gdb_cal_req_t                  cal_req;
  gdb_cal_evt_t                  cal_evt = '0;
  logic                          fdly_valid = 1'b0;
  logic                          fdly_cal = 1'b0;

  logic cov_start, cov_entry_ready, cov_wr_done, cov_wr_err;
  gdb_cov_cmd_t                         cov_cmd;
  gdb_cov_stat_t                        cov_stat = '0;
  gdb_cov_wr_t                          cov_wr = '0;
  logic                                 cov_entry_valid = 1'b0;
  gdb_cov_entry_t                       cov_entry = '0;
  logic                                 cov_done = 1'b0;
  logic           [NumEnableCopies-1:0] enable_copies;

  gdb_cmd u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axil_awvalid_i (s_axil_awvalid),
      .s_axil_awready_o (s_axil_awready),
      .s_axil_awaddr_i  (s_axil_awaddr),
      .s_axil_wvalid_i  (s_axil_wvalid),
      .s_axil_wready_o  (s_axil_wready),
      .s_axil_wdata_i   (s_axil_wdata),
      .s_axil_wstrb_i   (s_axil_wstrb),
      .s_axil_bvalid_o  (s_axil_bvalid),
      .s_axil_bready_i  (s_axil_bready),
      .s_axil_bresp_o   (s_axil_bresp),
      .s_axil_arvalid_i (s_axil_arvalid),
      .s_axil_arready_o (s_axil_arready),
      .s_axil_araddr_i  (s_axil_araddr),
      .s_axil_rvalid_o  (s_axil_rvalid),
      .s_axil_rready_i  (s_axil_rready),
      .s_axil_rdata_o   (s_axil_rdata),
      .s_axil_rresp_o   (s_axil_rresp),
      .m_axi_awvalid_o  (m_axi_awvalid),
      .m_axi_awready_i  (m_axi_awready),
      .m_axi_awid_o     (m_axi_awid),
      .m_axi_awaddr_o   (m_axi_awaddr),
      .m_axi_awlen_o    (m_axi_awlen),
      .m_axi_awsize_o   (m_axi_awsize),
      .m_axi_awburst_o  (m_axi_awburst),
      .m_axi_wvalid_o   (m_axi_wvalid),
      .m_axi_wready_i   (m_axi_wready),
      .m_axi_wdata_o    (m_axi_wdata),
      .m_axi_wstrb_o    (m_axi_wstrb),
      .m_axi_wlast_o    (m_axi_wlast),
      .m_axi_bvalid_i   (m_axi_bvalid),
      .m_axi_bready_o   (m_axi_bready),
      .m_axi_bid_i      (m_axi_bid),
      .m_axi_bresp_i    (m_axi_bresp),
      .m_axi_arvalid_o  (m_axi_arvalid),
      .m_axi_arready_i  (m_axi_arready),
      .m_axi_arid_o     (m_axi_arid),
      .m_axi_araddr_o   (m_axi_araddr),
      .m_axi_arlen_o    (m_axi_arlen),
      .m_axi_arsize_o   (m_axi_arsize),
      .m_axi_arburst_o  (m_axi_arburst),
      .m_axi_rvalid_i   (m_axi_rvalid),
      .m_axi_rready_o   (m_axi_rready),
      .m_axi_rid_i      (m_axi_rid),
      .m_axi_rdata_i    (m_axi_rdata),
      .m_axi_rresp_i    (m_axi_rresp),
      .m_axi_rlast_i    (m_axi_rlast),
      .irq_o            (irq),
      .cfg_o            (cfg),
      .tbl_o            (tbl),
      .scrub_req_o      (scrub_req),
      .scrub_rsp_i      (scrub_rsp),
      .acquired_i       (acquired),
      .frame_i          (frame),
      .preset_done_i    (preset_done),
      .ing_evt_i        (ing_evt),
      .pfba_evt_i       (pfba_evt),
      .ffta_evt_i       (ffta_evt),
      .fdly_evt_i       (fdly_evt),
      .bfm_evt_i        (bfm_evt),
      .csc_evt_i        (csc_evt),
      .sw_evt_i         (sw_evt),
      .ffts_evt_i       (ffts_evt),
      .pfbs_evt_i       (pfbs_evt),
      .ded_log_i        (ded_log),
      .sched_o          (sched),
      .bfm_pos_i        (bfm_pos),
      .sched_evt_i      (sched_evt),
      .mon_start_o      (mon_start),
      .mon_cmd_o        (mon_cmd),
      .mon_stat_i       (mon_stat),
      .mon_wr_req_i     (mon_wr_req),
      .mon_wr_addr_i    (mon_wr_addr),
      .mon_block_i      (mon_block),
      .mon_wr_done_o    (mon_wr_done),
      .mon_wr_err_o     (mon_wr_err),
      .mon_done_i       (mon_done),
      .cal_req_o        (cal_req),
      .cal_evt_i        (cal_evt),
      .fdly_valid_i     (fdly_valid),
      .fdly_cal_i       (fdly_cal),
      .cov_start_o      (cov_start),
      .cov_cmd_o        (cov_cmd),
      .cov_stat_i       (cov_stat),
      .cov_wr_i         (cov_wr),
      .cov_entry_valid_i(cov_entry_valid),
      .cov_entry_i      (cov_entry),
      .cov_entry_ready_o(cov_entry_ready),
      .cov_wr_done_o    (cov_wr_done),
      .cov_wr_err_o     (cov_wr_err),
      .cov_done_i       (cov_done),
      .enable_o         (enable_copies)
  );

  gdb_axi_mem u_mem (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .awvalid_i(m_axi_awvalid),
      .awready_o(m_axi_awready),
      .awid_i   (m_axi_awid),
      .awaddr_i (m_axi_awaddr),
      .awlen_i  (m_axi_awlen),
      .awsize_i (m_axi_awsize),
      .awburst_i(m_axi_awburst),
      .wvalid_i (m_axi_wvalid),
      .wready_o (m_axi_wready),
      .wdata_i  (m_axi_wdata),
      .wstrb_i  (m_axi_wstrb),
      .wlast_i  (m_axi_wlast),
      .bvalid_o (m_axi_bvalid),
      .bready_i (m_axi_bready),
      .bid_o    (m_axi_bid),
      .bresp_o  (m_axi_bresp),
      .arvalid_i(m_axi_arvalid),
      .arready_o(m_axi_arready),
      .arid_i   (m_axi_arid),
      .araddr_i (m_axi_araddr),
      .arlen_i  (m_axi_arlen),
      .arsize_i (m_axi_arsize),
      .arburst_i(m_axi_arburst),
      .rvalid_o (m_axi_rvalid),
      .rready_i (m_axi_rready),
      .rid_o    (m_axi_rid),
      .rdata_o  (m_axi_rdata),
      .rresp_o  (m_axi_rresp),
      .rlast_o  (m_axi_rlast)
  );

  gdb_axil_drv u_drv (
      .clk_i    (clk_i),
      .awvalid_o(s_axil_awvalid),
      .awready_i(s_axil_awready),
      .awaddr_o (s_axil_awaddr),
      .wvalid_o (s_axil_wvalid),
      .wready_i (s_axil_wready),
      .wdata_o  (s_axil_wdata),
      .wstrb_o  (s_axil_wstrb),
      .bvalid_i (s_axil_bvalid),
      .bready_o (s_axil_bready),
      .bresp_i  (s_axil_bresp),
      .arvalid_o(s_axil_arvalid),
      .arready_i(s_axil_arready),
      .araddr_o (s_axil_araddr),
      .rvalid_i (s_axil_rvalid),
      .rready_o (s_axil_rready),
      .rdata_i  (s_axil_rdata),
      .rresp_i  (s_axil_rresp)
  );

  // Scrubber switched on by a test, and the row reads answered
  bit scrub_on = 1'b0;
  int unsigned scrub_rows = 0;

  // Tables of gdb_bfm behind the table and scrubber ports, never read by a step
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumPipes-1:0][MapCodeW-1:0] tables_map;
  logic [NumPipes-1:0][NumElem-1:0][WgtCodeW-1:0] tables_wgt;
  /* verilator lint_on UNUSEDSIGNAL */

  gdb_bfm_tables u_tables (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .tbl_i      (tbl),
      .map_re_i   (1'b0),
      .map_bank_i (1'b0),
      .map_addr_i ('0),
      .map_rdata_o(tables_map),
      .wgt_re_i   ('0),
      .wgt_bank_i (1'b0),
      .wgt_addr_i ('0),
      .wgt_rdata_o(tables_wgt),
      .scrub_req_i(scrub_req),
      .scrub_rsp_o(scrub_rsp)
  );

  `include "gdb_cmd_lib.svh"

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int unsigned errors = 0, checks = 0;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endfunction

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] value,
                            input logic [31:0] mask = '1, input string what = "");
    logic [31:0] data;
    u_drv.peek(addr, data);
    check(((data ^ value) & mask) == 0, $sformatf(
          "%s reg %h = %h, expected %h", what, addr, data, value));
  endtask

  // ---------------------------------------------------------------------------
  // Table port scoreboard: writes must arrive in the predicted order
  // ---------------------------------------------------------------------------
  gdb_tbl_wr_t exp_q[$];
  int unsigned tbl_matched = 0, tbl_total = 0;

  always @(posedge clk_i) begin
    if (rst_ni && tbl.valid) begin
      tbl_total++;
      if (exp_q.size() == 0) begin
        errors++;
        $error("table write not expected: target %0d addr %0d sel %0d data %h", tbl.target,
               tbl.addr, tbl.sel, tbl.data);
      end else begin
        automatic gdb_tbl_wr_t e = exp_q.pop_front();
        if (tbl !== e) begin
          errors++;
          $error(
              "table write: target %0d bank %0d sweep %0d addr %0d sel %0d data %h, expected target %0d bank %0d sweep %0d addr %0d sel %0d data %h",
              tbl.target, tbl.bank, tbl.sweep, tbl.addr, tbl.sel, tbl.data, e.target, e.bank,
              e.sweep, e.addr, e.sel, e.data);
        end
        tbl_matched++;
      end
    end
  end

  function automatic void expect_write(input gdb_tbl_target_e target, input bit bank,
                                       input int unsigned addr, input int unsigned sel,
                                       input logic [TblDataW-1:0] data, input bit sweep = 1'b0);
    gdb_tbl_wr_t w = '0;
    w.valid  = 1'b1;
    w.target = target;
    w.bank   = bank;
    w.sweep  = sweep;
    w.addr   = TblAddrW'(addr);
    w.sel    = TblSelW'(sel);
    w.data   = data;
    exp_q.push_back(w);
  endfunction

  function automatic void expect_sweep();
    for (int a = 0; a < NumBeats; a++) expect_write(TblWgt, 1'b0, a, 0, '0, 1'b1);
  endfunction

  // After a partial load: exactly `written` of the predicted writes arrived
  function automatic void expect_partial(input int unsigned mark, input int unsigned written,
                                         input string what);
    check(tbl_matched - mark == written, $sformatf(
          "%s: %0d table writes, expected %0d", what, tbl_matched - mark, written));
    exp_q.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Table writes into a watched address range
  // ---------------------------------------------------------------------------
  bit              watch_on = 1'b0;
  gdb_tbl_target_e watch_target = TblWgt;
  bit              watch_bank = 1'b0;
  int unsigned watch_lo = 0, watch_hi = 0, watch_hits = 0;

  always @(posedge clk_i) begin
    if (rst_ni && watch_on && tbl.valid && !tbl.sweep && tbl.target == watch_target &&
        tbl.bank == watch_bank && int'(tbl.addr) >= int'(watch_lo) &&
        int'(tbl.addr) < int'(watch_hi)) begin
      watch_hits++;
    end
  end

  function automatic void watch_start(input gdb_tbl_target_e target, input bit bank,
                                      input int unsigned lo, input int unsigned hi);
    watch_target = target;
    watch_bank   = bank;
    watch_lo     = lo;
    watch_hi     = hi;
    watch_hits   = 0;
    watch_on     = 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference state kept by the testbench
  // ---------------------------------------------------------------------------
  int          owner_m   [2][NumTraffic];  // bin -> slot, -1 free
  bit          sh_valid_m[2][NumTraffic];
  int unsigned sh_bin_m  [2][NumTraffic];
  int unsigned sh_err_m  [2][NumTraffic];  // bits flipped in the stored shadow
  bit          active_m;
  int unsigned refused_m, sh_sec_m, sh_ded_m;
  logic [31:0] inject_m;  // ECC_INJECT as last written

  function automatic void model_reset();
    foreach (owner_m[b, k]) owner_m[b][k] = -1;
    foreach (sh_valid_m[b, s]) begin
      sh_valid_m[b][s] = 1'b0;
      sh_bin_m[b][s]   = 0;
      sh_err_m[b][s]   = 0;
    end
    active_m  = 1'b0;
    refused_m = 0;
    sh_sec_m  = 0;
    sh_ded_m  = 0;
    inject_m  = '0;
  endfunction

  // Flips armed in ECC_INJECT, as a mask over a code word
  function automatic logic [63:0] inject_flips();
    logic [63:0] mask = '0;
    if (inject_m[16]) mask ^= 64'd1 << inject_m[5:0];
    if (inject_m[17]) mask ^= 64'd1 << inject_m[13:8];
    return mask;
  endfunction

  // Flip mask of the next code word of a kind, consuming the one-shot flips
  function automatic logic [63:0] take_inject(input int unsigned kind_bit);
    logic [63:0] mask = inject_m[kind_bit] ? inject_flips() : '0;
    if (inject_m[kind_bit]) inject_m[17:16] = 2'b00;
    return mask;
  endfunction

  // Map and shadow words of a traffic slot are written in one cycle
  function automatic logic [127:0] take_inject_pair();
    logic [63:0] map_flip = inject_m[21] ? inject_flips() : '0;
    logic [63:0] sh_flip = inject_m[22] ? inject_flips() : '0;
    if (inject_m[21] || inject_m[22]) inject_m[17:16] = 2'b00;
    return {map_flip, sh_flip};
  endfunction

  task automatic set_inject(input logic [31:0] value);
    inject_m = value;
    u_drv.write_check(GDB_REG_ECC_INJECT, value);
  endtask

  function automatic logic [WgtCodeW-1:0] wgt_code(input logic [31:0] word);
    return WgtCodeW'(gdb_ref_secded_encode(64'(word), 32));
  endfunction

  // Expected writes and status of a map command
  function automatic logic [7:0] model_map(input bit bank, input int unsigned slot,
                                           input int unsigned sub, input int unsigned bin,
                                           input int unsigned gain, input bit valid);
    logic [35:0] data = {valid, 8'(sub), 11'(bin), 16'(gain)};
    logic [63:0] map_flip, sh_flip;
    if (slot < NumTraffic) begin
      if (sh_err_m[bank][slot] >= 2) begin
        sh_ded_m++;
        return GDB_ST_SHADOW_ECC;
      end
      if (sh_err_m[bank][slot] == 1) sh_sec_m++;
      if (valid && owner_m[bank][bin] >= 0 && owner_m[bank][bin] != int'(slot)) begin
        return GDB_ST_BIN_OWNED;
      end
      if (sh_valid_m[bank][slot] && !(valid && sh_bin_m[bank][slot] == bin)) begin
        expect_write(TblBin, bank, sh_bin_m[bank][slot], 0, '0);
        owner_m[bank][sh_bin_m[bank][slot]] = -1;
      end
      if (valid) begin
        expect_write(TblBin, bank, bin, 0, TblDataW'({slot[0], 1'b1}));
        owner_m[bank][bin] = slot;
      end
      {map_flip, sh_flip} = take_inject_pair();
      sh_valid_m[bank][slot] = valid;
      sh_bin_m[bank][slot] = bin;
      sh_err_m[bank][slot] = $countones(sh_flip[38:0]);
    end else begin
      map_flip = take_inject(21);
    end
    expect_write(TblMap, bank, slot, 0, TblDataW'(gdb_ref_secded_encode(64'(data), 36
                 )) ^ TblDataW'(map_flip));
    return GDB_ST_OK;
  endfunction

  task automatic run_map(input bit bank, input int unsigned slot, input int unsigned sub,
                         input int unsigned bin, input int unsigned gain, input bit valid,
                         input string what);
    logic [ 7:0] exp;
    logic [15:0] detail;
    exp = model_map(bank, slot, sub, bin, gain, valid);
    if (exp != GDB_ST_OK) refused_m++;
    cmd_run(cmd_desc_map(bank, slot, sub, bin, gain, valid), exp, detail, -1, what);
    check(exp_q.size() == 0, {what, ": map writes all seen"});
  endtask

  // Random table of words in memory
  function automatic void fill_table(input logic [31:0] addr, input int unsigned words,
                                     ref logic [31:0] table_q[$]);
    table_q.delete();
    for (int i = 0; i < words; i++) begin
      table_q.push_back($urandom());
      u_mem.write32(addr + 32'(4 * i), table_q[i]);
    end
  endfunction

  function automatic void expect_pfb(input bit side, ref logic [31:0] table_q[$]);
    foreach (table_q[i]) begin
      expect_write(side ? TblPfbS : TblPfbA, 1'b0, i, 0, TblDataW'(table_q[i][17:0]));
    end
  endfunction

  function automatic void expect_wload(input bit bank, input int unsigned first,
                                       input int unsigned count, ref logic [31:0] table_q[$]);
    for (int s = 0; s < int'(count); s++) begin
      for (int e = 0; e < NumElem; e++) begin
        logic [63:0] flip = take_inject(20);
        expect_write(TblWgt, bank, first + s, e, TblDataW'(wgt_code(table_q[s*NumElem+e]
                     ) ^ flip[WgtCodeW-1:0]));
      end
    end
  endfunction

  task automatic refuse(input gdb_desc_t desc, input logic [7:0] status, input string what);
    logic [15:0] detail;
    refused_m++;
    cmd_run(desc, status, detail, -1, what);
  endtask

  task automatic irq_expect(input logic [8:0] bits, input string what);
    logic [31:0] data;
    u_drv.peek(GDB_REG_IRQ_STATUS, data);
    check((data[8:0] & bits) == bits, $sformatf("%s: IRQ_STATUS %h lacks %h", what, data, bits));
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h1FF);
  endtask

  // ---------------------------------------------------------------------------
  // Reset with the first access in the first cycle after its release
  // ---------------------------------------------------------------------------
  task automatic do_reset(input bit first_cycle_access);
    @(negedge clk_i);
    rst_ni = 1'b0;
    exp_q.delete();
    model_reset();
    repeat (4) @(negedge clk_i);
    expect_sweep();
    rst_ni = 1'b1;
    if (first_cycle_access) begin
      fork
        u_drv.read_check(GDB_REG_ID, 32'h4744_4246);
        u_drv.write_check(GDB_REG_HOP_LATENCY, 32'd7);
      join
      reg_expect(GDB_REG_HOP_LATENCY, 32'd7, '1, "first-cycle write");
    end
    // The scrubber has its own testbench. It is switched off before READY here, so
    // every table write of this testbench is predicted.
    reg_expect(RegScrubCtrl, 32'h1, '1, "SCRUB_CTRL reset");
    u_drv.write_check(RegScrubCtrl, 32'h0);
    wait_ready();
  endtask

  task automatic wait_ready();
    logic [31:0] data;
    int unsigned polls = 0;
    do begin
      u_drv.peek(GDB_REG_STATUS, data);
      polls++;
    end while (!data[1] && polls < 2000);
    check(data[1], "READY after the sweep");
    check(exp_q.size() == 0, "every sweep write seen");
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_registers();
    reg_expect(GDB_REG_VERSION, 32'h0001_0000, '1, "VERSION");
    reg_expect(GDB_REG_CTRL, 32'h0, '1, "CTRL");
    reg_expect(GDB_REG_STATUS, 32'h2, '1, "STATUS");
    reg_expect(GDB_REG_RING_SIZE, 32'h0, '1, "RING_SIZE");
    reg_expect(GDB_REG_CHAIN, 32'h0000_0210, '1, "CHAIN");
    reg_expect(GDB_REG_FFT_A_SCALE, 32'hFF, '1, "FFT_A_SCALE");
    reg_expect(GDB_REG_FFT_S_SCALE, 32'h007, '1, "FFT_S_SCALE");
    reg_expect(GDB_REG_LANE_ENABLE, 32'hFFFF, '1, "LANE_ENABLE");
    reg_expect(GDB_REG_BANK_VALID, 32'h3, '1, "BANK_VALID");
    reg_expect(GDB_REG_ELEM_GAIN + 12'd60, 32'h4000, '1, "ELEM_GAIN[15]");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd43, 32'h0, '1, "COUNTER[43]");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd47, 32'h0, '1, "COUNTER[47]");
    reg_expect(RegCalFrame, 32'h0, '1, "CAL_FRAME");
    reg_expect(RegCalAdopt, 32'h0, '1, "CAL_ADOPT");
    reg_expect(RegCalStatus, 32'h0, '1, "CAL_STATUS");
    reg_expect(RegElemFdelay + 12'(4 * (NumElem - 1)), 32'h0, '1, "last ELEM_FDELAY");

    // Read-only and unmapped
    u_drv.write_check(GDB_REG_ID, 32'h1, 2'b10);
    u_drv.write_check(GDB_REG_STATUS, 32'h1, 2'b10);
    u_drv.write_check(GDB_REG_RING_CONS, 32'h1, 2'b10);
    u_drv.write_check(GDB_REG_CHAIN, 32'h1, 2'b10);
    u_drv.write_check(GDB_REG_COUNTER, 32'h1, 2'b10);
    u_drv.write_check(RegMonStatus, 32'h1, 2'b10);
    u_drv.write_check(RegCovStatus, 32'h1, 2'b10);
    u_drv.read_check(12'h07C, 32'h0, '1, 2'b10);
    u_drv.write_check(12'h07C, 32'h1, 2'b10);
    u_drv.write_check(RegCalStatus, 32'h1, 2'b10);
    u_drv.read_check(12'h200, 32'h0, '1, 2'b10);
    u_drv.read_check(12'hFFC, 32'h0, '1, 2'b10);
    reg_expect(GDB_REG_ID, 32'h4744_4246, '1, "ID after write");

    // Delay limit and strobes
    u_drv.write_check(GDB_REG_ELEM_DELAY + 12'd8, 32'd64);
    u_drv.write_check(GDB_REG_ELEM_DELAY + 12'd8, 32'd65, 2'b10);
    reg_expect(GDB_REG_ELEM_DELAY + 12'd8, 32'd64, '1, "ELEM_DELAY[2]");
    check(cfg.delay[2] == 7'd64, "cfg delay");
    u_drv.write_check(GDB_REG_ELEM_GAIN + 12'd4, 32'hAABB_CCDD, 2'b00, 4'b0101);
    reg_expect(GDB_REG_ELEM_GAIN + 12'd4, 32'h00BB_40DD, '1, "strobed gain");
    check(cfg.gain[1].i == 16'h40DD && cfg.gain[1].q == 16'h00BB, "cfg gain");

    // Fine delay: nine bits kept, the rest read as zero
    u_drv.write_check(RegElemFdelay + 12'd4, 32'hFFFF_FF00);
    reg_expect(RegElemFdelay + 12'd4, 32'h0000_0100, '1, "ELEM_FDELAY[1] -256");
    check(cfg.fdelay[1] == 9'h100, "cfg fdelay -256");
    u_drv.write_check(RegElemFdelay + 12'(4 * (NumElem - 1)), 32'h0000_00FF);
    reg_expect(RegElemFdelay + 12'(4 * (NumElem - 1)), 32'h0000_00FF, '1, "last ELEM_FDELAY");
    check(cfg.fdelay[NumElem-1] == 9'h0FF, "cfg fdelay 255");
    u_drv.write_check(RegElemFdelay + 12'd4, 32'h1234_5601, 2'b00, 4'b0010);
    reg_expect(RegElemFdelay + 12'd4, 32'h0, '1, "strobed fine delay");
    check(cfg.fdelay[1] == 9'h000, "cfg fdelay strobed");
    if (NumElem < 16) begin
      // The reduced tile has no registers for elements past its own
      u_drv.write_check(RegElemFdelay + 12'(4 * NumElem), 32'h1, 2'b10);
      u_drv.read_check(RegElemFdelay + 12'(4 * NumElem), 32'h0, '1, 2'b10);
      u_drv.write_check(GDB_REG_ELEM_GAIN + 12'(4 * NumElem), 32'h1, 2'b10);
    end

    // CAL_FRAME holds the frame, CAL_STATUS is read-only
    u_drv.write_check(RegCalFrame, 32'hDEAD_BEEF);
    reg_expect(RegCalFrame, 32'hDEAD_BEEF, '1, "CAL_FRAME");
    u_drv.write_check(RegCalFrame, 32'h0);
    u_drv.write_check(GDB_REG_FFT_S_SCALE, 32'hFFFF_FFFF);
    reg_expect(GDB_REG_FFT_S_SCALE, 32'h7FF, '1, "FFT_S_SCALE field");
    check(cfg.fft_s_scale == 11'h7FF, "cfg fft_s_scale");
    u_drv.write_check(GDB_REG_FFT_A_SCALE, 32'hFFFF_FF5A);
    reg_expect(GDB_REG_FFT_A_SCALE, 32'h5A, '1, "FFT_A_SCALE field");
    check(cfg.fft_a_scale == 8'h5A, "cfg fft_a_scale");
    u_drv.write_check(GDB_REG_FFT_A_SCALE, 32'h0000_00FF);
    check(cfg.fft_a_scale == 8'hFF, "cfg fft_a_scale restored");
    u_drv.write_check(GDB_REG_LANE_ENABLE, 32'h0000_00F0);
    check(cfg.lane_en == 16'h00F0, "cfg lane_en");

    // Independent AW and W
    u_drv.aw_w_gap = 3;
    u_drv.write_check(GDB_REG_FRAME_PRESET, 32'h1234_5678);
    u_drv.aw_w_gap = -3;
    u_drv.write_check(GDB_REG_IRQ_ENABLE, 32'h1FF);
    u_drv.aw_w_gap = 0;
    reg_expect(GDB_REG_FRAME_PRESET, 32'h1234_5678, '1, "FRAME_PRESET");
    reg_expect(GDB_REG_IRQ_ENABLE, 32'h1FF, '1, "IRQ_ENABLE");

    // Preset handshake with the ingress
    u_drv.write_check(GDB_REG_CTRL, 32'h2);
    reg_expect(GDB_REG_STATUS, 32'h40, 32'h40, "PRESET_PENDING");
    check(cfg.preset_valid && cfg.preset_frame == 32'h1234_5678, "cfg preset");
    @(negedge clk_i) preset_done = 1'b1;
    @(negedge clk_i) preset_done = 1'b0;
    reg_expect(GDB_REG_STATUS, 32'h0, 32'h40, "PRESET_PENDING cleared");
    reg_expect(GDB_REG_CTRL, 32'h0, 32'h2, "PRESET_ARM cleared");
    check(!cfg.preset_valid, "cfg preset cleared");

    // Ingress state
    acquired = 1'b1;
    frame    = 32'd777;
    reg_expect(GDB_REG_STATUS, 32'h20, 32'h20, "ACQUIRED");
    reg_expect(GDB_REG_FRAME_COUNT, 32'd777, '1, "FRAME_COUNT");
    acquired = 1'b0;

    // Ring index rules
    u_drv.write_check(GDB_REG_RING_PROD, 32'd1, 2'b10);
    u_drv.write_check(GDB_REG_RING_BASE, 32'h1000_001F);
    reg_expect(GDB_REG_RING_BASE, 32'h1000_0000, '1, "RING_BASE low bits");
  endtask

  task automatic test_chain();
    logic [15:0] detail;
    u_drv.write_check(GDB_REG_HOP_LATENCY, 32'd160);
    cmd_run(cmd_desc_chain(2, 3, RoleTail), GDB_ST_OK, detail, 0, "chain 2 of 3");
    reg_expect(GDB_REG_CHAIN, {7'b0, 9'd320, 6'b0, 2'd2, 4'd3, 1'b0, 3'd2}, '1, "CHAIN 2/3");
    check(
        cfg.position == 3'd2 && cfg.length == 4'd3 && cfg.role == RoleTail && cfg.offset == 9'd320,
        "cfg chain");
    cmd_run(cmd_desc_chain(1, 3, RoleMid), GDB_ST_OK, detail, 0, "chain 1 of 3");
    cmd_run(cmd_desc_chain(0, 7, RoleHead), GDB_ST_OK, detail, 0, "chain head");
    u_drv.write_check(GDB_REG_HOP_LATENCY, 32'd161);
    refuse(cmd_desc_chain(2, 3, RoleTail), GDB_ST_BAD_FIELD, "offset 322");
    refuse(cmd_desc_chain(1, 3, RoleTail), GDB_ST_BAD_FIELD, "role mismatch");
    refuse(cmd_desc_chain(0, 1, RoleHead), GDB_ST_BAD_FIELD, "single tile not tail");
    refuse(cmd_desc_chain(3, 3, RoleTail), GDB_ST_BAD_FIELD, "position past length");
    refuse(cmd_desc_chain(0, 8, RoleHead), GDB_ST_BAD_FIELD, "length 8");
    refuse(cmd_desc_chain(0, 0, RoleTail), GDB_ST_BAD_FIELD, "length 0");
    refuse(cmd_desc_chain(0, 2, 3), GDB_ST_BAD_FIELD, "role 3");
    begin
      gdb_desc_t d = cmd_desc_chain(0, 1, RoleTail);
      d[5] = 32'h1;
      refuse(d, GDB_ST_BAD_FIELD, "unused word");
      d = cmd_desc_chain(0, 1, RoleTail);
      d[0][8] = 1'b1;
      refuse(d, GDB_ST_BAD_FIELD, "reserved opcode bits");
    end
    u_drv.write_check(GDB_REG_HOP_LATENCY, 32'd0);
    cmd_run(cmd_desc_chain(0, 1, RoleTail), GDB_ST_OK, detail, 0, "chain single");
    reg_expect(GDB_REG_CHAIN, 32'h0000_0210, '1, "CHAIN single");
    irq_expect(9'b11, "chain done and error");
  endtask

  task automatic test_pfb();
    logic [31:0] table_q[$];
    logic [15:0] detail;
    int unsigned mark;
    fill_table(TableBase, UserCoefs, table_q);
    expect_pfb(1'b0, table_q);
    cmd_run(cmd_desc_pfb(1'b0, TableBase), GDB_ST_OK, detail, 0, "pfb user");
    check(exp_q.size() == 0, "pfb user writes");

    // Table address that is not 16-byte aligned
    refuse(cmd_desc_pfb(1'b0, TableBase + 32'h8), GDB_ST_BAD_FIELD, "pfb misaligned");

    // Bus error on the second table burst, from its sixth beat
    fill_table(TableBase + 32'h100, UserCoefs, table_q);
    expect_pfb(1'b0, table_q);
    mark = tbl_matched;
    u_mem.arm_read_error(3, 5);
    cmd_run(cmd_desc_pfb(1'b0, TableBase + 32'h100), GDB_ST_BUS_ERROR, detail, 0, "pfb bus error");
    expect_partial(mark, 4 * 21, "pfb bus error");
    u_mem.clear_errors();
    irq_expect(9'b11, "pfb bus error");
  endtask

  task automatic test_wload();
    logic [31:0] table_q[$];
    logic [15:0] detail;
    fill_table(WloadBase, 16 * NumElem, table_q);
    expect_wload(1'b1, 100, 16, table_q);
    cmd_run(cmd_desc_wload(1'b1, 100, 16, WloadBase), GDB_ST_OK, detail, 16, "wload 16");
    check(exp_q.size() == 0, "wload writes");

    // Weight injection on the next word: bit 3 and bit 38 of one word
    set_inject(32'h0013_2603);
    fill_table(WloadBase, 2 * NumElem, table_q);
    expect_wload(1'b1, 2302, 2, table_q);
    cmd_run(cmd_desc_wload(1'b1, 2302, 2, WloadBase), GDB_ST_OK, detail, 2, "wload injected");
    check(exp_q.size() == 0, "injected wload writes");
    reg_expect(GDB_REG_ECC_INJECT, 32'h0003_2603, '1, "weight kind self-clears");

    // A kind bit without a flip bit is taken by the next word all the same
    set_inject(32'h0010_0000);
    fill_table(WloadBase, NumElem, table_q);
    expect_wload(1'b1, 2303, 1, table_q);
    cmd_run(cmd_desc_wload(1'b1, 2303, 1, WloadBase), GDB_ST_OK, detail, 1, "wload, no flip");
    check(exp_q.size() == 0, "wload writes, no flip");
    reg_expect(GDB_REG_ECC_INJECT, 32'h0, '1, "weight kind clears without a flip");

    refuse(cmd_desc_wload(1'b1, 2300, 5, WloadBase), GDB_ST_BAD_FIELD, "wload past 2304");
    refuse(cmd_desc_wload(1'b1, 0, 0, WloadBase), GDB_ST_BAD_FIELD, "wload count 0");
    refuse(cmd_desc_wload(1'b1, 0, 4, WloadBase + 32'h4), GDB_ST_BAD_FIELD, "wload misaligned");
    refuse(cmd_desc_wload(1'b1, 0, 2305, WloadBase), GDB_ST_BAD_FIELD, "wload count 2305");
  endtask

  // Full bank at 200 cycles of read latency, without backpressure
  task automatic test_wload_time();
    logic [31:0] table_q[$];
    int unsigned index;
    logic [7:0] status;
    logic [15:0] detail;
    longint unsigned start, finish;
    u_mem.set_backpressure(100);
    u_mem.rd_latency = 200;
    fill_table(WloadBase, NumSlots * NumElem, table_q);
    expect_wload(1'b1, 0, NumSlots, table_q);
    index = cmd_place(cmd_desc_wload(1'b1, 0, NumSlots, WloadBase));
    cmd_kick();
    start = cycle;
    fork
      begin
        // The status write-back marks the end of the command
        do @(posedge clk_i); while (!(m_axi_awvalid && m_axi_awready));
        finish = cycle;
      end
    join
    cmd_wait(index, status, detail);
    check(status == GDB_ST_OK && detail == 16'(NumSlots), "full-bank wload status");
    check(exp_q.size() == 0, "full-bank wload writes");
    $display(
        "[tb_cmd] full-bank wload: %0d slots in %0d cycles at %0d cycles read latency (limit %0d, max %0d reads outstanding)",
        NumSlots, finish - start, u_mem.rd_latency, FrameCycles, u_mem.max_reads_seen);
    check(finish - start <= FrameCycles, "full-bank wload within one frame");
    u_mem.set_backpressure(70);
  endtask

  task automatic test_map();
    logic [31:0] data;
    run_map(1'b0, 10, 5, 100, 16'h1234, 1'b1, "map claim");
    run_map(1'b0, 12, 6, 100, 16'h1111, 1'b1, "map owned by another");
    run_map(1'b0, 10, 5, 100, 16'h2222, 1'b1, "map same slot same bin");
    run_map(1'b0, 10, 5, 200, 16'h3333, 1'b1, "map move to free bin");
    run_map(1'b0, 12, 6, 100, 16'h1111, 1'b1, "map released bin");
    run_map(1'b0, 10, 5, 200, 16'h3333, 1'b0, "map release");
    run_map(1'b0, 10, 5, 200, 16'h3333, 1'b0, "map release of a free slot");
    run_map(1'b0, 11, 7, 100, 16'h4444, 1'b1, "map odd slot on owned bin");
    run_map(1'b1, 11, 7, 100, 16'h4444, 1'b1, "map other bank");
    run_map(1'b0, 2050, 9, 100, 16'h5555, 1'b1, "monitor slot");
    run_map(1'b0, 2303, 9, 2047, 16'hFFFF, 1'b1, "last monitor slot");
    run_map(1'b0, 2047, 1, 2047, 16'h0001, 1'b1, "last traffic slot");
    refuse(cmd_desc_map(1'b0, 2304, 0, 0, 0, 1'b1), GDB_ST_BAD_FIELD, "map slot 2304");
    begin
      gdb_desc_t d = cmd_desc_map(1'b0, 1, 0, 0, 0, 1'b1);
      d[6] = 32'h3;
      refuse(d, GDB_ST_BAD_FIELD, "map valid word bits");
      d = cmd_desc_map(1'b0, 1, 0, 0, 0, 1'b1);
      d[4] = 32'h800;
      refuse(d, GDB_ST_BAD_FIELD, "map bin 2048");
    end

    // Shadow with a double error
    set_inject(32'h0043_0100);
    run_map(1'b0, 20, 1, 300, 16'h0, 1'b1, "map with shadow double flip");
    reg_expect(GDB_REG_ECC_INJECT, 32'h0003_0100, '1, "shadow kind self-clears");
    run_map(1'b0, 20, 1, 301, 16'h0, 1'b1, "map on double-error shadow");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd43, 32'(sh_ded_m), '1, "shadow uncorrectable");

    // Shadow with a single error
    set_inject(32'h0041_0005);
    run_map(1'b0, 30, 1, 400, 16'h0, 1'b1, "map with shadow single flip");
    run_map(1'b0, 30, 1, 401, 16'h0, 1'b1, "map on single-error shadow");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd42, 32'(sh_sec_m), '1, "shadow corrected");
    check(sh_sec_m == 1 && sh_ded_m == 1, "shadow counts seen");

    // Map word injection
    set_inject(32'h0023_2A00);
    run_map(1'b0, 31, 2, 500, 16'h7, 1'b1, "map word injected");
    reg_expect(GDB_REG_BANK_VALID, 32'h3, '1, "BANK_VALID after maps");
    u_drv.peek(GDB_REG_ECC_INJECT, data);
    check(data[21] == 1'b0 && data[17:16] == 2'b11, "map kind self-clears");

    // A monitor slot has no shadow word, so the shadow kind stays armed
    set_inject(32'h0040_0000);
    run_map(1'b0, 2051, 9, 101, 16'h5555, 1'b1, "monitor map with the shadow kind");
    reg_expect(GDB_REG_ECC_INJECT, 32'h0040_0000, '1, "shadow kind kept by a monitor map");

    // Map and shadow kinds without a flip bit
    set_inject(32'h0060_0000);
    run_map(1'b0, 32, 2, 501, 16'h7, 1'b1, "map with both kinds, no flip");
    reg_expect(GDB_REG_ECC_INJECT, 32'h0, '1, "map and shadow kinds clear without a flip");
    set_inject(32'h0);
  endtask

  task automatic test_commit();
    logic [15:0] detail;
    logic [31:0] data;
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h1FF);
    cmd_run(cmd_desc_commit(1'b1, 32'd4242), GDB_ST_OK, detail, 0, "commit bank 1");
    active_m = 1'b1;
    check(cfg.active_bank == 1'b1, "cfg active bank");
    reg_expect(GDB_REG_STATUS, 32'h10, 32'h18, "ACTIVE_BANK");
    reg_expect(GDB_REG_COMMIT_STATUS, 32'h1, '1, "COMMIT_STATUS");
    reg_expect(GDB_REG_COMMIT_FRAME, 32'd4242, '1, "COMMIT_FRAME");
    u_drv.peek(GDB_REG_IRQ_STATUS, data);
    check(data[2:0] == 3'b101, "COMMIT_DONE and CMD_DONE");
    check(irq == 1'b1, "irq_o with enables");
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h1FF);
    check(irq == 1'b0, "irq_o cleared");
    refuse(cmd_desc_commit(1'b1, 32'd1), GDB_ST_BANK_ACTIVE, "commit active bank");
    reg_expect(GDB_REG_COMMIT_STATUS, 32'h1, '1, "COMMIT_STATUS kept by a refusal");
    begin
      gdb_desc_t d = cmd_desc_commit(1'b0, 32'd1);
      d[1] = 32'h2;
      refuse(d, GDB_ST_BAD_FIELD, "commit bank word bits");
    end
  endtask

  // Bus error in the middle of a wload with a commit queued behind it
  task automatic test_bus_error_wload();
    logic [31:0] table_q[$];
    logic [ 7:0] status;
    logic [15:0] detail;
    int unsigned i_load, i_commit, mark;
    fill_table(WloadBase, 64 * NumElem, table_q);
    expect_wload(1'b0, 100, 64, table_q);
    mark = tbl_matched;
    // Beat 82 (slot 20, third beat) fails
    u_mem.set_error_range(WloadBase + 32'd1312, WloadBase + 32'd1328, 1'b1, 1'b0, 2'b11);
    i_load   = cmd_place(cmd_desc_wload(1'b0, 100, 64, WloadBase));
    i_commit = cmd_place(cmd_desc_commit(1'b0, 32'd5));
    cmd_kick();
    cmd_wait(i_load, status, detail);
    check(status == GDB_ST_BUS_ERROR && detail == 16'd20, $sformatf(
          "wload bus error: status %h detail %0d", status, detail));
    cmd_wait(i_commit, status, detail);
    refused_m++;
    check(status == GDB_ST_BANK_INVALID, $sformatf("commit after failed load: %h", status));
    expect_partial(mark, 20 * NumElem, "wload bus error");
    u_mem.clear_errors();
    reg_expect(GDB_REG_BANK_VALID, 32'h2, '1, "bank 0 invalid");

    // A load that misses part of the failed range leaves the bank invalid
    fill_table(WloadBase, 30 * NumElem, table_q);
    expect_wload(1'b0, 100, 30, table_q);
    cmd_run(cmd_desc_wload(1'b0, 100, 30, WloadBase), GDB_ST_OK, detail, 30, "partial cover");
    reg_expect(GDB_REG_BANK_VALID, 32'h2, '1, "bank 0 still invalid");
    fill_table(WloadBase, 80 * NumElem, table_q);
    expect_wload(1'b0, 90, 80, table_q);
    cmd_run(cmd_desc_wload(1'b0, 90, 80, WloadBase), GDB_ST_OK, detail, 80, "full cover");
    reg_expect(GDB_REG_BANK_VALID, 32'h3, '1, "bank 0 valid again");
    check(exp_q.size() == 0, "cover loads written");
    cmd_run(cmd_desc_commit(1'b0, 32'd6), GDB_ST_OK, detail, 0, "commit bank 0");
    active_m = 1'b0;
  endtask

  // Failed wloads to an invalid bank widen its failed range
  task automatic wload_fail(input int unsigned first, input int unsigned count,
                            input int unsigned bad_slot, input string what);
    logic [31:0] table_q[$];
    logic [15:0] detail;
    logic [31:0] bad_addr;
    int unsigned mark;
    fill_table(WloadBase, count * NumElem, table_q);
    expect_wload(1'b1, first, count, table_q);
    mark = tbl_matched;
    bad_addr = WloadBase + 32'(bad_slot - first) * 32'd64 + 32'd16;
    u_mem.set_error_range(bad_addr, bad_addr + 32'd16, 1'b1, 1'b0, 2'b10);
    cmd_run(cmd_desc_wload(1'b1, first, count, WloadBase), GDB_ST_BUS_ERROR, detail,
            bad_slot - first, what);
    expect_partial(mark, (bad_slot - first) * NumElem, what);
    u_mem.clear_errors();
    reg_expect(GDB_REG_BANK_VALID, 32'h1, '1, {what, ": bank 1 invalid"});
  endtask

  task automatic wload_cover(input int unsigned first, input int unsigned count,
                             input logic [31:0] valid, input string what);
    logic [31:0] table_q[$];
    logic [15:0] detail;
    fill_table(WloadBase, count * NumElem, table_q);
    expect_wload(1'b1, first, count, table_q);
    cmd_run(cmd_desc_wload(1'b1, first, count, WloadBase), GDB_ST_OK, detail, count, what);
    check(exp_q.size() == 0, {what, ": table writes"});
    reg_expect(GDB_REG_BANK_VALID, valid, '1, what);
  endtask

  task automatic test_bus_error_widen();
    wload_fail(200, 64, 220, "first failure, slots 200 to 263");
    wload_fail(150, 60, 151, "second failure below, slots 150 to 209");
    wload_fail(250, 50, 290, "third failure above, slots 250 to 299");
    wload_cover(150, 149, 32'h1, "cover to slot 298");
    wload_cover(160, 140, 32'h1, "cover from slot 160");
    wload_cover(150, 150, 32'h3, "cover slots 150 to 299");
  endtask

  // One SLVERR beat inside a table burst, the beats after it OKAY
  task automatic test_bus_error_beat();
    localparam logic [31:0] PfbAddr = TableBase + 32'h4000;
    localparam logic [31:0] LoadAddr = WloadBase + 32'h2000;
    localparam int unsigned PfbBad = 37;
    localparam int unsigned LoadFirst = 200;
    localparam int unsigned LoadCount = 12;
    localparam int unsigned LoadBad = 5;
    logic [31:0] table_q[$];
    logic [ 7:0] status;
    logic [15:0] detail;
    int unsigned i_load, i_next, mark;

    // pfb load: beat 37 is the sixth beat of the third burst
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h1FF);
    fill_table(PfbAddr, UserCoefs, table_q);
    table_q = table_q[0:4*PfbBad-1];
    expect_pfb(1'b0, table_q);
    mark = tbl_matched;
    u_mem.set_error_range(PfbAddr + 32'(16 * PfbBad), PfbAddr + 32'(16 * PfbBad + 16), 1'b1, 1'b0,
                          2'b10);
    watch_start(TblPfbA, 1'b0, 4 * PfbBad, UserCoefs);
    i_load = cmd_place(cmd_desc_pfb(1'b0, PfbAddr));
    i_next = cmd_place(cmd_desc_chain(0, 1, RoleTail));
    cmd_kick();
    cmd_wait(i_load, status, detail);
    check(status == GDB_ST_BUS_ERROR && detail == 16'd0, $sformatf(
          "pfb error beat: status %h detail %0d", status, detail));
    cmd_wait(i_next, status, detail);
    check(status == GDB_ST_OK, $sformatf("chain after the pfb error beat: %h", status));
    watch_on = 1'b0;
    check(watch_hits == 0, $sformatf(
          "pfb error beat: %0d coefficients at or past beat %0d", watch_hits, PfbBad));
    expect_partial(mark, 4 * PfbBad, "pfb error beat");
    u_mem.clear_errors();
    irq_expect(9'b11, "pfb error beat");

    // wload: beat 22 is the third beat of slot 5, so two beats of that slot are buffered
    fill_table(LoadAddr, LoadCount * NumElem, table_q);
    expect_wload(1'b1, LoadFirst, LoadBad, table_q);
    fill_table(WloadBase, 3 * NumElem, table_q);
    expect_wload(1'b1, 300, 3, table_q);
    mark = tbl_matched;
    u_mem.set_error_range(LoadAddr + 32'(64 * LoadBad + 32), LoadAddr + 32'(64 * LoadBad + 48),
                          1'b1, 1'b0, 2'b10);
    watch_start(TblWgt, 1'b1, LoadFirst + LoadBad, LoadFirst + LoadCount);
    i_load = cmd_place(cmd_desc_wload(1'b1, LoadFirst, LoadCount, LoadAddr));
    i_next = cmd_place(cmd_desc_wload(1'b1, 300, 3, WloadBase));
    cmd_kick();
    cmd_wait(i_load, status, detail);
    check(status == GDB_ST_BUS_ERROR && detail == 16'(LoadBad), $sformatf(
          "wload error beat: status %h detail %0d", status, detail));
    cmd_wait(i_next, status, detail);
    check(status == GDB_ST_OK && detail == 16'd3, $sformatf(
          "wload after the error beat: status %h detail %0d", status, detail));
    watch_on = 1'b0;
    check(watch_hits == 0, $sformatf(
          "wload error beat: %0d writes to slots %0d to %0d",
          watch_hits,
          LoadFirst + LoadBad,
          LoadFirst + LoadCount - 1
          ));
    expect_partial(mark, (LoadBad + 3) * NumElem, "wload error beat");
    u_mem.clear_errors();
    irq_expect(9'b11, "wload error beat");
    reg_expect(GDB_REG_BANK_VALID, 32'h1, '1, "bank 1 invalid after the error beat");

    // A load over the failed range makes the bank valid again
    fill_table(LoadAddr, LoadCount * NumElem, table_q);
    expect_wload(1'b1, LoadFirst, LoadCount, table_q);
    cmd_run(cmd_desc_wload(1'b1, LoadFirst, LoadCount, LoadAddr), GDB_ST_OK, detail, LoadCount,
            "reload after the error beat");
    check(exp_q.size() == 0, "reload after the error beat written");
    reg_expect(GDB_REG_BANK_VALID, 32'h3, '1, "bank 1 valid again");
  endtask

  task automatic test_ring_errors();
    logic [7:0] status;
    logic [15:0] detail;
    int unsigned index;
    logic [31:0] addr;

    // Descriptor fetch error: RING_ERROR written back, ring moves on
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h1FF);
    index = cmd_place(cmd_desc_chain(0, 1, RoleTail));
    addr  = cmd_slot_addr(index);
    u_mem.set_error_range(addr, addr + 32'd16, 1'b1, 1'b0, 2'b10);
    cmd_kick();
    cmd_wait(index, status, detail);
    check(status == GDB_ST_RING_ERROR, $sformatf("fetch error status %h", status));
    reg_expect(GDB_REG_RING_ERR_ADDR, addr, '1, "RING_ERR_ADDR fetch");
    irq_expect(9'h043, "fetch error irq");
    u_mem.clear_errors();
    cmd_run(cmd_desc_chain(0, 1, RoleTail), GDB_ST_OK, detail, 0, "after fetch error");

    // Write-back error: status stays pending, the ring still advances
    index = cmd_place(cmd_desc_chain(0, 1, RoleTail));
    addr  = cmd_slot_addr(index);
    u_mem.set_error_range(addr + 32'd16, addr + 32'd32, 1'b0, 1'b1, 2'b11);
    cmd_kick();
    cmd_wait(index, status, detail);
    check(status == GDB_ST_PENDING, $sformatf("write-back error status %h", status));
    reg_expect(GDB_REG_RING_ERR_ADDR, addr, '1, "RING_ERR_ADDR write-back");
    irq_expect(9'h040, "write-back error irq");
    u_mem.clear_errors();
    cmd_run(cmd_desc_chain(0, 1, RoleTail), GDB_ST_OK, detail, 0, "after write-back error");
  endtask

  task automatic test_enable();
    logic [31:0] table_q[$];
    logic [7:0] status;
    logic [15:0] detail;
    int unsigned index;
    bit seen_blocked;

    // ENABLE during a feeder pfb load: ENABLED waits for the load to end
    fill_table(TableBase, FeedCoefs, table_q);
    expect_pfb(1'b1, table_q);
    cmd_post(cmd_desc_pfb(1'b1, TableBase), index);
    repeat (300) @(negedge clk_i);
    u_drv.write_check(GDB_REG_CTRL, 32'h1);
    u_drv.write_check(GDB_REG_RING_BASE, RingBase, 2'b10);
    u_drv.write_check(GDB_REG_RING_SIZE, 32'd8, 2'b10);
    // ENABLED must stay low until the last table write of the load
    seen_blocked = 1'b0;
    while (exp_q.size() != 0) begin
      seen_blocked = 1'b1;
      check(!cfg.enable, "ENABLED held while the pfb load runs");
      @(negedge clk_i);
    end
    check(seen_blocked, "pfb load still running when ENABLE was set");
    cmd_wait(index, status, detail);
    check(status == GDB_ST_OK, "feeder pfb load");
    check(exp_q.size() == 0, "feeder pfb writes");
    reg_expect(GDB_REG_STATUS, 32'h1, 32'h1, "ENABLED after the load");
    check(cfg.enable, "cfg enable");

    // Enabled rules
    refuse(cmd_desc_chain(0, 1, RoleTail), GDB_ST_ENABLED, "chain while enabled");
    refuse(cmd_desc_pfb(1'b0, TableBase), GDB_ST_ENABLED, "pfb while enabled");
    refuse(cmd_desc_wload(active_m, 0, 1, WloadBase), GDB_ST_BANK_BUSY, "wload active bank");
    refuse(cmd_desc_map(active_m, 5, 0, 0, 0, 1'b1), GDB_ST_BANK_BUSY, "map active bank");
    fill_table(WloadBase, 4 * NumElem, table_q);
    expect_wload(!active_m, 8, 4, table_q);
    cmd_run(cmd_desc_wload(!active_m, 8, 4, WloadBase), GDB_ST_OK, detail, 4, "wload standby");
    run_map(!active_m, 40, 3, 600, 16'h9, 1'b1, "map standby while enabled");
    reg_expect(GDB_REG_STATUS, 32'h1, 32'h1, "still ENABLED");

    // Clearing ENABLE drops ENABLED at once
    u_drv.write_check(GDB_REG_CTRL, 32'h0);
    check(!cfg.enable, "ENABLED cleared with ENABLE");
    reg_expect(GDB_REG_STATUS, 32'h0, 32'h1, "ENABLED clear");
  endtask

  task automatic test_misc_commands();
    begin
      gdb_desc_t d = cmd_desc_stats(32'h4000_0000, 1'b1);
      d[2] = 32'h2;
      refuse(d, GDB_ST_BAD_FIELD, "stats field");
      d = '0;
      refuse(d, GDB_ST_BAD_OPCODE, "opcode 0");
      d[0] = 32'h09;
      refuse(d, GDB_ST_BAD_OPCODE, "opcode 9");
      d[0] = 32'hFF;
      refuse(d, GDB_ST_BAD_OPCODE, "opcode FF");
    end
  endtask

  // Ring wrap with a small ring and many commands in flight
  task automatic test_wrap();
    logic [7:0] status;
    logic [15:0] detail;
    int unsigned index[$];
    for (int round = 0; round < 3; round++) begin
      index.delete();
      for (int n = 0; n < 6; n++) begin
        index.push_back(cmd_place(cmd_desc_chain(0, 1, RoleTail)));
      end
      cmd_kick();
      foreach (index[n]) begin
        cmd_wait(index[n], status, detail);
        check(status == GDB_ST_OK, $sformatf("wrap round %0d command %0d", round, n));
      end
    end

    // A write of RING_SIZE while idle resets both indices, seen from a nonzero index
    if (cmd_ring_prod == 0) begin
      cmd_run(cmd_desc_chain(0, 1, RoleTail), GDB_ST_OK, detail, 0, "index off zero");
    end
    reg_expect(GDB_REG_RING_CONS, 32'(cmd_ring_prod), '1, "RING_CONS caught up");
    check(cmd_ring_prod != 0, "ring indices away from zero");
    u_drv.write_check(GDB_REG_RING_SIZE, 32'd8);
    reg_expect(GDB_REG_RING_PROD, 32'h0, '1, "RING_PROD reset by RING_SIZE");
    reg_expect(GDB_REG_RING_CONS, 32'h0, '1, "RING_CONS reset by RING_SIZE");
    cmd_ring_prod = 0;
    cmd_run(cmd_desc_chain(0, 1, RoleTail), GDB_ST_OK, detail, 0, "after ring reset");
  endtask

  task automatic test_counters();
    logic [31:0] data;
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd38, 32'(refused_m), '1, "refused commands");
    @(negedge clk_i);
    ing_evt = '{clip: 16'h8001, gain_sat: 3'd4, misalign: 1'b1, overflow: 1'b1};
    pfba_evt = '{sat: 4'd8};
    ffta_evt = '{sat: 7'd100};
    fdly_evt = '{sat: 4'd9};
    bfm_evt = '{sat: 3'd3, wgt_sec: 6'd32, wgt_ded: 6'd1, map_sec: 2'd2, map_ded: 2'd1};
    csc_evt = '{
        sat: 3'd4,
        tag_err: 1'b1,
        bank_err: 1'b0,
        beat_err: 1'b0,
        skew_ovf: 1'b0,
        local_alone: 1'b1,
        step_drop: 1'b1,
        degraded_step: 1'b1,
        cal_err: 1'b1
    };
    sw_evt = '{sat: 3'd2};
    ffts_evt = '{sat: 7'd127};
    pfbs_evt = '{sat: 2'd2, drop: 1'b1};
    ded_log = '{valid: 1'b1, is_map: 1'b0, bank: 1'b1, slot: 12'd77, elem: 4'd9};
    @(negedge clk_i);
    ded_log = '{valid: 1'b1, is_map: 1'b1, bank: 1'b0, slot: 12'd99, elem: 4'd0};
    @(negedge clk_i);
    ded_log  = '{valid: 1'b1, is_map: 1'b0, bank: 1'b0, slot: 12'd1, elem: 4'd1};
    ing_evt  = '0;
    pfba_evt = '0;
    ffta_evt = '0;
    fdly_evt = '0;
    bfm_evt  = '0;
    csc_evt  = '0;
    sw_evt   = '0;
    ffts_evt = '0;
    pfbs_evt = '0;
    @(negedge clk_i);
    ded_log = '0;
    reg_expect(GDB_REG_COUNTER + 12'd0, 32'd2, '1, "clip 0");
    reg_expect(GDB_REG_COUNTER + 12'd60, 32'd2, '1, "clip 15");
    reg_expect(GDB_REG_COUNTER + 12'd4, 32'd0, '1, "clip 1");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd16, 32'd8, '1, "gain sat");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd17, 32'd2, '1, "misalign");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd19, 32'd16, '1, "pfb_a sat");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd20, 32'd200, '1, "fft_a sat");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd22, 32'd64, '1, "wgt sec");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd25, 32'd2, '1, "map ded");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd26, 32'd8, '1, "csc sat");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd27, 32'd2, '1, "tag err");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd28, 32'd0, '1, "bank err");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd33, 32'd2, '1, "degraded");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd35, 32'd254, '1, "fft_s sat");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd36, 32'd4, '1, "pfb_s sat");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd37, 32'd2, '1, "feed drop");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd46, 32'd18, '1, "fine delay sat");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd47, 32'd2, '1, "csc cal err");
    reg_expect(GDB_REG_WGT_ERR_LOG, 32'h8001_904D, '1, "WGT_ERR_LOG first error");
    reg_expect(GDB_REG_MAP_ERR_LOG, 32'h8000_0063, '1, "MAP_ERR_LOG");
    u_drv.peek(GDB_REG_IRQ_STATUS, data);
    check(data[8:4] == 5'b11011, $sformatf("event interrupts %h", data));
    u_drv.write_check(GDB_REG_WGT_ERR_LOG, 32'h0);
    reg_expect(GDB_REG_WGT_ERR_LOG, 32'h0, '1, "WGT_ERR_LOG cleared");
    u_drv.write_check(GDB_REG_MAP_ERR_LOG, 32'h0);
    reg_expect(GDB_REG_MAP_ERR_LOG, 32'h0, '1, "MAP_ERR_LOG cleared");
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h1FF);
    u_drv.write_check(GDB_REG_CTRL, 32'h4);
    reg_expect(GDB_REG_CTRL, 32'h0, 32'h4, "CNT_CLEAR reads 0");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd20, 32'd0, '1, "cleared");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd38, 32'd0, '1, "refused cleared");
  endtask

  // ---------------------------------------------------------------------------
  // Commit scheduler: the testbench plays the beamformer
  // ---------------------------------------------------------------------------
  int unsigned late_m = 0, cancelled_m = 0, missed_m = 0;

  task automatic bfm_step(input logic [31:0] frame, input int unsigned step,
                          input bit swapped = 1'b0, input bit cancelled = 1'b0,
                          input bit missed = 1'b0);
    @(negedge clk_i);
    bfm_pos   = '{valid: 1'b1, frame: frame, step: StepW'(step)};
    sched_evt = '{step_start: 1'b1, swapped: swapped, cancelled: cancelled, missed: missed};
    @(negedge clk_i);
    sched_evt = '0;
  endtask

  // A commit whose execution cycle meets a step start (lead 0) or precedes it
  // by one cycle (lead 1)
  task automatic commit_at_step(input bit bank, input logic [31:0] frame,
                                input logic [31:0] step_frame, input int unsigned step,
                                input int unsigned lead, input logic [7:0] exp_status,
                                input string what);
    int unsigned index;
    logic [7:0] status;
    logic [15:0] detail;
    cmd_post(cmd_desc_commit(bank, frame), index);
    do @(negedge clk_i); while (!u_dut.u_exec.desc_valid_i);
    @(negedge clk_i);
    check(int'(u_dut.u_exec.state_q) == 1, {what, ": execution cycle found"});
    check(!sched.armed, {what, ": not armed in its execution cycle"});
    repeat (lead) @(negedge clk_i);
    bfm_pos   = '{valid: 1'b1, frame: step_frame, step: StepW'(step)};
    sched_evt = '{step_start: 1'b1, swapped: 1'b0, cancelled: 1'b0, missed: 1'b0};
    @(negedge clk_i);
    sched_evt = '0;
    cmd_wait(index, status, detail);
    check(status == exp_status, $sformatf("%s: status %h, expected %h", what, status, exp_status));
    if (exp_status == GDB_ST_LATE) begin
      refused_m++;
      late_m++;
    end
  endtask

  task automatic commit_now(input bit bank, input logic [31:0] frame, input string what);
    logic [15:0] detail;
    cmd_run(cmd_desc_commit(bank, frame), GDB_ST_OK, detail, 0, what);
    reg_expect(GDB_REG_COMMIT_STATUS, {21'b0, 1'b0, bank, 1'b1, 8'h00}, '1, {what, ": armed"});
    reg_expect(GDB_REG_COMMIT_FRAME, frame, '1, {what, ": COMMIT_FRAME"});
    check(sched.armed && sched.bank == bank && sched.frame == frame, {what, ": armed commit"});
  endtask

  task automatic set_enable(input bit enable);
    u_drv.write_check(GDB_REG_CTRL, 32'(enable));
    if (!enable) bfm_pos.valid = 1'b0;
    repeat (4) @(negedge clk_i);
    check(cfg.enable == enable, "ENABLED follows ENABLE");
  endtask

  task automatic sched_counts(input string what);
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd39, 32'(late_m), '1, {what, ": late commits"});
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd40, 32'(cancelled_m), '1, {what, ": cancelled"});
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd41, 32'(missed_m), '1, {what, ": missed"});
  endtask

  task automatic test_commit_sched();
    logic [31:0] table_q[$];
    logic [31:0] data;
    logic [15:0] detail;
    bit b;

    // Head of two, enabled
    cmd_run(cmd_desc_chain(0, 2, RoleHead), GDB_ST_OK, detail, 0, "chain head of two");
    set_enable(1'b1);
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h7FF);
    b = !active_m;

    // Head: late once step 252 of F - 1 has started, also in the execution cycle
    bfm_step(32'd99, 251);
    commit_at_step(b, 32'd100, 32'd99, 252, 0, GDB_ST_LATE, "head at the limit");
    reg_expect(GDB_REG_COMMIT_STATUS, 32'h1, '1, "LATE changes nothing");
    check(!sched.armed, "LATE arms nothing");
    sched_counts("late at the limit");
    bfm_step(32'd199, 251);
    commit_at_step(b, 32'd200, 32'd199, 252, 1, GDB_ST_OK, "head a cycle before the limit");
    reg_expect(GDB_REG_COMMIT_STATUS, {21'b0, 1'b0, b, 1'b1, 8'h00}, '1, "armed");
    reg_expect(GDB_REG_COMMIT_FRAME, 32'd200, '1, "COMMIT_FRAME armed");
    reg_expect(GDB_REG_STATUS, {27'b0, !b, 1'b1, 3'b0}, 32'h18, "COMMIT_PENDING");
    check(sched.armed && sched.bank == b && sched.frame == 32'd200, "armed commit");

    // The sealed bank, the active bank and a second commit are refused
    refuse(cmd_desc_wload(b, 0, 1, WloadBase), GDB_ST_BANK_BUSY, "wload to the sealed bank");
    refuse(cmd_desc_map(b, 5, 0, 0, 0, 1'b1), GDB_ST_BANK_BUSY, "map to the sealed bank");
    refuse(cmd_desc_wload(!b, 0, 1, WloadBase), GDB_ST_BANK_BUSY, "wload to the active bank");
    refuse(cmd_desc_commit(b, 32'd300), GDB_ST_COMMIT_BUSY, "commit while armed");

    // Swap at step 0 of F, completion when step 2 starts
    for (int s = 253; s < 256; s++) bfm_step(32'd199, s);
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h7FF);
    bfm_step(32'd200, 0, 1'b1);
    active_m = b;
    check(cfg.active_bank == b && !sched.armed, "swap makes the bank active");
    reg_expect(GDB_REG_STATUS, {27'b0, b, 1'b1, 3'b0}, 32'h18, "ACTIVE_BANK at the swap");
    reg_expect(GDB_REG_COMMIT_STATUS, {21'b0, 1'b1, b, 1'b1, 8'h00}, '1, "applied");
    refuse(cmd_desc_wload(!b, 0, 1, WloadBase), GDB_ST_BANK_BUSY, "old bank before done");
    refuse(cmd_desc_map(b, 5, 0, 0, 0, 1'b1), GDB_ST_BANK_BUSY, "new bank after the swap");
    refuse(cmd_desc_commit(!b, 32'd300), GDB_ST_COMMIT_BUSY, "commit before done");
    bfm_step(32'd200, 1);
    u_drv.peek(GDB_REG_IRQ_STATUS, data);
    check(!data[2], "no COMMIT_DONE one step after the swap");
    reg_expect(GDB_REG_COMMIT_STATUS, 32'h100, 32'h100, "pending one step after the swap");
    bfm_step(32'd200, 2);
    reg_expect(GDB_REG_COMMIT_STATUS, 32'h1, '1, "done two steps after the swap");
    reg_expect(GDB_REG_STATUS, {27'b0, b, 1'b0, 3'b0}, 32'h18, "not pending after done");
    irq_expect(9'h004, "COMMIT_DONE");
    fill_table(WloadBase, 2 * NumElem, table_q);
    expect_wload(!b, 0, 2, table_q);
    cmd_run(cmd_desc_wload(!b, 0, 2, WloadBase), GDB_ST_OK, detail, 2, "old bank after done");
    check(exp_q.size() == 0, "old bank written");
    sched_counts("after the swap");

    // Cancel on disable, the bank unsealed
    b = !active_m;
    commit_now(b, 32'd400, "commit before disable");
    set_enable(1'b0);
    cancelled_m++;
    reg_expect(GDB_REG_COMMIT_STATUS, 32'h0F, '1, "cancelled on disable");
    reg_expect(GDB_REG_COMMIT_FRAME, 32'd400, '1, "COMMIT_FRAME after cancel");
    irq_expect(9'h008, "COMMIT_CANCEL on disable");
    sched_counts("cancel on disable");

    // Cancel on preset
    set_enable(1'b1);
    commit_now(b, 32'd500, "commit before preset");
    @(negedge clk_i);
    preset_done = 1'b1;
    @(negedge clk_i);
    preset_done = 1'b0;
    cancelled_m++;
    reg_expect(GDB_REG_COMMIT_STATUS, 32'h0F, '1, "cancelled on preset");
    irq_expect(9'h008, "COMMIT_CANCEL on preset");
    check(!sched.armed, "disarmed on preset");

    // Cancel at a decision point past F, then a missed announcement
    bfm_step(32'd600, 10);
    commit_now(b, 32'd601, "commit for 601");
    bfm_step(32'd602, 0, 1'b0, 1'b1);
    cancelled_m++;
    reg_expect(GDB_REG_COMMIT_STATUS, 32'h0F, '1, "cancelled past its frame");
    irq_expect(9'h008, "COMMIT_CANCEL past its frame");
    bfm_step(32'd603, 0, 1'b0, 1'b0, 1'b1);
    missed_m++;
    sched_counts("cancel on preset and past frame");

    // The next commit works
    fill_table(WloadBase, 2 * NumElem, table_q);
    expect_wload(b, 4, 2, table_q);
    cmd_run(cmd_desc_wload(b, 4, 2, WloadBase), GDB_ST_OK, detail, 2, "unsealed after cancel");
    check(exp_q.size() == 0, "unsealed bank written");
    commit_now(b, 32'd700, "commit after cancels");
    bfm_step(32'd700, 0, 1'b1);
    active_m = b;
    bfm_step(32'd700, 1);
    bfm_step(32'd700, 2);
    reg_expect(GDB_REG_COMMIT_STATUS, 32'h1, '1, "next commit done");
    check(cfg.active_bank == b, "next commit active");
    irq_expect(9'h004, "COMMIT_DONE of the next commit");

    // Other tile: late once step 0 of F has started
    set_enable(1'b0);
    cmd_run(cmd_desc_chain(1, 2, RoleTail), GDB_ST_OK, detail, 0, "chain tail of two");
    set_enable(1'b1);
    b = !active_m;
    commit_now(b, 32'd42, "no step started, never late");
    set_enable(1'b0);
    cancelled_m++;
    set_enable(1'b1);
    // Frames compare as 32-bit serial numbers
    bfm_step(32'h7FFF_FFF0, 5);
    commit_at_step(b, 32'h0000_0010, 32'h7FFF_FFF0, 6, 1, GDB_ST_LATE, "serial frame past");
    bfm_step(32'hFFFF_FFFF, 200);
    commit_at_step(b, 32'h0000_0001, 32'hFFFF_FFFF, 201, 1, GDB_ST_OK, "across the 32-bit wrap");
    check(sched.armed && sched.frame == 32'h0000_0001, "armed across the wrap");
    bfm_step(32'h0000_0002, 0, 1'b0, 1'b1);
    cancelled_m++;
    reg_expect(GDB_REG_COMMIT_STATUS, 32'h0F, '1, "cancelled after the wrap");
    bfm_step(32'd799, 255);
    commit_at_step(b, 32'd800, 32'd800, 0, 0, GDB_ST_LATE, "tile at the limit");
    bfm_step(32'd899, 255);
    commit_at_step(b, 32'd900, 32'd900, 0, 1, GDB_ST_OK, "tile a cycle before the limit");
    check(sched.armed && sched.frame == 32'd900, "tile armed");

    // Disable after the swap completes the commit
    bfm_step(32'd900, 0, 1'b1);
    active_m = b;
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h7FF);
    set_enable(1'b0);
    reg_expect(GDB_REG_COMMIT_STATUS, 32'h1, '1, "disable after the swap completes");
    irq_expect(9'h004, "COMMIT_DONE on disable after the swap");
    sched_counts("other tile");
    u_drv.peek(GDB_REG_IRQ_STATUS, data);
    check(!data[3], "no COMMIT_CANCEL after a swap");
    cmd_run(cmd_desc_chain(0, 1, RoleTail), GDB_ST_OK, detail, 0, "chain single again");
  endtask

  // Reset in the middle of a full-bank load, then a clean restart
  task automatic test_reset_mid_command();
    logic [31:0] table_q[$];
    logic [15:0] detail;
    int unsigned index;
    fill_table(WloadBase, NumSlots * NumElem, table_q);
    expect_wload(1'b1, 0, NumSlots, table_q);
    cmd_post(cmd_desc_wload(1'b1, 0, NumSlots, WloadBase), index);
    repeat (3000) @(negedge clk_i);
    check(tbl_matched > 0, "load under way at reset");
    do_reset(1'b1);
    reg_expect(GDB_REG_RING_CONS, 32'h0, '1, "RING_CONS after reset");
    reg_expect(GDB_REG_BANK_VALID, 32'h3, '1, "BANK_VALID after reset");
    reg_expect(GDB_REG_CHAIN, 32'h210, '1, "CHAIN after reset");
    cmd_ring_init(RingBase, 8);
    run_map(1'b0, 10, 5, 100, 16'h1234, 1'b1, "map after reset");
    fill_table(WloadBase, 4 * NumElem, table_q);
    expect_wload(1'b1, 0, 4, table_q);
    cmd_run(cmd_desc_wload(1'b1, 0, 4, WloadBase), GDB_ST_OK, detail, 4, "wload after reset");
    check(exp_q.size() == 0, "writes after reset");
  endtask

`ifndef GDB_REDUCED
  // ---------------------------------------------------------------------------
  // Shadow word repair by the scrubber from the slot's map word
  // ---------------------------------------------------------------------------
  localparam int unsigned SweepRows = 2 * NumBeats;
  localparam int unsigned SweepWords = 2 * NumTraffic;

  task automatic scrub_set(input bit on);
    if (on) begin
      scrub_on = 1'b1;
      u_drv.write_check(RegScrubCtrl, 32'h1);
    end else begin
      u_drv.write_check(RegScrubCtrl, 32'h0);
      repeat (20) @(negedge clk_i);
      scrub_on = 1'b0;
    end
  endtask

  // SCRUB_DED within two shadow sweeps at GAP 0
  task automatic wait_scrub_ded(input string what, output longint unsigned found_at);
    logic [31:0] data;
    longint unsigned start = cycle;
    do u_drv.peek(GDB_REG_IRQ_STATUS, data);
    while (!data[IrqScrubDed] && cycle - start < 2 * SweepWords);
    found_at = cycle;
    check(data[IrqScrubDed], {what, ": SCRUB_DED"});
  endtask

  task automatic test_shadow_repair();
    logic [31:0] data;
    longint unsigned found_at, repaired_at;
    int unsigned rows_at;
    do_reset(1'b0);
    cmd_ring_init(RingBase, 8);
    run_map(1'b1, 1230, 3, 1511, 16'h0101, 1'b1, "repair: map");
    set_inject(32'h0043_1404);
    run_map(1'b1, 1230, 3, 1511, 16'h0101, 1'b1, "repair: map with shadow double flip");
    reg_expect(GDB_REG_ECC_INJECT, 32'h0003_1404, '1, "repair: shadow kind self-clears");
    set_inject(32'h0);

    // Found once and reported, then held until the slot's row comes round
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h7FF);
    scrub_set(1'b1);
    wait_scrub_ded("repair", found_at);
    rows_at = scrub_rows;
    scrub_set(1'b0);
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd45, 32'd1, '1, "repair: found once");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd44, 32'd0, '1, "repair: nothing rewritten yet");
    reg_expect(RegScrubErrLog, 32'h8005_04CE, '1, "repair: SCRUB_ERR_LOG");
    run_map(1'b1, 1230, 3, 1511, 16'h0101, 1'b0, "repair: map before the rewrite");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd43, 32'(sh_ded_m), '1, "repair: shadow uncorrectable");

    // Rewritten at the next visit of row 615 of bank 1, within one table sweep
    scrub_set(1'b1);
    do u_drv.peek(GDB_REG_COUNTER + 12'd4 * 12'd44, data);
    while (data == 0 && scrub_rows - rows_at < SweepRows + ScrubQueueDepth);
    repaired_at = cycle;
    scrub_set(1'b0);
    check(data == 1, $sformatf("repair: rewritten once within %0d row visits, counter 44 %0d",
                               SweepRows + ScrubQueueDepth, data));
    $display("[tb_cmd] shadow repair: %0d row visits and %0d cycles after SCRUB_DED",
             scrub_rows - rows_at, repaired_at - found_at);
    sh_err_m[1][1230] = 0;
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd45, 32'd1, '1, "repair: not found again");
    reg_expect(RegScrubErrLog, 32'h8005_04CE, '1, "repair: SCRUB_ERR_LOG kept");
    run_map(1'b1, 1230, 3, 1511, 16'h0101, 1'b0, "repair: release after the rewrite");
    run_map(1'b1, 1231, 5, 1511, 16'h0303, 1'b1, "repair: bin claimed by another slot");

    // Map word also uncorrectable: the shadow word is left, and the map refused
    set_inject(32'h0063_1404);
    run_map(1'b1, 1000, 4, 900, 16'h0202, 1'b1, "both: map and shadow double flips");
    set_inject(32'h0);
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h7FF);
    scrub_set(1'b1);
    wait_scrub_ded("both", found_at);
    rows_at = scrub_rows;
    wait (scrub_rows - rows_at >= SweepRows + ScrubQueueDepth);
    scrub_set(1'b0);
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd44, 32'd1, '1, "both: nothing rewritten");
    run_map(1'b1, 1000, 4, 900, 16'h0202, 1'b0, "both: map refused");
  endtask

  // ---------------------------------------------------------------------------
  // Shadow write-back dropped by a map that leaves the word uncorrectable
  // ---------------------------------------------------------------------------
  int unsigned shadow_drops = 0;

  always @(posedge clk_i) begin
    if (rst_ni && u_dut.u_scrub.sh_drop) shadow_drops++;
  end

  // The shadow walk starts at slot 0 of bank 0 once enabled. Each lead moves
  // the enable by a cycle against the map, so one of them meets the map write
  // between the scrubber read and its write-back.
  task automatic test_shadow_refound();
    logic [31:0] data;
    logic [15:0] detail;
    logic [7:0] status, exp;
    int unsigned index, rows_at, drops_at, raced;
    longint unsigned start;
    raced = 0;
    for (int lead = 0; lead < 8; lead++) begin
      string what;
      what = $sformatf("refound, lead %0d", lead);
      do_reset(1'b0);
      cmd_ring_init(RingBase, 8);
      set_inject(32'h0041_0005);
      run_map(1'b0, 0, 1, 10, 16'h0101, 1'b1, {what, ": map with shadow single flip"});

      // Map again with a double flip while the scrubber starts
      set_inject(32'h0043_1404);
      exp = model_map(1'b0, 0, 1, 11, 16'h0101, 1'b1);
      drops_at = shadow_drops;
      cmd_post(cmd_desc_map(1'b0, 0, 1, 11, 16'h0101, 1'b1), index);
      do @(negedge clk_i); while (!u_dut.u_exec.desc_valid_i);
      repeat (lead) @(negedge clk_i);
      scrub_set(1'b1);
      cmd_wait(index, status, detail);
      check(status == exp, $sformatf("%s: map status %h, expected %h", what, status, exp));
      check(exp_q.size() == 0, {what, ": map writes all seen"});
      set_inject(32'h0);

      // Found and reported within one shadow sweep
      start = cycle;
      do u_drv.peek(GDB_REG_COUNTER + 12'd4 * 12'd45, data);
      while (data == 0 && cycle - start < 2 * SweepWords);
      check(data == 1, $sformatf("%s: counter 45 %0d, expected 1", what, data));
      reg_expect(RegScrubErrLog, 32'h8004_0000, '1, {what, ": SCRUB_ERR_LOG"});
      u_drv.peek(GDB_REG_IRQ_STATUS, data);
      check(data[IrqScrubDed], {what, ": SCRUB_DED"});

      // Then rebuilt within one table sweep. Counter 44 also holds the
      // write-back of the single error where it landed before the map.
      rows_at = scrub_rows;
      wait (scrub_rows - rows_at >= SweepRows + ScrubQueueDepth);
      scrub_set(1'b0);
      u_drv.peek(GDB_REG_COUNTER + 12'd4 * 12'd44, data);
      if (shadow_drops != drops_at) raced++;
      check((shadow_drops != drops_at) ? data == 1 : data inside {1, 2}, $sformatf(
            "%s: counter 44 %0d with %0d drops", what, data, shadow_drops - drops_at));
      sh_err_m[0][0] = 0;
      run_map(1'b0, 0, 1, 11, 16'h0101, 1'b0, {what, ": release after the rebuild"});
    end
    check(raced > 0, "a shadow write-back dropped by the map");
    $display("[tb_cmd] shadow refound: %0d of 8 leads dropped the write-back", raced);
  endtask
`endif

  // ---------------------------------------------------------------------------
  // Reduced configuration: HOP_LATENCY width, weight injection on stored words
  // ---------------------------------------------------------------------------
  task automatic test_reduced_fields();
    logic [31:0] table_q[$];
    logic [15:0] detail;
    int unsigned index;
    logic [7:0] status;
    logic [63:0] flip;

    // HOP_LATENCY keeps [8:0], and the offset bound is 80
    u_drv.write_check(GDB_REG_HOP_LATENCY, 32'h100);
    reg_expect(GDB_REG_HOP_LATENCY, 32'h100, '1, "HOP_LATENCY 0x100");
    refuse(cmd_desc_chain(1, 2, RoleTail), GDB_ST_BAD_FIELD, "offset 256");
    reg_expect(GDB_REG_CHAIN, 32'h0000_0210, '1, "CHAIN after the refusal");
    u_drv.write_check(GDB_REG_HOP_LATENCY, 32'h1FF);
    reg_expect(GDB_REG_HOP_LATENCY, 32'h1FF, '1, "HOP_LATENCY 0x1FF");
    u_drv.write_check(GDB_REG_HOP_LATENCY, 32'd80);
    cmd_run(cmd_desc_chain(1, 2, RoleTail), GDB_ST_OK, detail, 0, "offset 80");
    reg_expect(GDB_REG_CHAIN, {7'b0, 9'd80, 6'b0, 2'd2, 4'd2, 1'b0, 3'd1}, '1, "CHAIN 1/2");
    u_drv.write_check(GDB_REG_HOP_LATENCY, 32'd0);
    cmd_run(cmd_desc_chain(0, 1, RoleTail), GDB_ST_OK, detail, 0, "chain single");

    // ECC_INJECT [20] armed while slot 2 passes its unstored words 4 to 15 is
    // taken by word 0 of slot 3
    inject_m = 32'h0013_2603;
    flip = inject_flips();
    inject_m = '0;
    fill_table(WloadBase, 8 * 16, table_q);
    for (int s = 0; s < 8; s++) begin
      for (int e = 0; e < NumElem; e++) begin
        expect_write(TblWgt, 1'b1, 64 + s, e, TblDataW'(wgt_code(table_q[s*16+e])) ^
                     ((s == 3 && e == 0) ? TblDataW'(flip[WgtCodeW-1:0]) : '0));
      end
    end
    index = cmd_place(cmd_desc_wload(1'b1, 64, 8, WloadBase));
    cmd_kick();
    do @(posedge clk_i);
    while (!(tbl.valid && tbl.target == TblWgt && int'(tbl.addr) == 66 &&
             int'(tbl.sel) == NumElem - 1));
    @(negedge clk_i);
    u_drv.write_check(GDB_REG_ECC_INJECT, 32'h0013_2603);
    cmd_wait(index, status, detail);
    check(status == GDB_ST_OK && detail == 16'd8, "injected wload status");
    check(exp_q.size() == 0, "injected wload writes");
    reg_expect(GDB_REG_ECC_INJECT, 32'h0003_2603, '1, "weight kind taken by a stored word");
    u_drv.write_check(GDB_REG_ECC_INJECT, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // Write and read channel monitors
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    int unsigned         beats;
  } burst_rec_t;

  burst_rec_t aw_log[$];
  burst_rec_t ring_ar_log[$];
  int unsigned b_count[4];
  int unsigned b_errors[4];

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_log.push_back('{id: m_axi_awid, addr: m_axi_awaddr, beats: int'(m_axi_awlen) + 1});
      end
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == '0) begin
        ring_ar_log.push_back('{id: m_axi_arid, addr: m_axi_araddr, beats: int'(m_axi_arlen) + 1
                              });
      end
      if (m_axi_bvalid && m_axi_bready && m_axi_bid < 4) begin
        b_count[2'(m_axi_bid)]++;
        if (m_axi_bresp[1]) b_errors[2'(m_axi_bid)]++;
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && scrub_req.valid && !scrub_on) begin
      errors++;
      $error("scrubber request while SCRUB_CTRL is off");
    end
    if (rst_ni && scrub_rsp.valid) scrub_rows++;
  end

  // ---------------------------------------------------------------------------
  // gdb_mon stand-in: MON_BUSY from the cycle after a start
  // ---------------------------------------------------------------------------
  gdb_mon_cmd_t mon_seen[$];

  always @(posedge clk_i) begin
    if (rst_ni && mon_start) begin
      mon_seen.push_back(mon_cmd);
      mon_stat.busy <= 1'b1;
    end
  end

  // Write a result block through gdb_cmd and return the response
  task automatic mon_write(input gdb_mon_block_t block, input logic [31:0] addr, output bit err);
    int unsigned waited = 0;
    @(negedge clk_i);
    mon_block   = block;
    mon_wr_addr = addr;
    mon_wr_req  = 1'b1;
    do begin
      @(negedge clk_i);
      waited++;
    end while (!mon_wr_done && waited < 5000);
    check(mon_wr_done, "mon block write response");
    err = mon_wr_err;
    mon_wr_req = 1'b0;
    @(negedge clk_i);
    check(!mon_wr_done, "one mon write response pulse");
  endtask

  // Window end as gdb_mon reports it
  task automatic mon_finish(input logic [7:0] status);
    @(negedge clk_i);
    mon_stat = '{busy: 1'b0, status: gdb_status_e'(status)};
    mon_done = 1'b1;
    @(negedge clk_i);
    mon_done = 1'b0;
  endtask

  function automatic gdb_mon_block_t random_block();
    gdb_mon_block_t block;
    for (int w = 0; w < $bits(gdb_mon_block_t) / 32; w++) block[32*w+:32] = $urandom();
    return block;
  endfunction

  function automatic bit block_in_memory(input gdb_mon_block_t block, input logic [31:0] addr);
    for (int b = 0; b < MonBlockBeats; b++) begin
      if (u_mem.read_beat(addr + 32'(16 * b)) != block[128*b+:128]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic test_mon();
    gdb_desc_t d;
    logic [7:0] status;
    logic [15:0] detail;
    logic [31:0] data;
    gdb_mon_block_t block;
    int unsigned i_mon, i_commit, aw_mark;
    bit err;

    // Field checks
    refuse(cmd_desc_mon(2302, 1, 1, ResultBase), GDB_ST_BAD_FIELD, "mon first slot 2302");
    refuse(cmd_desc_mon(0, 1, 0, ResultBase), GDB_ST_BAD_FIELD, "mon zero frames");
    refuse(cmd_desc_mon(0, 1, 1, ResultBase + 32'h8), GDB_ST_BAD_FIELD, "mon unaligned result");
    refuse(cmd_desc_mon(0, 1, 1, ResultBase + 32'hFB0), GDB_ST_BAD_FIELD, "mon block over 4 kB");
    d = cmd_desc_mon(0, 1, 1, ResultBase);
    d[1][12] = 1'b1;
    refuse(d, GDB_ST_BAD_FIELD, "mon slot word bits");
    d = cmd_desc_mon(0, 1, 1, ResultBase);
    d[2][8] = 1'b1;
    refuse(d, GDB_ST_BAD_FIELD, "mon sub-channel word bits");
    d = cmd_desc_mon(0, 1, 1, ResultBase);
    d[3][16] = 1'b1;
    refuse(d, GDB_ST_BAD_FIELD, "mon frames word bits");
    d = cmd_desc_mon(0, 1, 1, ResultBase);
    d[6] = 32'h1;
    refuse(d, GDB_ST_BAD_FIELD, "mon unused word");
    check(mon_seen.size() == 0, "no mon start on a refusal");

    // Accepted mon with a commit queued behind it: both complete at once
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h7FF);
    i_mon    = cmd_place(cmd_desc_mon(2301, 200, 65535, ResultBase + 32'hFA0));
    i_commit = cmd_place(cmd_desc_commit(!active_m, 32'd77));
    cmd_kick();
    cmd_wait(i_mon, status, detail);
    check(status == GDB_ST_OK && detail == 0, $sformatf("mon accepted: %h", status));
    cmd_wait(i_commit, status, detail);
    check(status == GDB_ST_OK, $sformatf("commit behind a running mon: %h", status));
    active_m = !active_m;
    check(mon_seen.size() == 1, $sformatf("one mon start, %0d seen", mon_seen.size()));
    if (mon_seen.size() != 0) begin
      gdb_mon_cmd_t c = mon_seen.pop_front();
      check(
          c.first_slot == 12'd2301 && c.sub == 8'd200 && c.frames == 16'd65535 &&
            c.addr == ResultBase + 32'hFA0,
          "mon command fields");
    end
    reg_expect(RegMonStatus, 32'h100, '1, "MON_STATUS busy");
    refuse(cmd_desc_mon(0, 1, 1, ResultBase), StMonBusy, "mon while busy");
    check(mon_seen.size() == 0, "no start while busy");

    // Result block with AWID 2
    block   = random_block();
    aw_mark = aw_log.size();
    mon_write(block, ResultBase + 32'hFA0, err);
    check(!err, "mon block written");
    check(block_in_memory(block, ResultBase + 32'hFA0), "mon block in memory");
    check(
        aw_log.size() == aw_mark + 1 && aw_log[aw_mark].id == 4'd2 &&
          aw_log[aw_mark].beats == MonBlockBeats,
        "mon block is one burst with AWID 2");
    mon_finish(8'h12);
    reg_expect(RegMonStatus, 32'h12, '1, "MON_STATUS outcome");
    u_drv.peek(GDB_REG_IRQ_STATUS, data);
    check(data[IrqMonDone], "MON_DONE");
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h7FF);

    // A second mon, its block write ending in SLVERR
    cmd_run(cmd_desc_mon(0, 3, 1, ResultBase + 32'h200), GDB_ST_OK, detail, 0, "second mon");
    check(mon_seen.size() == 1, "second mon start");
    mon_seen.delete();
    u_mem.set_error_range(ResultBase + 32'h200, ResultBase + 32'h260, 1'b0, 1'b1, 2'b10);
    mon_write(random_block(), ResultBase + 32'h200, err);
    check(err, "mon block write error reported");
    u_mem.clear_errors();
    mon_finish(GDB_ST_BUS_ERROR);
    reg_expect(RegMonStatus, 32'h07, '1, "MON_STATUS bus error");
  endtask

  // ---------------------------------------------------------------------------
  // Calibration adoption: the testbench plays the ingress and gdb_fdly
  // ---------------------------------------------------------------------------
  int unsigned  cal_reqs = 0;
  gdb_cal_req_t cal_req_last = '0;

  always @(posedge clk_i) begin
    if (rst_ni && cal_req.valid) begin
      cal_reqs++;
      cal_req_last = cal_req;
    end
  end

  task automatic cal_outcome(input string kind);
    @(negedge clk_i);
    case (kind)
      "accepted":  cal_evt.accepted = 1'b1;
      "adopted": begin
        cal_evt.adopted = 1'b1;
        cal_evt.set     = !cal_evt.set;
      end
      "late":      cal_evt.late = 1'b1;
      "cancelled": cal_evt.cancelled = 1'b1;
      default:     check(1'b0, {"unknown outcome ", kind});
    endcase
    @(negedge clk_i);
    cal_evt.accepted  = 1'b0;
    cal_evt.adopted   = 1'b0;
    cal_evt.late      = 1'b0;
    cal_evt.cancelled = 1'b0;
  endtask

  // A CAL_ADOPT write, and the request it sends when it is not refused
  task automatic cal_adopt(input bit next, input bit refused, input string what);
    int unsigned reqs = cal_reqs;
    u_drv.write_check(RegCalAdopt, 32'(next));
    @(negedge clk_i);
    if (refused) begin
      check(cal_reqs == reqs, {what, ": no request after a refusal"});
    end else begin
      check(cal_reqs == reqs + 1 && cal_req_last.next == next, $sformatf(
            "%s: %0d requests, next %0b", what, cal_reqs - reqs, cal_req_last.next));
    end
  endtask

  task automatic cal_status_expect(input logic [7:0] code, input bit pending, input bit in_flight,
                                   input string what);
    reg_expect(RegCalStatus, {21'b0, in_flight, cal_evt.set, pending, code}, '1, what);
  endtask

  task automatic cal_irq_expect(input bit done, input bit error, input string what);
    logic [31:0] data;
    u_drv.peek(GDB_REG_IRQ_STATUS, data);
    check(data[IrqCalDone] == done && data[IrqCalError] == error, $sformatf(
          "%s: IRQ_STATUS %h", what, data));
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h1800);
  endtask

  task automatic test_cal();
    // Disabled: the request carries CAL_FRAME and the ingress adopts at once
    u_drv.write_check(RegCalFrame, 32'h8000_0005);
    cal_adopt(1'b0, 1'b0, "adopt while disabled");
    check(cal_req_last.frame == 32'h8000_0005, "request carries CAL_FRAME");
    cal_outcome("adopted");
    cal_status_expect(GDB_ST_OK, 1'b0, 1'b0, "adopted while disabled");
    cal_irq_expect(1'b1, 1'b0, "CAL_DONE while disabled");

    // Pending, then a refused write that shows CAL_BUSY until the outcome
    set_enable(1'b1);
    cal_adopt(1'b1, 1'b0, "adopt at the next frame start");
    cal_outcome("accepted");
    cal_status_expect(GDB_ST_PENDING, 1'b1, 1'b0, "pending");
    cal_irq_expect(1'b0, 1'b0, "no interrupt while pending");
    cal_adopt(1'b0, 1'b1, "adopt while pending");
    cal_status_expect(8'h13, 1'b1, 1'b0, "CAL_BUSY while pending");
    cal_irq_expect(1'b0, 1'b1, "CAL_ERROR on CAL_BUSY");
    cal_outcome("adopted");
    cal_status_expect(GDB_ST_OK, 1'b0, 1'b1, "adopted while enabled");
    cal_irq_expect(1'b1, 1'b0, "CAL_DONE while enabled");

    // In flight until a fine delay sample of the new set
    cal_adopt(1'b1, 1'b1, "adopt while in flight");
    cal_status_expect(8'h13, 1'b0, 1'b1, "CAL_BUSY while in flight");
    cal_irq_expect(1'b0, 1'b1, "CAL_ERROR on CAL_BUSY in flight");
    @(negedge clk_i);
    fdly_cal   = !cal_evt.set;
    fdly_valid = 1'b1;
    repeat (3) @(negedge clk_i);
    fdly_valid = 1'b0;
    cal_status_expect(8'h13, 1'b0, 1'b1, "in flight over samples of the old set");
    fdly_cal = cal_evt.set;
    @(negedge clk_i);
    cal_status_expect(8'h13, 1'b0, 1'b1, "in flight without a valid sample");
    fdly_valid = 1'b1;
    @(negedge clk_i);
    fdly_valid = 1'b0;
    cal_status_expect(8'h13, 1'b0, 1'b0, "in flight cleared by the new set");

    // Late and cancelled
    cal_adopt(1'b0, 1'b0, "adopt a past frame");
    cal_outcome("late");
    cal_status_expect(GDB_ST_LATE, 1'b0, 1'b0, "late");
    cal_irq_expect(1'b0, 1'b1, "CAL_ERROR on LATE");
    cal_adopt(1'b0, 1'b0, "adopt a later frame");
    cal_outcome("accepted");
    cal_outcome("cancelled");
    cal_status_expect(8'h0F, 1'b0, 1'b0, "cancelled");
    cal_irq_expect(1'b0, 1'b1, "CAL_ERROR on CANCELLED");

    // The disable ends IN_FLIGHT
    cal_adopt(1'b1, 1'b0, "adopt before the disable");
    cal_outcome("accepted");
    cal_outcome("adopted");
    cal_status_expect(GDB_ST_OK, 1'b0, 1'b1, "in flight before the disable");
    set_enable(1'b0);
    cal_status_expect(GDB_ST_OK, 1'b0, 1'b0, "in flight cleared by the disable");
    cal_irq_expect(1'b1, 1'b0, "CAL_DONE before the disable");
    reg_expect(RegCalAdopt, 32'h0, '1, "CAL_ADOPT reads zero");
  endtask

  // ---------------------------------------------------------------------------
  // Counter model for the stats block
  // ---------------------------------------------------------------------------
  logic        [31:0] cnt_m             [NumCounters];
  bit                 hold_event = 1'b0;
  int unsigned        hold_cycles = 0;

  always @(posedge clk_i) begin
    if (rst_ni && hold_event) hold_cycles++;
  end

  function automatic void cnt_model_clear();
    foreach (cnt_m[c]) cnt_m[c] = '0;
  endfunction

  // One cycle of events on every unit interface, counted in the model
  task automatic pulse_events(input int unsigned scale);
    @(negedge clk_i);
    ing_evt = '{clip: 16'h8001, gain_sat: 3'(scale), misalign: 1'b1, overflow: 16'h0005};
    pfba_evt = '{sat: 4'(scale)};
    ffta_evt = '{sat: 7'(scale + 60)};
    fdly_evt = '{sat: 4'(scale + 2)};
    bfm_evt = '{
        sat: 3'(scale),
        wgt_sec: 6'(scale + 7),
        wgt_ded: 6'd1,
        map_sec: 2'd2,
        map_ded: 2'd1
    };
    csc_evt = '{
        sat: 3'd4,
        tag_err: 1'b1,
        bank_err: 1'b1,
        beat_err: 1'b1,
        skew_ovf: 1'b1,
        local_alone: 1'b1,
        step_drop: 1'b1,
        degraded_step: 1'b1,
        cal_err: 1'b1
    };
    sw_evt = '{sat: 3'd2};
    ffts_evt = '{sat: 7'd127};
    pfbs_evt = '{sat: 2'd2, drop: 1'b1};
    @(negedge clk_i);
    ing_evt  = '0;
    pfba_evt = '0;
    ffta_evt = '0;
    fdly_evt = '0;
    bfm_evt  = '0;
    csc_evt  = '0;
    sw_evt   = '0;
    ffts_evt = '0;
    pfbs_evt = '0;
    cnt_m[0] += 1;
    cnt_m[15] += 1;
    cnt_m[16] += 32'(3'(scale));
    cnt_m[17] += 1;
    cnt_m[18] += 2;
    cnt_m[19] += 32'(4'(scale));
    cnt_m[20] += 32'(7'(scale + 60));
    cnt_m[21] += 32'(3'(scale));
    cnt_m[22] += 32'(6'(scale + 7));
    cnt_m[23] += 1;
    cnt_m[24] += 2;
    cnt_m[25] += 1;
    cnt_m[26] += 4;
    for (int c = 27; c <= 33; c++) cnt_m[c] += 1;
    cnt_m[34] += 2;
    cnt_m[35] += 127;
    cnt_m[36] += 2;
    cnt_m[37] += 1;
    cnt_m[46] += 32'(4'(scale + 2));
    cnt_m[47] += 1;
  endtask

  function automatic bit stats_block_matches(input logic [31:0] addr, input string what);
    bit ok = 1'b1;
    for (int w = 0; w < StatsBlockBeats * 4; w++) begin
      logic [31:0] got = u_mem.read32(addr + 32'(4 * w));
      logic [31:0] exp = (w < NumCounters) ? cnt_m[w] : '0;
      if (got !== exp) begin
        ok = 1'b0;
        $error("%s: stats word %0d = %0d, expected %0d", what, w, got, exp);
      end
    end
    return ok;
  endfunction

  task automatic counters_expect(input string what);
    for (int c = 0; c < NumCounters; c++) begin
      reg_expect(GDB_REG_COUNTER + 12'(4 * c), cnt_m[c], '1, $sformatf("%s counter %0d", what, c));
    end
  endtask

  task automatic test_stats();
    gdb_desc_t d;
    logic [15:0] detail;
    logic [31:0] data, after;
    int unsigned aw_mark;

    // Field checks
    refuse(cmd_desc_stats(ResultBase + 32'h4, 1'b0), GDB_ST_BAD_FIELD, "stats unaligned");
    refuse(cmd_desc_stats(ResultBase + 32'hF50, 1'b0), GDB_ST_BAD_FIELD, "stats block over 4 kB");
    d = cmd_desc_stats(ResultBase, 1'b0);
    d[3] = 32'h1;
    refuse(d, GDB_ST_BAD_FIELD, "stats unused word");

    // Known counts, then a snapshot without clear at the end of a 4 kB page
    u_drv.write_check(GDB_REG_CTRL, 32'h4);
    refused_m = 0;
    cnt_model_clear();
    pulse_events(3);
    pulse_events(5);
    aw_mark = aw_log.size();
    cmd_run(cmd_desc_stats(ResultBase + 32'hF40, 1'b0), GDB_ST_OK, detail, 0, "stats");
    check(stats_block_matches(ResultBase + 32'hF40, "stats"), "stats block");
    check(
        aw_log.size() > aw_mark && aw_log[aw_mark].id == 4'd1 &&
          aw_log[aw_mark].beats == StatsBlockBeats,
        "stats block is one burst with AWID 1");
    counters_expect("after stats");

    // Clear with an event held in every cycle: none is lost or counted twice
    u_drv.write_check(GDB_REG_CTRL, 32'h4);
    cnt_model_clear();
    pulse_events(2);
    @(negedge clk_i);
    hold_cycles = 0;
    hold_event = 1'b1;
    ing_evt.clip[1] = 1'b1;
    cmd_run(cmd_desc_stats(ResultBase + 32'h100, 1'b1), GDB_ST_OK, detail, 0, "stats clear");
    @(negedge clk_i);
    ing_evt.clip[1] = 1'b0;
    hold_event = 1'b0;
    // the last event is still in the counters' input register
    @(negedge clk_i);
    u_drv.peek(GDB_REG_COUNTER + 12'd4, after);
    data = u_mem.read32(ResultBase + 32'h100 + 32'd4);
    check(data != 0 && after != 0, $sformatf(
          "event both sides of the snapshot: %0d, %0d", data, after));
    check(data + after == hold_cycles, $sformatf(
          "held event: %0d in the block + %0d after = %0d cycles", data, after, hold_cycles));
    cnt_m[1] = data;
    check(stats_block_matches(ResultBase + 32'h100, "stats clear"), "stats clear block");
    cnt_m[1] = after;
    for (int c = 0; c < NumCounters; c++) if (c != 1 && c != 38) cnt_m[c] = '0;
    cnt_m[38] = u_mem.read32(ResultBase + 32'h100 + 32'd4 * 32'd38);
    check(cnt_m[38] == 0, "refused count cleared earlier");
    counters_expect("after stats clear");

    // Bus error on the block with clear: every count comes back
    pulse_events(1);
    cnt_m[1] = after;
    @(negedge clk_i);
    hold_cycles = 0;
    hold_event = 1'b1;
    ing_evt.clip[1] = 1'b1;
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h7FF);
    u_mem.set_error_range(ResultBase + 32'h300, ResultBase + 32'h3C0, 1'b0, 1'b1, 2'b11);
    cmd_run(cmd_desc_stats(ResultBase + 32'h300, 1'b1), GDB_ST_BUS_ERROR, detail, 0,
            "stats bus error");
    u_mem.clear_errors();
    @(negedge clk_i);
    ing_evt.clip[1] = 1'b0;
    hold_event = 1'b0;
    cnt_m[1] += hold_cycles;
    counters_expect("after stats bus error");
    irq_expect(9'h003, "stats bus error");

    // The count added back saturates
    u_drv.write_check(GDB_REG_CTRL, 32'h4);
    @(negedge clk_i);
    force u_dut.u_cnt.count_q[3] = 32'hFFFF_FFF0;
    @(negedge clk_i);
    release u_dut.u_cnt.count_q[3];
    reg_expect(GDB_REG_COUNTER + 12'd12, 32'hFFFF_FFF0, '1, "counter 3 preset near the top");
    hold_cycles = 0;
    hold_event = 1'b1;
    ing_evt.clip[3] = 1'b1;
    u_mem.set_error_range(ResultBase + 32'h300, ResultBase + 32'h3C0, 1'b0, 1'b1, 2'b10);
    cmd_run(cmd_desc_stats(ResultBase + 32'h300, 1'b1), GDB_ST_BUS_ERROR, detail, 0,
            "stats bus error near saturation");
    u_mem.clear_errors();
    @(negedge clk_i);
    ing_evt.clip[3] = 1'b0;
    hold_event = 1'b0;
    check(hold_cycles > 16, "enough events to pass the top");
    reg_expect(GDB_REG_COUNTER + 12'd12, 32'hFFFF_FFFF, '1, "restored count saturates");
    u_drv.write_check(GDB_REG_CTRL, 32'h4);
    refused_m = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Scrubber registers, with the scrubber's event and log inputs forced
  // ---------------------------------------------------------------------------
  task automatic test_scrub_regs();
    logic [31:0] data;
    check(!u_dut.scrub_ctrl.enable && u_dut.scrub_ctrl.gap == 8'd0, "scrub_ctrl off");
    u_drv.write_check(RegScrubCtrl, 32'hFFFF_FFFE);
    reg_expect(RegScrubCtrl, 32'h0000_FF00, '1, "SCRUB_CTRL fields");
    check(!u_dut.scrub_ctrl.enable && u_dut.scrub_ctrl.gap == 8'hFF, "scrub_ctrl written");
    u_drv.write_check(RegScrubCtrl, 32'h0000_2501, 2'b00, 4'b0010);
    reg_expect(RegScrubCtrl, 32'h0000_2500, '1, "SCRUB_CTRL strobed");
    u_drv.write_check(RegScrubCtrl, 32'h0);

    u_drv.write_check(GDB_REG_CTRL, 32'h4);
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h7FF);
    u_drv.write_check(RegScrubErrLog, 32'h0);
    reg_expect(RegScrubErrLog, 32'h0, '1, "SCRUB_ERR_LOG cleared");
    @(negedge clk_i);
    force u_dut.scrub_evt = '{sec: 6'd5, ded: 6'd0};
    @(negedge clk_i);
    force u_dut.scrub_evt = '{sec: 6'd63, ded: 6'd2};
    force u_dut.scrub_log = '{
            valid: 1'b1,
            kind: ScrubShadow,
            bank: 1'b1,
            slot: 12'd2047,
            elem: 4'd0
        };
    @(negedge clk_i);
    force u_dut.scrub_evt = '{sec: 6'd0, ded: 6'd1};
    force u_dut.scrub_log = '{
            valid: 1'b1,
            kind: ScrubWgt,
            bank: 1'b0,
            slot: 12'd5,
            elem: 4'd7
        };
    @(negedge clk_i);
    release u_dut.scrub_evt;
    release u_dut.scrub_log;
    @(negedge clk_i);
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd44, 32'd68, '1, "scrub corrected words");
    reg_expect(GDB_REG_COUNTER + 12'd4 * 12'd45, 32'd3, '1, "scrub uncorrectable words");
    reg_expect(RegScrubErrLog, 32'h8005_07FF, '1, "SCRUB_ERR_LOG first error");
    u_drv.peek(GDB_REG_IRQ_STATUS, data);
    check(data[IrqScrubDed] && data[10:0] == 11'h400, $sformatf("SCRUB_DED alone: %h", data));
    u_drv.write_check(RegScrubErrLog, 32'h0);
    reg_expect(RegScrubErrLog, 32'h0, '1, "SCRUB_ERR_LOG cleared");
    u_drv.write_check(GDB_REG_IRQ_ENABLE, 32'h400);
    check(irq, "irq_o from SCRUB_DED");
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h400);
    check(!irq, "irq_o cleared");
    u_drv.write_check(GDB_REG_IRQ_ENABLE, 32'h1FF);
    u_drv.write_check(GDB_REG_CTRL, 32'h4);
    refused_m = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Prefetch and posted status
  // ---------------------------------------------------------------------------
  task automatic test_prefetch();
    logic [7:0] status;
    logic [15:0] detail;
    logic [31:0] addr;
    int unsigned index[$];
    int unsigned ar_mark, longest;
    gdb_desc_t bad;

    // RING_PROD moved forward while the first burst is in flight
    ar_mark = ring_ar_log.size();
    for (int n = 0; n < 3; n++) index.push_back(cmd_place(cmd_desc_chain(0, 1, RoleTail)));
    cmd_kick();
    repeat (20) @(negedge clk_i);
    for (int n = 0; n < 3; n++) index.push_back(cmd_place(cmd_desc_chain(0, 1, RoleTail)));
    cmd_kick();
    foreach (index[n]) begin
      cmd_wait(index[n], status, detail);
      check(status == GDB_ST_OK, $sformatf("prefetch command %0d", n));
    end
    longest = 0;
    for (int r = ar_mark; r < ring_ar_log.size(); r++) begin
      if (ring_ar_log[r].beats > longest) longest = ring_ar_log[r].beats;
    end
    check(longest > 2, $sformatf("descriptors fetched in bursts, longest %0d beats", longest));

    // RING_PROD moved back over fetched descriptors: they are fetched again
    index.delete();
    for (int n = 0; n < 4; n++) index.push_back(cmd_place(cmd_desc_chain(0, 1, RoleTail)));
    cmd_kick();
    repeat (5) @(negedge clk_i);
    u_drv.write_check(GDB_REG_RING_PROD, 32'((index[0] + 1) % cmd_ring_size));
    repeat (600) @(negedge clk_i);
    bad = '0;
    for (int n = 1; n < 4; n++) begin
      for (int w = 0; w < 7; w++) u_mem.write32(cmd_slot_addr(index[n]) + 32'(4 * w), bad[w]);
    end
    cmd_kick();
    foreach (index[n]) begin
      cmd_wait(index[n], status, detail);
      if (n > 0) refused_m++;
      check(status == ((n == 0) ? GDB_ST_OK : GDB_ST_BAD_OPCODE), $sformatf(
            "descriptor %0d after RING_PROD moved back: %h", n, status));
    end

    // Write-back error in a stream of posted status words
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h7FF);
    index.delete();
    for (int n = 0; n < 4; n++) index.push_back(cmd_place(cmd_desc_chain(0, 1, RoleTail)));
    addr = cmd_slot_addr(index[1]);
    u_mem.set_error_range(addr + 32'd16, addr + 32'd32, 1'b0, 1'b1, 2'b10);
    cmd_kick();
    foreach (index[n]) begin
      cmd_wait(index[n], status, detail);
      check(status == ((n == 1) ? GDB_ST_PENDING : GDB_ST_OK), $sformatf(
            "posted write-back %0d: %h", n, status));
    end
    u_mem.clear_errors();
    reg_expect(GDB_REG_RING_ERR_ADDR, addr, '1, "RING_ERR_ADDR posted write-back");
    reg_expect(GDB_REG_RING_CONS, 32'(cmd_ring_prod), '1, "RING_CONS past the failed write-back");
    irq_expect(9'h041, "posted write-back error irq");

    // Fetch error inside a burst
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h7FF);
    index.delete();
    for (int n = 0; n < 4; n++) index.push_back(cmd_place(cmd_desc_chain(0, 1, RoleTail)));
    addr = cmd_slot_addr(index[2]);
    u_mem.set_error_range(addr + 32'd16, addr + 32'd32, 1'b1, 1'b0, 2'b11);
    cmd_kick();
    foreach (index[n]) begin
      cmd_wait(index[n], status, detail);
      check(status == ((n == 2) ? GDB_ST_RING_ERROR : GDB_ST_OK), $sformatf(
            "fetch error in a burst, descriptor %0d: %h", n, status));
    end
    u_mem.clear_errors();
    reg_expect(GDB_REG_RING_ERR_ADDR, addr, '1, "RING_ERR_ADDR fetch in a burst");
    irq_expect(9'h043, "fetch error in a burst irq");

    // Ring three descriptors before a 4 kB boundary
    cmd_ring_init(EdgeRingBase, 8);
    index.delete();
    for (int n = 0; n < 7; n++) index.push_back(cmd_place(cmd_desc_chain(0, 1, RoleTail)));
    cmd_kick();
    foreach (index[n]) begin
      cmd_wait(index[n], status, detail);
      check(status == GDB_ST_OK, $sformatf("ring across 4 kB, descriptor %0d", n));
    end
    cmd_ring_init(RingBase, 8);
  endtask

  // ---------------------------------------------------------------------------
  // Full remap and a commit at 200 cycles of read and write latency
  // ---------------------------------------------------------------------------
  task automatic test_remap_time();
    int unsigned index[$];
    logic [7:0] exp_status[$];
    logic [7:0] status;
    logic [15:0] detail;
    longint unsigned start, finish;
    int unsigned b_mark, waited;
    bit bank;

    u_mem.set_backpressure(100);
    u_mem.rd_latency = 200;
    u_mem.wr_latency = 200;
    cmd_ring_init(BigRingBase, 4096);
    bank = !active_m;
    for (int s = 0; s < NumSlots; s++) begin
      exp_status.push_back(model_map(bank, s, s % 256, s % NumTraffic, 16'h100 + s, 1'b1));
      index.push_back(cmd_place(cmd_desc_map(bank, s, s % 256, s % NumTraffic, 16'h100 + s, 1'b1)));
    end
    exp_status.push_back(GDB_ST_OK);
    index.push_back(cmd_place(cmd_desc_commit(bank, 32'd900)));

    b_mark = b_count[0];
    cmd_kick();
    start  = cycle;
    waited = 0;
    while (b_count[0] < b_mark + index.size() && waited < 2 * FrameCycles) begin
      @(negedge clk_i);
      waited++;
    end
    finish = cycle;
    $display(
        "[tb_cmd] full remap: %0d maps and a commit in %0d cycles at %0d/%0d cycles read/write latency (limit %0d)",
        NumSlots, finish - start, u_mem.rd_latency, u_mem.wr_latency, FrameCycles);
    check(finish - start < FrameCycles, "full remap and commit within one frame");

    foreach (index[n]) begin
      cmd_wait(index[n], status, detail);
      if (status != exp_status[n]) begin
        check(1'b0, $sformatf("remap descriptor %0d: %h, expected %h", n, status, exp_status[n]));
      end
      if (exp_status[n] != GDB_ST_OK) refused_m++;
    end
    check(exp_q.size() == 0, "remap table writes");
    active_m = bank;
    check(cfg.active_bank == bank, "remap commit applied");

    u_mem.set_backpressure(70);
    u_mem.wr_latency = 30;
    cmd_ring_init(RingBase, 8);
  endtask

  // ---------------------------------------------------------------------------
  // gdb_covar stand-in and cov rules
  // ---------------------------------------------------------------------------
  localparam logic [7:0] CovOpcode = 8'h08;
  localparam logic [7:0] CovStBusy = 8'h14;
  localparam logic [7:0] CovStMapMismatch = 8'h12;
  localparam logic [7:0] CovStAborted = 8'h11;
  localparam logic [AxiIdW-1:0] CovAwId = AxiIdW'(3);
  localparam int unsigned CovBurstMax = 16;
  localparam int unsigned PageSize = 4096;

  gdb_cov_cmd_t cov_seen[$];

  // COV_BUSY from the cycle after a start, as gdb_covar shows it
  always @(posedge clk_i) begin
    if (rst_ni && cov_start) begin
      cov_seen.push_back(cov_cmd);
      cov_stat.busy <= 1'b1;
    end
  end

  // Every unit's ENABLED copy follows ENABLED in the same cycle
  int unsigned enable_mismatches = 0;
  always @(posedge clk_i) begin
    if (rst_ni && enable_copies !== {NumEnableCopies{cfg.enable}}) enable_mismatches++;
  end

  // Entry beats taken, and the write responses of AWID 3 seen when each
  // header address is accepted
  int unsigned        cov_taken = 0;
  logic        [31:0] cov_header_addr = '1;
  int                 cov_header_b = -1;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (cov_entry_valid && cov_entry_ready) cov_taken++;
      if (m_axi_awvalid && m_axi_awready && m_axi_awid == CovAwId &&
          m_axi_awaddr == cov_header_addr) begin
        cov_header_b = int'(b_count[3]);
      end
    end
  end

  function automatic int unsigned cov_pairs_of(input int unsigned slots);
    return slots * (slots + 1) / 2;
  endfunction

  function automatic gdb_desc_t cov_desc(input int unsigned first, input int unsigned last,
                                         input int unsigned frames, input logic [31:0] addr);
    gdb_desc_t d = '0;
    d[0] = 32'(CovOpcode);
    d[1] = first;
    d[2] = last;
    d[3] = frames;
    d[4] = addr;
    return d;
  endfunction

  // Outcome of a cov descriptor by the field rules, in their order
  function automatic logic [7:0] cov_expect(input gdb_desc_t d, input bit busy);
    int first = int'(d[1][11:0]);
    int last = int'(d[2][11:0]);
    int slots = last - first + 1;
    longint unsigned offset = longint'(d[4]) % PageSize;
    if (d[0][31:8] != 0 || d[1][31:12] != 0 || d[2][31:12] != 0 || d[3][31:8] != 0 ||
        d[5] != 0 || d[6] != 0) begin
      return GDB_ST_BAD_FIELD;
    end
    if (slots < 2 || slots > 16) return GDB_ST_BAD_FIELD;
    if (last > int'(NumSlots) - 1) return GDB_ST_BAD_FIELD;
    if (d[3][7:0] == 0) return GDB_ST_BAD_FIELD;
    if (d[4][3:0] != 0) return GDB_ST_BAD_FIELD;
    if (offset + 16 * (1 + cov_pairs_of(slots)) > PageSize) return GDB_ST_BAD_FIELD;
    if (busy) return CovStBusy;
    return GDB_ST_OK;
  endfunction

  task automatic cov_refuse(input gdb_desc_t d, input logic [7:0] status, input string what);
    check(cov_expect(d, cov_stat.busy) == status, $sformatf(
          "%s: rule table gives %h", what, cov_expect(d, cov_stat.busy)));
    refuse(d, status, what);
  endtask

  // Accepted cov: status OK, one start with the descriptor's fields, COV_BUSY
  task automatic cov_accept(input int unsigned first, input int unsigned slots,
                            input int unsigned frames, input logic [31:0] addr, input string what);
    gdb_desc_t d = cov_desc(first, first + slots - 1, frames, addr);
    logic [15:0] detail;
    check(cov_expect(d, cov_stat.busy) == GDB_ST_OK, $sformatf("%s: rule table accepts", what));
    cmd_run(d, GDB_ST_OK, detail, 0, what);
    check(cov_seen.size() == 1, $sformatf("%s: one start, %0d seen", what, cov_seen.size()));
    if (cov_seen.size() != 0) begin
      gdb_cov_cmd_t c = cov_seen.pop_front();
      check(
          int'(c.first_slot) == first && int'(c.slots) == slots && int'(c.frames) == frames &&
            c.addr == addr,
          $sformatf("%s: start fields %0d %0d %0d %h", what, c.first_slot, c.slots, c.frames, c.addr
          ));
    end
    cov_seen.delete();
    reg_expect(RegCovStatus, {23'b0, 1'b1, 8'(cov_stat.status)}, '1, {what, " COV_STATUS busy"});
  endtask

  // Entry stream as gdb_covar sends it, in order, with random gaps
  int unsigned cov_gap_pct = 0;
  bit          cov_irq_check = 1'b0;

  task automatic cov_stream(input gdb_cov_entry_t entries[$]);
    int unsigned k = 0;
    bit          fire = 1'b0;
    while (k < entries.size()) begin
      @(negedge clk_i);
      if (fire) begin
        k++;
        cov_entry_valid = 1'b0;
      end
      if (!cov_entry_valid && k < entries.size() && $urandom_range(99) >= cov_gap_pct) begin
        cov_entry_valid = 1'b1;
        cov_entry       = entries[k];
      end
      fire = cov_entry_valid && cov_entry_ready;
    end
    cov_entry_valid = 1'b0;
  endtask

  function automatic gdb_cov_header_t cov_header(input int unsigned first, input int unsigned slots,
                                                 input logic [7:0] status);
    gdb_cov_header_t h = '0;
    h.status       = gdb_status_e'(status);
    h.bank_changed = 1'(slots);
    h.slots        = 8'(slots);
    h.first_slot   = 16'(first);
    h.first_frame  = CascFrameW'($urandom());
    h.samples      = $urandom();
    h.degraded     = $urandom();
    return h;
  endfunction

  // One result block through gdb_cmd: request and header held until the
  // header's response, then COV_STATUS and COV_DONE as gdb_covar raises them
  task automatic cov_write(input int unsigned slots, input logic [31:0] addr,
                           input gdb_cov_header_t header, output bit err,
                           output gdb_cov_entry_t entries[$]);
    int unsigned pairs = cov_pairs_of(slots);
    int unsigned waited = 0;
    entries.delete();
    for (int unsigned k = 0; k < pairs; k++) begin
      gdb_cov_entry_t e;
      e.re = {$urandom(), $urandom()};
      e.im = {$urandom(), $urandom()};
      entries.push_back(e);
    end
    cov_taken       = 0;
    cov_header_addr = addr;
    cov_header_b    = -1;
    @(negedge clk_i);
    cov_wr = '{valid: 1'b1, addr: addr, entries: (CovPairW + 1)'(pairs), header: header};
    fork
      cov_stream(entries);
    join_none
    do begin
      @(negedge clk_i);
      waited++;
    end while (!cov_wr_done && waited < 20000);
    check(cov_wr_done, "cov block write response");
    err = cov_wr_err;
    cov_wr.valid = 1'b0;
    cov_stat = '{busy: 1'b0, status: err ? StBusError : header.status};
    cov_done = 1'b1;
    @(negedge clk_i);
    cov_done = 1'b0;
    check(!cov_wr_done, "one cov write response pulse");
    check(cov_taken == pairs, $sformatf("cov entry beats taken: %0d of %0d", cov_taken, pairs));
  endtask

  // Bursts of a block by the burst rules: entry bursts of 16 beats in order
  // after the header beat, the remainder last, then the header alone
  task automatic cov_bursts_expect(input int unsigned slots, input logic [31:0] addr,
                                   input int unsigned aw_mark, input int unsigned b_mark,
                                   input string what);
    int unsigned pairs = cov_pairs_of(slots);
    int unsigned bursts = (pairs + CovBurstMax - 1) / CovBurstMax;
    burst_rec_t seen[$];
    for (int unsigned n = aw_mark; n < aw_log.size(); n++) begin
      if (aw_log[n].id == CovAwId) seen.push_back(aw_log[n]);
    end
    check(seen.size() == bursts + 1, $sformatf(
          "%s: %0d cov bursts, expected %0d", what, seen.size(), bursts + 1));
    for (int unsigned b = 0; b < bursts && b < seen.size(); b++) begin
      int unsigned beats = (pairs - CovBurstMax * b > CovBurstMax) ? CovBurstMax :
                           pairs - CovBurstMax * b;
      check(seen[b].addr == addr + 32'(16 + 256 * b) && seen[b].beats == beats, $sformatf(
            "%s: entry burst %0d at %h of %0d beats, expected %h of %0d",
            what,
            b,
            seen[b].addr,
            seen[b].beats,
            addr + 32'(16 + 256 * b),
            beats
            ));
    end
    if (seen.size() == bursts + 1) begin
      check(seen[bursts].addr == addr && seen[bursts].beats == 1, $sformatf(
            "%s: header burst at %h of %0d beats", what, seen[bursts].addr, seen[bursts].beats));
    end
    check(cov_header_b == int'(b_mark + bursts), $sformatf(
          "%s: header sent after %0d entry responses, expected %0d",
          what,
          cov_header_b - int'(b_mark),
          bursts
          ));
  endtask

  function automatic bit cov_block_in_memory(input logic [31:0] addr, input gdb_cov_header_t header,
                                             input gdb_cov_entry_t entries[$]);
    bit ok = (u_mem.read_beat(addr) == AxiDataW'(header));
    foreach (entries[k]) begin
      if (u_mem.read_beat(addr + 32'(16 * (k + 1))) != AxiDataW'(entries[k])) ok = 1'b0;
    end
    return ok;
  endfunction

  // A full cov: acceptance, block, outcome, COV_DONE
  task automatic cov_run(input int unsigned first, input int unsigned slots,
                         input int unsigned frames, input logic [31:0] addr,
                         input logic [7:0] status, input string what);
    gdb_cov_header_t header = cov_header(first, slots, status);
    gdb_cov_entry_t entries[$];
    int unsigned aw_mark, b_mark;
    logic [31:0] data;
    bit          err;
    cov_accept(first, slots, frames, addr, what);
    cov_refuse(cov_desc(0, 1, 1, ResultBase), CovStBusy, {what, " then cov while busy"});
    check(cov_seen.size() == 0, {what, ": no start while busy"});
    aw_mark = aw_log.size();
    b_mark  = b_count[3];
    cov_write(slots, addr, header, err, entries);
    check(!err, {what, ": block written without error"});
    cov_bursts_expect(slots, addr, aw_mark, b_mark, what);
    check(cov_block_in_memory(addr, header, entries), {what, ": block in memory"});
    reg_expect(RegCovStatus, 32'(status), '1, {what, " COV_STATUS outcome"});
    u_drv.peek(GDB_REG_IRQ_STATUS, data);
    check(data[IrqCovDone], {what, ": COV_DONE"});
    if (cov_irq_check) check(irq, {what, ": IRQ from COV_DONE"});
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'(1) << IrqCovDone);
    u_drv.peek(GDB_REG_IRQ_STATUS, data);
    check(!data[IrqCovDone], {what, ": COV_DONE cleared"});
  endtask

  // A cov whose block gets an error response on the beats in [lo, hi)
  task automatic cov_error_run(input int unsigned slots, input logic [31:0] addr,
                               input logic [31:0] lo, input logic [31:0] hi, input logic [1:0] resp,
                               input string what);
    gdb_cov_header_t header = cov_header(0, slots, GDB_ST_OK);
    gdb_cov_entry_t entries[$];
    int unsigned aw_mark, b_mark;
    bit err;
    cov_accept(0, slots, 1, addr, what);
    aw_mark = aw_log.size();
    b_mark  = b_count[3];
    u_mem.set_error_range(lo, hi, 1'b0, 1'b1, resp);
    cov_write(slots, addr, header, err, entries);
    u_mem.clear_errors();
    check(err, {what, ": bus error reported with the header's response"});
    cov_bursts_expect(slots, addr, aw_mark, b_mark, what);
    reg_expect(RegCovStatus, 32'(GDB_ST_BUS_ERROR), '1, {what, " COV_STATUS bus error"});
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'(1) << IrqCovDone);
  endtask

  localparam logic [31:0] CovBase = ResultBase + 32'h0001_0000;
  localparam int unsigned LastSlot = NumSlots - 1;

  task automatic test_cov();
    gdb_desc_t              d;
    gdb_cov_header_t        header;
    gdb_cov_entry_t         entries       [$];
    gdb_mon_block_t         mon_block_exp;
    logic            [15:0] detail;
    logic            [31:0] irq_enable;
    int unsigned aw_mark, b_mark, first_cov, last_cov, others;
    bit err_cov, err_mon;

    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h3FFF);
    cov_stat = '0;
    cov_seen.delete();
    reg_expect(RegCovStatus, 32'h0, '1, "COV_STATUS after reset");

    // Reserved and unused bits
    d = cov_desc(0, 1, 1, CovBase);
    d[0][8] = 1'b1;
    cov_refuse(d, GDB_ST_BAD_FIELD, "cov word 0 reserved bit");
    d = cov_desc(0, 1, 1, CovBase);
    d[1][12] = 1'b1;
    cov_refuse(d, GDB_ST_BAD_FIELD, "cov first slot word bits");
    d = cov_desc(0, 1, 1, CovBase);
    d[2][31] = 1'b1;
    cov_refuse(d, GDB_ST_BAD_FIELD, "cov last slot word bits");
    d = cov_desc(0, 1, 1, CovBase);
    d[3][8] = 1'b1;
    cov_refuse(d, GDB_ST_BAD_FIELD, "cov frames word bits");
    d = cov_desc(0, 1, 1, CovBase);
    d[5] = 32'h1;
    cov_refuse(d, GDB_ST_BAD_FIELD, "cov word 5");
    d = cov_desc(0, 1, 1, CovBase);
    d[6] = 32'h8000_0000;
    cov_refuse(d, GDB_ST_BAD_FIELD, "cov word 6");

    // Slot count, last slot, frames, address and page
    cov_refuse(cov_desc(10, 10, 1, CovBase), GDB_ST_BAD_FIELD, "cov J = 1");
    cov_refuse(cov_desc(20, 10, 1, CovBase), GDB_ST_BAD_FIELD, "cov last below first");
    cov_refuse(cov_desc(0, 16, 1, CovBase), GDB_ST_BAD_FIELD, "cov J = 17");
    cov_refuse(cov_desc(3, 2000, 1, CovBase), GDB_ST_BAD_FIELD, "cov J far above 16");
    cov_refuse(cov_desc(LastSlot - 3, LastSlot + 1, 1, CovBase), GDB_ST_BAD_FIELD,
               "cov last slot past the end");
    cov_refuse(cov_desc(12'hFF0, 12'hFFF, 1, CovBase), GDB_ST_BAD_FIELD, "cov J = 16 past the end");
    cov_refuse(cov_desc(0, 1, 0, CovBase), GDB_ST_BAD_FIELD, "cov zero frames");
    cov_refuse(cov_desc(0, 1, 1, CovBase + 32'h8), GDB_ST_BAD_FIELD, "cov unaligned result");
    cov_refuse(cov_desc(0, 1, 1, CovBase + 32'h4), GDB_ST_BAD_FIELD, "cov result off by 4");
    cov_refuse(cov_desc(0, 15, 1, CovBase + 32'h780), GDB_ST_BAD_FIELD, "cov J = 16 over 4 kB");
    cov_refuse(cov_desc(5, 6, 1, CovBase + 32'hFD0), GDB_ST_BAD_FIELD, "cov J = 2 over 4 kB");
    cov_refuse(cov_desc(0, 5, 1, CovBase + 32'hEB0), GDB_ST_BAD_FIELD, "cov J = 6 over 4 kB");
    check(cov_seen.size() == 0, "no cov start on a refusal");

    // J = 2, 6 and 16: bursts, block, outcome, each at the end of its page
    u_drv.peek(GDB_REG_IRQ_ENABLE, irq_enable);
    u_drv.write_check(GDB_REG_IRQ_ENABLE, 32'(1) << IrqCovDone);
    u_mem.set_backpressure(70);
    cov_gap_pct   = 30;
    cov_irq_check = 1'b1;
    cov_run(LastSlot - 1, 2, 1, CovBase + 32'hFC0, GDB_ST_OK, "cov J = 2");
    cov_irq_check = 1'b0;
    repeat (2) @(negedge clk_i);
    check(!irq, "IRQ low once COV_DONE is cleared");
    u_mem.set_backpressure(100);
    cov_gap_pct = 0;
    cov_run(100, 6, 255, CovBase + 32'h1EA0, CovStMapMismatch, "cov J = 6");
    u_mem.set_backpressure(50);
    cov_gap_pct = 50;
    cov_run(LastSlot - 15, 16, 7, CovBase + 32'h2770, CovStAborted, "cov J = 16");
    u_drv.write_check(GDB_REG_IRQ_ENABLE, irq_enable);

    // Back to back in the ring: the second sees the first busy
    begin
      int unsigned i_first, i_second;
      logic [7:0] status;
      i_first  = cmd_place(cov_desc(0, 3, 1, CovBase + 32'h3000));
      i_second = cmd_place(cov_desc(0, 3, 1, CovBase + 32'h3400));
      cmd_kick();
      cmd_wait(i_first, status, detail);
      check(status == GDB_ST_OK, $sformatf("first of two covs: %h", status));
      cmd_wait(i_second, status, detail);
      check(status == CovStBusy, $sformatf("second of two covs: %h", status));
      refused_m++;
      check(cov_seen.size() == 1, $sformatf("one start for two covs, %0d seen", cov_seen.size()));
      cov_seen.delete();
      header = cov_header(0, 4, GDB_ST_OK);
      cov_write(4, CovBase + 32'h3000, header, err_cov, entries);
      check(!err_cov && cov_block_in_memory(CovBase + 32'h3000, header, entries),
            "cov J = 4 after a refused second cov");
      u_drv.write_check(GDB_REG_IRQ_STATUS, 32'(1) << IrqCovDone);
    end

    // mon and cov run independently
    cov_accept(200, 8, 3, CovBase + 32'h4000, "cov beside a mon");
    cmd_run(cmd_desc_mon(200, 1, 1, ResultBase + 32'h500), GDB_ST_OK, detail, 0,
            "mon while a cov is busy");
    check(mon_seen.size() == 1, "mon start while a cov is busy");
    mon_seen.delete();
    header = cov_header(200, 8, GDB_ST_OK);
    cov_write(8, CovBase + 32'h4000, header, err_cov, entries);
    check(!err_cov && cov_block_in_memory(CovBase + 32'h4000, header, entries),
          "cov J = 8 beside a mon");
    mon_finish(GDB_ST_OK);
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h3FFF);

    // Bus errors: an entry burst, the header, DECERR on the first burst
    u_mem.set_backpressure(70);
    cov_gap_pct = 20;
    cov_error_run(6, CovBase + 32'h5000, CovBase + 32'h5110, CovBase + 32'h5160, 2'b10,
                  "cov SLVERR on the second entry burst");
    cov_error_run(6, CovBase + 32'h5400, CovBase + 32'h5400, CovBase + 32'h5410, 2'b10,
                  "cov SLVERR on the header");
    cov_error_run(16, CovBase + 32'h6000, CovBase + 32'h6010, CovBase + 32'h6020, 2'b11,
                  "cov DECERR on the first entry burst");

    // A cov block, a mon block and a stats block on the write channels at once
    u_drv.write_check(GDB_REG_CTRL, 32'h4);
    cnt_model_clear();
    refused_m = 0;
    for (int w = 0; w < StatsBlockBeats * 4; w++) begin
      u_mem.write32(ResultBase + 32'h700 + 32'(4 * w), 32'hDEAD_BEEF);
    end
    cov_accept(16, 16, 1, CovBase + 32'h7000, "cov beside a mon and a stats");
    header = cov_header(16, 16, GDB_ST_OK);
    mon_block_exp = random_block();
    cov_gap_pct = 60;
    aw_mark = aw_log.size();
    b_mark = b_count[3];
    fork
      cov_write(16, CovBase + 32'h7000, header, err_cov, entries);
      begin
        repeat (40) @(negedge clk_i);
        mon_write(mon_block_exp, ResultBase + 32'h600, err_mon);
      end
      begin
        repeat (10) @(negedge clk_i);
        cmd_run(cmd_desc_stats(ResultBase + 32'h700, 1'b0), GDB_ST_OK, detail, 0,
                "stats beside a cov");
      end
    join
    check(!err_cov && cov_block_in_memory(CovBase + 32'h7000, header, entries),
          "cov block beside a mon and a stats");
    check(!err_mon && block_in_memory(mon_block_exp, ResultBase + 32'h600),
          "mon block beside a cov");
    check(stats_block_matches(ResultBase + 32'h700, "stats beside a cov"),
          "stats block beside a cov");
    cov_bursts_expect(16, CovBase + 32'h7000, aw_mark, b_mark, "cov beside a mon and a stats");
    first_cov = aw_log.size();
    last_cov  = 0;
    others    = 0;
    for (int unsigned n = aw_mark; n < aw_log.size(); n++) begin
      if (aw_log[n].id == CovAwId) begin
        if (n < first_cov) first_cov = n;
        last_cov = n;
      end
    end
    for (int unsigned n = first_cov; n < last_cov; n++) begin
      if (aw_log[n].id != CovAwId) others++;
    end
    check(others != 0, "other bursts granted between two cov bursts");
    $display("[tb_cmd] cov beside a mon and a stats: %0d other bursts between cov bursts", others);
    u_mem.set_backpressure(70);
    cov_gap_pct = 0;
    u_drv.write_check(GDB_REG_IRQ_STATUS, 32'h3FFF);

    check(enable_mismatches == 0, $sformatf(
          "ENABLED copies differ from ENABLED in %0d cycles", enable_mismatches));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(32'd20261220));
    u_mem.set_backpressure(70);
    u_mem.rd_latency = 200;
    u_mem.wr_latency = 30;
    // AWID 3 carries the cov bursts
    u_mem.aw_id_mask = 16'h000F;

    do_reset(1'b1);
`ifdef GDB_REDUCED
    cmd_ring_init(RingBase, 8);
    test_reduced_fields();
`else
    test_registers();
    cmd_ring_init(RingBase, 8);
    test_chain();
    test_pfb();
    test_wload();
    test_map();
    test_commit();
    test_bus_error_wload();
    test_bus_error_widen();
    test_bus_error_beat();
    test_ring_errors();
    test_misc_commands();
    test_mon();
    test_stats();
    test_scrub_regs();
    test_prefetch();
    test_enable();
    test_commit_sched();
    test_wrap();
    test_wload_time();
    test_remap_time();
    test_counters();
    test_cal();
    test_cov();
    test_reset_mid_command();
    test_shadow_repair();
    test_shadow_refound();
`endif

    repeat (50) @(negedge clk_i);
    errors += u_drv.errors + cmd_lib_errors + u_mem.protocol_errors;
    check(exp_q.size() == 0, "no table write left over");
    $display("[tb_cmd] %0d checks, %0d table writes, %0d read bursts, %0d write bursts", checks,
             tbl_total, u_mem.rd_bursts, u_mem.wr_bursts);
    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("[tb_cmd] %0d errors", errors);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

  // Ten times a passing run of 302,831 cycles
  localparam int unsigned WatchdogCycles = 3_030_000;
  `include "gdb_tb_watchdog.svh"

endmodule
