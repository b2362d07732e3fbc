# -----------------------------------------------------------------------------
# dv/unit/pfb_a/unit.mk : analysis polyphase filter smoke test
# -----------------------------------------------------------------------------

PFB_A_SRCS := $(GDB_ROOT)/dv/unit/pfb_a/tb_gdb_pfb_a.sv
PFB_A_C    := $(GDB_ROOT)/dv/unit/pfb_a/tb_pfb_a_dpi.c \
              $(MODEL_C)

UNIT_TESTS += test-pfb_a

.PHONY: test-pfb_a
test-pfb_a: $(BUILD)/pfb_a/Vtb_gdb_pfb_a
	$(BUILD)/pfb_a/Vtb_gdb_pfb_a $(VRUN_FLAGS) +verilator+coverage+file+$(BUILD)/pfb_a/coverage.dat

$(BUILD)/pfb_a/Vtb_gdb_pfb_a: $(PFB_A_SRCS) $(PFB_A_C) $(wildcard $(GDB_ROOT)/rtl/pfb_a/*.sv) \
                             $(GDB_ROOT)/dv/tb/common/gdb_tb_arith.svh \
                             $(GDB_ROOT)/dv/tb/common/gdb_tb_watchdog.svh \
                             $(wildcard $(GDB_ROOT)/rtl/common/*) \
                             $(wildcard $(GDB_ROOT)/dv/model/*.h)
	@mkdir -p $(BUILD)/pfb_a
	$(VERILATOR) $(VSIM_FLAGS) $(BUILD)/pfb_a --top-module tb_gdb_pfb_a \
	  -f $(GDB_ROOT)/rtl/common.f -f $(GDB_ROOT)/rtl/pfb_a/pfb_a.f +incdir+$(GDB_ROOT)/dv/tb/common \
	  $(PFB_A_SRCS) $(PFB_A_C) \
	  -CFLAGS "-I$(GDB_ROOT)/dv/model -D_DEFAULT_SOURCE" -LDFLAGS -lm
