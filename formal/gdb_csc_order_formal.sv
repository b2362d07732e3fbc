// -----------------------------------------------------------------------------
// gdb_csc_order_formal.sv : tagged local beat through the gdb_csc FIFO
// -----------------------------------------------------------------------------

module gdb_csc_order_formal
  import gdb_pkg::*;
(
    input logic                       clk_i,
    // Reset is also read by the disable condition of every property
    /* verilator lint_off SYNCASYNCNET */
    input logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input gdb_cfg_t                   cfg_i,
    input logic                       local_valid_i,
    input gdb_beat_t                  local_i,
    input logic                       casc_in_tvalid_i,
    input logic      [CascTdataW-1:0] casc_in_tdata_i,
    input logic      [CascTuserW-1:0] casc_in_tuser_i,
    input logic                       casc_in_tlast_i,
    input logic                       casc_out_tready_i
);

  localparam int unsigned CountW = $clog2(gdb_csc_pkg::CscFifoDepth + 1);

  // The watched beat carries bit 0 of the bin of its first map entry. The map
  // passes the FIFO and both output registers unchanged, and fillers carry
  // a zero map.
  localparam int unsigned MarkBit = NumPipes * $bits(cplx24_t) + GainW;

  logic                           casc_in_tready;
  logic                           casc_out_tvalid;
  logic          [CascTdataW-1:0] casc_out_tdata;
  logic          [CascTuserW-1:0] casc_out_tuser;
  logic                           casc_out_tlast;
  logic                           sw_valid;
  gdb_beat_t                      sw_beat;
  gdb_csc_evt_t                   evt;
  gdb_announce_t                  announce;

  gdb_csc u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .local_valid_i    (local_valid_i),
      .local_i          (local_i),
      .casc_in_tvalid_i (casc_in_tvalid_i),
      .casc_in_tready_o (casc_in_tready),
      .casc_in_tdata_i  (casc_in_tdata_i),
      .casc_in_tuser_i  (casc_in_tuser_i),
      .casc_in_tlast_i  (casc_in_tlast_i),
      .casc_out_tvalid_o(casc_out_tvalid),
      .casc_out_tready_i(casc_out_tready_i),
      .casc_out_tdata_o (casc_out_tdata),
      .casc_out_tuser_o (casc_out_tuser),
      .casc_out_tlast_o (casc_out_tlast),
      .sw_valid_o       (sw_valid),
      .sw_o             (sw_beat),
      .evt_o            (evt),
      .announce_o       (announce)
  );

  // ---------------------------------------------------------------------------
  // Marks and handshakes
  // ---------------------------------------------------------------------------
  logic enable;
  logic out_fire;
  logic in_mark;
  logic head_mark;
  logic pair_mark;
  logic out_mark;
  logic pair_watched;
  logic out_watched;

  assign enable       = cfg_i.enable;
  assign out_fire     = sw_valid || (casc_out_tvalid && casc_out_tready_i);
  assign in_mark      = local_i[MarkBit];
  assign head_mark    = u_dut.loc[MarkBit];
  assign pair_mark    = u_dut.pair_q.beat[MarkBit];
  assign out_mark     = sw_beat[MarkBit];
  assign pair_watched = u_dut.pair_valid_q && pair_mark;
  assign out_watched  = u_dut.out_valid_q && out_mark;

  // ---------------------------------------------------------------------------
  // The watched beat: where it is and how many beats are ahead of it
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    WatchNone,
    WatchFifo,
    WatchPipe,
    WatchLeft,
    WatchGone
  } watch_e;

  watch_e watch_d, watch_q;
  logic [CountW-1:0] ahead_d, ahead_q;
  logic pipe_ahead_d, pipe_ahead_q;
  logic chosen_q;
  logic watch_in;

  assign watch_in = local_valid_i && in_mark;

  always_comb begin
    watch_d      = watch_q;
    ahead_d      = ahead_q;
    pipe_ahead_d = pipe_ahead_q;
    if (!enable) begin
      // Only a beat held on the port outlasts the disable
      if (watch_q == WatchPipe && out_watched && out_fire) begin
        watch_d = WatchLeft;
      end else if (watch_q == WatchFifo || (watch_q == WatchPipe && !out_watched)) begin
        watch_d = WatchGone;
      end
      if (watch_q == WatchNone && watch_in) watch_d = WatchGone;
    end else begin
      case (watch_q)
        WatchNone: begin
          if (watch_in && u_dut.loc_push) begin
            watch_d = WatchFifo;
            ahead_d = u_dut.loc_count - CountW'(u_dut.loc_pop);
          end else if (watch_in) begin
            watch_d = WatchGone;
          end
        end
        WatchFifo: begin
          if (u_dut.loc_pop && ahead_q == '0) begin
            watch_d = u_dut.discard_loc ? WatchGone : WatchPipe;
            // Beats left in the output register after this edge go first
            pipe_ahead_d = u_dut.out_adv ? u_dut.pair_valid_q : u_dut.out_valid_q;
          end else if (u_dut.loc_pop) begin
            ahead_d = ahead_q - 1'b1;
          end
        end
        WatchPipe: begin
          if (out_fire && !pipe_ahead_q) begin
            watch_d = WatchLeft;
          end else if (out_fire) begin
            pipe_ahead_d = 1'b0;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q      <= WatchNone;
      ahead_q      <= '0;
      pipe_ahead_q <= 1'b0;
      chosen_q     <= 1'b0;
    end else begin
      watch_q      <= watch_d;
      ahead_q      <= ahead_d;
      pipe_ahead_q <= pipe_ahead_d;
      chosen_q     <= chosen_q || watch_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Tags, the enable, the upstream and the downstream ready are free. Exactly
  // one local beat carries the mark.
`ifdef FORMAL
  logic     started_q = 1'b0;
  gdb_cfg_t cfg_q;
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    cfg_q     <= cfg_i;
  end
  always_comb begin
    assume (rst_ni == started_q);
    if (started_q) begin
      assume (cfg_i.role == cfg_q.role);
      assume (cfg_i.position == cfg_q.position);
    end
    if (chosen_q) assume (!in_mark);
  end
`endif

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // The FIFO keeps order: it reaches the head after exactly ahead_q pops
  FifoHoldsWatched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(enable && watch_q == WatchFifo) || u_dut.loc_count > ahead_q);

  HeadIsWatched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(enable && u_dut.loc_valid) ||
      (head_mark == (watch_q == WatchFifo && ahead_q == '0)));

  // Once sent, it sits in the pair or the output register, never in both,
  // also while a disable holds it on the port
  PipeHoldsWatched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      watch_q != WatchPipe || (pair_watched != out_watched));

  PipeOnlyWatched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(pair_watched || out_watched) || watch_q == WatchPipe);

  // It leaves in its place among the sent beats, and only once
  LeavesInPlace :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(enable && out_fire) ||
      (out_mark == (watch_q == WatchPipe && !pipe_ahead_q)));

  // ---------------------------------------------------------------------------
  // Invariants of the FIFO storage for the induction
  // ---------------------------------------------------------------------------
  // These look inside the local FIFO and its 128x64 register file model,
  // whose words the packed model exposes. Every word that the FIFO holds is
  // marked exactly when it is the watched beat.
