# -----------------------------------------------------------------------------
# gdb_csc_progress.sby : progress proof of the gdb_csc local FIFO head
# -----------------------------------------------------------------------------

# The real local FIFO is kept, the upstream block is cut at its outputs and
# left free, and the downstream is always ready. The local stream is made of
# whole steps, beats 0 to 1,151 in order, as the beamformer sends them. Frame
# and step stay at zero, because the unit only compares them with the open
# output step.
#
# With the downstream ready the output registers advance in every cycle, so a
# head beat that is next in the output step counts one wait cycle per cycle.
# It leaves alone when the count reaches 79, or earlier when the FIFO holds 79
# beats or the upstream settles it. The FIFO read latency is spent before the
# beat reaches the head, so the longest wait is 79 cycles and the beat leaves
# in the 80th. The bound is therefore 80. A bounded search with a bound of 79
# fails at depth 84, on the first beat after reset.
#
# The harness states what the FIFO holds (the last beats sent, in order, never
# 80 of them) and that an open output step expects the beat at the head, so
# the proof closes by induction at depth 3.
#
# The former bound of 88 failed at depth 94 with the local stream free. That
# trace sends beat 0 twice. The first copy opens a step, and the second then
# waits while filler beats complete the step, for up to 1,151 cycles. In the
# chip a gap in the local beat numbers follows only a beat lost to a full
# local FIFO, which takes downstream stalls beyond the FIFO room.

[options]
mode prove
depth 3
timeout 3000

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --ignore-initial --top gdb_csc_formal -G WaitBound=80 -f csc.f
cutpoint w:u_dut.up_valid w:u_dut.up w:u_dut.up_discard w:u_dut.up_discard_second
cutpoint w:u_dut.up_empty
prep -top gdb_csc_formal

[files]
../rtl/gdb_pkg.sv
../rtl/common/gdb_assert.svh
../rtl/common/gdb_ram_pkg.sv
../rtl/common/gdb_ram_1r1w.sv
../rtl/common/gdb_ram_rf_cell.sv
../rtl/common/gdb_fifo.sv
../rtl/csc/gdb_csc_pkg.sv
../rtl/csc/gdb_csc_up.sv
../rtl/csc/gdb_csc.sv
../dv/macros/gdb_sim_macros.sv
gdb_sim_sram_packed.sv
gdb_csc_formal.sv
gdb_formal_probe.sv
gdb_csc_fifo_bind.sv

[file csc.f]
gdb_pkg.sv
gdb_ram_pkg.sv
gdb_ram_1r1w.sv
gdb_ram_rf_cell.sv
gdb_fifo.sv
gdb_csc_pkg.sv
gdb_csc_up.sv
gdb_csc.sv
gdb_sim_macros.sv
gdb_sim_sram_packed.sv
gdb_csc_formal.sv
gdb_formal_probe.sv
gdb_csc_fifo_bind.sv
