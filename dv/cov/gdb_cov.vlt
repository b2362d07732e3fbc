// -----------------------------------------------------------------------------
// gdb_cov.vlt : coverage exclusions, each with its reason
// -----------------------------------------------------------------------------

`verilator_config

// Testbenches, cover points and macro models are outside the design
coverage_off -file "*/dv/*"
coverage_off -file "*verilated_std.sv"