`ifdef FORMAL
  localparam int unsigned Depth = gdb_csc_pkg::CscFifoDepth;
  localparam int unsigned Cols = 4;
  localparam int unsigned CellW = 64;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned IdxW = CountW + 1;

  logic [Depth-1:0][Cols*CellW-1:0] ram_word;
  logic [CountW-1:0] stage_count;
  logic [IdxW-1:0] write_sum;
  logic [IdxW-1:0] write_index;
  logic [1:0] out_count;
  logic inflight;
  logic [PtrW-1:0] rd_ptr;
  logic [PtrW-1:0] wr_ptr;
  logic [CountW-1:0] stored;

  for (genvar r = 0; r < Depth; r++) begin : g_word
    for (genvar c = 0; c < Cols; c++) begin : g_col
      assign ram_word[r][c*CellW+:CellW] = u_dut.u_loc_fifo.g_ram.u_ram.g_macro.g_row[0].g_col[c].u_cell.g_128x64.u_macro.u_model.mem_q[r];
    end
  end

  assign out_count   = u_dut.u_loc_fifo.g_ram.out_count_q;
  assign inflight    = u_dut.u_loc_fifo.g_ram.inflight_q;
  assign rd_ptr      = u_dut.u_loc_fifo.g_ram.rd_ptr_q;
  assign wr_ptr      = u_dut.u_loc_fifo.g_ram.wr_ptr_q;
  assign stored      = u_dut.u_loc_fifo.g_ram.stored_q;
  assign stage_count = CountW'(out_count) + CountW'(inflight);
  assign write_sum   = IdxW'(rd_ptr) + IdxW'(stored);
  assign write_index = (write_sum >= IdxW'(Depth)) ? write_sum - IdxW'(Depth) : write_sum;

  RamCountSplit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      IdxW'(u_dut.loc_count) == IdxW'(stored) + IdxW'(stage_count));

  RamCountBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.loc_count <= CountW'(Depth));

  RamStageBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_count <= CountW'(2));

  RamPointerGap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) IdxW'(wr_ptr) == write_index);

  RamPointersInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      IdxW'(rd_ptr) < IdxW'(Depth) && IdxW'(wr_ptr) < IdxW'(Depth));

  RamReadRow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !inflight || u_dut.u_loc_fifo.g_ram.u_ram.g_macro.rrow_q == '0);

  StageMarks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (out_count < 2'd1 || u_dut.u_loc_fifo.u_stage0.word_i[MarkBit] ==
       (watch_q == WatchFifo && ahead_q == CountW'(0))) &&
      (out_count < 2'd2 || u_dut.u_loc_fifo.u_stage1.word_i[MarkBit] ==
       (watch_q == WatchFifo && ahead_q == CountW'(1))));

  InFlightMark :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !inflight || u_dut.u_loc_fifo.g_ram.ram_rdata[MarkBit] ==
      (watch_q == WatchFifo && ahead_q == CountW'(out_count)));

  ChosenBeforeWatch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_q == WatchNone || chosen_q);

  PipeAheadValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      watch_q != WatchPipe || (pipe_ahead_q == (pair_watched && u_dut.out_valid_q)));

  for (genvar r = 0; r < Depth; r++) begin : g_word_inv
    logic [IdxW-1:0] distance_sum;
    logic [IdxW-1:0] distance;
    assign distance_sum = IdxW'(r) + IdxW'(Depth) - IdxW'(rd_ptr);
    assign distance = (distance_sum >= IdxW'(Depth)) ? distance_sum - IdxW'(Depth) : distance_sum;

    RamWordMark :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        distance >= IdxW'(stored) || ram_word[r][MarkBit] ==
        (watch_q == WatchFifo && IdxW'(ahead_q) == IdxW'(stage_count) + distance));
  end
`endif

  // Outputs outside the checks
  logic unused_outputs;
  assign unused_outputs = ^{casc_in_tready, casc_out_tvalid, casc_out_tdata, casc_out_tuser,
                            casc_out_tlast, evt, announce};

endmodule
