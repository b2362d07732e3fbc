# -----------------------------------------------------------------------------
# dv/unit/pfb_s/unit.mk : synthesis commutator smoke test
# -----------------------------------------------------------------------------

PFB_S_TB_DIR := $(GDB_ROOT)/dv/unit/pfb_s

UNIT_TESTS += test-pfb_s

.PHONY: test-pfb_s
test-pfb_s:
	@mkdir -p $(BUILD)/pfb_s
	$(VERILATOR) $(VSIM_FLAGS) $(BUILD)/pfb_s -f $(GDB_ROOT)/rtl/common.f \
	  -f $(GDB_ROOT)/rtl/pfb_s/pfb_s.f +incdir+$(GDB_ROOT)/dv/tb/common \
	  $(PFB_S_TB_DIR)/tb_gdb_pfb_s.sv \
	  --top-module tb_gdb_pfb_s -o tb_gdb_pfb_s
	$(BUILD)/pfb_s/tb_gdb_pfb_s $(VRUN_FLAGS) +verilator+coverage+file+$(BUILD)/pfb_s/coverage.dat | tee $(BUILD)/pfb_s/test.log
	@grep -q "^PASS tb_gdb_pfb_s" $(BUILD)/pfb_s/test.log
