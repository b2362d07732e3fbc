# -----------------------------------------------------------------------------
# dv/unit/cmd/unit.mk : command unit testbench
# -----------------------------------------------------------------------------

CMD_TB_DIR := $(GDB_ROOT)/dv/unit/cmd
CMD_COMMON := $(GDB_ROOT)/dv/tb/common

UNIT_TESTS += test-cmd

# The command unit's model is about 18 MB of C++. Without coverage, at -O0 it
# builds in about 130 s of CPU time instead of 220 s and runs 19 s instead of
# 2 s, and the mutant rows of test-cmd build it nine times.
test-cmd: VSIM_OPT := -O0

.PHONY: test-cmd
test-cmd:
	@mkdir -p $(BUILD)/cmd
	$(VERILATOR) $(VSIM_FLAGS) $(BUILD)/cmd --timescale 1ns/1ps \
	  -f $(GDB_ROOT)/rtl/common.f -f $(GDB_ROOT)/rtl/cmd/cmd.f +incdir+$(CMD_COMMON) \
	  $(CMD_COMMON)/gdb_axi_mem.sv $(CMD_COMMON)/gdb_axil_drv.sv $(CMD_TB_DIR)/tb_cmd.sv \
	  $(MODEL_C) -CFLAGS "-I$(GDB_ROOT)/dv/model" -LDFLAGS -lm \
	  --top-module tb_cmd -o tb_cmd
	$(BUILD)/cmd/tb_cmd $(VRUN_FLAGS) \
	  +verilator+coverage+file+$(BUILD)/cmd/coverage.dat | tee $(BUILD)/cmd/test.log
	@grep -q "^1 passed, 0 failed" $(BUILD)/cmd/test.log
