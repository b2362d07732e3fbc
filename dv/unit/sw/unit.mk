# -----------------------------------------------------------------------------
# dv/unit/sw/unit.mk : channel switch smoke test
# -----------------------------------------------------------------------------

SW_TB_DIR := $(GDB_ROOT)/dv/unit/sw

UNIT_TESTS += test-sw

.PHONY: test-sw
test-sw:
	@mkdir -p $(BUILD)/sw
	$(VERILATOR) $(VSIM_FLAGS) $(BUILD)/sw -f $(GDB_ROOT)/rtl/common.f \
	  -f $(GDB_ROOT)/rtl/sw/sw.f +incdir+$(GDB_ROOT)/dv/tb/common $(SW_TB_DIR)/tb_gdb_sw.sv \
	  --top-module tb_gdb_sw -o tb_gdb_sw
	$(BUILD)/sw/tb_gdb_sw $(VRUN_FLAGS) +verilator+coverage+file+$(BUILD)/sw/coverage.dat | tee $(BUILD)/sw/test.log
	@grep -q "^PASS tb_gdb_sw" $(BUILD)/sw/test.log
