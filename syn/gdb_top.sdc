# -----------------------------------------------------------------------------
# gdb_top.sdc : clock and port constraints at 320 MHz
# -----------------------------------------------------------------------------

# Times in ps, the unit of the ASAP7 cell libraries. The flow reads the period
# from the clk_period line.
set clk_period 3125

create_clock -name clk -period $clk_period [get_ports clk_i]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Every partner of a port is synchronous logic on the same clock, another
# chip for the tile and a neighbouring unit when a unit is built alone. The
# maximum delays give the partner a third of the period for its
# clock-to-output, setup and wiring. The partner's flop sits behind a clock
# tree like this one, so its data leaves no earlier than that tree's insertion
# delay (about 100 ps in these layouts) plus its fastest clock-to-output
# (about 50 ps) after the edge at the clock port, which is the minimum input
# delay. The negative minimum output delay is the partner's hold time.
set in_max  1040
set in_min  150
set out_max 1040
set out_min -50

# The tile by interface. A unit has one group of every port but the clock,
# its reset included, because the tile's synchronizer drives that reset.
if {[current_design] eq "gdb_top"} {
  set port_groups {
    element  {elem_*}
    casc_in  {casc_in_*}
    casc_out {casc_out_*}
    feeder   {feed_*}
    axil     {s_axil_*}
    axi      {m_axi_*}
    irq      {irq_o}
  }
  set free_ports {clk_i rst_ni}
} else {
  set port_groups {unit {*}}
  set free_ports {clk_i}
}

array set constrained {}
foreach {group pattern} $port_groups {
  set inputs  {}
  set outputs {}
  foreach port [get_ports -quiet $pattern] {
    set name [get_full_name $port]
    if {[lsearch -exact $free_ports $name] >= 0} {
      continue
    }
    if {[get_property $port direction] eq "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
    set constrained($name) $group
  }
  if {[llength $inputs] + [llength $outputs] == 0} {
    error "gdb_top.sdc: no port matches $pattern ($group)"
  }
  if {[llength $inputs] > 0} {
    set_input_delay -max $in_max -clock clk $inputs
    set_input_delay -min $in_min -clock clk $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $out_max -clock clk $outputs
    set_output_delay -min $out_min -clock clk $outputs
  }
}

# Every port but the clock and the tile's reset must sit in one group above
foreach port [get_ports *] {
  set name [get_full_name $port]
  if {[lsearch -exact $free_ports $name] < 0 && ![info exists constrained($name)]} {
    error "gdb_top.sdc: port $name has no input or output delay"
  }
}

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# The tile's rst_ni may change at any time and reaches only the first of the
# two synchronizer flops of u_rst_sync, so that port has no timing relation to
# the clock.
if {[current_design] eq "gdb_top"} {
  set_false_path -from [get_ports rst_ni]
}

# The synchronized reset is timed in layout, where it is buffered after
# placement and its recovery and removal checks hold. Synthesis before
# placement leaves it one unbuffered net of several thousand loads that would
# swamp every report, so that run alone sets gdb_pre_placement and cuts it, at
# the synchronizer of the tile or at the reset port of a unit.
if {[info exists ::gdb_pre_placement] && $::gdb_pre_placement} {
  set reset_sync [get_cells -quiet u_rst_sync/*]
  if {[llength $reset_sync] > 0} {
    set_false_path -from $reset_sync
  }
  set_false_path -from [get_ports -quiet rst_ni]
}
