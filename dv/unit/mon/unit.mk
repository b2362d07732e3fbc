# -----------------------------------------------------------------------------
# unit.mk : monitor unit test
# -----------------------------------------------------------------------------

MON_BLD  := $(BUILD)/mon
MON_SRCS := $(GDB_ROOT)/dv/unit/mon/tb_gdb_mon.sv
MON_RTL  := $(wildcard $(GDB_ROOT)/rtl/mon/*.sv)

UNIT_TESTS += test-mon

.PHONY: test-mon
test-mon: $(MON_BLD)/Vtb_gdb_mon
	$(MON_BLD)/Vtb_gdb_mon $(VRUN_FLAGS) +verilator+coverage+file+$(MON_BLD)/coverage.dat | tee $(MON_BLD)/run.log
	grep -q '^PASS tb_gdb_mon' $(MON_BLD)/run.log
	! grep -q 'Assertion failed' $(MON_BLD)/run.log

$(MON_BLD)/Vtb_gdb_mon: $(MON_SRCS) $(MON_RTL)
	@mkdir -p $(MON_BLD)
	$(VERILATOR) $(VSIM_FLAGS) $(MON_BLD) -f $(GDB_ROOT)/rtl/common.f \
	  -f $(GDB_ROOT)/rtl/mon/mon.f $(MON_SRCS) --top-module tb_gdb_mon
