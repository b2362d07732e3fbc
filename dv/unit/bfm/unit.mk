# -----------------------------------------------------------------------------
# unit.mk : beamformer smoke test
# -----------------------------------------------------------------------------

BFM_BLD  := $(BUILD)/bfm
BFM_SRCS := $(GDB_ROOT)/dv/unit/bfm/tb_gdb_bfm.sv
BFM_INCS := $(GDB_ROOT)/dv/tb/common/gdb_disable_lib.svh \
            $(GDB_ROOT)/dv/tb/common/gdb_tb_watchdog.svh
BFM_RTL  := $(wildcard $(GDB_ROOT)/rtl/bfm/*.sv)

UNIT_TESTS += test-bfm

.PHONY: test-bfm
test-bfm: $(BFM_BLD)/Vtb_gdb_bfm
	$(BFM_BLD)/Vtb_gdb_bfm $(VRUN_FLAGS) +verilator+coverage+file+$(BFM_BLD)/coverage.dat | tee $(BFM_BLD)/run.log
	grep -q '^PASS' $(BFM_BLD)/run.log
	! grep -q 'Assertion failed' $(BFM_BLD)/run.log

$(BFM_BLD)/Vtb_gdb_bfm: $(BFM_SRCS) $(BFM_INCS) $(BFM_RTL)
	@mkdir -p $(BFM_BLD)
	$(VERILATOR) $(VSIM_FLAGS) $(BFM_BLD) -f $(GDB_ROOT)/rtl/common.f \
	  -f $(GDB_ROOT)/rtl/bfm/bfm.f +incdir+$(GDB_ROOT)/dv/tb/common $(BFM_SRCS) \
	  --top-module tb_gdb_bfm
