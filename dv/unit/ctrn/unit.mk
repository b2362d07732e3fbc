# -----------------------------------------------------------------------------
# unit.mk : corner turn unit test
# -----------------------------------------------------------------------------

CTRN_BLD  := $(BUILD)/ctrn
CTRN_SRCS := $(GDB_ROOT)/dv/unit/ctrn/tb_gdb_ctrn.sv

UNIT_TESTS += test-ctrn

.PHONY: test-ctrn
test-ctrn: $(CTRN_BLD)/Vtb_gdb_ctrn
	$(CTRN_BLD)/Vtb_gdb_ctrn $(VRUN_FLAGS) +offset=0 +verilator+coverage+file+$(CTRN_BLD)/run0.dat | tee $(CTRN_BLD)/run0.log
	grep -q '^PASS' $(CTRN_BLD)/run0.log
	$(CTRN_BLD)/Vtb_gdb_ctrn $(VRUN_FLAGS) +offset=320 +verilator+coverage+file+$(CTRN_BLD)/run320.dat | tee $(CTRN_BLD)/run320.log
	grep -q '^PASS' $(CTRN_BLD)/run320.log
	$(CTRN_BLD)/Vtb_gdb_ctrn $(VRUN_FLAGS) +offset=137 +verilator+coverage+file+$(CTRN_BLD)/run137.dat | tee $(CTRN_BLD)/run137.log
	grep -q '^PASS' $(CTRN_BLD)/run137.log
	$(CTRN_BLD)/Vtb_gdb_ctrn $(VRUN_FLAGS) +offset=0 +violate=1 +verilator+error+limit+10 \
	  +verilator+coverage+file+$(CTRN_BLD)/violate1.dat \
	  > $(CTRN_BLD)/violate1.log 2>&1 || true
	grep -q 'Assertion failed.*ReadNotWriteHalf' $(CTRN_BLD)/violate1.log || \
	  { grep -q '^PASS\|^FAIL' $(CTRN_BLD)/violate1.log && \
	    echo 'FAIL tb_gdb_ctrn: violation 1 not flagged by ReadNotWriteHalf'; exit 1; }
	$(CTRN_BLD)/Vtb_gdb_ctrn $(VRUN_FLAGS) +offset=0 +violate=2 +verilator+error+limit+10 \
	  +verilator+coverage+file+$(CTRN_BLD)/violate2.dat \
	  > $(CTRN_BLD)/violate2.log 2>&1 || true
	grep -q 'Assertion failed.*NoRewriteBeforeRelease' $(CTRN_BLD)/violate2.log || \
	  { grep -q '^PASS\|^FAIL' $(CTRN_BLD)/violate2.log && \
	    echo 'FAIL tb_gdb_ctrn: violation 2 not flagged by NoRewriteBeforeRelease'; exit 1; }
	@echo "test-ctrn: PASS"

$(CTRN_BLD)/Vtb_gdb_ctrn: $(CTRN_SRCS) $(GDB_ROOT)/rtl/ctrn/gdb_ctrn.sv \
                          $(GDB_ROOT)/dv/tb/common/gdb_tb_watchdog.svh
	@mkdir -p $(CTRN_BLD)
	$(VERILATOR) $(VSIM_FLAGS) $(CTRN_BLD) -f $(GDB_ROOT)/rtl/common.f \
	  -f $(GDB_ROOT)/rtl/ctrn/ctrn.f +incdir+$(GDB_ROOT)/dv/tb/common $(CTRN_SRCS) \
	  --top-module tb_gdb_ctrn
