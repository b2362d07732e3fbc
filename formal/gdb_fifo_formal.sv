// -----------------------------------------------------------------------------
// gdb_fifo_formal.sv : formal checker harness for gdb_fifo
// -----------------------------------------------------------------------------

module gdb_fifo_formal #(
    parameter int unsigned Depth = 4,
    parameter int unsigned Width = 8,
    // Cycles the head may stay hidden behind a RAM read
    parameter int unsigned HeadLatency = 0,
    localparam int unsigned CntW = $clog2(Depth + 1)
) (
    input logic             clk_i,
    // Reset is also read by the disable condition of every property
    /* verilator lint_off SYNCASYNCNET */
    input logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic             flush_i,
    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             track_i
);

  logic             in_ready;
  logic             out_valid;
  logic [Width-1:0] out_data;
  logic [ CntW-1:0] count;

  gdb_fifo #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // ---------------------------------------------------------------------------
  // Reset at the first cycle only
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);
`endif

  // ---------------------------------------------------------------------------
  // Reference occupancy
  // ---------------------------------------------------------------------------
  logic            push;
  logic            pop;
  logic [CntW-1:0] model_count_q;

  assign push = in_valid_i && in_ready && !flush_i;
  assign pop  = out_valid && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
    end else if (flush_i) begin
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + CntW'(push) - CntW'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // One tracked word and the number of words ahead of it
  // ---------------------------------------------------------------------------
  // A push picked by track_i is followed to the output. Any push can be the
  // picked one, so pop k returning push k holds for every k.
  logic             tracked_q;
  logic [ CntW-1:0] ahead_q;
  logic [Width-1:0] value_q;
  logic             start_track;

  assign start_track = push && track_i && !tracked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= 1'b0;
      ahead_q   <= '0;
      value_q   <= '0;
    end else if (flush_i) begin
      tracked_q <= 1'b0;
    end else if (start_track) begin
      tracked_q <= 1'b1;
      ahead_q   <= model_count_q - CntW'(pop);
      value_q   <= in_data_i;
    end else if (tracked_q && pop) begin
      if (ahead_q == '0) begin
        tracked_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output hold and head latency
  // ---------------------------------------------------------------------------
  logic             hold_q;
  logic [Width-1:0] held_data_q;
  logic [      3:0] hidden_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q      <= 1'b0;
      held_data_q <= '0;
      hidden_q    <= '0;
    end else begin
      hold_q      <= out_valid && !out_ready_i && !flush_i;
      held_data_q <= out_data;
      if (flush_i || out_valid || model_count_q == '0) begin
        hidden_q <= '0;
      end else if (hidden_q != 4'hf) begin
        hidden_q <= hidden_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties in one-expression form
  // ---------------------------------------------------------------------------
  CountMatches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == model_count_q);

  CountBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) model_count_q <= CntW'(Depth));

  ReadyWhenNotFull :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_ready == (model_count_q != CntW'(Depth)));

  NoPhantomWord :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !out_valid || model_count_q != '0);

  TrackedInside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tracked_q || ahead_q < model_count_q);

  TrackedInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(tracked_q && ahead_q == '0 && out_valid) || out_data == value_q);

  OutHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !hold_q || (out_valid && out_data == held_data_q));

  HeadShownInTime :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hidden_q <= 4'(HeadLatency));

  // ---------------------------------------------------------------------------
  // Invariants of the RAM storage
  // ---------------------------------------------------------------------------
  // These look inside the FIFO and the 32x46 register file model so that the
  // RAM build proves by one-step induction. The word width forbids PDR there.
`ifdef FORMAL
  localparam bit UseRam = (Depth * Width > gdb_ram_pkg::FlopMaxBits);
  localparam int unsigned Macro = gdb_ram_pkg::pick_rf(Depth, Width);

  if (UseRam && Macro == 2 && Depth <= 5) begin : g_ram_inv
    localparam int unsigned CellW = gdb_ram_pkg::rf_width(Macro);
    localparam int unsigned Cols = gdb_ram_pkg::ceil_div(Width, CellW);
    localparam int unsigned PtrW = $clog2(Depth);
    localparam int unsigned IdxW = CntW + 1;

    logic [     4:0][Cols*CellW-1:0] ram_word;
    logic [CntW-1:0]                 stage_count;
    logic [IdxW-1:0]                 ram_index;
    logic [IdxW-1:0]                 write_sum;
    logic [IdxW-1:0]                 write_index;
    logic [PtrW-1:0]                 ram_addr;
    logic                            tracked_in_stage;
    logic                            tracked_in_flight;

    for (genvar c = 0; c < Cols; c++) begin : g_col
      assign ram_word[0][c*CellW+:CellW] =
          u_dut.g_ram.u_ram.g_macro.g_row[0].g_col[c].u_cell.g_32x46.u_macro.u_model.u_word0.word_i;
      assign ram_word[1][c*CellW+:CellW] =
          u_dut.g_ram.u_ram.g_macro.g_row[0].g_col[c].u_cell.g_32x46.u_macro.u_model.u_word1.word_i;
      assign ram_word[2][c*CellW+:CellW] =
          u_dut.g_ram.u_ram.g_macro.g_row[0].g_col[c].u_cell.g_32x46.u_macro.u_model.u_word2.word_i;
      assign ram_word[3][c*CellW+:CellW] =
          u_dut.g_ram.u_ram.g_macro.g_row[0].g_col[c].u_cell.g_32x46.u_macro.u_model.u_word3.word_i;
      assign ram_word[4][c*CellW+:CellW] =
          u_dut.g_ram.u_ram.g_macro.g_row[0].g_col[c].u_cell.g_32x46.u_macro.u_model.u_word4.word_i;
    end

    assign stage_count = CntW'(u_dut.g_ram.out_count_q) + CntW'(u_dut.g_ram.inflight_q);
    assign tracked_in_stage = ahead_q < CntW'(u_dut.g_ram.out_count_q);
    assign tracked_in_flight = ahead_q == CntW'(u_dut.g_ram.out_count_q) && u_dut.g_ram.inflight_q;
    assign ram_index = IdxW'(u_dut.g_ram.rd_ptr_q) + IdxW'(ahead_q) - IdxW'(stage_count);
    assign ram_addr = PtrW'((ram_index >= IdxW'(Depth)) ? ram_index - IdxW'(Depth) : ram_index);
    assign write_sum = IdxW'(u_dut.g_ram.rd_ptr_q) + IdxW'(u_dut.g_ram.stored_q);
    assign write_index = (write_sum >= IdxW'(Depth)) ? write_sum - IdxW'(Depth) : write_sum;

    RamCountSplit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        IdxW'(model_count_q) == IdxW'(u_dut.g_ram.stored_q) + IdxW'(stage_count));

    RamStageBound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stage_count <= CntW'(2));

    RamPointerGap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        IdxW'(u_dut.g_ram.wr_ptr_q) == write_index);

    RamPointersInRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        IdxW'(u_dut.g_ram.rd_ptr_q) < IdxW'(Depth) && IdxW'(u_dut.g_ram.wr_ptr_q) < IdxW'(Depth));

    RamTrackedInStage :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(tracked_q && tracked_in_stage) || (ahead_q[0] ? u_dut.u_stage1.word_i : u_dut.u_stage0.word_i) == value_q);

    RamTrackedInFlight :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(tracked_q && tracked_in_flight) || u_dut.g_ram.ram_rdata == value_q);

    RamTrackedStored :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !tracked_q || tracked_in_stage || tracked_in_flight ||
        Width'(ram_word[ram_addr]) == value_q);

    RamHiddenFetching :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(hidden_q != '0 && model_count_q != '0 && !out_valid) || u_dut.g_ram.inflight_q);

    RamHiddenOnce :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hidden_q < 4'd2 || out_valid || model_count_q == '0);
  end
`endif

`ifndef FORMAL

  // ---------------------------------------------------------------------------
  // Concurrent twins for simulation
  // ---------------------------------------------------------------------------
  CountStepSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_i |=> count == $past(
      count
  ) + CntW'($past(
      push
  )) - CntW'($past(
      pop
  )));

  CountFlushSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> count == '0);

  ReadySva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == CntW'(Depth) |-> !in_ready);

  NotFullReadySva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count != CntW'(Depth) |-> in_ready);

  NoPhantomSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid |-> count != '0);

  TrackedInOrderSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tracked_q && ahead_q == '0 && out_valid |-> out_data == value_q);

  OutHeldSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid && !out_ready_i && !flush_i |=> out_valid && $stable(
      out_data
  ));

  HeadShownSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count != '0 && !out_valid && !flush_i |-> ##[1:HeadLatency+1] (out_valid || flush_i));

`endif

endmodule
