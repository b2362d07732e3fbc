# -----------------------------------------------------------------------------
# gdb_m38.eqy : gdb_cmd_fetch against mutant row m38
# -----------------------------------------------------------------------------

# Run by eqy_mutant.sh from a folder holding rtl/ (the original tree) and
# gate/gdb_cmd_fetch.sv (the mutated copy). Every flop starts at its reset
# value, zero, in both designs.
#
# The mutant changes error_d, which reaches only the RREADY flop. Proving
# that flop equal needs what the fetch state holds (no beat is buffered after
# an error, and the beat buffer has room whenever RREADY is set), so the
# control state is left unmatched and each design keeps its own copy inside
# the partition. The beat words, addresses and counters stay matched.

[gold]
read_slang -D SYNTHESIS -I rtl/common rtl/gdb_pkg.sv rtl/common/gdb_ram_pkg.sv rtl/common/gdb_secded_pkg.sv rtl/common/gdb_secded_enc.sv rtl/common/gdb_ram_1r1w.sv rtl/common/gdb_ram_rf_cell.sv rtl/common/gdb_fifo.sv rtl/cmd/gdb_cmd_fetch.sv --top gdb_cmd_fetch
prep -flatten -top gdb_cmd_fetch
memory_map
opt_clean
setundef -init -zero

[gate]
read_slang -D SYNTHESIS -I rtl/common rtl/gdb_pkg.sv rtl/common/gdb_ram_pkg.sv rtl/common/gdb_secded_pkg.sv rtl/common/gdb_secded_enc.sv rtl/common/gdb_ram_1r1w.sv rtl/common/gdb_ram_rf_cell.sv rtl/common/gdb_fifo.sv gate/gdb_cmd_fetch.sv --top gdb_cmd_fetch
prep -flatten -top gdb_cmd_fetch
memory_map
opt_clean
setundef -init -zero

[match *]
gold-nomatch error_d
gold-nomatch error_q
gold-nomatch r_ready_q
gold-nomatch count_d
gold-nomatch push
gold-nomatch fifo_pop
gold-nomatch fifo_valid
gold-nomatch fifo_ready
gold-nomatch fifo_count
gold-nomatch emit
gold-nomatch unit_q
gold-nomatch word_q
gold-nomatch beat_q
gold-nomatch wload_q
gold-nomatch active_q
gold-nomatch last_word
gold-nomatch unit_end
gold-nomatch stored
gold-nomatch unit_beats
gold-nomatch r_fire
gold-nomatch beat_error
gold-nomatch finish
gold-nomatch u_beats.count_*
gold-nomatch u_beats.push
gold-nomatch u_beats.pop
gold-nomatch u_beats.in_valid_i
gold-nomatch u_beats.out_ready_i
gold-nomatch u_beats.flush_i
gold-nomatch u_beats.out_valid_o
gold-nomatch u_beats.in_ready_o

[strategy pdr]
use sby
engine abc pdr
timeout 900
