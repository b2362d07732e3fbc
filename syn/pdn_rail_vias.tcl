# -----------------------------------------------------------------------------
# pdn_rail_vias.tcl : platform power grid with spaced rail vias
# -----------------------------------------------------------------------------
# The platform grid stitches the M1 and M2 followpins with V1 cuts at the
# minimum cut pitch of 36 nm, about 100 cuts per um2 of rows. Each detailed
# routing worker keeps its own copy of the cuts near it until its batch ends,
# so these cuts fill much of the router's memory. The platform grid is
# sourced unchanged, and only its M1-M2 connection takes the cut pitch in um
# of GDB_RAIL_CUT_PITCH, through a wrapper around add_pdn_connect.

rename add_pdn_connect gdb_platform_add_pdn_connect

proc add_pdn_connect {args} {
  set layers [lindex $args [expr {[lsearch -exact $args -layers] + 1}]]
  if {$layers eq {M1 M2}} {
    lappend args -cut_pitch $::env(GDB_RAIL_CUT_PITCH)
  }
  gdb_platform_add_pdn_connect {*}$args
}

source $::env(PLATFORM_DIR)/openRoad/pdn/grid_strategy-M1-M2-M5-M6.tcl

rename add_pdn_connect ""
rename gdb_platform_add_pdn_connect add_pdn_connect
