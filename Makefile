# -----------------------------------------------------------------------------
# Makefile : lint, test and elab targets
# -----------------------------------------------------------------------------

export GDB_ROOT := $(CURDIR)
BUILD     ?= $(CURDIR)/build
VERILATOR ?= verilator
SEED      ?= 1

VSIM_FLAGS := --binary --timing --assert -Wno-lint -Wno-style -Wno-fatal \
              --x-assign unique --x-initial unique -j 0 -O2 \
              -CFLAGS "-O2" --Mdir
VRUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

UNIT_TESTS :=

.PHONY: all lint test elab clean
all: lint test elab

-include dv/unit/*/unit.mk
-include dv/tb/top.mk

test: $(UNIT_TESTS) $(TOP_TESTS)

clean:
	rm -rf $(BUILD)
