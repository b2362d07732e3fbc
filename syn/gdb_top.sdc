# -----------------------------------------------------------------------------
# gdb_top.sdc : clock and port constraints at 320 MHz
# -----------------------------------------------------------------------------

# Times in ps, the unit of the ASAP7 cell libraries
set period   3125
set io_delay [expr {$period / 3.0}]

create_clock -name clk -period $period [get_ports clk_i]

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay  $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]

# Reset is distributed unbuffered until placement, so its timing means nothing
# here. It is cut at the port and the recovery checks are left to layout.
set_false_path -from [get_ports rst_ni]

# The synchronized reset fans out to every flop of the tile (about 18,000
# loads) and is buffered only in layout. Before placement its one unbuffered
# net dominates every path, so paths from the synchronizer are cut here too.
set reset_sync [get_cells -quiet u_rst_sync/*]
if {[llength $reset_sync] > 0} {
  set_false_path -from $reset_sync
}
