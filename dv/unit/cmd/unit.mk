# -----------------------------------------------------------------------------
# dv/unit/cmd/unit.mk : command unit testbench
# -----------------------------------------------------------------------------

CMD_TB_DIR := $(GDB_ROOT)/dv/unit/cmd
CMD_COMMON := $(GDB_ROOT)/dv/tb/common
CMD_TABLES := $(GDB_ROOT)/rtl/bfm/gdb_bfm_pkg.sv $(GDB_ROOT)/rtl/bfm/gdb_bfm_tables.sv

UNIT_TESTS += test-cmd

# The command unit's model is about 18 MB of C++. Without coverage, at -O0 it
# builds in about 130 s of CPU time instead of 220 s and runs 19 s instead of
# 2 s, and the mutant rows of test-cmd build it nine times.
test-cmd: VSIM_OPT := -O0

.PHONY: test-cmd
test-cmd:
	@mkdir -p $(BUILD)/cmd
	$(VERILATOR) $(VSIM_FLAGS) $(BUILD)/cmd --timescale 1ns/1ps \
	  -f $(GDB_ROOT)/rtl/common.f -f $(GDB_ROOT)/rtl/cmd/cmd.f $(CMD_TABLES) +incdir+$(CMD_COMMON) \
	  $(CMD_COMMON)/gdb_axi_mem.sv $(CMD_COMMON)/gdb_axil_drv.sv $(CMD_TB_DIR)/tb_cmd.sv \
	  $(MODEL_C) -CFLAGS "-I$(GDB_ROOT)/dv/model" -LDFLAGS -lm \
	  --top-module tb_cmd -o tb_cmd
	$(BUILD)/cmd/tb_cmd $(VRUN_FLAGS) \
	  +verilator+coverage+file+$(BUILD)/cmd/coverage.dat | tee $(BUILD)/cmd/test.log
	@grep -q "^1 passed, 0 failed" $(BUILD)/cmd/test.log

# -----------------------------------------------------------------------------
# Reduced configuration: the register and table formats that it keeps
# -----------------------------------------------------------------------------
CMD_RED_BLD := $(BUILD)/cmd_reduced

UNIT_TESTS += test-cmd-reduced

test-cmd-reduced: VSIM_OPT := -O0

.PHONY: test-cmd-reduced
test-cmd-reduced:
	@mkdir -p $(CMD_RED_BLD)
	$(VERILATOR) $(VSIM_FLAGS) $(CMD_RED_BLD) --timescale 1ns/1ps +define+GDB_REDUCED \
	  -f $(GDB_ROOT)/rtl/common.f -f $(GDB_ROOT)/rtl/cmd/cmd.f $(CMD_TABLES) +incdir+$(CMD_COMMON) \
	  $(CMD_COMMON)/gdb_axi_mem.sv $(CMD_COMMON)/gdb_axil_drv.sv $(CMD_TB_DIR)/tb_cmd.sv \
	  $(MODEL_C) -CFLAGS "-I$(GDB_ROOT)/dv/model -DGDB_REDUCED" -LDFLAGS -lm \
	  --top-module tb_cmd -o tb_cmd
	$(CMD_RED_BLD)/tb_cmd $(VRUN_FLAGS) \
	  +verilator+coverage+file+$(CMD_RED_BLD)/coverage.dat | tee $(CMD_RED_BLD)/test.log
	@grep -q "^1 passed, 0 failed" $(CMD_RED_BLD)/test.log

# -----------------------------------------------------------------------------
# CAL_STATUS with the ingress deciding the adoptions
# -----------------------------------------------------------------------------
CMD_CAL_BLD := $(BUILD)/cmd_cal

UNIT_TESTS += test-cmd-cal

.PHONY: test-cmd-cal
test-cmd-cal:
	@mkdir -p $(CMD_CAL_BLD)
	$(VERILATOR) $(VSIM_FLAGS) $(CMD_CAL_BLD) -f $(GDB_ROOT)/rtl/common.f \
	  -f $(GDB_ROOT)/rtl/ingress/ingress.f $(GDB_ROOT)/rtl/cmd/gdb_cmd_cal.sv \
	  +incdir+$(CMD_COMMON) $(CMD_TB_DIR)/tb_gdb_cmd_cal.sv --top-module tb_gdb_cmd_cal \
	  -o Vtb_gdb_cmd_cal
	$(CMD_CAL_BLD)/Vtb_gdb_cmd_cal $(VRUN_FLAGS) \
	  +verilator+coverage+file+$(CMD_CAL_BLD)/coverage.dat | tee $(CMD_CAL_BLD)/test.log
	@grep -q "^PASS tb_gdb_cmd_cal" $(CMD_CAL_BLD)/test.log
