# -----------------------------------------------------------------------------
# unit.mk : gdb_fft_a unit test
# -----------------------------------------------------------------------------

FFT_A_BUILD     := $(BUILD)/fft_a
FFT_A_MODEL_SRC := $(filter-out %/test_model.c,$(wildcard $(GDB_ROOT)/dv/model/*.c))

UNIT_TESTS += test-fft_a

.PHONY: test-fft_a
test-fft_a:
	@test -n "$(FFT_A_MODEL_SRC)" || { echo "test-fft_a: no C model in dv/model"; exit 1; }
	mkdir -p $(FFT_A_BUILD)/model
	cd $(FFT_A_BUILD)/model && gcc -O2 -std=c11 -D_DEFAULT_SOURCE -c $(FFT_A_MODEL_SRC)
	rm -f $(FFT_A_BUILD)/libgdb_model.a
	ar rcs $(FFT_A_BUILD)/libgdb_model.a $(FFT_A_BUILD)/model/*.o
	$(VERILATOR) $(VSIM_FLAGS) $(FFT_A_BUILD) -f rtl/common.f -f rtl/fft_a/fft_a.f \
	  dv/unit/fft_a/tb_gdb_fft_a.sv --top-module tb_gdb_fft_a -o Vtb_gdb_fft_a \
	  $(FFT_A_BUILD)/libgdb_model.a -LDFLAGS -lm
	$(FFT_A_BUILD)/Vtb_gdb_fft_a $(VRUN_FLAGS) +verilator+coverage+file+$(FFT_A_BUILD)/coverage.dat
