// -----------------------------------------------------------------------------
// fft_a.f : analysis FFT sources
// -----------------------------------------------------------------------------

${GDB_ROOT}/rtl/fft_a/gdb_fft_a_pkg.sv
${GDB_ROOT}/rtl/fft_a/gdb_fft_a_twiddle.sv
${GDB_ROOT}/rtl/fft_a/gdb_fft_a_bf.sv
${GDB_ROOT}/rtl/fft_a/gdb_fft_a_rot.sv
${GDB_ROOT}/rtl/fft_a/gdb_fft_a.sv
