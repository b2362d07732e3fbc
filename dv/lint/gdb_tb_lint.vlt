// -----------------------------------------------------------------------------
// gdb_tb_lint.vlt : testbench lint waivers, each with its reason
// -----------------------------------------------------------------------------

`verilator_config

// Testbench processes keep their own bookkeeping in blocking assignments
// inside clocked blocks, and read it back in the same process
lint_off -rule BLKSEQ -file "*dv/*"

// Testbench variables start from a declared value and tests then change them
lint_off -rule PROCASSINIT -file "*dv/*"

// Opcodes, flags and int counts are zero-extended into 32-bit words and into
// 64-bit cycle arithmetic on purpose
lint_off -rule WIDTHEXPAND -file "*dv/*"

// DPI results, tags and beats arrive as whole words of which one field is read
lint_off -rule UNUSEDSIGNAL -file "*dv/*" -match "Bits of *"

// commit_exec checks a commit's status against the model itself, so these
// tests discard the copy it returns
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gdb_tests_commit.svh" -match "*not used: 'st'"

// ring_commit returns the execution window, which these callers do not need
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gdb_tests_commit.svh" -match "*not used: 'lo'"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gdb_tests_commit.svh" -match "*not used: 'hi'"

// peek polls a register and drops the response on purpose
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/common/gdb_axil_drv.sv" -match "*not used: 'resp'"

// The command library defines every register offset and status code, and
// each testbench uses a subset
lint_off -rule UNUSEDPARAM -file "*dv/tb/common/gdb_cmd_lib.svh"

// Each tile of the chain testbench checks its own feeder output, and no test
// reads the interrupt line, so these tile outputs end at the testbench
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/chain/gdb_tb_chain.sv" -match "*not used: 'feed_*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/chain/gdb_tb_chain.sv" -match "*not used: 'irq'"

// The memory model counts write beats per ID for the top testbench, which
// reads them by hierarchical reference
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/common/gdb_axi_mem.sv" -match "*not used: 'wr_len_id'"

// The SECDED column table serves the units outside some unit testbenches
lint_off -rule UNUSEDPARAM -file "*rtl/common/gdb_secded_pkg.sv"

// The command testbench waits on descriptors whose detail field and ring
// index it does not need
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/cmd/tb_cmd.sv" -match "*not used: 'detail'"
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/cmd/tb_cmd.sv" -match "*not used: 'index'"

// Every checker process of the command testbench counts into one error total
lint_off -rule MULTIDRIVENPROC -file "*dv/unit/cmd/tb_cmd.sv" -match "*'errors'"

// Descriptor builders name their argument after the commit frame field, and
// the command testbench keeps a frame counter of the same name
lint_off -rule VARHIDDEN -file "*dv/tb/common/gdb_cmd_lib.svh" -match "*'frame'"
lint_off -rule VARHIDDEN -file "*dv/unit/cmd/tb_cmd.sv" -match "*'frame'"

// The cascade unit testbench adds with saturation and ignores the flag
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/csc/tb_gdb_csc.sv" -match "*not used: 'dummy'"

// The beamformer unit testbench has no scrubber on the scrub port
lint_off -rule PINCONNECTEMPTY -file "*dv/unit/bfm/tb_gdb_bfm.sv" -match "*'scrub_rsp_o'"

// Class members read through handles held in queues are not followed by the
// lint, and the step records are classes local to their testbench
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/fft_?/tb_gdb_fft_?.sv" -match "*not driven, nor used: *"
lint_off -rule DECLFILENAME -file "*dv/unit/fft_?/tb_gdb_fft_?.sv" -match "*'step_rec'"
lint_off -rule VARHIDDEN -file "*dv/unit/fft_a/tb_gdb_fft_a.sv" -match "*'scale'"

// The monitor unit testbench preloads the accumulators by hierarchical
// assignment
lint_off -rule MULTIDRIVEN -file "*rtl/mon/gdb_mon_mac.sv" -match "*'sums_q'"

// The analysis bank testbench passes its raw samples through the model
// ingress at unit gain, where no sample saturates
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/pfb_a/tb_gdb_pfb_a.sv" -match "*not used: 'ingress_sat'"

// The keep mask is read through the ref argument of drive_step, which the
// lint does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/unit/sw/tb_gdb_sw.sv" -match "*not used: 'keep'"

// cmd_flush checks every status word in memory, and commit needs no detail,
// so they drop the copies cmd_wait returns
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/chain/gdb_tb_chain_tile.sv" -match "*not used: 'status'"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/chain/gdb_tb_chain_tile.sv" -match "*not used: 'detail'"

// The next free bin is read and advanced through the inout argument of
// scrub_map_rows, which the lint does not follow
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/gdb_tests_scrub.svh" -match "*not used: 'bin'"
