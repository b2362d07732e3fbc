# -----------------------------------------------------------------------------
# gdb_bank.sby : bank changes and commit outcomes of gdb_cmd and gdb_bfm
# -----------------------------------------------------------------------------

# gdb_cmd_exec, gdb_cmd_sched and gdb_bfm run at full size, with the table
# port register of gdb_cmd between them and the RAMs of the beamformer tables
# holding no words. Step tags, ready pulses, the latched
# announcement, presets and every response are free, and descriptors come one
# at a time. The harness states that no commit is pending while a table write
# runs, that the sealed and active banks agree with the armed or applied
# commit, that the previous step read the active bank and that the
# beamformer's neighbour frame numbers match its step, so the prove task
# closes by induction at depth 3.
#
# The prove task leaves out a preset in the cycle of a decision point. The
# preset task allows it and searches to depth 12. It found a swap of step 0
# that gdb_cmd_sched cancelled in the cycle of a preset, so the swap now takes
# priority over the preset there.

[tasks]
prove
preset

[options]
prove: mode prove
prove: depth 3
preset: mode bmc
preset: depth 12
timeout 3000

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL --ignore-initial --top gdb_bank_formal -f bank.f
preset: read_slang -D FORMAL -D PRESET_AT_DECISION --ignore-initial --top gdb_bank_formal -f bank.f
setundef -undriven -anyseq
prep -top gdb_bank_formal

[files]
../rtl/gdb_pkg.sv
../rtl/common/gdb_assert.svh
../rtl/common/gdb_ram_pkg.sv
../rtl/common/gdb_secded_pkg.sv
../rtl/common/gdb_secded_enc.sv
../rtl/common/gdb_secded_dec.sv
../rtl/common/gdb_ram_sp.sv
../rtl/common/gdb_ram_sp_cell.sv
../rtl/common/gdb_ram_1r1w.sv
../rtl/common/gdb_ram_rf_cell.sv
../rtl/common/gdb_fifo.sv
../rtl/bfm/gdb_bfm_pkg.sv
../rtl/bfm/gdb_bfm_tables.sv
../rtl/bfm/gdb_bfm_dot.sv
../rtl/bfm/gdb_bfm.sv
../rtl/cmd/gdb_cmd_sched.sv
../rtl/cmd/gdb_cmd_exec.sv
../dv/macros/gdb_sim_macros.sv
gdb_sim_sram_free.sv
gdb_bank_formal.sv

[file bank.f]
gdb_pkg.sv
gdb_ram_pkg.sv
gdb_secded_pkg.sv
gdb_secded_enc.sv
gdb_secded_dec.sv
gdb_ram_sp.sv
gdb_ram_sp_cell.sv
gdb_ram_1r1w.sv
gdb_ram_rf_cell.sv
gdb_fifo.sv
gdb_bfm_pkg.sv
gdb_bfm_tables.sv
gdb_bfm_dot.sv
gdb_bfm.sv
gdb_cmd_sched.sv
gdb_cmd_exec.sv
gdb_sim_macros.sv
gdb_sim_sram_free.sv
gdb_bank_formal.sv
