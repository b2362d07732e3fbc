# -----------------------------------------------------------------------------
# pnr_report.tcl : per-corner sign-off figures after routing
# -----------------------------------------------------------------------------
# Sourced by the flow's final report, with the design loaded and the
# extracted parasitics read.

set report_path $::env(REPORTS_DIR)/6_gdb_signoff.rpt
set report [open $report_path w]

# A path object gives its slack in seconds, where worst_slack gives ps
proc slack_or_none {paths} {
  if {[llength $paths] == 0} {
    return none
  }
  return [format "%.1f" [expr {[[lindex $paths 0] slack] * 1e12}]]
}

# -----------------------------------------------------------------------------
# Timing per corner
# -----------------------------------------------------------------------------
# Recovery and removal of the buffered reset are reported apart, so a reset
# tree that dropped out of timing shows as none instead of passing.
set async_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  set setup     [worst_slack -corner $corner -max]
  set hold      [worst_slack -corner $corner -min]
  set setup_tns [total_negative_slack -corner $corner -max]
  set hold_tns  [total_negative_slack -corner $corner -min]
  set recovery  [slack_or_none [find_timing_paths -path_delay max -corner $corner -to $async_pins]]
  set removal   [slack_or_none [find_timing_paths -path_delay min -corner $corner -to $async_pins]]
  puts $report [format "corner %s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f\
    recovery_ws %s removal_ws %s" $corner $setup $setup_tns $hold $hold_tns $recovery $removal]
}
puts $report "async_pins [llength $async_pins]"

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
set block    [ord::get_db_block]
set signals  0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signals
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "signal_nets $signals unrouted_nets $unrouted"

# -----------------------------------------------------------------------------
# Cells
# -----------------------------------------------------------------------------
# Physical-only cells (taps, fillers, decaps) are left out of the count
set physical [find_physical_only_masters]
set std_cells 0
set macros    0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getName] ni $physical} {
    incr std_cells
  }
}
puts $report "std_cells $std_cells macros $macros"

# Worst path of each kind at each corner, for failing-path cases
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    puts $report "\npath $corner $delay"
    close $report
    report_checks -path_delay $delay -corner $corner -fields {fanout} -digits 1 \
      >> $report_path
    set report [open $report_path a]
  }
}
close $report
