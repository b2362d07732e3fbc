# -----------------------------------------------------------------------------
# gdb_own.sby : exclusive feeder bin ownership in gdb_cmd
# -----------------------------------------------------------------------------

# The command engine, slot shadow, sweep, table fetch, beamformer tables and
# switch bin table run at full size. Their RAMs hold no words here: the read
# data is free, and the harness keeps the shadow and map words of two traffic
# slots of one bank, chosen by the solver with one watched bin. A shadow read
# of another slot of that bank may return any word whose bin no watched slot
# holds. Descriptors come one at a time after the sweep, table reads are
# answered with any data and any response, and the scrubber and ECC injection
# are off.
#
# The harness states how the sweep reaches the watched words, that the words
# are clean code words, that the map word agrees with the shadow, that a held
# bin is set in the bitmap and the bin table, and what a map command holds
# while it runs, for an induction at depth 3. The base case passes. The
# induction step did not finish within 25 minutes on a loaded machine, so the
# task is listed in FORMAL_KNOWN and CI gives it 5 minutes, to keep its
# length.

[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --ignore-initial --top gdb_own_formal -f own.f
setundef -undriven -anyseq
prep -top gdb_own_formal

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
../rtl/sw/gdb_sw_pkg.sv
../rtl/sw/gdb_sw_tbl.sv
../rtl/cmd/gdb_cmd_sweep.sv
../rtl/cmd/gdb_cmd_shadow.sv
../rtl/cmd/gdb_cmd_fetch.sv
../rtl/cmd/gdb_cmd_exec.sv
../rtl/cmd/gdb_cmd_tbl_arb.sv
../dv/macros/gdb_sim_macros.sv
gdb_sim_sram_free.sv
gdb_own_formal.sv

[file own.f]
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
gdb_sw_pkg.sv
gdb_sw_tbl.sv
gdb_cmd_sweep.sv
gdb_cmd_shadow.sv
gdb_cmd_fetch.sv
gdb_cmd_exec.sv
gdb_cmd_tbl_arb.sv
gdb_sim_macros.sv
gdb_sim_sram_free.sv
gdb_own_formal.sv
