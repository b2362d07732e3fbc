# -----------------------------------------------------------------------------
# synth.mk : synthesis and slow-corner timing on ASAP7
# -----------------------------------------------------------------------------

STA       ?= sta
SYNTH_DIR := $(BUILD)/synth
SYNTH_FLAT = 1

# Defines for read_slang, for example GDB_REDUCED for the layout configuration
SYNTH_DEFINES ?=

.PHONY: synth synth-%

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
	cd $(SYNTH_DIR)/$* && SYNTH_TOP=$* SYNTH_OUT=$(SYNTH_DIR)/$* \
	  /usr/bin/time -a -f "$* timing %e s" -o time.txt \
	  $(STA) -no_init -no_splash -exit $(GDB_ROOT)/syn/sta.tcl > sta.log
	@grep -h "Chip area" $(SYNTH_DIR)/$*/stat.txt
	@grep -h "^summary" $(SYNTH_DIR)/$*/sta.log
	@cat $(SYNTH_DIR)/$*/time.txt

# The monitor unit goes by its folder name, like its unit test
synth-mon: synth-gdb_mon ;
