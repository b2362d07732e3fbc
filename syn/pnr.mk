# -----------------------------------------------------------------------------
# pnr.mk : layout and gate-level netlist checks on ASAP7
# -----------------------------------------------------------------------------

# Both targets build the reduced configuration of the same RTL (GDB_REDUCED in
# gdb_pkg). Even reduced, the tile is far past what the flow routes, so the
# layout takes it unit by unit, most control logic first, and a unit over
# PNR_MAX_CELLS is synthesized and timed but not laid out.
PNR_DEFINES   ?= GDB_REDUCED
PNR_UNITS     ?= gdb_cmd gdb_csc gdb_sw gdb_mon gdb_ctrn gdb_ingress gdb_fft_a gdb_pfb_a \
                 gdb_pfb_s gdb_bfm gdb_fft_s
PNR_MAX_CELLS ?= 40000
PNR_JOBS      ?= 2
PNR_CORES     ?= 3
PNR_DIR       := $(BUILD)/pnr

NETLIST_DIR     := $(BUILD)/netlist
NETLIST_RESULTS := $(NETLIST_DIR)/results/asap7/gdb_top/base
NETLIST_V       := $(NETLIST_RESULTS)/1_2_yosys.v
CELL_MODELS      = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                   $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

IVERILOG ?= iverilog
VVP      ?= vvp

# The flow runs from its own read-only tree, with every output in the build
# folder. Its makefile is run one job at a time and stops at the first error,
# because under -j it runs a step twice or misses a file a step writes as a
# side effect.
ORFS = $(MAKE) -j1 -S --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(GDB_ROOT)/syn/config.mk GDB_DEFINES="$(PNR_DEFINES)"

.PHONY: pnr netlist-test netlist-synth netlist-x netlist-single

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# Every unit runs even when one misses, and the summary covers them all
pnr:
	-$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS))
	mkdir -p $(PNR_DIR)
	python3 $(GDB_ROOT)/syn/pnr_check.py $(PNR_DIR) $(PNR_UNITS) > $(PNR_DIR)/summary.txt; \
	  status=$$?; cat $(PNR_DIR)/summary.txt; exit $$status

# A unit over the cell limit gets the slack of its synthesized netlist from
# sta.tcl instead of a layout, and the check lists it as a miss.
pnr-%:
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr: FLOW_HOME has no flow" >&2; exit 1; }
	mkdir -p $(PNR_DIR)/$*
	cd $(PNR_DIR)/$* && /usr/bin/time -f "synthesis %e s" -o time.txt \
	  $(ORFS) WORK_HOME=$(PNR_DIR)/$* DESIGN_NAME=$* NUM_CORES=$(PNR_CORES) synth
	cd $(PNR_DIR)/$* && \
	  cells=$$(awk '$$NF == "cells" {print $$1; exit}' reports/asap7/$*/base/synth_stat.txt); \
	  test -n "$$cells" || { echo "pnr-$*: no cell count" >&2; exit 1; }; \
	  if [ "$$cells" -gt $(PNR_MAX_CELLS) ]; then \
	    echo "cells $$cells limit $(PNR_MAX_CELLS)" > oversize.txt; \
	    ln -sf results/asap7/$*/base/1_2_yosys.v $*.v; \
	    SYNTH_TOP=$* SYNTH_OUT=$(PNR_DIR)/$* $(STA) -no_init -no_splash -exit \
	      $(GDB_ROOT)/syn/sta.tcl > sta.log; \
	  else \
	    rm -f oversize.txt; \
	    /usr/bin/time -a -f "layout %e s" -o time.txt \
	      $(ORFS) WORK_HOME=$(PNR_DIR)/$* DESIGN_NAME=$* NUM_CORES=$(PNR_CORES) finish; \
	  fi; \
	  python3 $(GDB_ROOT)/syn/pnr_check.py $(PNR_DIR) $*

# -----------------------------------------------------------------------------
# Gate-level netlist
# -----------------------------------------------------------------------------
# The flow's own synthesis writes the netlist, and its make decides whether
# the RTL changed since the last run.
netlist-test: netlist-x netlist-single

netlist-synth:
	@test -f $(FLOW_HOME)/Makefile || { echo "netlist: FLOW_HOME has no flow" >&2; exit 1; }
	mkdir -p $(NETLIST_DIR)
	cd $(NETLIST_DIR) && $(ORFS) WORK_HOME=$(NETLIST_DIR) NUM_CORES=2 synth
	test -s $(NETLIST_V)

# Control outputs known after reset, in Icarus from X
NETLIST_X_BLD := $(NETLIST_DIR)/xreset
NETLIST_X_TB  := $(GDB_ROOT)/dv/tb/netlist/gdb_tb_xreset.sv
SIM_MACROS    := $(GDB_ROOT)/dv/macros/gdb_sim_sram.sv $(GDB_ROOT)/dv/macros/gdb_sim_macros.sv

netlist-x: netlist-synth
	mkdir -p $(NETLIST_X_BLD)
	$(IVERILOG) -g2012 -o $(NETLIST_X_BLD)/xreset.vvp -s gdb_tb_xreset $(NETLIST_V) \
	  $(CELL_MODELS) $(SIM_MACROS) $(NETLIST_X_TB)
	cd $(NETLIST_X_BLD) && $(VVP) -n xreset.vvp > run.log; status=$$?; cat run.log; \
	  test $$status -eq 0 && grep -q '^PASS' run.log && ! grep -q '^FAIL' run.log

# The top-level testbench and C model at the reduced configuration, with the
# netlist in place of the RTL. The stream assertions bind to RTL internals,
# so they stay out.
NETLIST_TB_BLD  := $(NETLIST_DIR)/top
NETLIST_TB_BIN  := $(NETLIST_TB_BLD)/Vgdb_tb_top
NETLIST_TB_SV   := $(filter-out %/gdb_tb_sva.sv %/gdb_tb_bind.sv,$(TOP_SV))
NETLIST_TEST    ?= single

$(NETLIST_TB_BIN): $(NETLIST_V) $(NETLIST_TB_SV) $(TOP_SVH) $(TOP_C) \
                   $(wildcard $(GDB_ROOT)/dv/model/*.h)
	@mkdir -p $(NETLIST_TB_BLD)
	$(VERILATOR) $(VSIM_FLAGS) $(NETLIST_TB_BLD) -j 2 --top-module gdb_tb_top -o Vgdb_tb_top \
	  --timescale 1ns/1ps -Wno-SPECIFYIGN +define+GDB_REDUCED +define+GDB_NETLIST \
	  -I$(TOP_TB) $(GDB_ROOT)/rtl/gdb_pkg.sv $(NETLIST_V) $(CELL_MODELS) \
	  $(NETLIST_TB_SV) $(TOP_C) \
	  -CFLAGS "-I$(GDB_ROOT)/dv/model -D_DEFAULT_SOURCE -DGDB_REDUCED" -LDFLAGS -lm

netlist-single: netlist-synth
	$(MAKE) --no-print-directory $(NETLIST_TB_BIN)
	@mkdir -p $(NETLIST_TB_BLD)/$(NETLIST_TEST)
	cd $(NETLIST_TB_BLD)/$(NETLIST_TEST) && $(NETLIST_TB_BIN) +test=$(NETLIST_TEST) \
	  +outdir=$(NETLIST_TB_BLD)/$(NETLIST_TEST) +cases=$(TOP_CASES)/reduced \
	  +verilator+error+limit+100 $(VRUN_FLAGS)
