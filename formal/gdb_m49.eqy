# -----------------------------------------------------------------------------
# gdb_m49.eqy : gdb_covar under gdb_cmd_exec against mutant row m49
# -----------------------------------------------------------------------------

# Run by eqy_mutant.sh from a folder holding rtl/, formal/ and dv/macros/ of
# the tree and gate/gdb_covar_acc.sv (the mutated copy). The harness
# gdb_covar_eqy feeds gdb_covar from gdb_cmd_exec. The RAM macros are the flop
# model of the proofs, every flop starts at zero in both designs, and reset is
# a free input.
#
# busy_o of gdb_covar_acc reaches only pipe_busy and, through read_start, the
# window state and the entry readout. Those nets are left unmatched. They
# agree only while every run of pairs is at least three long, so the
# partitions reading them are amended with the valid stages from the pair
# sequencer to the RAM write, the run counters and the slot count. gdb_covar
# alone is not equal: a command of one slot, which its CommandInRange
# assertion forbids, gives a run of one pair. The slot count therefore comes
# from the command register of gdb_cmd_exec and the field checks that load it,
# amended as well.

[gold]
read_slang -D SYNTHESIS -I rtl/common rtl/gdb_pkg.sv rtl/common/gdb_secded_pkg.sv rtl/common/gdb_ram_pkg.sv rtl/common/gdb_secded_enc.sv rtl/common/gdb_secded_dec.sv rtl/common/gdb_ram_1r1w.sv rtl/common/gdb_ram_rf_cell.sv rtl/common/gdb_fifo.sv dv/macros/gdb_sim_macros.sv formal/gdb_sim_sram_formal.sv rtl/cmd/gdb_cmd_exec.sv rtl/covar/gdb_covar_pkg.sv rtl/covar/gdb_covar_seq.sv rtl/covar/gdb_covar_cmul.sv rtl/covar/gdb_covar_acc.sv rtl/covar/gdb_covar.sv formal/gdb_covar_eqy.sv --top gdb_covar_eqy
prep -flatten -top gdb_covar_eqy
memory_map
opt_clean
setundef -init -zero

[gate]
read_slang -D SYNTHESIS -I rtl/common rtl/gdb_pkg.sv rtl/common/gdb_secded_pkg.sv rtl/common/gdb_ram_pkg.sv rtl/common/gdb_secded_enc.sv rtl/common/gdb_secded_dec.sv rtl/common/gdb_ram_1r1w.sv rtl/common/gdb_ram_rf_cell.sv rtl/common/gdb_fifo.sv dv/macros/gdb_sim_macros.sv formal/gdb_sim_sram_formal.sv rtl/cmd/gdb_cmd_exec.sv rtl/covar/gdb_covar_pkg.sv rtl/covar/gdb_covar_seq.sv rtl/covar/gdb_covar_cmul.sv gate/gdb_covar_acc.sv rtl/covar/gdb_covar.sv formal/gdb_covar_eqy.sv --top gdb_covar_eqy
prep -flatten -top gdb_covar_eqy
memory_map
opt_clean
setundef -init -zero

# One partition per net rather than per bit, a seventh as many runs
[collect *]
join *

[match *]
gold-nomatch u_covar.u_acc.busy_o
gold-nomatch u_covar.acc_busy
gold-nomatch u_covar.pipe_busy
gold-nomatch u_covar.read_start
gold-nomatch u_covar.u_acc.read_start_i

# Every name of a net is listed, because eqy may pick any of them. slots_q is
# also named by its field in wr_o.
[partition *]
# Accumulator stages
amend u_covar.u_acc.write_valid_q,u_covar.u_acc.ram_we,u_covar.u_acc.u_ram.we_i
amend u_covar.u_acc.low_valid_q
amend u_covar.u_acc.prod_valid_q
# Multiplier stages
amend u_covar.mul_busy,u_covar.u_cmul.busy_o
amend u_covar.u_cmul.prod_valid_q,u_covar.u_cmul.valid_o,u_covar.mul_valid,u_covar.u_acc.valid_i
amend u_covar.u_cmul.half_valid_q
amend u_covar.u_cmul.mul_valid_q
# Pair sequencer
amend u_covar.seq_busy,u_covar.u_seq.busy_o
amend u_covar.u_seq.valid_q,u_covar.u_seq.valid_o,u_covar.seq_valid,u_covar.u_cmul.valid_i
amend u_covar.u_seq.run_q
amend u_covar.u_seq.run_end,u_covar.u_seq.row_end,u_covar.u_seq.last
amend u_covar.u_seq.row_q
amend u_covar.u_seq.col_q
# Slot count and its command
amend u_covar.slots_q,u_covar.u_seq.slots_i*,u_covar.wr_o,wr_o
amend u_exec.cov_cmd_q,u_exec.cov_cmd_o,cov_cmd,u_covar.cmd_i
amend u_exec.cov_accept,u_exec.action
amend u_exec.cov_slots,u_exec.cov_span,u_exec.cov_first,u_exec.cov_last
amend u_exec.cov_bad_field,u_exec.cov_few_slots,u_exec.cov_many_slots

[strategy pdr]
use sby
engine abc pdr
timeout 900
