// -----------------------------------------------------------------------------
// gdb_lint.vlt : lint waivers, each with its reason
// -----------------------------------------------------------------------------

`verilator_config

// The package holds every dimension of the product, and not every unit uses all
lint_off -rule UNUSEDPARAM -file "*/rtl/gdb_pkg.sv"

// Macro choice functions are evaluated at elaboration only
lint_off -rule UNUSEDPARAM -file "*/rtl/common/gdb_ram_pkg.sv"

// One file holds the models of every macro shape
lint_off -rule DECLFILENAME -file "*/dv/macros/gdb_sim_macros.sv"

// The disable iff clause of every assertion reads the asynchronous reset as data
lint_off -rule SYNCASYNCNET

// One clock drives both ports of the register file models
lint_off -rule UNUSEDSIGNAL -file "*/dv/macros/gdb_sim_macros.sv"
