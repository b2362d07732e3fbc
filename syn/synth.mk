# -----------------------------------------------------------------------------
# synth.mk : synthesis and slow-corner timing on ASAP7
# -----------------------------------------------------------------------------

STA       ?= sta
OPENROAD  ?= openroad
SYNTH_DIR := $(BUILD)/synth
SYNTH_FLAT = 1

# Defines for read_slang, for example GDB_REDUCED for the layout configuration
SYNTH_DEFINES ?=

.PHONY: synth synth-% sta-%

synth: synth-gdb_top

# Units are flattened, the whole tile keeps its module hierarchy
synth-gdb_top: SYNTH_FLAT = 0

# Abc hangs on a long temporary path, so TMPDIR is kept short
synth-%:
	mkdir -p $(SYNTH_DIR)/$*
	cd $(SYNTH_DIR)/$* && SYNTH_TOP=$* SYNTH_OUT=$(SYNTH_DIR)/$* SYNTH_FLAT=$(SYNTH_FLAT) \
	  SYNTH_DEFINES="$(SYNTH_DEFINES)" \
	  TMPDIR=/tmp \
	  /usr/bin/time -f "$* synthesis %e s" -o time.txt \
	  $(YOSYS) -q -l synth.log -c $(GDB_ROOT)/syn/synth.tcl
	$(call SYNTH_TIMING,$*)

# Times the netlist already in the unit's folder again
sta-%:
	@test -f $(SYNTH_DIR)/$*/$*.v || { echo "sta-$*: no netlist $(SYNTH_DIR)/$*/$*.v" >&2; exit 1; }
	$(call SYNTH_TIMING,$*)

# -----------------------------------------------------------------------------
# Timing before placement
# -----------------------------------------------------------------------------
# The netlist as synthesized is timed first. repair.tcl then buffers and sizes
# it with the pre-placement round of the OpenROAD resizer and writes
# <top>_repaired.v beside it, and sta.tcl times that netlist as well. Both
# figures are printed because the whole tile is mapped one unit at a time, so
# a net that crosses a unit boundary reaches the first report unbuffered.
# $(1) is the top
define SYNTH_TIMING
cd $(SYNTH_DIR)/$(1) && SYNTH_TOP=$(1) SYNTH_OUT=$(SYNTH_DIR)/$(1) \
  /usr/bin/time -a -f "$(1) timing %e s" -o time.txt \
  $(STA) -no_init -no_splash -exit $(GDB_ROOT)/syn/sta.tcl > sta.log
cd $(SYNTH_DIR)/$(1) && SYNTH_TOP=$(1) SYNTH_OUT=$(SYNTH_DIR)/$(1) \
  /usr/bin/time -a -f "$(1) repair %e s %M kB" -o time.txt \
  $(OPENROAD) -no_init -no_splash -exit $(GDB_ROOT)/syn/repair.tcl > repair.log
cd $(SYNTH_DIR)/$(1) && SYNTH_TOP=$(1) SYNTH_OUT=$(SYNTH_DIR)/$(1) SYNTH_NETLIST=$(1)_repaired \
  /usr/bin/time -a -f "$(1) repaired timing %e s" -o time.txt \
  $(STA) -no_init -no_splash -exit $(GDB_ROOT)/syn/sta.tcl > sta_repaired.log
@grep -h "Chip area" $(SYNTH_DIR)/$(1)/stat.txt
@grep -h "^repair" $(SYNTH_DIR)/$(1)/repair.log
@grep -h "^summary" $(SYNTH_DIR)/$(1)/sta.log $(SYNTH_DIR)/$(1)/sta_repaired.log
@cat $(SYNTH_DIR)/$(1)/time.txt
endef

# The monitor unit goes by its folder name, like its unit test
synth-mon: synth-gdb_mon ;
synth-covar: synth-gdb_covar ;
