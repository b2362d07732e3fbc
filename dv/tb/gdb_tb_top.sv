// -----------------------------------------------------------------------------
// gdb_tb_top.sv : top-level testbench of gdb_top
// -----------------------------------------------------------------------------

module gdb_tb_top;
  import gdb_pkg::*;

  `include "gdb_tb_dpi.svh"

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam int unsigned RegId = 'h000;
  localparam int unsigned RegCtrl = 'h008;
  localparam int unsigned RegStatus = 'h00C;
  localparam int unsigned RegRingBase = 'h010;
  localparam int unsigned RegRingSize = 'h014;
  localparam int unsigned RegRingProd = 'h018;
  localparam int unsigned RegRingCons = 'h01C;
  localparam int unsigned RegIrqStatus = 'h020;
  localparam int unsigned RegIrqEnable = 'h024;
  localparam int unsigned RegCommitStatus = 'h030;
  localparam int unsigned RegChain = 'h038;
  localparam int unsigned RegHopLatency = 'h03C;
  localparam int unsigned RegFftAScale = 'h040;
  localparam int unsigned RegFftSScale = 'h044;
  localparam int unsigned RegLaneEnable = 'h048;
  localparam int unsigned RegEccInject = 'h04C;
  localparam int unsigned RegBankValid = 'h050;
  localparam int unsigned RegMapErrLog = 'h058;
  localparam int unsigned RegCalFrame = 'h06C;
  localparam int unsigned RegCalAdopt = 'h070;
  localparam int unsigned RegCalStatus = 'h074;
  localparam int unsigned RegElemGain = 'h080;
  localparam int unsigned RegCounter = 'h100;
  localparam int unsigned RegElemFdelay = 'h1C0;

  localparam int unsigned StatusEnabled = 0;
  localparam int unsigned StatusReady = 1;
  localparam int unsigned StatusActiveBank = 4;

  localparam int unsigned IrqCmdError = 1;
  localparam int unsigned IrqCommitDone = 2;
  localparam int unsigned IrqMapDed = 5;

  // ---------------------------------------------------------------------------
  // Memory layout of the control path
  // ---------------------------------------------------------------------------
  localparam int unsigned RingBase = 32'h0001_0000;
  localparam int unsigned RingEntries = 4096;
  localparam int unsigned PfbUserAddr = 32'h0010_0000;
  localparam int unsigned PfbFeedAddr = 32'h0020_0000;
  localparam int unsigned WgtAddr[2] = '{32'h0040_0000, 32'h0050_0000};

  localparam int unsigned MemLatency = StepCycles * 5 / 32;
  localparam int unsigned PreStrobe = 5;
  localparam int unsigned FrameSamples = StepsPerFrame * SamplesPerStep;
  localparam int unsigned WloadWords = 16;

  // Stimulus kinds and table ids of the DPI side
  localparam int StimRandom = 0;
  localparam int StimClip = 1;
  localparam int TblPfbUser = 0;
  localparam int TblPfbFeed = 1;
  localparam int TblWgtA = 2;

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle count
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Reset falls before the first clock edge and is released by the test's
  // first chip_reset
  initial #1 rst_n = 1'b0;

  // ---------------------------------------------------------------------------
  // Chip ports
  // ---------------------------------------------------------------------------
  logic irq;
  logic [NumElem-1:0] elem_tvalid;
  logic [NumElem-1:0] elem_tready;
  logic [NumElem-1:0][ElemTdataW-1:0] elem_tdata;
  logic [NumElem-1:0] elem_tuser;
  logic casc_in_tvalid = 1'b0;
  logic casc_in_tready;
  logic [CascTdataW-1:0] casc_in_tdata = '0;
  logic [CascTuserW-1:0] casc_in_tuser = '0;
  logic casc_in_tlast = 1'b0;
  logic casc_out_tvalid;
  logic casc_out_tready = 1'b0;
  logic [CascTdataW-1:0] casc_out_tdata;
  logic [CascTuserW-1:0] casc_out_tuser;
  logic casc_out_tlast;
  logic feed_tvalid;
  logic feed_tready = 1'b0;
  logic [FeedTdataW-1:0] feed_tdata;
  logic [FeedTuserW-1:0] feed_tuser;
  logic feed_tlast;

  gdb_tb_tile u_tile (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .irq_o            (irq),
      .elem_tvalid_i    (elem_tvalid),
      .elem_tready_o    (elem_tready),
      .elem_tdata_i     (elem_tdata),
      .elem_tuser_i     (elem_tuser),
      .casc_in_tvalid_i (casc_in_tvalid),
      .casc_in_tready_o (casc_in_tready),
      .casc_in_tdata_i  (casc_in_tdata),
      .casc_in_tuser_i  (casc_in_tuser),
      .casc_in_tlast_i  (casc_in_tlast),
      .casc_out_tvalid_o(casc_out_tvalid),
      .casc_out_tready_i(casc_out_tready),
      .casc_out_tdata_o (casc_out_tdata),
      .casc_out_tuser_o (casc_out_tuser),
      .casc_out_tlast_o (casc_out_tlast),
      .feed_tvalid_o    (feed_tvalid),
      .feed_tready_i    (feed_tready),
      .feed_tdata_o     (feed_tdata),
      .feed_tuser_o     (feed_tuser),
      .feed_tlast_o     (feed_tlast)
  );

  gdb_tb_lanes #(
      .PreStrobe   (PreStrobe),
      .FrameSamples(FrameSamples)
  ) u_lanes (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .cycle_i (cycle),
      .tvalid_o(elem_tvalid),
      .tready_i(elem_tready),
      .tdata_o (elem_tdata),
      .tuser_o (elem_tuser)
  );

  initial begin
    u_tile.u_mem.rd_latency = MemLatency;
    u_tile.u_mem.wr_latency = MemLatency;
    u_tile.u_mem.set_backpressure(80);
  end

  // ---------------------------------------------------------------------------
  // Test configuration
  // ---------------------------------------------------------------------------
  string test_name = "single";
  string out_dir = ".";
  string cases_dir = "dv/tests/cases";
  int position = 0;
  int chain_length = 1;
  int hop = 0;
  int seed = 1;
  longint watchdog = 4_000_000;
  bit is_tail;
  bit dp_enabled = 1'b0;
  longint out_steps_due = 0;
  int fails = 0;

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (cycle > watchdog) begin
      $display("FAIL: %s watchdog at cycle %0d", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(input string msg);
    fails++;
    tb_error();
    $display("ERROR: [%0d] %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Converter links
  // ---------------------------------------------------------------------------
  longint step_last_cycle[64];

  always @(posedge clk) begin
    for (int lane = 0; lane < NumElem; lane++) begin
      if (elem_tvalid[lane] && elem_tready[lane] && rst_n) begin
        longint m;
        m = tb_accept(lane, elem_tdata[lane], 32'(elem_tuser[lane]));
        if (m >= 0) step_done(m);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Upstream chain
  // ---------------------------------------------------------------------------
  typedef struct {
    longint m;
    longint start;
  } up_job_t;

  up_job_t up_jobs[$];
  int skew_mode = 0;
  bit up_busy = 1'b0;
  longint up_m;
  int up_beat;
  longint up_start_cycle[64];
  longint up_stall_cycles = 0;

  // Set by a test while the tile is disabled: the upstream tile stops too
  bit up_halt = 1'b0;

  // Skew of step m against the nominal time, in beats (positive is late)
  function automatic int up_skew(input longint m);
    int sweep[8] = '{0, 32, -32, 16, -16, 24, -24, 0};
    case (skew_mode)
      1: return sweep[3'(m%8)];
      2: return (m % 2 == 0) ? 64 : -64;
      3: return -32;
      4: return 32;
      5: return 64;
      6: return -64;
      default: return 0;
    endcase
  endfunction

  function automatic void step_done(input longint m);
    step_last_cycle[6'(m%64)] = cycle;
    tb_step_seen(m, cycle);
    if (position > 0) begin
      up_job_t job;
      job.m = m;
      job.start = cycle + longint'(LatStepOut) + longint'(position * hop) + longint'(up_skew(m)) +
          longint'(up_skew_step(m));
      up_jobs.push_back(job);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n || up_halt) begin
      up_busy = 1'b0;
      up_jobs.delete();
      casc_in_tvalid <= 1'b0;
      casc_in_tlast <= 1'b0;
    end else begin
      if (casc_in_tvalid && casc_in_tready) begin
        tb_up_taken(up_m, up_beat, cycle);
        if (up_step_ends(up_m, up_beat)) up_busy = 1'b0;
        else up_beat++;
      end
      // the cascade input never stalls while enabled
      if (casc_in_tvalid && !casc_in_tready && dp_enabled) begin
        if (up_stall_cycles == 0) begin
          fail($sformatf(
               "casc_in_tready low while enabled, upstream step %0d beat %0d", up_m, up_beat));
        end
        up_stall_cycles++;
      end
      if (!up_busy && up_jobs.size() > 0 && cycle >= up_jobs[0].start) begin
        up_job_t job;
        job = up_jobs.pop_front();
        if (tb_up_ready(job.m) == 0) begin
          fail($sformatf("upstream step %0d was not modelled in time", job.m));
        end else begin
          up_m = job.m;
          up_beat = 0;
          up_busy = 1'b1;
          up_start_cycle[6'(job.m%64)] = cycle;
        end
      end
      if (up_busy) begin
        int i0, q0, i1, q1, tag_lo, tag_hi;
        tb_up_beat(up_m, up_beat, i0, q0, i1, q1, tag_lo, tag_hi);
        casc_in_tvalid <= 1'b1;
        casc_in_tdata  <= {q1[23:0], i1[23:0], q0[23:0], i0[23:0]};
        casc_in_tuser  <= {tag_hi[CascTuserW-33:0], tag_lo};
        casc_in_tlast  <= (up_beat == NumBeats - 1);
      end else begin
        casc_in_tvalid <= 1'b0;
        casc_in_tlast  <= 1'b0;
      end
      tb_casc_tick(cycle);
    end
  end

  // ---------------------------------------------------------------------------
  // Downstream sinks
  // ---------------------------------------------------------------------------
  int casc_ready_mode = 0;
  int feed_ready_mode = 0;
  bit casc_ready_low = 1'b0;

  // The model's beat timing holds only with the cascade output always ready
  bit casc_timed = 1'b0;
  bit casc_timed_stall = 1'b0;

  function automatic bit ready_pattern(input int mode, input longint c);
    case (mode)
      1: return (c % 64) != 0;
      2: return (c % 5) != 4;
      default: return 1'b1;
    endcase
  endfunction

  always @(posedge clk) begin
    if (casc_out_tvalid && casc_out_tready && rst_n) begin
      void'(tb_casc_check(
          32'(signed'(casc_out_tdata[23:0])),
          32'(signed'(casc_out_tdata[47:24])),
          32'(signed'(casc_out_tdata[71:48])),
          32'(signed'(casc_out_tdata[95:72])),
          casc_out_tuser[31:0],
          32'(casc_out_tuser[CascTuserW-1:32]),
          32'(casc_out_tlast),
          cycle
      ));
    end
    if (feed_tvalid && feed_tready && rst_n) begin
      void'(tb_feed_check(feed_tdata, 32'(feed_tuser), 32'(feed_tlast)));
    end
    if (casc_timed && dp_enabled && rst_n && !casc_out_tready && !casc_timed_stall) begin
      casc_timed_stall = 1'b1;
      fail("cascade TREADY low while the model pairs by beat timing");
    end
    casc_out_tready <= rst_n && ready_pattern(casc_ready_mode, cycle + 1) && !casc_ready_low;
    feed_tready <= rst_n && ready_pattern(feed_ready_mode, cycle + 1);
  end

  // Timing of the first beats against the nominal step timing. A gate-level
  // netlist has no beamformer port to probe, so the figure stays zero there.
  longint bfm_first_cycle[64];
`ifndef GDB_NETLIST
  always @(posedge clk) begin
    if (u_tile.u_dut.u_bfm.beat_valid_o && u_tile.u_dut.u_bfm.beat_o.tag.beat == '0) begin
      bfm_first_cycle[u_tile.u_dut.u_bfm.beat_o.tag.step%64] = cycle;
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Control server
  // ---------------------------------------------------------------------------
  // Every bus access and ring run goes through one process, so the driver
  // code exists once however many test steps call it.
  localparam int SrvWrite = 0;
  localparam int SrvRawWrite = 1;
  localparam int SrvRead = 2;
  localparam int SrvWaitStatus = 3;
  localparam int SrvCmdRun = 4;
  localparam int SrvReady = 5;
  localparam int SrvChain = 6;
  localparam int SrvPfb = 7;
  localparam int SrvWeights = 8;
  localparam int SrvMaps = 9;
  localparam int SrvEnable = 10;
  localparam int SrvFinish = 11;
  localparam int SrvCounters = 12;

  typedef struct {
    int kind;
    int unsigned addr;
    int unsigned data;
    longint limit;
    longint arg[4];
  } srv_req_t;

  srv_req_t srv_queue[$];
  int srv_issued = 0;
  int srv_done = 0;
  event srv_done_event;
  int unsigned srv_rdata;
  logic [1:0] srv_resp;

  task automatic srv(input int kind, input int unsigned addr, input int unsigned data = 0,
                     input longint limit = 0, input longint arg0 = 0, input longint arg1 = 0,
                     input longint arg2 = 0, input longint arg3 = 0);
    srv_req_t req;
    int id;
    req.kind   = kind;
    req.addr   = addr;
    req.data   = data;
    req.limit  = limit;
    req.arg[0] = arg0;
    req.arg[1] = arg1;
    req.arg[2] = arg2;
    req.arg[3] = arg3;
    srv_issued++;
    id = srv_issued;
    srv_queue.push_back(req);
    // Every caller waits on one event. Verilator inlines this task at each
    // call site, and a wait on the local id gave each site a trigger of its
    // own, all evaluated in every time step.
    while (srv_done < id) @(srv_done_event);
  endtask

  task automatic reg_wr(input int unsigned addr, input int unsigned data);
    srv(SrvWrite, addr, data);
    tb_model_reg(int'(addr), int'(data));
  endtask

  // Adopts the standby calibration set, at once while disabled
  task automatic cal_adopt(input bit next = 1'b1);
    reg_wr(RegCalAdopt, 32'(next));
  endtask

  task automatic reg_rd(input int unsigned addr, output int unsigned data);
    srv(SrvRead, addr);
    data = srv_rdata;
  endtask

  task automatic reg_expect(input int unsigned addr, input int unsigned mask,
                            input int unsigned value, input string what);
    int unsigned data;
    reg_rd(addr, data);
    if ((data & mask) != (value & mask)) begin
      fail($sformatf(
           "%s: register %h reads %h, expected %h under mask %h", what, addr, data, value, mask));
    end
  endtask

  task automatic wait_status(input int bit_index, input bit value, input longint limit);
    srv(SrvWaitStatus, bit_index, value, limit);
  endtask

  task automatic cmd_run(input longint limit = 3_000_000);
    srv(SrvCmdRun, 0, 0, limit);
  endtask

  // ---------------------------------------------------------------------------
  // Command ring
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned w[8];
    int model_value;
    int unsigned index;
  } pending_t;

  pending_t pending[$];
  int unsigned ring_prod = 0;

  function automatic void table_to_mem(input int id, input int unsigned base);
    int len = tb_tbl_len(id);
    for (int i = 0; i < len; i++) u_tile.u_mem.write32(base + 4 * i, tb_tbl_word(id, i));
  endfunction

  function automatic void cmd_push(
      input int unsigned w0, input int unsigned w1, input int unsigned w2, input int unsigned w3,
      input int unsigned w4, input int unsigned w5, input int unsigned w6, input int tbl_id = -1,
      input int tbl_avail = -1, input bit mirror = 1'b1);
    pending_t p;
    int unsigned addr = RingBase + 32 * ring_prod;
    p.w = '{w0, w1, w2, w3, w4, w5, w6, 0};
    for (int i = 0; i < 8; i++) u_tile.u_mem.write32(addr + 4 * i, p.w[i]);
    p.model_value = tb_model_cmd(
        int'(w0),
        int'(w1),
        int'(w2),
        int'(w3),
        int'(w4),
        int'(w5),
        int'(w6),
        tbl_id,
        tbl_avail,
        int'(dp_enabled),
        int'(mirror)
    );
    p.index = ring_prod;
    pending.push_back(p);
    ring_prod = (ring_prod + 1) % RingEntries;
  endfunction

  // Runs every pushed descriptor and checks each status word against the model
  task automatic srv_cmd_run(input longint limit);
    int unsigned cons;
    longint t0 = cycle;
    logic [1:0] resp;
    if (pending.size() == 0) return;
    u_tile.u_drv.write(12'(RegRingProd), ring_prod, resp);
    if (resp != 2'b00) fail("RING_PROD write refused");
    forever begin
      repeat (100) @(posedge clk);
      srv_read(RegRingCons, cons);
      if (cons[15:0] == ring_prod[15:0]) break;
      if (cycle - t0 > limit) begin
        fail($sformatf("ring stuck at consumer %0d, producer %0d", cons, ring_prod));
        break;
      end
    end
    foreach (pending[i]) begin
      int unsigned st = u_tile.u_mem.read32(RingBase + 32 * pending[i].index + 28);
      int unsigned op = pending[i].w[0] & 8'hFF;
      bit detail_checked = (op == OpWload);
      if (st[7:0] != pending[i].model_value[7:0] ||
          (detail_checked && st[31:16] != pending[i].model_value[31:16])) begin
        fail($sformatf(
             "descriptor %0d opcode %0d (%h %h %h %h %h %h): status %h, model %h",
             pending[i].index,
             op,
             pending[i].w[1],
             pending[i].w[2],
             pending[i].w[3],
             pending[i].w[4],
             pending[i].w[5],
             pending[i].w[6],
             st,
             pending[i].model_value
             ));
      end
    end
    $display("[%0d] %0d descriptors done in %0d cycles", cycle, pending.size(), cycle - t0);
    pending.delete();
  endtask

  task automatic srv_read(input int unsigned addr, output int unsigned data);
    logic [1:0] resp;
    u_tile.u_drv.read(12'(addr), data, resp);
    if (resp != 2'b00) fail($sformatf("read of %h answered %0d", addr, resp));
  endtask

  task automatic drv_wr(input int unsigned addr, input int unsigned data);
    logic [1:0] resp;
    u_tile.u_drv.write(12'(addr), data, resp);
    if (resp != 2'b00) fail($sformatf("write of %h to %h answered %0d", data, addr, resp));
    tb_model_reg(int'(addr), int'(data));
  endtask

  task automatic drv_rd(input int unsigned addr, output int unsigned data);
    srv_read(addr, data);
  endtask

  task automatic drv_expect(input int unsigned addr, input int unsigned mask,
                            input int unsigned value, input string what);
    int unsigned data;
    srv_read(addr, data);
    if ((data & mask) != (value & mask)) begin
      fail($sformatf(
           "%s: register %h reads %h, expected %h under mask %h", what, addr, data, value, mask));
    end
  endtask

  task automatic drv_wait_status(input int bit_index, input bit value, input longint limit);
    longint t0 = cycle;
    int unsigned data;
    forever begin
      srv_read(RegStatus, data);
      if (data[bit_index] == value) break;
      if (cycle - t0 > limit) begin
        fail($sformatf("STATUS bit %0d did not reach %0d", bit_index, value));
        break;
      end
      repeat (50) @(posedge clk);
    end
  endtask

  initial begin : control_server
    forever begin
      srv_req_t req;
      wait (srv_queue.size() != 0);
      req = srv_queue.pop_front();
      case (req.kind)
        SrvWrite: begin
          u_tile.u_drv.write(12'(req.addr), req.data, srv_resp);
          if (srv_resp != 2'b00) begin
            fail($sformatf("write of %h to %h answered %0d", req.data, req.addr, srv_resp));
          end
        end
        SrvRawWrite: u_tile.u_drv.write(12'(req.addr), req.data, srv_resp);
        SrvRead: srv_read(req.addr, srv_rdata);
        SrvWaitStatus: drv_wait_status(req.addr, req.data[0], req.limit);
        SrvCmdRun: srv_cmd_run(req.limit);
        SrvReady: body_ready();
        SrvChain: body_chain();
        SrvPfb: body_pfb();
        SrvWeights:
        body_weights(int'(req.arg[0]), int'(req.arg[1]), int'(req.arg[2]), req.arg[3][0]);
        SrvMaps: body_maps(int'(req.arg[0]), int'(req.arg[1]));
        SrvEnable: body_enable(req.arg[0], int'(req.arg[1]), int'(req.arg[2]), int'(req.arg[3]));
        SrvFinish: body_finish(req.arg[0]);
        SrvCounters: body_counters(req.arg[0][NumCounters-1:0]);
        default: fail("unknown server request");
      endcase
      srv_done++;
      ->srv_done_event;
    end
  end

  // ---------------------------------------------------------------------------
  // Setup steps
  // ---------------------------------------------------------------------------
  // Reset falls after three clock edges, so that the synchronizer has risen
  // and its loads see a reset edge. The first call finds reset already low.
  task automatic chip_reset();
    repeat (3) @(posedge clk);
    rst_n <= 1'b0;
    dp_enabled = 1'b0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
  endtask

  task automatic body_ready();
    drv_wait_status(StatusReady, 1'b1, 50_000);
    drv_expect(RegId, 32'hFFFF_FFFF, 32'h4744_4246, "ID");
    drv_wr(RegRingBase, RingBase);
    drv_wr(RegRingSize, RingEntries);
    ring_prod = 0;
    pending.delete();
  endtask

  task automatic body_chain();
    int role = (chain_length == 1) ? 2 : (position == 0 ? 0 : (position == chain_length - 1 ? 2 : 1));
    drv_wr(RegHopLatency, hop);
    tb_up_chain(hop);
    cmd_push(OpChain, position, chain_length, role, 0, 0, 0);
    srv_cmd_run(3_000_000);
    drv_expect(RegChain, 32'h01FF_03FF, tb_model_chain(), "CHAIN");
  endtask

  task automatic body_pfb();
    string user_path, feed_path;
    if (!$value$plusargs("pfb_user=%s", user_path)) user_path = {cases_dir, "/user_prototype.txt"};
    if (!$value$plusargs("pfb_feed=%s", feed_path))
      feed_path = {cases_dir, "/feeder_prototype.txt"};
    if (tb_load_pfb(user_path, feed_path) == 0) fail("prototype files unreadable");
    table_to_mem(TblPfbUser, PfbUserAddr);
    table_to_mem(TblPfbFeed, PfbFeedAddr);
    cmd_push(OpPfbLoad, 0, PfbUserAddr, 0, 0, 0, 0, TblPfbUser);
    cmd_push(OpPfbLoad, 1, PfbFeedAddr, 0, 0, 0, 0, TblPfbFeed);
    srv_cmd_run(3_000_000);
  endtask

  // Weight table sel into bank, generated by kind (0 random, 1 worst case)
  task automatic body_weights(input int bank, input int sel, input int kind,
                              input bit fresh = 1'b1);
    if (fresh) tb_make_weights(sel, kind);
    table_to_mem(TblWgtA + sel, WgtAddr[sel]);
    cmd_push(OpWload, bank, 0, NumSlots, WgtAddr[sel], 0, 0, TblWgtA + sel);
    srv_cmd_run(3_000_000);
  endtask

  // count slots spread over the map, traffic slots on distinct bins
  task automatic body_maps(input int bank, input int count);
    int bin_list[NumTraffic];
    for (int b = 0; b < NumTraffic; b++) bin_list[b] = b;
    for (int b = NumTraffic - 1; b > 0; b--) begin
      int j = int'($urandom_range(b, 0));
      int t = bin_list[b];
      bin_list[b] = bin_list[j];
      bin_list[j] = t;
    end
    for (int i = 0; i < count; i++) begin
      int slot = (i * NumSlots) / count;
      int sub = int'($urandom_range(UserK - 1, 0));
      int gain = int'($urandom_range(32767, 8192));
      if ($urandom_range(1, 0) == 1) gain = -gain;
      cmd_push(OpMap, bank, slot % NumSlots, sub, bin_list[slot%NumTraffic], gain & 'hFFFF, 1);
    end
    srv_cmd_run(3_000_000);
  endtask

  task automatic map_slot(input int bank, input int slot, input int sub, input int bin,
                          input int gain);
    cmd_push(OpMap, bank, slot, sub, bin, gain & 'hFFFF, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Running
  // ---------------------------------------------------------------------------
  task automatic body_enable(input longint steps, input int frame0, input int lane_mask = 'hFFFF,
                             input int drive_mask = 'hFFFF);
    drv_wr(RegCtrl, 1);
    drv_wait_status(StatusEnabled, 1'b1, 100_000);
    dp_enabled = 1'b1;
    tb_acq_arm(frame0, lane_mask);
    u_lanes.lanes_start(drive_mask, SamplesPerStep * steps - 1);
  endtask

  // Waits for every modelled step at the output, then disables
  task automatic body_finish(input longint steps);
    longint t0 = cycle;
    out_steps_due += steps;
    while (tb_steps_done() < steps && cycle - t0 < SamplesPerStep * steps * 12 + 10_000)
      @(posedge clk);
    if (tb_steps_done() < steps) begin
      fail($sformatf("only %0d of %0d steps reached the element ports", tb_steps_done(), steps));
    end
    t0 = cycle;
    while (out_steps_seen() < out_steps_due && cycle - t0 < 30_000) @(posedge clk);
    if (out_steps_seen() < out_steps_due) begin
      fail($sformatf("%0d of %0d steps seen at the output", out_steps_seen(), out_steps_due));
    end
    repeat (200) @(posedge clk);
    u_lanes.lanes_halt();
    drv_wr(RegCtrl, 0);
    dp_enabled = 1'b0;
    tb_model_disable();
    drv_wait_status(StatusEnabled, 1'b0, 10_000);
    report_timing();
  endtask

  function automatic longint out_steps_seen();
    return is_tail ? tb_feed_steps() : tb_casc_steps();
  endfunction

  // Beat 0 of the last two steps against the nominal cycle N of interface
  // section 5, which leaves gdb_bfm in N - 4 and, on the head with an
  // always-ready output, the cascade output in N + 1
  function automatic void report_timing();
    longint last = tb_steps_done() - 1;
    bit exact = u_lanes.jitter_max == 0;
    for (longint m = last - 1; m <= last; m++) begin
      longint nominal, bfm_at, casc_at;
      if (m < 0) continue;
      nominal = step_last_cycle[6'(m%64)] + longint'(LatStepOut) + longint'(position * hop);
      bfm_at = bfm_first_cycle[6'(m%64)] - nominal;
      casc_at = is_tail ? 0 : tb_casc_first_cycle(m) - nominal;
      $display("timing step %0d: bfm beat 0 at nominal %0d, cascade out %0d, upstream in %0d", m,
               bfm_at, casc_at, position > 0 ? up_start_cycle[6'(m%64)] - nominal : 0);
      // Lane jitter leaves N open, and a netlist has no beamformer port
`ifndef GDB_NETLIST
      if (exact && bfm_at != -4) begin
        fail($sformatf("step %0d: bfm beat 0 at nominal %0d, -4 specified", m, bfm_at));
      end
`endif
      // Only the head's cascade beats wait for nothing, and only with an always-ready output
      if (exact && position == 0 && !is_tail && casc_ready_mode == 0 && !casc_ready_low &&
          casc_at != 1) begin
        fail($sformatf("step %0d: cascade beat 0 at nominal %0d, +1 specified", m, casc_at));
      end
    end
  endfunction

  // Counters against the model; skip marks those that depend on timing
  task automatic body_counters(input bit [NumCounters-1:0] skip = '0);
    int unsigned value;
    for (int i = 0; i < NumCounters; i++) begin
      longint model_value = tb_model_counter(i);
      drv_rd(RegCounter + 4 * i, value);
      if (value != 0 || model_value != 0)
        $display(
            "counter %2d: chip %0d model %0d%s",
            i,
            value,
            model_value,
            skip[i] ? " (not compared)" : ""
        );
      if (!skip[i] && longint'(value) != model_value) begin
        fail($sformatf("counter %0d reads %0d, model %0d", i, value, model_value));
      end
    end
  endtask

  // Test-side entries, each run by the control server
  task automatic chip_ready();
    srv(SrvReady, 0);
  endtask

  task automatic setup_chain();
    srv(SrvChain, 0);
  endtask

  task automatic setup_pfb();
    srv(SrvPfb, 0);
  endtask

  task automatic setup_weights(input int bank, input int sel, input int kind,
                               input bit fresh = 1'b1);
    srv(SrvWeights, 0, 0, 0, bank, sel, kind, longint'(fresh));
  endtask

  task automatic setup_maps(input int bank, input int count);
    srv(SrvMaps, 0, 0, 0, bank, count);
  endtask

  task automatic enable_and_run(input longint steps, input int frame0, input int lane_mask = 'hFFFF,
                                input int drive_mask = 'hFFFF);
    srv(SrvEnable, 0, 0, 0, steps, frame0, lane_mask, drive_mask);
  endtask

  task automatic finish_run(input longint steps);
    srv(SrvFinish, 0, 0, 0, steps);
  endtask

  task automatic check_counters(input bit [NumCounters-1:0] skip = '0);
    srv(SrvCounters, 0, 0, 0, longint'(skip));
  endtask

  task automatic standard_setup(input int nmaps);
    chip_reset();
    chip_ready();
    setup_chain();
    setup_pfb();
    setup_weights(0, 0, 0);
    setup_maps(0, nmaps);
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  // Every test is started through GDB_TB_TEST, which runs it in a fork of its
  // own. Verilator emits each fork branch as a coroutine of its own, where a
  // task called directly is inlined into the caller. With every test inlined
  // into the main block, that one function took half an hour to compile.
  `define GDB_TB_TEST(call) \
    fork \
      call; \
    join

  task automatic test_single();
    position = 0;
    chain_length = 1;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    standard_setup(NumSlots);
    enable_and_run(52, 0);
    finish_run(52);
    check_counters();
  endtask

  task automatic test_mid();
    position = 3;
    chain_length = 7;
    hop = 40;
    skew_mode = 1;
    casc_ready_mode = 1;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    standard_setup(384);
    enable_and_run(30, 0);
    finish_run(30);
    check_counters();
  endtask

  task automatic test_accuracy(input string scenario, input bit fine = 1'b0);
    int steps;
    position = 6;
    chain_length = 7;
    hop = 40;
    tb_init(position, chain_length, seed, StimRandom, 0);
    steps = tb_scenario({cases_dir, "/", scenario});
    if (steps <= 0) fail("accuracy scenario holds no steps");
    tb_dump_open(out_dir);
    chip_reset();
    chip_ready();
    setup_chain();
    setup_pfb();
    reg_wr(RegFftAScale, tb_scen_a_scale());
    reg_wr(RegFftSScale, tb_scen_s_scale());
    // every tile model takes the fine delays of its own elements
    if (fine) begin
      int nonzero = 0;
      for (int e = 0; e < NumElem; e++) begin
        int value = tb_scen_fdelay(position * NumElem + e);
        srv(SrvWrite, RegElemFdelay + 4 * e, value & 'h1FF);
        reg_expect(RegElemFdelay + 4 * e, 32'hFFFF_FFFF, value & 'h1FF, "standby fine delay");
        if (value != 0) nonzero++;
      end
      if (nonzero != NumElem) fail($sformatf("%0d lanes without a fine delay", NumElem - nonzero));
      tb_scen_fdelay_models();
      cal_adopt();
      reg_expect(RegCalStatus, 32'h3FF, 32'h201, "CAL_STATUS after the adoption");
    end
    setup_weights(0, 0, 2, 1'b0);
    for (int i = 0; i < tb_scen_nslots(); i++) begin
      map_slot(0, tb_scen_slot(i, 0), tb_scen_slot(i, 1), tb_scen_slot(i, 2), tb_scen_slot(i, 3));
    end
    cmd_run();
    enable_and_run(steps, 0);
    finish_run(steps);
    check_counters();
    tb_dump_close();
  endtask

  task automatic test_jitter();
    position = 1;
    chain_length = 2;
    hop = 60;
    skew_mode = 2;
    feed_ready_mode = 2;
    u_lanes.jitter_max = 6;
    for (int l = 0; l < NumElem; l++) u_lanes.lane_skew[l] = (l * 7) % 10;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    standard_setup(256);
    enable_and_run(30, 0);
    finish_run(30);
    check_counters();
  endtask

  task automatic test_onesub();
    position = 0;
    chain_length = 1;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    chip_reset();
    chip_ready();
    setup_chain();
    setup_pfb();
    setup_weights(0, 0, 0);
    setup_weights(1, 1, 0);
    // bank 0: every slot on sub-channel 255, even slots on the low bins
    for (int s = 0; s < NumSlots; s++) begin
      int bin = (s % 2 == 0) ? (s / 2) % 1024 : 1024 + (s / 2) % 1024;
      map_slot(0, s, 255, bin, 16384 + s);
    end
    cmd_run();
    // bank 1: sub-channel 0 on a spread of slots, bins 0, 1 and 2,047 included
    for (int s = 0; s < NumTraffic; s++) begin
      if (s == 0 || s == 2 || s == 2047 || s % 16 == 5) begin
        int bin = (s % 2 == 0) ? s / 2 : 1024 + s / 2;
        map_slot(1, s, 0, bin, -12000 - s);
      end
    end
    cmd_run();
    enable_and_run(50, 0);
    finish_run(50);
    cmd_push(OpCommit, 1, 0, 0, 0, 0, 0);
    cmd_run();
    enable_and_run(30, 1);
    finish_run(30);
    check_counters();
  endtask

  task automatic test_clip();
    position = 0;
    chain_length = 1;
    tb_init(position, chain_length, seed, StimClip, 0);
    chip_reset();
    chip_ready();
    setup_chain();
    setup_pfb();
    setup_weights(0, 0, 1);
    setup_maps(0, 192);
    // no stage shifts and raised gains on half the elements
    reg_wr(RegFftAScale, 0);
    reg_wr(RegFftSScale, 0);
    for (int e = 0; e < NumElem / 2; e++) reg_wr(RegElemGain + 4 * e, 32'h7FFF_7FFF);
    cal_adopt();
    enable_and_run(28, 0);
    finish_run(28);
    check_counters();
  endtask

  task automatic test_reset();
    position = 0;
    chain_length = 1;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    standard_setup(128);
    enable_and_run(40, 0);
    while (tb_steps_done() < 9) @(posedge clk);
    repeat (617) @(posedge clk);
    // reset in mid-step, then an access in the first cycle after the release
    u_lanes.lanes_halt();
    rst_n <= 1'b0;
    dp_enabled = 1'b0;
    repeat (7) @(posedge clk);
    tb_model_reset();
    rst_n <= 1'b1;
    srv(SrvRawWrite, RegFftAScale, 32'h7F);
    if (srv_resp != 2'b00) fail("write in the first cycle after reset refused");
    tb_model_reg(RegFftAScale, 32'h7F);
    reg_expect(RegFftAScale, 32'hFF, 32'h7F, "FFT_A_SCALE written at reset release");
    reg_expect(RegId, 32'hFFFF_FFFF, 32'h4744_4246, "ID after reset");
    // clean restart
    out_steps_due = tb_feed_steps();
    chip_ready();
    setup_chain();
    setup_pfb();
    setup_weights(0, 0, 0);
    setup_maps(0, 128);
    enable_and_run(30, 0);
    finish_run(30);
    check_counters();
  endtask

  task automatic test_commit();
    int unsigned err_lo;
    position = 0;
    chain_length = 1;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    chip_reset();
    chip_ready();
    setup_chain();
    setup_pfb();
    setup_weights(0, 0, 0);
    setup_weights(1, 1, 0);
    setup_maps(0, 128);
    setup_maps(1, 128);
    reg_wr(RegIrqEnable, 32'h1FF);
    enable_and_run(26, 0);
    finish_run(26);
    // commit while disabled switches at once
    cmd_push(OpCommit, 1, 0, 0, 0, 0, 0);
    cmd_run();
    reg_expect(RegStatus, 1 << StatusActiveBank, 1 << StatusActiveBank, "ACTIVE_BANK");
    reg_expect(RegIrqStatus, 1 << IrqCommitDone, 1 << IrqCommitDone, "COMMIT_DONE");
    enable_and_run(26, 1);
    finish_run(26);
    // wload that fails with the commit to its bank queued behind it
    err_lo = WgtAddr[0] + 4 * WloadWords * (NumTraffic / 4);
    u_tile.u_mem.set_error_range(err_lo, err_lo + 256, 1'b1, 1'b0, 2'b10);
    cmd_push(OpWload, 0, 0, NumTraffic / 2, WgtAddr[0], 0, 0, TblWgtA,
             (NumTraffic / 4) * WloadWords);
    cmd_push(OpCommit, 0, 2, 0, 0, 0, 0);
    cmd_run();
    u_tile.u_mem.clear_errors();
    reg_expect(RegBankValid, 32'h3, tb_model_bank_valid(), "BANK_VALID");
    reg_expect(RegIrqStatus, 1 << IrqCmdError, 1 << IrqCmdError, "CMD_ERROR");
    reg_expect(RegStatus, 1 << StatusActiveBank, 1 << StatusActiveBank, "ACTIVE_BANK kept");
    check_counters();
  endtask

  task automatic test_lanes();
    bit [NumCounters-1:0] skip = '0;
    int unsigned misaligned, overflowed;
    position = 0;
    chain_length = 1;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    standard_setup(128);
    // four lanes enabled, the others silent
    reg_wr(RegLaneEnable, 32'h8421);
    enable_and_run(26, 0, 'h8421, 'h8421);
    finish_run(26);
    // every lane, lane 6 stops in mid-step
    reg_wr(RegLaneEnable, 32'hFFFF);
    enable_and_run(400, 1);
    while (tb_steps_done() < 12) @(posedge clk);
    u_lanes.lane_stop[6] = u_lanes.lane_n[6] + 37;
    watch_overflow(6);
    // steps complete before the stop must still come out
    repeat (1000) @(posedge clk);
    out_steps_due += tb_steps_done();
    for (
        int wait_cycles = 0; wait_cycles < 20_000 && out_steps_seen() < out_steps_due; wait_cycles++
    ) begin
      @(posedge clk);
    end
    if (out_steps_seen() < out_steps_due) begin
      fail($sformatf("%0d of %0d steps out before the lane stop", out_steps_seen(), out_steps_due));
      out_steps_due = out_steps_seen();
    end
    // software drops the lane, the link reaches the next frame strobe
    report_overflow('hFFFF);
    reg_wr(RegLaneEnable, 32'hFFFF & ~(32'h1 << 6));
    tb_acq_arm(2, 'hFFFF & ~('h1 << 6));
    u_lanes.lanes_jump(FrameSamples - PreStrobe);
    for (int l = 0; l < NumElem; l++) u_lanes.lane_stop[l] = FrameSamples + 128 * 26 - 1;
    u_lanes.lane_run[6] = 1'b0;
    finish_run(26);
    skip[CntIngMisalign] = 1'b1;
    skip[CntIngOverflow] = 1'b1;
    check_counters(skip);
    expect_overflow();
    reg_rd(RegCounter + 4 * CntIngMisalign, misaligned);
    reg_rd(RegCounter + 4 * CntIngOverflow, overflowed);
    if (misaligned == 0 && overflowed == 0) begin
      fail("the stopped lane left no misalignment or overflow count");
    end
  endtask

  task automatic test_mapecc();
    int unsigned value;
    int slot = 10;
    int bin = 1234;
    int free_bin;
    position = 0;
    chain_length = 1;
    tb_init(position, chain_length, seed, StimRandom, 1500);
    standard_setup(128);
    while (tb_model_bin_owner(0, bin) >= 0) bin++;
    free_bin = bin + 1;
    while (tb_model_bin_owner(0, free_bin) >= 0) free_bin++;
    reg_wr(RegIrqEnable, 1 << IrqMapDed);
    // The C model has no scrubber, which would find and count this word too
    // (test-top-wgterr runs the scrubber)
    reg_wr('h064, 0);
    // double-bit error in the map word of one slot
    reg_wr(RegEccInject, (1 << 21) | (1 << 17) | (1 << 16) | (17 << 8) | 3);
    map_slot(0, slot, 7, bin, 20000);
    cmd_run();
    reg_wr(RegEccInject, 0);
    enable_and_run(8, 0);
    finish_run(8);
    if (!irq) fail("no interrupt after the uncorrectable map word");
    reg_expect(RegIrqStatus, 1 << IrqMapDed, 1 << IrqMapDed, "MAP_DED");
    reg_expect(RegMapErrLog, 32'h8001_0FFF, 32'h8000_0000 | slot, "MAP_ERR_LOG");
    reg_wr(RegIrqStatus, 1 << IrqMapDed);
    reg_wr(RegMapErrLog, 0);
    // re-map to the same bin, then to a free bin
    map_slot(0, slot, 7, bin, 20000);
    map_slot(0, slot, 9, free_bin, -15000);
    cmd_run();
    enable_and_run(28, 1);
    finish_run(28);
    reg_rd(RegIrqStatus, value);
    if (value[IrqMapDed]) fail("uncorrectable map word reported after the re-map");
    check_counters();
  endtask

  `include "gdb_tests_commit.svh"
  `include "gdb_tests_mon.svh"
  `include "gdb_tests_review.svh"
  `include "gdb_tests_scrub.svh"
  `include "gdb_tests_edge.svh"
  `include "gdb_tests_buserr.svh"
  `include "gdb_tests_tail.svh"
  `include "gdb_tests_cal.svh"
  `include "gdb_tests_cov.svh"
  `include "gdb_tests_null.svh"

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("outdir=%s", out_dir));
    void'($value$plusargs("cases=%s", cases_dir));
    void'($value$plusargs("seed=%d", seed));
    u_lanes.jitter_max = 2;
    for (int l = 0; l < NumElem; l++) u_lanes.lane_skew[l] = l % 3;
    case (test_name)
      "single":   watchdog = 3_000_000;
      "onesub":   watchdog = 4_000_000;
      "accuracy": watchdog = 3_000_000;
      "accuracy-fdly": watchdog = 3_000_000;
      "cal-rules": watchdog = 4_000_000;
      "fdly-align": watchdog = 2_500_000;
      "fdly-settle": watchdog = 4_000_000;
      default:    watchdog = 1_500_000;
    endcase
    is_tail = 1'b1;
    fork
      // Optional overrides of the traffic patterns, to isolate a failure
      begin
        int value;
        #1;
        if ($value$plusargs("skew_mode=%d", value)) skew_mode = value;
        if ($value$plusargs("casc_ready=%d", value)) casc_ready_mode = value;
        if ($value$plusargs("feed_ready=%d", value)) feed_ready_mode = value;
      end
    join_none
    // A new test is a task in a gdb_tests_*.svh file included above, started
    // here or in that file's own dispatch as `GDB_TB_TEST(test_name()), and
    // named in TOP_NAMES of top.mk.
    case (test_name)
      "single":   `GDB_TB_TEST(test_single())
      "mid": begin
        is_tail = 1'b0;
        `GDB_TB_TEST(test_mid())
      end
      "accuracy": `GDB_TB_TEST(test_accuracy("accuracy_scenario.txt"))
      "accuracy-fdly": `GDB_TB_TEST(test_accuracy("accuracy_fdly_scenario.txt", 1'b1))
      "jitter":   `GDB_TB_TEST(test_jitter())
      "onesub":   `GDB_TB_TEST(test_onesub())
      "clip":     `GDB_TB_TEST(test_clip())
      "reset":    `GDB_TB_TEST(test_reset())
      "commit":   `GDB_TB_TEST(test_commit())
      "lanes":    `GDB_TB_TEST(test_lanes())
      "mapecc":   `GDB_TB_TEST(test_mapecc())
      "mon":      `GDB_TB_TEST(test_mon_beacon(1))
      "mon7":     `GDB_TB_TEST(test_mon_beacon(7))
      "monrules": `GDB_TB_TEST(test_mon_rules())
      "stats":    `GDB_TB_TEST(test_stats())
      "wgterr":   `GDB_TB_TEST(test_wgterr())
      "ports":    `GDB_TB_TEST(test_ports())
      default: begin
        bit found;
        run_commit_test(test_name, found);
        if (!found) run_review_test(test_name, found);
        if (!found) run_scrub_test(test_name, found);
        if (!found) run_edge_test(test_name, found);
        if (!found) run_buserr_test(test_name, found);
        if (!found) run_tail_test(test_name, found);
        if (!found) run_cal_test(test_name, found);
        if (!found) run_cov_test(test_name, found);
        if (!found) run_null_test(test_name, found);
        if (!found) fail({"unknown test ", test_name});
      end
    endcase
    tb_pending_flush();
    if (u_tile.u_mem.protocol_errors != 0) fail("memory port rules broken");
    if (u_tile.u_drv.errors != 0) fail($sformatf("%0d control port errors", u_tile.u_drv.errors));
    if (up_stall_cycles != 0)
      $display("casc_in_tready was low for %0d cycles while enabled", up_stall_cycles);
    $display(
        "%s: %0d cycles, cascade %0d steps (%0d beats), feeder %0d steps checked, %0d samples",
        test_name, cycle, tb_casc_steps(), tb_casc_beats(), tb_feed_steps(), tb_feed_samples());
    $display("expected RMS: feeder %0.1f, cascade %0.1f LSB", tb_feed_rms(), tb_casc_rms());
    $display("memory: %0d read bursts, %0d write bursts, %0d reads outstanding at most",
             u_tile.u_mem.rd_bursts, u_tile.u_mem.wr_bursts, u_tile.u_mem.max_reads_seen);
    if (tb_errors() != 0) begin
      $display("FAIL: %s with %0d errors", test_name, tb_errors());
      $fatal(1, "test failed");
    end
    $display("PASS: %s", test_name);
    $finish;
  end

endmodule
