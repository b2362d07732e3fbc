# -----------------------------------------------------------------------------
# elab.tcl : Yosys elaboration checks of gdb_top
# -----------------------------------------------------------------------------
yosys -import

set root   $::env(GDB_ROOT)
set libdir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Memory macros are black boxes here
foreach macro {
  fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64
  fakeram7_256x34 fakeram7_256x32 fakeram7_128x64 fakeram7_64x256
  fakeram7_64x28 fakeram7_64x25 fakeram7_64x21
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
} {
  read_liberty -lib $libdir/$macro.lib
}

read_slang -D SYNTHESIS -f $root/rtl/gdb_top.f --top gdb_top
yosys hierarchy -check -top gdb_top
yosys proc

# Latches, loops, undriven and multiply driven nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
yosys tee -q -o $::env(ELAB_OUT)/stat.txt stat
