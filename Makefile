# -----------------------------------------------------------------------------
# Makefile : lint, test and elab targets
# -----------------------------------------------------------------------------

export GDB_ROOT := $(CURDIR)
BUILD     ?= $(CURDIR)/build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
SEED      ?= 1

# Simulation builds add the models of the memory macros to the RTL lists.
# VSIM_FLAGS ends in --Mdir, so every build rule names its folder next.
# Without VSIM_JOBS, Verilator's own make joins the jobserver of the make
# that runs it, so make -jN bounds all compiles at once. With -j 0 each build
# started one compiler per core, so a parallel make ran many times more
# compilers than cores and filled the memory.
VSIM_JOBS    ?=
VSIM_COMMON  := -f $(GDB_ROOT)/dv/macros/macros.f --binary --timing --assert \
                -Wno-lint -Wno-style -Wno-fatal --x-assign unique --x-initial unique
# C++ optimisation of the generated model, the runtime library and the C
# model. Slow-path code (constructors, coverage registration) runs once, so it
# is compiled without optimisation: at -O1 the coverage registration of the
# three-tile build alone compiled for about 9 minutes. A long-running build
# sets VSIM_OPT := -O2 for itself.
VSIM_OPT      ?= -O1
VSIM_OPT_SLOW ?= -O0
# A model at -O0 compiled in 7 to 45% less CPU time but ran about ten times
# slower, so only the testbenches whose runs take a second or two build at
# -O0 throughout. The mutant rows run the same targets on their copies of
# the tree, so they build the same way.
VSIM_QUICK    := test-cmd-cal test-fdly test-sw formal-sva
VSIM_BUILD    = $(if $(VSIM_JOBS),-j $(VSIM_JOBS)) -O2 --output-split 20000 --output-split-cfuncs 2000 \
                -MAKEFLAGS OPT_FAST=$(VSIM_OPT) -MAKEFLAGS OPT_GLOBAL=$(VSIM_OPT) \
                -MAKEFLAGS OPT_SLOW=$(VSIM_OPT_SLOW) $(VSIM_REUSE)
# Coverage instrumentation and cover points of every simulation build. Each
# test run writes its own coverage.dat, which make coverage merges.
COV_FLAGS    ?= --coverage-line --coverage-user $(GDB_ROOT)/dv/cov/gdb_cov.vlt \
                $(wildcard $(GDB_ROOT)/dv/cov/gdb_cov_*.sv)
# Extra flags for every simulation build (coverage, tracing)
VSIM_EXTRA   ?= $(COV_FLAGS)
VSIM_FLAGS    = $(VSIM_COMMON) $(VSIM_BUILD) $(VSIM_EXTRA) --Mdir
VRUN_FLAGS   := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Object cache of the simulation builds. It is kept in the build folder, so a
# clean clone starts with it empty, and builds with the same compiler flags
# share the runtime library and C model objects. Without ccache every build
# compiles its own.
CCACHE       ?= $(shell command -v ccache)
OBJCACHE_DIR ?= $(BUILD)/ccache
ifneq ($(CCACHE),)
export OBJCACHE   := $(CCACHE)
export CCACHE_DIR := $(OBJCACHE_DIR)
endif

# A generated C++ file over this size compiles for minutes on one core and
# sets the length of the build. The test scripts of the top testbench stay far
# below it because every test runs in a fork of its own (see the dispatch in
# gdb_tb_top.sv). With COV_FLAGS the coverage registration fills slow-path
# files of about 7.6 MB (top) and 11 MB (three tiles), so the limit sits above
# those.
VSIM_CPP_LIMIT := 12000000
# $(1) build folder, $(2) binary, removed when the check fails
define VSIM_SIZE_CHECK
largest=$$(ls -S $(1)/*.cpp | head -n 1); size=$$(stat -c %s $$largest); \
echo "largest generated file: $$largest, $$size bytes"; \
if [ $$size -gt $(VSIM_CPP_LIMIT) ]; then \
  echo "FAIL: $$largest exceeds $(VSIM_CPP_LIMIT) bytes"; rm -f $(2); exit 1; fi
endef

# C sources of the reference model that the testbenches call through DPI
MODEL_C := $(filter-out %/test_model.c,$(wildcard $(GDB_ROOT)/dv/model/*.c))

# Unit test of an FFT, $(1) is fft_a or fft_s. The C model is compiled into a
# library in the build folder of the test, and the testbench is linked with it.
define FFT_UNIT_TEST
@test -n "$(MODEL_C)" || { echo "test-$(1): no C model in dv/model"; exit 1; }
mkdir -p $(BUILD)/$(1)/model
cd $(BUILD)/$(1)/model && gcc -O2 -std=c11 -D_DEFAULT_SOURCE -c $(MODEL_C)
rm -f $(BUILD)/$(1)/libgdb_model.a
ar rcs $(BUILD)/$(1)/libgdb_model.a $(BUILD)/$(1)/model/*.o
$(VERILATOR) $(VSIM_FLAGS) $(BUILD)/$(1) -f rtl/common.f -f rtl/$(1)/$(1).f \
  +incdir+dv/tb/common dv/unit/$(1)/tb_gdb_$(1).sv --top-module tb_gdb_$(1) \
  -o Vtb_gdb_$(1) $(BUILD)/$(1)/libgdb_model.a -LDFLAGS -lm
$(BUILD)/$(1)/Vtb_gdb_$(1) $(VRUN_FLAGS) +verilator+coverage+file+$(BUILD)/$(1)/coverage.dat
endef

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
-include dv/lint/lint.mk
-include dv/cov/cov.mk

$(VSIM_QUICK) $(TOPR_BIN): VSIM_OPT := -O0

# -----------------------------------------------------------------------------
# Python environment for the models (rule in dv/unit/py/unit.mk)
# -----------------------------------------------------------------------------
venv: $(BUILD)/venv/.installed

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on the shipped build, and on every
# testbench (dv/lint/lint.mk)
# -----------------------------------------------------------------------------
lint: lint-tb
	$(VERILATOR) --lint-only -Wall rtl/lint/gdb_lint.vlt -f rtl/gdb_top.f \
	  -f dv/macros/macros.f --top-module gdb_top
	$(SLANG) -f rtl/gdb_top.f -f dv/macros/macros.f --top gdb_top -Werror \
	  --error-limit 50

# -----------------------------------------------------------------------------
# Elaboration checks in Yosys
# -----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	ELAB_OUT=$(BUILD)/elab TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# The 64-frame run is started first, because it is the longest, and the
# top-level testbench build next
test: $(LONG_TESTS) $(TOP_TESTS) $(UNIT_TESTS)

clean:
	rm -rf $(BUILD)
