# -----------------------------------------------------------------------------
# dv/unit/ingress/unit.mk : element ingress smoke test
# -----------------------------------------------------------------------------

INGRESS_SRCS := $(GDB_ROOT)/dv/unit/ingress/tb_gdb_ingress.sv
INGRESS_C    := $(GDB_ROOT)/dv/unit/ingress/tb_ingress_dpi.c \
                $(MODEL_C)

UNIT_TESTS += test-ingress

.PHONY: test-ingress
test-ingress: $(BUILD)/ingress/Vtb_gdb_ingress
	$(BUILD)/ingress/Vtb_gdb_ingress $(VRUN_FLAGS) +verilator+coverage+file+$(BUILD)/ingress/coverage.dat

$(BUILD)/ingress/Vtb_gdb_ingress: $(INGRESS_SRCS) $(INGRESS_C) \
                                 $(wildcard $(GDB_ROOT)/rtl/ingress/*.sv) \
                                 $(wildcard $(GDB_ROOT)/rtl/common/*) \
                                 $(GDB_ROOT)/dv/tb/common/gdb_tb_arith.svh \
                                 $(GDB_ROOT)/dv/tb/common/gdb_tb_watchdog.svh \
                                 $(wildcard $(GDB_ROOT)/dv/model/*.h)
	@mkdir -p $(BUILD)/ingress
	$(VERILATOR) $(VSIM_FLAGS) $(BUILD)/ingress --top-module tb_gdb_ingress \
	  -f $(GDB_ROOT)/rtl/common.f -f $(GDB_ROOT)/rtl/ingress/ingress.f \
	  +incdir+$(GDB_ROOT)/dv/tb/common $(INGRESS_SRCS) \
	  $(INGRESS_C) -CFLAGS "-I$(GDB_ROOT)/dv/model -D_DEFAULT_SOURCE" -LDFLAGS -lm
