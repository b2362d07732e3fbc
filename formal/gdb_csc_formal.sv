// -----------------------------------------------------------------------------
// gdb_csc_formal.sv : formal checker harness for gdb_csc
// -----------------------------------------------------------------------------

module gdb_csc_formal
  import gdb_pkg::*;
#(
    // Cycles a local beat may wait at the FIFO head, 0 to leave unchecked
    parameter int unsigned WaitBound = 0,
    // Follow one marked local beat in place of the output step checks
    parameter bit          Order     = 1'b0
) (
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
  localparam int unsigned MarkBit = NumPipes * $bits(gdb_cplx24_t) + GainW;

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
  // Handshakes and marks
  // ---------------------------------------------------------------------------
  logic      enable;
  logic      tail;
  logic      out_fire;
  logic      sent;
  gdb_ctag_t out_tag;
  logic      in_mark;
  logic      head_mark;
  logic      pair_mark;
  logic      out_mark;
  logic      pair_watched;
  logic      out_watched;

  assign enable       = cfg_i.enable;
  assign tail         = cfg_i.role == RoleTail;
  assign out_fire     = tail ? sw_valid : (casc_out_tvalid && casc_out_tready_i);
  assign sent         = sw_valid || (casc_out_tvalid && casc_out_tready_i);
  assign out_tag      = tail ? sw_beat.tag : gdb_ctag_t'(casc_out_tuser);
  assign in_mark      = local_i[MarkBit];
  assign head_mark    = u_dut.loc[MarkBit];
  assign pair_mark    = u_dut.pair_map_q[0].bin[0];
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
  logic watch_left;

  assign watch_in   = local_valid_i && in_mark;
  assign watch_left = watch_q == WatchLeft;

  always_comb begin
    watch_d      = watch_q;
    ahead_d      = ahead_q;
    pipe_ahead_d = pipe_ahead_q;
    if (!enable) begin
      // Only a beat held on the port outlasts the disable
      if (watch_q == WatchPipe && out_watched && sent) begin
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
          if (sent && !pipe_ahead_q) begin
            watch_d = WatchLeft;
          end else if (sent) begin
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
  // Environment: static configuration, enable free, one marked local beat
  // ---------------------------------------------------------------------------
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
    if (Order && chosen_q) assume (!in_mark);
  end
`endif

  // ---------------------------------------------------------------------------
  // Beats leaving the tile
  // ---------------------------------------------------------------------------
  logic [     BeatW-1:0] expect_beat_q;
  logic [CascFrameW-1:0] step_frame_q;
  logic [     StepW-1:0] step_step_q;
  logic                  hold_q;
  logic                  cut_q;
  logic [CascTuserW-1:0] held_tuser_q;
  logic [CascTdataW-1:0] held_tdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_beat_q <= '0;
      step_frame_q  <= '0;
      step_step_q   <= '0;
      hold_q        <= 1'b0;
      cut_q         <= 1'b0;
      held_tuser_q  <= '0;
      held_tdata_q  <= '0;
    end else begin
      if (!enable) begin
        expect_beat_q <= '0;
      end else if (out_fire && !cut_q) begin
        expect_beat_q <= (out_tag.beat == BeatW'(NumBeats - 1)) ? '0 : out_tag.beat + 1'b1;
        if (out_tag.beat == '0) begin
          step_frame_q <= out_tag.frame;
          step_step_q  <= out_tag.step;
        end
      end
      // A beat held across a disable leaves later, outside the step order
      hold_q       <= casc_out_tvalid && !casc_out_tready_i;
      cut_q        <= casc_out_tvalid && !casc_out_tready_i && (cut_q || !enable);
      held_tuser_q <= casc_out_tuser;
      held_tdata_q <= casc_out_tdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties in one-expression form
  // ---------------------------------------------------------------------------
  // The progress and order runs keep these out of their cones
  if (WaitBound == 0 && !Order) begin : g_integrity
    OutBeatInOrder :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(enable && out_fire && !cut_q) || out_tag.beat == expect_beat_q);

    OutStepConstant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(enable && out_fire && !cut_q && out_tag.beat != '0) ||
        (out_tag.frame == step_frame_q && out_tag.step == step_step_q));

    OutHeld :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !hold_q || (casc_out_tvalid && casc_out_tuser == held_tuser_q &&
        casc_out_tdata == held_tdata_q));

    OneOutputPort :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(sw_valid && casc_out_tvalid));
  end

  // ---------------------------------------------------------------------------
  // Progress of the local FIFO head with the downstream ready
  // ---------------------------------------------------------------------------
  logic [7:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!enable || !u_dut.loc_valid || u_dut.loc_pop) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Local FIFO storage for the induction
  // ---------------------------------------------------------------------------
  // The progress and order runs look inside the local FIFO and its 128x64
  // register file model, whose words the packed model exposes.
`ifdef FORMAL
  localparam int unsigned Depth = gdb_csc_pkg::CscFifoDepth;
  localparam int unsigned Cols = 4;
  localparam int unsigned CellW = 64;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned IdxW = CountW + 1;

  logic [Depth-1:0][Cols*CellW-1:0] ram_word;
  logic [CountW-1:0] count;
  logic [CountW-1:0] stage_count;
  logic [IdxW-1:0] write_sum;
  logic [IdxW-1:0] write_index;
  logic [1:0] out_count;
  logic inflight;
  logic [PtrW-1:0] rd_ptr;
  logic [PtrW-1:0] wr_ptr;
  logic [CountW-1:0] stored;

  if (WaitBound != 0 || Order) begin : g_fifo_view
    for (genvar r = 0; r < Depth; r++) begin : g_word
      for (genvar c = 0; c < Cols; c++) begin : g_col
        assign ram_word[r][c*CellW+:CellW] = u_dut.u_loc_fifo.g_ram.u_ram.g_macro.g_row[0].g_col[c].u_cell.g_128x64.u_macro.u_model.mem_q[r];
      end
    end

    assign count       = u_dut.loc_count;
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
        IdxW'(count) == IdxW'(stored) + IdxW'(stage_count));

    RamPointerGap :
    assert property (@(posedge clk_i) disable iff (!rst_ni) IdxW'(wr_ptr) == write_index);

    RamPointersInRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        IdxW'(rd_ptr) < IdxW'(Depth) && IdxW'(wr_ptr) < IdxW'(Depth));

    RamReadRow :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !inflight || u_dut.u_loc_fifo.g_ram.u_ram.g_macro.rrow_q == '0);
  end
`endif

  if (WaitBound != 0) begin : g_progress
    LocalHeadLeaves :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q < 8'(WaitBound));

`ifdef FORMAL
    localparam int unsigned KeyLsb = NumPipes * ($bits(gdb_cplx24_t) + $bits(gdb_map_t));
    localparam int unsigned KeyW = CascFrameW + StepW + BeatW;

    // Local source: the beat after the last one sent
    logic             src_seen_q;
    logic [BeatW-1:0] src_next_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        src_seen_q <= 1'b0;
        src_next_q <= '0;
      end else if (local_valid_i) begin
        src_seen_q <= 1'b1;
        src_next_q <= (local_i.tag.beat == BeatW'(NumBeats - 1)) ? '0 : local_i.tag.beat + 1'b1;
      end
    end

    // The beamformer delivers whole steps of beats 0 to 1,151 in order, with
    // gaps allowed between any two beats. The first beat after reset may be
    // any beat of a step. Frame and step stay at zero, because only their
    // equality with the open step is read. The upstream block is cut at its
    // outputs and left free, and the downstream is always ready.
    always_comb begin
      assume (casc_out_tready_i);
      assume (!casc_in_tvalid_i);
      assume (local_i.map == '0 && local_i.data == '0);
      assume (local_i.tag.frame == '0 && local_i.tag.step == '0);
      assume (local_i.tag.beat < BeatW'(NumBeats));
      if (local_valid_i && src_seen_q) assume (local_i.tag.beat == src_next_q);
    end

    // -------------------------------------------------------------------------
    // Invariants for the induction
    // -------------------------------------------------------------------------
    // The FIFO holds the last beats sent, in order, and an open output step
    // expects the beat at the head.
    RamCountBelowFull :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count < CountW'(Depth));

    RamStageFull :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        stage_count <= CountW'(2) && (stored < CountW'(2) || stage_count == CountW'(2)));

    SourceSeen :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (src_seen_q || (count == '0 && !u_dut.seq_active_q)) && src_next_q < BeatW'(NumBeats));

    // Keys of the stage entries, the word in flight and the RAM words, in
    // FIFO order
    function automatic logic [BeatW-1:0] next_beat(input logic [BeatW-1:0] beat);
      return (beat == BeatW'(NumBeats - 1)) ? '0 : beat + 1'b1;
    endfunction

    logic [KeyW-1:0] stage0_key, stage1_key, flight_key, first_key, last_key, head_key;
    logic [KeyW-1:0] stage_last_key, stage_end_key;
    logic [KeyW-1:0] stage1_expect, flight_expect, first_expect;
    logic [BeatW-1:0] after_last;
    logic [ PtrW-1:0] last_row;

    assign stage0_key = u_dut.u_loc_fifo.u_stage0.word_i[KeyLsb+:KeyW];
    assign stage1_key = u_dut.u_loc_fifo.u_stage1.word_i[KeyLsb+:KeyW];
    assign flight_key = u_dut.u_loc_fifo.g_ram.ram_rdata[KeyLsb+:KeyW];
    assign first_key = ram_word[rd_ptr][KeyLsb+:KeyW];
    assign last_row = (wr_ptr == '0) ? PtrW'(Depth - 1) : wr_ptr - 1'b1;
    assign stage_end_key = (out_count == 2'd2) ? stage1_key : stage0_key;
    assign stage_last_key = inflight ? flight_key : (out_count == 2'd2) ? stage1_key : stage0_key;
    assign last_key = (stored != '0) ? ram_word[last_row][KeyLsb+:KeyW] : stage_last_key;
    assign head_key = (out_count != '0) ? stage0_key : inflight ? flight_key : first_key;
    assign after_last = next_beat(last_key[KeyW-1-:BeatW]);

    assign stage1_expect = {next_beat(stage0_key[KeyW-1-:BeatW]), StepW'(0), CascFrameW'(0)};
    assign flight_expect = {next_beat(stage_end_key[KeyW-1-:BeatW]), StepW'(0), CascFrameW'(0)};
    assign first_expect = {next_beat(stage_last_key[KeyW-1-:BeatW]), StepW'(0), CascFrameW'(0)};

    StageChain :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (out_count < 2'd2 || stage1_key == stage1_expect) &&
        (!inflight || out_count == '0 || flight_key == flight_expect) &&
        (stored == '0 || stage_count == '0 || first_key == first_expect));

    HeadZeroTag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count == '0 ||
        (head_key[StepW+CascFrameW-1:0] == '0 && head_key[KeyW-1-:BeatW] < BeatW'(NumBeats)));

    LastIsSent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count == '0 || after_last == src_next_q);

    for (genvar r = 0; r < Depth; r++) begin : g_word_inv
      localparam int unsigned Next = (r + 1) % Depth;
      logic [IdxW-1:0] distance_sum;
      logic [IdxW-1:0] distance;
      logic [KeyW-1:0] next_expect;
      assign distance_sum = IdxW'(r) + IdxW'(Depth) - IdxW'(rd_ptr);
      assign distance = (distance_sum >= IdxW'(Depth)) ? distance_sum - IdxW'(Depth) : distance_sum;
      assign next_expect = {
        next_beat(ram_word[r][KeyLsb+StepW+CascFrameW+:BeatW]), StepW'(0), CascFrameW'(0)
      };

      RamWordChain :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          distance + 1'b1 >= IdxW'(stored) || ram_word[Next][KeyLsb+:KeyW] == next_expect);
    end

    OpenStepAtHead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_dut.seq_active_q || (u_dut.seq_beat_q != '0 &&
        u_dut.seq_beat_q < BeatW'(NumBeats) && u_dut.seq_frame_q == '0 &&
        u_dut.seq_step_q == '0 &&
        u_dut.seq_beat_q == ((count == '0) ? src_next_q : head_key[KeyW-1-:BeatW])));

    NothingLost :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !u_dut.drop_q && !u_dut.lost_q.valid);

    WaitsAgree :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wait_q == 8'(u_dut.wait_q) && u_dut.wait_q <= CountW'(Depth - 1));
`else
    LocalHeadLeavesSva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enable && casc_out_tready_i && u_dut.loc_valid |-> ##[0:WaitBound-1]
        (!enable || !casc_out_tready_i || u_dut.loc_pop || !u_dut.loc_valid));
`endif
  end

  // ---------------------------------------------------------------------------
  // Order of the watched beat
  // ---------------------------------------------------------------------------
  if (Order) begin : g_order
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
        !(enable && sent) ||
        (out_mark == (watch_q == WatchPipe && !pipe_ahead_q)));

`ifdef FORMAL
    // Every word that the FIFO holds is marked exactly when it is the watched
    // beat

    RamCountBound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.loc_count <= CountW'(Depth));

    RamStageBound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stage_count <= CountW'(2));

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
  end

`ifndef FORMAL

  // ---------------------------------------------------------------------------
  // Concurrent twins for simulation
  // ---------------------------------------------------------------------------
  if (!Order) begin : g_integrity_sva
    OutBeatInOrderSva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enable && out_fire && !cut_q |-> out_tag.beat == expect_beat_q);

    OutStepConstantSva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        enable && out_fire && !cut_q && out_tag.beat != '0 |->
        out_tag.frame == step_frame_q && out_tag.step == step_step_q);

    OutHeldSva :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        casc_out_tvalid && !casc_out_tready_i |=>
        casc_out_tvalid && {casc_out_tuser, casc_out_tdata} == {held_tuser_q, held_tdata_q});

    OneOutputPortSva :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sw_valid |-> !casc_out_tvalid);
  end

`endif

  // Outputs outside the checks
  logic unused_outputs;
  assign unused_outputs = ^{casc_in_tready, casc_out_tlast, casc_out_tdata, evt, announce, sw_beat,
                            out_tag, watch_left};

endmodule
