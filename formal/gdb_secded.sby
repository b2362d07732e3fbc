# -----------------------------------------------------------------------------
# gdb_secded.sby : correction and detection proofs of the SECDED codes
# -----------------------------------------------------------------------------

[tasks]
data32
data36

[options]
mode prove
timeout 900
depth 1

[engines]
smtbmc bitwuzla

[script]
data32: read_slang -D FORMAL --top gdb_secded_formal -G DataW=32 -f secded.f
data36: read_slang -D FORMAL --top gdb_secded_formal -G DataW=36 -f secded.f
prep -top gdb_secded_formal

[files]
../rtl/common/gdb_assert.svh
../rtl/common/gdb_secded_pkg.sv
../rtl/common/gdb_secded_enc.sv
../rtl/common/gdb_secded_dec.sv
gdb_secded_formal.sv

[file secded.f]
gdb_secded_pkg.sv
gdb_secded_enc.sv
gdb_secded_dec.sv
gdb_secded_formal.sv
