// -----------------------------------------------------------------------------
// gdb_top.f : source list of the tile
// -----------------------------------------------------------------------------

-f ${GDB_ROOT}/rtl/common.f
-f ${GDB_ROOT}/rtl/cmd/cmd.f
-f ${GDB_ROOT}/rtl/ingress/ingress.f
-f ${GDB_ROOT}/rtl/pfb_a/pfb_a.f
-f ${GDB_ROOT}/rtl/fft_a/fft_a.f
-f ${GDB_ROOT}/rtl/fdly/fdly.f
-f ${GDB_ROOT}/rtl/ctrn/ctrn.f
-f ${GDB_ROOT}/rtl/bfm/bfm.f
-f ${GDB_ROOT}/rtl/csc/csc.f
-f ${GDB_ROOT}/rtl/sw/sw.f
-f ${GDB_ROOT}/rtl/fft_s/fft_s.f
-f ${GDB_ROOT}/rtl/pfb_s/pfb_s.f
-f ${GDB_ROOT}/rtl/mon/mon.f
-f ${GDB_ROOT}/rtl/covar/covar.f
${GDB_ROOT}/rtl/gdb_top.sv
