# -----------------------------------------------------------------------------
# unit.mk : gdb_fft_s unit test
# -----------------------------------------------------------------------------

FFT_S_BUILD     := $(BUILD)/fft_s
FFT_S_MODEL_SRC := $(filter-out %/test_model.c,$(wildcard $(GDB_ROOT)/dv/model/*.c))

UNIT_TESTS += test-fft_s

.PHONY: test-fft_s
test-fft_s:
	@test -n "$(FFT_S_MODEL_SRC)" || { echo "test-fft_s: no C model in dv/model"; exit 1; }
	mkdir -p $(FFT_S_BUILD)/model
	cd $(FFT_S_BUILD)/model && gcc -O2 -std=c11 -D_DEFAULT_SOURCE -c $(FFT_S_MODEL_SRC)
	rm -f $(FFT_S_BUILD)/libgdb_model.a
	ar rcs $(FFT_S_BUILD)/libgdb_model.a $(FFT_S_BUILD)/model/*.o
	$(VERILATOR) $(VSIM_FLAGS) $(FFT_S_BUILD) -f rtl/common.f -f rtl/fft_s/fft_s.f \
	  dv/unit/fft_s/tb_gdb_fft_s.sv --top-module tb_gdb_fft_s -o Vtb_gdb_fft_s \
	  $(FFT_S_BUILD)/libgdb_model.a -LDFLAGS -lm
	$(FFT_S_BUILD)/Vtb_gdb_fft_s $(VRUN_FLAGS) +verilator+coverage+file+$(FFT_S_BUILD)/coverage.dat
