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
