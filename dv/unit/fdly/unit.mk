# -----------------------------------------------------------------------------
# dv/unit/fdly/unit.mk : fine delay unit test, full and reduced
# -----------------------------------------------------------------------------

FDLY_BLD  := $(BUILD)/fdly
FDLY_SRCS := $(GDB_ROOT)/dv/unit/fdly/tb_gdb_fdly.sv
FDLY_DEPS := $(FDLY_SRCS) $(MODEL_C) $(wildcard $(GDB_ROOT)/rtl/fdly/*.sv) \
             $(wildcard $(GDB_ROOT)/rtl/common/*) $(wildcard $(GDB_ROOT)/dv/model/*.h) \
             $(GDB_ROOT)/rtl/gdb_pkg.sv $(GDB_ROOT)/dv/tb/common/gdb_tb_watchdog.svh

# $(1) build folder, $(2) Verilator defines, $(3) C defines. The two builds sit
# in sibling folders, because the make of a build inside the other's folder
# linked the other's C model objects.
define FDLY_BUILD
@mkdir -p $(1)
$(VERILATOR) $(VSIM_FLAGS) $(1) --top-module tb_gdb_fdly $(2) \
  -f $(GDB_ROOT)/rtl/common.f -f $(GDB_ROOT)/rtl/fdly/fdly.f +incdir+$(GDB_ROOT)/dv/tb/common \
  $(FDLY_SRCS) $(MODEL_C) -CFLAGS "-I$(GDB_ROOT)/dv/model -D_DEFAULT_SOURCE $(3)" -LDFLAGS -lm
endef

# Run $(1) breaks the adoption rule that assertion $(2) checks, and must fail it
define FDLY_VIOLATE
$(FDLY_BLD)/full/Vtb_gdb_fdly $(VRUN_FLAGS) +violate=$(1) +verilator+error+limit+10 \
  +verilator+coverage+file+$(FDLY_BLD)/violate$(1).dat > $(FDLY_BLD)/violate$(1).log 2>&1 || true
grep -q 'Assertion failed.*$(2)' $(FDLY_BLD)/violate$(1).log || \
  { echo 'FAIL tb_gdb_fdly: violation $(1) not flagged by $(2)'; exit 1; }
endef

UNIT_TESTS += test-fdly

# The factor tables in the sources must equal a fresh run of their generator
FDLY_TABLES := rtl/fdly/gdb_fdly_tables.sv

.PHONY: test-fdly test-fdly-tables
test-fdly-tables:
	@mkdir -p $(FDLY_BLD)/tables
	python3 $(GDB_ROOT)/rtl/fdly/gen_fdly_tables.py $(FDLY_BLD)/tables/gdb_fdly_tables.sv
	diff -u $(GDB_ROOT)/$(FDLY_TABLES) $(FDLY_BLD)/tables/gdb_fdly_tables.sv || \
	  { echo 'FAIL tb_gdb_fdly: $(FDLY_TABLES) differs from its generator'; exit 1; }

test-fdly: test-fdly-tables $(FDLY_BLD)/full/Vtb_gdb_fdly $(FDLY_BLD)/reduced/Vtb_gdb_fdly
	$(FDLY_BLD)/full/Vtb_gdb_fdly $(VRUN_FLAGS) +verilator+coverage+file+$(FDLY_BLD)/coverage.dat
	$(FDLY_BLD)/reduced/Vtb_gdb_fdly $(VRUN_FLAGS)
	$(call FDLY_VIOLATE,1,AdoptNotInFlight)
	$(call FDLY_VIOLATE,2,AdoptToggles)
	@echo "test-fdly: PASS"

$(FDLY_BLD)/full/Vtb_gdb_fdly: $(FDLY_DEPS)
	$(call FDLY_BUILD,$(FDLY_BLD)/full)

# The reduced build runs without coverage, like the reduced top-level tests
$(FDLY_BLD)/reduced/Vtb_gdb_fdly: VSIM_EXTRA :=
$(FDLY_BLD)/reduced/Vtb_gdb_fdly: $(FDLY_DEPS)
	$(call FDLY_BUILD,$(FDLY_BLD)/reduced,+define+GDB_REDUCED,-DGDB_REDUCED)
