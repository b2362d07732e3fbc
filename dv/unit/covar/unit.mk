# -----------------------------------------------------------------------------
# unit.mk : covariance unit test
# -----------------------------------------------------------------------------

COVAR_BLD  := $(BUILD)/covar
COVAR_SRCS := $(GDB_ROOT)/dv/unit/covar/tb_gdb_covar.sv
COVAR_RTL  := $(wildcard $(GDB_ROOT)/rtl/covar/*.sv) $(wildcard $(GDB_ROOT)/rtl/common/*) \
              $(GDB_ROOT)/rtl/gdb_pkg.sv
COVAR_DEPS := $(COVAR_SRCS) $(COVAR_RTL) $(MODEL_C) $(wildcard $(GDB_ROOT)/dv/model/*.h)

UNIT_TESTS += test-covar

.PHONY: test-covar
test-covar: $(COVAR_BLD)/Vtb_gdb_covar
	$(COVAR_BLD)/Vtb_gdb_covar $(VRUN_FLAGS) +verilator+coverage+file+$(COVAR_BLD)/coverage.dat \
	  | tee $(COVAR_BLD)/run.log
	grep -q '^PASS tb_gdb_covar' $(COVAR_BLD)/run.log
	! grep -q 'Assertion failed' $(COVAR_BLD)/run.log

$(COVAR_BLD)/Vtb_gdb_covar: $(COVAR_DEPS)
	@test -f $(GDB_ROOT)/dv/model/gdb_model_cov.c || \
	  { echo "test-covar: no C model dv/model/gdb_model_cov.c"; exit 1; }
	@mkdir -p $(COVAR_BLD)
	$(VERILATOR) $(VSIM_FLAGS) $(COVAR_BLD) --top-module tb_gdb_covar \
	  -f $(GDB_ROOT)/rtl/common.f -f $(GDB_ROOT)/rtl/covar/covar.f \
	  $(COVAR_SRCS) $(MODEL_C) \
	  -CFLAGS "-I$(GDB_ROOT)/dv/model -D_DEFAULT_SOURCE" -LDFLAGS -lm
