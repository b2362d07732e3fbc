// -----------------------------------------------------------------------------
// gdb_tb_edge_mon.sv : stream outputs change only at clock edges
// -----------------------------------------------------------------------------

module gdb_tb_edge_mon
  import gdb_pkg::*;
(
    input logic                  clk_i,
    input logic                  casc_in_tready_i,
    input logic                  casc_out_tvalid_i,
    input logic [CascTdataW-1:0] casc_out_tdata_i,
    input logic [CascTuserW-1:0] casc_out_tuser_i,
    input logic                  casc_out_tlast_i,
    input logic                  feed_tvalid_i,
    input logic [FeedTdataW-1:0] feed_tdata_i,
    input logic [FeedTuserW-1:0] feed_tuser_i,
    input logic                  feed_tlast_i
);

  import "DPI-C" function void tb_error();

  int unsigned failures = 0;
  realtime     edge_time = 0.0;

  always @(posedge clk_i) edge_time = $realtime;

  // Power-up values settle at time 0, before the first edge, so changes
  // there are not checked
  function automatic void check(input string port);
    if ($realtime == 0.0 || $realtime == edge_time) return;
    failures++;
    tb_error();
    if (failures <= 20) begin
      $display("ERROR: [%0t] %m: %s changed %0t after the last rising edge of clk_i", $realtime,
               port, $realtime - edge_time);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Watched ports
  // ---------------------------------------------------------------------------
  always @(casc_in_tready_i) check("casc_in_tready_o");
  always @(casc_out_tvalid_i) check("casc_out_tvalid_o");
  always @(casc_out_tdata_i) check("casc_out_tdata_o");
  always @(casc_out_tuser_i) check("casc_out_tuser_o");
  always @(casc_out_tlast_i) check("casc_out_tlast_o");
  always @(feed_tvalid_i) check("feed_tvalid_o");
  always @(feed_tdata_i) check("feed_tdata_o");
  always @(feed_tuser_i) check("feed_tuser_o");
  always @(feed_tlast_i) check("feed_tlast_o");

endmodule
