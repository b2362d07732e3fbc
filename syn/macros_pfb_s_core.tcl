# -----------------------------------------------------------------------------
# macros_pfb_s_core.tcl : macro placement of gdb_pfb_s.core
# -----------------------------------------------------------------------------
# Sourced by the flow's macro placement (MACRO_PLACEMENT_TCL). Positions are
# taken from the core area, so they follow the die the utilization gives.
#
# Every pin of these macros is on one long edge, on M4, so each macro gets a
# channel of its own in front of that edge and no two pin edges face each
# other. The lower row is in R0 and the upper row in MX. That puts the clock,
# address and write data pins of both rows next to the band between them,
# and the read data pins towards the die edge that holds their ports.

set channel   12.0
set stack_gap 4.0
set band      50.0

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set dbu   [[ord::get_db_tech] getDbUnitsPerMicron]

# Instance names keep the escapes of their bus brackets
proc gdb_macro {prefix} {
  foreach inst [[ord::get_db_block] getInsts] {
    set name [string map {\\ {}} [$inst getName]]
    if {[[$inst getMaster] getType] eq "BLOCK" && [string first $prefix $name] == 0} {
      return $inst
    }
  }
  error "macros_pfb_s_core.tcl: no macro under $prefix"
}

proc gdb_size {inst} {
  set master [$inst getMaster]
  set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
  return [list [expr {[$master getWidth] / double($dbu)}] \
            [expr {[$master getHeight] / double($dbu)}]]
}

proc gdb_place {inst x y orient} {
  log_cmd place_macro -macro_name [$inst getName] -location [list $x $y] \
    -orientation $orient
}

set hist {}
for {set bank 0} {$bank < 10} {incr bank} {
  lappend hist [gdb_macro "g_hist\[$bank\]."]
}
set coef {}
for {set tap 0} {$tap < 8} {incr tap} {
  lappend coef [gdb_macro "g_coef\[$tap\]."]
}
set fifo [gdb_macro "u_fifo."]

lassign [gdb_size [lindex $hist 0]] hist_w hist_h
lassign [gdb_size [lindex $coef 0]] coef_w coef_h
lassign [gdb_size $fifo]            fifo_w fifo_h

# -----------------------------------------------------------------------------
# Rows
# -----------------------------------------------------------------------------
# A row holds five history RAMs and two stacks of two coefficient RAMs, and
# the upper row the FIFO as well, each behind its channel.
set row_h [expr {max($hist_h, 2 * $coef_h + $stack_gap)}]
set row_w [expr {5 * ($channel + $hist_w) + 3 * $channel + 2 * $coef_w + $fifo_w}]

set core   [$block getCoreArea]
set core_x [expr {[$core xMin] / double($dbu)}]
set core_y [expr {[$core yMin] / double($dbu)}]
set core_w [expr {[$core dx] / double($dbu)}]
set core_h [expr {[$core dy] / double($dbu)}]

set x0     [expr {$core_x + ($core_w - $row_w) / 2}]
set low_y  [expr {$core_y + ($core_h - 2 * $row_h - $band) / 2}]
set high_y [expr {$low_y + $row_h + $band}]
if {$x0 < $core_x || $low_y < $core_y} {
  error "macros_pfb_s_core.tcl: core of $core_w by $core_h um is too small"
}

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
# Each row is aligned to the band, the lower one by its top edge
foreach row {0 1} y [list $low_y $high_y] orient {R0 MX} {
  set x [expr {$x0 + $channel}]
  foreach inst [lrange $hist [expr {5 * $row}] [expr {5 * $row + 4}]] {
    gdb_place $inst $x [expr {$row ? $y : $y + $row_h - $hist_h}] $orient
    set x [expr {$x + $hist_w + $channel}]
  }
  foreach stack {0 1} {
    set first [expr {4 * $row + 2 * $stack}]
    gdb_place [lindex $coef $first] $x $y $orient
    gdb_place [lindex $coef [expr {$first + 1}]] $x [expr {$y + $coef_h + $stack_gap}] $orient
    set x [expr {$x + $coef_w + $channel}]
  }
  if {$row} {
    gdb_place $fifo $x $y $orient
  }
}
