# -----------------------------------------------------------------------------
# unit.mk : cascade unit test
# -----------------------------------------------------------------------------

CSC_BLD  := $(BUILD)/csc
CSC_SRCS := $(GDB_ROOT)/dv/unit/csc/tb_gdb_csc.sv
CSC_RTL  := $(wildcard $(GDB_ROOT)/rtl/csc/*.sv)

UNIT_TESTS += test-csc

.PHONY: test-csc
test-csc: $(CSC_BLD)/Vtb_gdb_csc
	$(CSC_BLD)/Vtb_gdb_csc $(VRUN_FLAGS) +verilator+coverage+file+$(CSC_BLD)/coverage.dat | tee $(CSC_BLD)/run.log
	grep -q '^PASS' $(CSC_BLD)/run.log
	! grep -q 'Assertion failed' $(CSC_BLD)/run.log

$(CSC_BLD)/Vtb_gdb_csc: $(CSC_SRCS) $(CSC_RTL) $(GDB_ROOT)/dv/tb/common/gdb_tb_watchdog.svh
	@mkdir -p $(CSC_BLD)
	$(VERILATOR) $(VSIM_FLAGS) $(CSC_BLD) -f $(GDB_ROOT)/rtl/common.f \
	  -f $(GDB_ROOT)/rtl/csc/csc.f +incdir+$(GDB_ROOT)/dv/tb/common $(CSC_SRCS) \
	  --top-module tb_gdb_csc
