# -----------------------------------------------------------------------------
# gdb_own.sby : exclusive feeder bin ownership in gdb_cmd
# -----------------------------------------------------------------------------

# The command engine, slot shadow, sweep, table fetch, table port order and
# output register, beamformer tables and switch bin table run at the reduced configuration
# (GDB_REDUCED, 512 traffic slots and 512 feeder bins). Their RAMs hold no
# words here: the read data is free, and the harness keeps the shadow and map
# words of two traffic slots of one bank, chosen by the solver with one
# watched bin. A shadow read of another slot of that bank may return any word
# whose bin no watched slot holds. Descriptors come one at a time after the
# sweep, table reads are answered with any data and any response, and the
# scrubber and ECC injection are off.
#
# The harness states how the sweep reaches the watched words, that the words
# are clean code words, that the map word agrees with the shadow, that a held
# bin is set in the bitmap and the bin table, which table writes a map has in
# flight through the port and bin table registers, and what a map command holds
# while it runs. The properties are sampled at the clock, so depth 2 is a
# one-step induction on them. Bitwuzla closes it in two to four minutes on a
# loaded machine. Yices did not finish the same step in 10 minutes, nor a
# 32-bit SECDED decode of a clean word in 5, which bitwuzla proves in seconds.

[options]
mode prove
depth 2
timeout 1200

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D GDB_REDUCED --ignore-initial --top gdb_own_formal -f own.f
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
