# -----------------------------------------------------------------------------
# dv/unit/scrub/unit.mk : scrubber testbench
# -----------------------------------------------------------------------------

SCRUB_TB_DIR := $(GDB_ROOT)/dv/unit/scrub
SCRUB_RTL    := $(GDB_ROOT)/rtl/bfm/gdb_bfm_pkg.sv $(GDB_ROOT)/rtl/bfm/gdb_bfm_tables.sv \
                $(GDB_ROOT)/rtl/cmd/gdb_cmd_shadow.sv $(GDB_ROOT)/rtl/cmd/gdb_cmd_scrub.sv

UNIT_TESTS += test-scrub

.PHONY: test-scrub
test-scrub:
	@mkdir -p $(BUILD)/scrub
	$(VERILATOR) $(VSIM_FLAGS) $(BUILD)/scrub --timescale 1ns/1ps -f $(GDB_ROOT)/rtl/common.f $(SCRUB_RTL) \
	  $(SCRUB_TB_DIR)/tb_gdb_scrub.sv $(MODEL_C) -CFLAGS "-I$(GDB_ROOT)/dv/model" \
	  -LDFLAGS -lm --top-module tb_gdb_scrub -o tb_gdb_scrub
	$(BUILD)/scrub/tb_gdb_scrub $(VRUN_FLAGS) \
	  +verilator+coverage+file+$(BUILD)/scrub/coverage.dat | tee $(BUILD)/scrub/test.log
	@grep -q "^PASS tb_gdb_scrub" $(BUILD)/scrub/test.log
	@! grep -q "Assertion failed\|%Error" $(BUILD)/scrub/test.log
