# -----------------------------------------------------------------------------
# unit.mk : gdb_fft_s unit test
# -----------------------------------------------------------------------------

UNIT_TESTS += test-fft_s

.PHONY: test-fft_s
test-fft_s:
	$(call FFT_UNIT_TEST,fft_s)
