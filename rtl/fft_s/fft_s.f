// -----------------------------------------------------------------------------
// fft_s.f : inverse FFT sources
// -----------------------------------------------------------------------------

${GDB_ROOT}/rtl/fft_s/gdb_fft_s_pkg.sv
${GDB_ROOT}/rtl/fft_s/gdb_fft_s_twiddle.sv
${GDB_ROOT}/rtl/fft_s/gdb_fft_s_comm.sv
${GDB_ROOT}/rtl/fft_s/gdb_fft_s_bf.sv
${GDB_ROOT}/rtl/fft_s/gdb_fft_s.sv
