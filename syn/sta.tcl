# -----------------------------------------------------------------------------
# sta.tcl : slow-corner setup timing of a synthesized top
# -----------------------------------------------------------------------------

set root   $::env(GDB_ROOT)
set top    $::env(SYNTH_TOP)
set out    $::env(SYNTH_OUT)

# The netlist as synthesized, or with SYNTH_NETLIST the one of repair.tcl
set netlist $top
if {[info exists ::env(SYNTH_NETLIST)]} {
  set netlist $::env(SYNTH_NETLIST)
}

source $root/syn/libs.tcl

read_verilog $out/$netlist.v
link_design $top

# Before placement the synchronized reset is one unbuffered net, so the
# constraints cut it (gdb_top.sdc)
set gdb_pre_placement 1
read_sdc $root/syn/gdb_top.sdc

# Recovery and removal on the unbuffered reset tree are checked after layout
set sta_recovery_removal_checks_enabled 0

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
check_setup -verbose -no_clock -unconstrained_endpoints -loops

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 0
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 \
  -format end -digits 0
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -format end -digits 0
report_tns -digits 0
report_wns -digits 0

set leaf_cells [get_cells -hierarchical -filter is_hierarchical==0 *]
puts [format "summary %s cells %d wns %.0f ps tns %.0f ps" $netlist [llength $leaf_cells] \
  [worst_slack -max] [total_negative_slack -max]]

# -----------------------------------------------------------------------------
# Reset to the stream outputs
# -----------------------------------------------------------------------------
# The tile's synchronizer drives every unit reset from a clock edge, so in a
# unit built alone with cascade or feeder outputs the path from rst_ni through
# the clears of the port flops to those outputs is a clocked path. The enable
# copies of gdb_cmd_regs count as well, because they gate casc_in_tready_o in
# gdb_csc. These paths are timed here with the reset cut lifted and the clear
# arcs enabled, after the summary above.
set stream_outputs [get_ports -quiet {casc_out_t*_o casc_in_tready_o feed_t*_o enable_o*}]
if {[current_design] ne "gdb_top" && [llength $stream_outputs] > 0} {
  unset_path_exceptions -from [get_ports rst_ni]
  set sta_preset_clear_arcs_enabled 1
  report_checks -path_delay max -from [get_ports rst_ni] -to $stream_outputs \
    -fields {fanout cap slew} -digits 0
  set reset_paths [find_timing_paths -path_delay max -from [get_ports rst_ni] -to $stream_outputs]
  if {[llength $reset_paths] == 0} {
    error "sta.tcl: no path from rst_ni to the stream outputs"
  }
  puts [format "reset to stream outputs %s slack %.0f ps" $netlist \
    [get_property [lindex $reset_paths 0] slack]]
}
