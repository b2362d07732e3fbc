// -----------------------------------------------------------------------------
// gdb_cov_top.sv : port response and reset cover points
// -----------------------------------------------------------------------------

module gdb_cov_top (
    input logic clk_i,
    input logic rst_ni,

    // Memory port responses
    input logic       r_fire_i,
    input logic [3:0] r_id_i,
    input logic [1:0] r_resp_i,
    input logic       b_fire_i,
    input logic [3:0] b_id_i,
    input logic [1:0] b_resp_i,

    // Control port responses
    input logic       axil_r_fire_i,
    input logic [1:0] axil_r_resp_i,
    input logic       axil_b_fire_i,
    input logic [1:0] axil_b_resp_i,

    // Traffic
    input logic traffic_i
);

  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;
  localparam logic [1:0] DecErr = 2'b11;

  // ---------------------------------------------------------------------------
  // Memory port, every read and write path with every response
  // ---------------------------------------------------------------------------
  `define GDB_COV_RESP(name, fire, id_sig, id, resp_sig, resp) \
    name: cover property (@(posedge clk_i) disable iff (!rst_ni) \
        fire && id_sig == 4'd``id && resp_sig == resp);

  // Descriptor reads (ARID 0) and table reads (ARID 1)
  `GDB_COV_RESP(cp_ring_read_okay, r_fire_i, r_id_i, 0, r_resp_i, Okay)
  `GDB_COV_RESP(cp_ring_read_slverr, r_fire_i, r_id_i, 0, r_resp_i, SlvErr)
  `GDB_COV_RESP(cp_ring_read_decerr, r_fire_i, r_id_i, 0, r_resp_i, DecErr)
  `GDB_COV_RESP(cp_table_read_okay, r_fire_i, r_id_i, 1, r_resp_i, Okay)
  `GDB_COV_RESP(cp_table_read_slverr, r_fire_i, r_id_i, 1, r_resp_i, SlvErr)
  `GDB_COV_RESP(cp_table_read_decerr, r_fire_i, r_id_i, 1, r_resp_i, DecErr)

  // Status words (AWID 0), stats blocks (AWID 1) and mon blocks (AWID 2)
  `GDB_COV_RESP(cp_status_write_okay, b_fire_i, b_id_i, 0, b_resp_i, Okay)
  `GDB_COV_RESP(cp_status_write_slverr, b_fire_i, b_id_i, 0, b_resp_i, SlvErr)
  `GDB_COV_RESP(cp_status_write_decerr, b_fire_i, b_id_i, 0, b_resp_i, DecErr)
  `GDB_COV_RESP(cp_stats_write_okay, b_fire_i, b_id_i, 1, b_resp_i, Okay)
  `GDB_COV_RESP(cp_stats_write_slverr, b_fire_i, b_id_i, 1, b_resp_i, SlvErr)
  `GDB_COV_RESP(cp_stats_write_decerr, b_fire_i, b_id_i, 1, b_resp_i, DecErr)
  `GDB_COV_RESP(cp_mon_write_okay, b_fire_i, b_id_i, 2, b_resp_i, Okay)
  `GDB_COV_RESP(cp_mon_write_slverr, b_fire_i, b_id_i, 2, b_resp_i, SlvErr)
  `GDB_COV_RESP(cp_mon_write_decerr, b_fire_i, b_id_i, 2, b_resp_i, DecErr)

  `undef GDB_COV_RESP

  // ---------------------------------------------------------------------------
  // Control port, which answers OKAY or SLVERR only
  // ---------------------------------------------------------------------------
  cp_axil_read_okay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) axil_r_fire_i && axil_r_resp_i == Okay);

  cp_axil_read_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) axil_r_fire_i && axil_r_resp_i == SlvErr);

  cp_axil_write_okay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) axil_b_fire_i && axil_b_resp_i == Okay);

  cp_axil_write_slverr :
  cover property (@(posedge clk_i) disable iff (!rst_ni) axil_b_fire_i && axil_b_resp_i == SlvErr);

  // ---------------------------------------------------------------------------
  // Reset while samples flow
  // ---------------------------------------------------------------------------
  // Testbench-side samples of the cycle before, so the reset itself is seen
  logic live_q = 1'b0;
  logic traffic_q = 1'b0;

  always_ff @(posedge clk_i) begin
    live_q    <= rst_ni;
    traffic_q <= traffic_i;
  end

  cp_reset_mid_traffic :
  cover property (@(posedge clk_i) !rst_ni && live_q && traffic_q);

endmodule
