# -----------------------------------------------------------------------------
# unit.mk : gdb_fft_a unit test
# -----------------------------------------------------------------------------

UNIT_TESTS += test-fft_a

.PHONY: test-fft_a
test-fft_a:
	$(call FFT_UNIT_TEST,fft_a)
