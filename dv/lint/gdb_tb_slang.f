// -----------------------------------------------------------------------------
// gdb_tb_slang.f : testbench slang waivers, each with its reason
// -----------------------------------------------------------------------------

// The command testbench presets one element of the counter array for a
// cycle with force and release, which Verilator simulates and the standard
// allows on nets only
-Wno-bad-procedural-force
