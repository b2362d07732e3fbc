# -----------------------------------------------------------------------------
# gdb_fifo.sby : order, count and hold proofs of gdb_fifo
# -----------------------------------------------------------------------------

[tasks]
flop_d4 flop
flop_d5 flop
ram_d4 ram
ram_d5 ram

[options]
mode prove
timeout 3000
flop: depth 24
ram: depth 3

[engines]
flop: abc pdr
ram: smtbmc bitwuzla

[script]
flop_d4: read_slang -D FORMAL --ignore-initial --top gdb_fifo_formal -G Depth=4 -G Width=8 -f fifo.f
flop_d5: read_slang -D FORMAL --ignore-initial --top gdb_fifo_formal -G Depth=5 -G Width=8 -f fifo.f
ram_d4: read_slang -D FORMAL --ignore-initial --top gdb_fifo_formal -G Depth=4 -G Width=1100 -G HeadLatency=2 -f fifo.f gdb_fifo_formal_bind.sv
ram_d5: read_slang -D FORMAL --ignore-initial --top gdb_fifo_formal -G Depth=5 -G Width=1100 -G HeadLatency=2 -f fifo.f gdb_fifo_formal_bind.sv
prep -top gdb_fifo_formal

[files]
../rtl/gdb_pkg.sv
../rtl/common/gdb_ram_pkg.sv
../rtl/common/gdb_assert.svh
../rtl/common/gdb_ram_rf_cell.sv
../rtl/common/gdb_ram_1r1w.sv
../rtl/common/gdb_fifo.sv
../dv/macros/gdb_sim_sram.sv
../dv/macros/gdb_sim_macros.sv
gdb_fifo_formal.sv
gdb_formal_probe.sv
gdb_fifo_formal_bind.sv

[file fifo.f]
gdb_pkg.sv
gdb_ram_pkg.sv
gdb_ram_rf_cell.sv
gdb_ram_1r1w.sv
gdb_fifo.sv
gdb_sim_sram.sv
gdb_sim_macros.sv
gdb_fifo_formal.sv
gdb_formal_probe.sv
