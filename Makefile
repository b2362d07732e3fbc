# -----------------------------------------------------------------------------
# Makefile : lint, test and elab targets
# -----------------------------------------------------------------------------

export GDB_ROOT := $(CURDIR)
BUILD     ?= $(CURDIR)/build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
SEED      ?= 1

# Simulation builds add the models of the memory macros to the RTL lists
VSIM_FLAGS := -f $(GDB_ROOT)/dv/macros/macros.f --binary --timing --assert -Wno-lint -Wno-style -Wno-fatal \
              --x-assign unique --x-initial unique -j 0 -O2 \
              --output-split 20000 --output-split-cfuncs 2000 \
              -CFLAGS "-O1" --Mdir
VRUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

UNIT_TESTS :=
TOP_TESTS  :=
LONG_TESTS :=

.PHONY: all lint test elab venv clean
all: lint test elab

-include dv/unit/*/unit.mk
-include dv/tb/top.mk
-include dv/tb/chain/chain.mk
-include syn/synth.mk
-include syn/pnr.mk
-include formal/formal.mk
-include dv/mutants/mutants.mk

# -----------------------------------------------------------------------------
# Python environment for the models (rule in dv/unit/py/unit.mk)
# -----------------------------------------------------------------------------
venv: $(BUILD)/venv/.installed

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on the shipped build
# -----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall rtl/lint/gdb_lint.vlt -f rtl/gdb_top.f \
	  -f dv/macros/macros.f --top-module gdb_top
	$(SLANG) -f rtl/gdb_top.f -f dv/macros/macros.f --top gdb_top -Werror \
	  --error-limit 50

# -----------------------------------------------------------------------------
# Elaboration checks in Yosys
# -----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# The 64-frame run is started first, because it is the longest, and the
# top-level testbench build next
test: $(LONG_TESTS) $(TOP_TESTS) $(UNIT_TESTS)

clean:
	rm -rf $(BUILD)
