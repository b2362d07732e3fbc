# -----------------------------------------------------------------------------
# gdb_cal.sby : calibration adoption rules of gdb_ingress and gdb_cmd_cal
# -----------------------------------------------------------------------------

# gdb_ingress and gdb_cmd_cal run at full size, joined as in gdb_cmd and
# gdb_top, with the delay line RAMs holding no words. CAL_ADOPT writes with
# NEXT and CAL_FRAME, ENABLED, PRESET_ARM with FRAME_PRESET, the standby set,
# the lane enables, the element streams, the fine delay output and the reset
# are free. Frame starts are taken from the ingress. The harness keeps the
# adoption rules of the interface as a model (pending adoption, set bit,
# IN_FLIGHT, code and frame count) and checks the status, the outcome
# pulses, the interrupts and the active set against it, with supporting
# invariants that tie the model to the pending and enable state of both
# units. The properties are sampled at the clock, so the prove task is a
# one-step induction at depth 2. It closes in about 10 seconds, and the
# cover task reaches every outcome within 7 cycles of reset.
#
# Two inputs are held to what the register port and the datapath allow. No
# CAL_ADOPT write lands in the first cycle with ENABLED low, because only a
# CTRL write clears ENABLED and the port applies one write in two cycles.
# With such a write the ingress still judges it as enabled and reports
# CANCELLED where the rules give an adoption at once. No fine delay sample
# comes in the cycle after an adoption.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --ignore-initial --top gdb_cal_formal -f cal.f
setundef -undriven -anyseq
prep -top gdb_cal_formal

[files]
../rtl/gdb_pkg.sv
../rtl/common/gdb_assert.svh
../rtl/common/gdb_ram_pkg.sv
../rtl/common/gdb_ram_1r1w.sv
../rtl/common/gdb_ram_rf_cell.sv
../rtl/common/gdb_fifo.sv
../rtl/ingress/gdb_ingress_pkg.sv
../rtl/ingress/gdb_ingress_cmul.sv
../rtl/ingress/gdb_ingress.sv
../rtl/cmd/gdb_cmd_cal.sv
../dv/macros/gdb_sim_macros.sv
gdb_sim_sram_free.sv
gdb_cal_formal.sv

[file cal.f]
gdb_pkg.sv
gdb_ram_pkg.sv
gdb_ram_1r1w.sv
gdb_ram_rf_cell.sv
gdb_fifo.sv
gdb_ingress_pkg.sv
gdb_ingress_cmul.sv
gdb_ingress.sv
gdb_cmd_cal.sv
gdb_sim_macros.sv
gdb_sim_sram_free.sv
gdb_cal_formal.sv
