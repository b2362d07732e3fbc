# -----------------------------------------------------------------------------
# pnr.mk : layout and gate-level netlist checks on ASAP7
# -----------------------------------------------------------------------------

# Both targets build the reduced configuration of the same RTL (GDB_REDUCED in
# gdb_pkg). Even reduced, the tile is far past what the flow routes, so the
# layout takes it unit by unit, most control logic first, and a unit or piece
# over PNR_MAX_CELLS is synthesized and timed but not laid out.
PNR_DEFINES   ?= GDB_REDUCED
PNR_UNITS     ?= $(PNR_PIECES_gdb_cmd) gdb_csc gdb_sw gdb_mon gdb_ctrn gdb_ingress gdb_fft_a \
                 gdb_pfb_a $(PNR_PIECES_gdb_pfb_s) $(PNR_PIECES_gdb_bfm) $(PNR_PIECES_gdb_fft_s) \
                 gdb_fdly gdb_covar
PNR_MAX_CELLS ?= 40000
PNR_JOBS      ?= 2
PNR_CORES     ?= 3
PNR_DIR       := $(BUILD)/pnr

# Layouts whose detailed router needs more memory than a second layout leaves.
# The routers of gdb_pfb_s.core and gdb_bfm.tables took 17.1 and 20.4 GiB, and
# that of gdb_fft_a 9.6 GiB, on a machine of 24 GiB.
PNR_ALONE     ?= gdb_pfb_s.core gdb_bfm.tables
PNR_FIRST      = $(filter $(PNR_ALONE),$(PNR_UNITS))
PNR_REST       = $(filter-out $(PNR_ALONE),$(PNR_UNITS))

# -----------------------------------------------------------------------------
# Units laid out by sub-module
# -----------------------------------------------------------------------------
# gdb_cmd, gdb_pfb_s, gdb_bfm and gdb_fft_s are over the cell limit even
# reduced, so each of their sub-module instances is laid out as a top of its
# own, named <unit>.<instance>. PNR_TOP_<piece> gives the module and the
# parameters that the unit sets on that instance at the reduced configuration.
# The logic of the unit's own file is not laid out, and neither are the
# sub-modules there without a clock (the SECDED decoders of gdb_bfm, the table
# port arbiter), gdb_cmd_cal, and gdb_cmd_axi apart from its gdb_cmd_wr.
PNR_PIECES_gdb_cmd := gdb_cmd.regs gdb_cmd.cnt gdb_cmd.scrub gdb_cmd.sweep gdb_cmd.shadow \
                      gdb_cmd.ring gdb_cmd.wr gdb_cmd.exec gdb_cmd.sched gdb_cmd.fetch

PNR_TOP_gdb_cmd.regs   := gdb_cmd_regs
PNR_TOP_gdb_cmd.cnt    := gdb_cmd_cnt
PNR_TOP_gdb_cmd.scrub  := gdb_cmd_scrub
PNR_TOP_gdb_cmd.sweep  := gdb_cmd_sweep
PNR_TOP_gdb_cmd.shadow := gdb_cmd_shadow
PNR_TOP_gdb_cmd.ring   := gdb_cmd_ring
PNR_TOP_gdb_cmd.wr     := gdb_cmd_wr
PNR_TOP_gdb_cmd.exec   := gdb_cmd_exec
PNR_TOP_gdb_cmd.sched  := gdb_cmd_sched
PNR_TOP_gdb_cmd.fetch  := gdb_cmd_fetch

# The registers, RAMs and FIFO of gdb_pfb_s are in gdb_pfb_s_core, so nothing
# but wiring is left out of its pieces. The two sums differ only in the tap
# component they multiply (I or Q), and each has a layout of its own.
PNR_PIECES_gdb_pfb_s := gdb_pfb_s.core gdb_pfb_s.rot gdb_pfb_s.sum_re gdb_pfb_s.sum_im

PNR_TOP_gdb_pfb_s.core   := gdb_pfb_s_core
PNR_TOP_gdb_pfb_s.rot    := gdb_pfb_s_rot
PNR_TOP_gdb_pfb_s.sum_re := gdb_pfb_s_sum Imag 0
PNR_TOP_gdb_pfb_s.sum_im := gdb_pfb_s_sum Imag 1

# The two dot products of gdb_bfm are the same module without parameters, so
# one layout stands for both.
PNR_PIECES_gdb_bfm := gdb_bfm.tables gdb_bfm.dot

PNR_TOP_gdb_bfm.tables := gdb_bfm_tables
PNR_TOP_gdb_bfm.dot    := gdb_bfm_dot

# Stage s of the inverse FFT is bf<s>, and the commutator after it comm<s>
# with a delay of 2^s. The input stage takes the widths of gdb_fft_s_pkg for
# the 512-point transform.
PNR_PIECES_gdb_fft_s := gdb_fft_s.in $(addprefix gdb_fft_s.bf,0 1 2 3 4 5 6 7 8) \
                        $(addprefix gdb_fft_s.comm,0 1 2 3 4 5 6 7)

PNR_TOP_gdb_fft_s.in    := gdb_fft_in Stages 9 PosW 8 DataW 72 TagDepth 3
PNR_TOP_gdb_fft_s.bf0   := gdb_fft_s_bf Stage 0
PNR_TOP_gdb_fft_s.bf1   := gdb_fft_s_bf Stage 1
PNR_TOP_gdb_fft_s.bf2   := gdb_fft_s_bf Stage 2
PNR_TOP_gdb_fft_s.bf3   := gdb_fft_s_bf Stage 3
PNR_TOP_gdb_fft_s.bf4   := gdb_fft_s_bf Stage 4
PNR_TOP_gdb_fft_s.bf5   := gdb_fft_s_bf Stage 5
PNR_TOP_gdb_fft_s.bf6   := gdb_fft_s_bf Stage 6
PNR_TOP_gdb_fft_s.bf7   := gdb_fft_s_bf Stage 7
PNR_TOP_gdb_fft_s.bf8   := gdb_fft_s_bf Stage 8
PNR_TOP_gdb_fft_s.comm0 := gdb_fft_s_comm Delay 1
PNR_TOP_gdb_fft_s.comm1 := gdb_fft_s_comm Delay 2
PNR_TOP_gdb_fft_s.comm2 := gdb_fft_s_comm Delay 4
PNR_TOP_gdb_fft_s.comm3 := gdb_fft_s_comm Delay 8
PNR_TOP_gdb_fft_s.comm4 := gdb_fft_s_comm Delay 16
PNR_TOP_gdb_fft_s.comm5 := gdb_fft_s_comm Delay 32
PNR_TOP_gdb_fft_s.comm6 := gdb_fft_s_comm Delay 64
PNR_TOP_gdb_fft_s.comm7 := gdb_fft_s_comm Delay 128

# Core utilization in percent where the default does not fit. gdb_ctrn holds
# 32 small macros and gdb_bfm.tables 60 beside few cells, so their macros and
# halos would fill most of the core. gdb_pfb_s.core holds 19 macros of
# 17,100 um2 beside about 900 um2 of cells, and the two register file macros
# of gdb_fft_s.comm7 need a core taller than the default gives. At 10% the
# core of gdb_pfb_s.core was 420 um wide, so it gets 25%, a core of about
# 70,000 um2 whose macro rows with their channels take 205 by 226 um.
# gdb_pfb_s.rot and three gdb_cmd pieces have more port bits than their die
# edge at the default has pin slots (one per two tracks), and gdb_cmd.sweep,
# of about 120 cells, would get a core of 6 um by 6 um.
# gdb_sw, 8 macros of 700 um2 beside 5,000 um2 of cells, filled its rows to
# 30% at the default and its global route used 9% of the tracks, so it gets
# 50%, a smaller die with fewer power grid cuts for the detailed router to
# hold.
PNR_UTILIZATION_gdb_ctrn        := 20
PNR_UTILIZATION_gdb_bfm.tables  := 35
PNR_UTILIZATION_gdb_pfb_s.core  := 25
PNR_UTILIZATION_gdb_fft_s.comm7 := 20
PNR_UTILIZATION_gdb_pfb_s.rot   := 15
PNR_UTILIZATION_gdb_cmd.regs    := 25
PNR_UTILIZATION_gdb_cmd.wr      := 3
PNR_UTILIZATION_gdb_cmd.exec    := 20
PNR_UTILIZATION_gdb_cmd.sweep   := 10
PNR_UTILIZATION_gdb_sw          := 50

# Hold margin in ps for the repair after CTS and global routing, where the
# routed wires of a piece took back more than the estimate left. In
# gdb_fft_s.comm7 the write address of a register file macro, whose clock pin
# sits late in the tree and which needs 50 ps of hold, missed by 7.4 ps at BC
# after detailed routing with no margin. gdb_pfb_s.core ended global routing
# with +0.1 ps at BC on the address pins of its coefficient RAMs, which need
# the same 50 ps, and gdb_bfm.tables with -0.7 ps on the write data of a map
# RAM.
PNR_HOLD_MARGIN_gdb_fft_s.comm7  := 20
PNR_HOLD_MARGIN_gdb_pfb_s.core   := 20
PNR_HOLD_MARGIN_gdb_bfm.tables   := 20

# Macro placement script where the flow's own placement does not route. Every
# pin of the gdb_pfb_s.core macros is on one edge, on M4. The flow packed
# them into one corner with 8 um channels, three of them between two facing
# pin edges, 5 um from the die edge, and left the cells and their hold
# buffers beside the input ports at up to 89% density in 10 um squares.
# Detailed routing ended with 2,299 violations. The script gives every pin
# edge a 12 um channel of its own, so the flow's macro halo no longer applies.
PNR_MACROS_gdb_pfb_s.core := $(GDB_ROOT)/syn/macros_pfb_s_core.tcl

# Minimum distance in um between ports where the placer's default of two
# tracks crowds a bus and its buffers into a few um of the die edge. Of the
# 1,165 ports of gdb_pfb_s.core, 720 carry read data straight from its
# history RAMs, and 104 of them shared 10 um of the edge.
PNR_PIN_DISTANCE_gdb_pfb_s.core := 0.4

# Macro halo in um, left and right then top and bottom, where the default of
# 2 um leaves the pin edge of one macro column 4 um from the back of the next.
# The flow stacks the 60 macros of gdb_bfm.tables in such columns, and at 25%
# utilization with that halo the clock tree reached its macros after 210 to
# 770 ps, and the hold repair of the paths from the input ports stopped at its
# buffer limit with -328 ps. A 6 um halo gives every pin edge a 12 um channel,
# and 35% a die of 255 um instead of 302 um, so the macros met their clock
# after 225 to 425 ps and the hold repair after clock tree synthesis closed.
PNR_HALO_gdb_bfm.tables := 6 2

# Pitch in um of the V1 cuts between the M1 and M2 rails where the platform's
# minimum pitch of 36 nm fills the detailed router's memory
# (syn/pdn_rail_vias.tcl). Every worker of the router holds the cuts of its
# own area and a margin around it until its quarter of the die is routed.
# gdb_sw has 2.0 million such cuts at the default, and its router was killed
# at 14.9 GB in the first iteration. At 0.54 um, a tenth of the M5 stripe
# pitch, 95,000 cuts remain at its utilization, and its first iteration
# peaked at 8.9 GB.
PNR_RAIL_CUT_PITCH_gdb_sw := 0.54

# Module and parameters of a unit or piece
pnr_top    = $(or $(firstword $(PNR_TOP_$(1))),$(1))
pnr_params = $(wordlist 2,$(words $(PNR_TOP_$(1))),$(PNR_TOP_$(1)))

NETLIST_DIR     := $(BUILD)/netlist
NETLIST_SYNTH   := $(NETLIST_DIR)/synth
NETLIST_V       := $(NETLIST_SYNTH)/gdb_top.v
NETLIST_RTL     := $(shell find $(GDB_ROOT)/rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')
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

# The flow on one unit or piece, whose name is also the folder name of the
# flow's results and reports
PNR_FLOW = $(ORFS) WORK_HOME=$(PNR_DIR)/$(1) DESIGN_NAME=$(call pnr_top,$(1)) \
  DESIGN_NICKNAME=$(1) VERILOG_TOP_PARAMS="$(call pnr_params,$(1))" NUM_CORES=$(PNR_CORES) \
  $(if $(PNR_UTILIZATION_$(1)),CORE_UTILIZATION=$(PNR_UTILIZATION_$(1))) \
  $(if $(PNR_HOLD_MARGIN_$(1)),HOLD_SLACK_MARGIN=$(PNR_HOLD_MARGIN_$(1))) \
  $(if $(PNR_MACROS_$(1)),MACRO_PLACEMENT_TCL=$(PNR_MACROS_$(1))) \
  $(if $(PNR_PIN_DISTANCE_$(1)),PLACE_PINS_ARGS="-min_distance $(PNR_PIN_DISTANCE_$(1))") \
  $(if $(PNR_HALO_$(1)),MACRO_PLACE_HALO="$(PNR_HALO_$(1))") \
  $(if $(PNR_RAIL_CUT_PITCH_$(1)),PDN_TCL=$(GDB_ROOT)/syn/pdn_rail_vias.tcl \
    GDB_RAIL_CUT_PITCH=$(PNR_RAIL_CUT_PITCH_$(1)))

.PHONY: pnr netlist-test netlist-synth netlist-flat netlist-x netlist-single netlist-cells

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# Every unit runs even when one misses, and the summary covers them all. The
# layouts of PNR_ALONE run first, one at a time, and the rest PNR_JOBS at once.
pnr:
	$(if $(PNR_FIRST),-$(MAKE) --no-print-directory -k -j1 $(addprefix pnr-,$(PNR_FIRST)))
	$(if $(PNR_REST),-$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_REST)))
	mkdir -p $(PNR_DIR)
	python3 $(GDB_ROOT)/syn/pnr_check.py $(PNR_DIR) $(PNR_UNITS) > $(PNR_DIR)/summary.txt; \
	  status=$$?; cat $(PNR_DIR)/summary.txt; exit $$status

# The flow's synthesis alone, for the cell count of a unit or piece and the
# slack of its netlist before placement. A later pnr-% of the same name finds
# its netlist up to date.
pnr-synth-%:
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr: FLOW_HOME has no flow" >&2; exit 1; }
	mkdir -p $(PNR_DIR)/$*
	cd $(PNR_DIR)/$* && /usr/bin/time -f "synthesis %e s" -o time.txt \
	  $(call PNR_FLOW,$*) synth
	cd $(PNR_DIR)/$* && ln -sf results/asap7/$*/base/1_2_yosys.v $*.v && \
	  SYNTH_TOP=$(call pnr_top,$*) SYNTH_NETLIST=$* SYNTH_OUT=$(PNR_DIR)/$* \
	    $(STA) -no_init -no_splash -exit $(GDB_ROOT)/syn/sta.tcl > sta.log
	@cat $(PNR_DIR)/$*/time.txt
	@awk '$$NF == "cells" || /fakeram|fakeregfile/' \
	  $(PNR_DIR)/$*/reports/asap7/$*/base/synth_stat.txt
	@grep '^summary' $(PNR_DIR)/$*/sta.log

# The flow through global routing only, with the wall time and peak memory of
# each step, to size a layout before its detailed router is started
pnr-grt-%:
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr: FLOW_HOME has no flow" >&2; exit 1; }
	mkdir -p $(PNR_DIR)/$*
	cd $(PNR_DIR)/$* && $(call PNR_FLOW,$*) grt elapsed

# A unit over the cell limit gets the slack of its synthesized netlist from
# sta.tcl instead of a layout, and the check lists it as a miss. A synthesis
# that fails removes the netlist of the last one, so the reports of an earlier
# layout cannot pass in the summary of make pnr.
pnr-%:
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr: FLOW_HOME has no flow" >&2; exit 1; }
	mkdir -p $(PNR_DIR)/$*
	cd $(PNR_DIR)/$* && { /usr/bin/time -f "synthesis %e s" -o time.txt \
	  $(call PNR_FLOW,$*) synth || { rm -f results/asap7/$*/base/1_2_yosys.v; exit 1; }; }
	cd $(PNR_DIR)/$* && \
	  cells=$$(awk '$$NF == "cells" {print $$1; exit}' reports/asap7/$*/base/synth_stat.txt); \
	  test -n "$$cells" || { echo "pnr-$*: no cell count" >&2; exit 1; }; \
	  if [ "$$cells" -gt $(PNR_MAX_CELLS) ]; then \
	    echo "cells $$cells limit $(PNR_MAX_CELLS)" > oversize.txt; \
	    ln -sf results/asap7/$*/base/1_2_yosys.v $*.v; \
	    SYNTH_TOP=$(call pnr_top,$*) SYNTH_NETLIST=$* SYNTH_OUT=$(PNR_DIR)/$* \
	      $(STA) -no_init -no_splash -exit $(GDB_ROOT)/syn/sta.tcl > sta.log; \
	  else \
	    rm -f oversize.txt; \
	    /usr/bin/time -a -f "layout %e s" -o time.txt \
	      $(call PNR_FLOW,$*) finish; \
	  fi; \
	  python3 $(GDB_ROOT)/syn/pnr_check.py $(PNR_DIR) $*

# Gate-level netlist
# -----------------------------------------------------------------------------
# The netlist comes from syn/synth.tcl with the module hierarchy kept, not from
# the flow's flattened synthesis. Both read the same RTL onto the same ASAP7
# libraries, but the flattened run of the whole reduced tile (about 645,000
# cells) did not finish in the time of an earlier release, where the
# hierarchical one maps a module at a time and finishes in under an hour. The
# netlist gets a folder of its own, so a synth-gdb_top run at the full size
# cannot overwrite it. time.txt holds the wall time and peak memory.

# Reduced top-level tests without RTL probes
NETLIST_TESTS ?= single commit sched-driver

netlist-test: netlist-x $(addprefix netlist-top-,$(NETLIST_TESTS))

netlist-synth: $(NETLIST_V)

$(NETLIST_V): $(NETLIST_RTL) $(GDB_ROOT)/syn/synth.tcl
	mkdir -p $(NETLIST_SYNTH)
	rm -f $@
	cd $(NETLIST_SYNTH) && SYNTH_TOP=gdb_top SYNTH_OUT=$(NETLIST_SYNTH) SYNTH_FLAT=0 \
	  SYNTH_DEFINES="$(PNR_DEFINES)" TMPDIR=/tmp \
	  /usr/bin/time -v -o time.txt $(YOSYS) -q -l synth.log -c $(GDB_ROOT)/syn/synth.tcl
	test -s $@
	@grep -h -E "Chip area|cells$$" $(NETLIST_SYNTH)/stat.txt | tail -n 2
	@grep -h -E "Elapsed|Maximum resident" $(NETLIST_SYNTH)/time.txt

# Control outputs known after reset, idle and with traffic, in Icarus from X.
# The macro models start with every word at X here only, so a read of a word
# never written shows. Both steps log their wall time and peak memory.
NETLIST_X_BLD := $(NETLIST_DIR)/xreset
NETLIST_X_TB  := $(GDB_ROOT)/dv/tb/netlist/gdb_tb_xreset.sv
SIM_MACROS    := $(GDB_ROOT)/dv/macros/gdb_sim_sram.sv $(GDB_ROOT)/dv/macros/gdb_sim_macros.sv

netlist-x: netlist-synth
	mkdir -p $(NETLIST_X_BLD)
	/usr/bin/time -v -o $(NETLIST_X_BLD)/compile_time.txt \
	  $(IVERILOG) -g2012 -o $(NETLIST_X_BLD)/xreset.vvp -s gdb_tb_xreset $(NETLIST_V) \
	  $(CELL_MODELS) $(SIM_MACROS) $(NETLIST_X_TB) > $(NETLIST_X_BLD)/compile.log 2>&1; \
	  status=$$?; grep -v -e 'sorry: ifnone with an edge-sensitive path' \
	  -e 'cannot be synthesized in an always_ff process' $(NETLIST_X_BLD)/compile.log; \
	  exit $$status
	cd $(NETLIST_X_BLD) && /usr/bin/time -v -o run_time.txt \
	  $(VVP) -n xreset.vvp +gdb_sram_x_fill > run.log; \
	  status=$$?; cat run.log; \
	  test $$status -eq 0 && grep -q '^PASS' run.log && ! grep -q '^FAIL' run.log

# Each cell type of the netlist as flatten.tcl converts it, simulated beside
# the platform model that netlist-x uses. NETLIST_CELLS_IN names another
# netlist.
NETLIST_CELLS_BLD := $(NETLIST_DIR)/cells
NETLIST_CELLS_IN  ?= $(NETLIST_V)

netlist-cells: $(NETLIST_CELLS_IN) $(GDB_ROOT)/syn/flatten.tcl
	mkdir -p $(NETLIST_CELLS_BLD)
	YOSYS=$(YOSYS) IVERILOG=$(IVERILOG) VVP=$(VVP) \
	  python3 $(GDB_ROOT)/syn/cell_check.py $(NETLIST_CELLS_IN) $(NETLIST_CELLS_BLD) \
	  $(CELL_MODELS) > $(NETLIST_CELLS_BLD)/summary.txt; \
	  status=$$?; cat $(NETLIST_CELLS_BLD)/summary.txt; exit $$status

# Verilator turns every instance of the ASAP7 cell models into a module
# instance of its own, and on the whole tile it ran out of time before writing
# any C++. yosys therefore replaces each cell by its function from the Liberty
# files that synthesis mapped onto, inside the module hierarchy of the netlist,
# and writes plain gates, flops and assigns. The gates and flops under test are
# those of the synthesized netlist, and nothing is synthesized again from the
# RTL. The memory macros stay black boxes and take the models of dv/macros.
NETLIST_FLAT_DIR := $(NETLIST_DIR)/flat
NETLIST_FLAT     := $(NETLIST_FLAT_DIR)/gdb_top.v

netlist-flat: $(NETLIST_FLAT)

$(NETLIST_FLAT): $(NETLIST_V) $(GDB_ROOT)/syn/flatten.tcl
	mkdir -p $(NETLIST_FLAT_DIR)
	rm -f $@
	cd $(NETLIST_FLAT_DIR) && FLAT_TOP=gdb_top FLAT_IN=$(NETLIST_V) FLAT_OUT=$@ \
	  /usr/bin/time -v -o time.txt $(YOSYS) -q -l flatten.log -c $(GDB_ROOT)/syn/flatten.tcl
	test -s $@
	@grep -h -E "Elapsed|Maximum resident" $(NETLIST_FLAT_DIR)/time.txt

# The top-level testbench and C model at the reduced configuration, with the
# converted netlist in place of the RTL. The stream assertions and cover points bind
# to RTL internals, so they stay out. Verilator has no X, so flops and RAMs
# start from random values (+verilator+rand+reset+2 in VRUN_FLAGS) and the X
# check is left to netlist-x.
NETLIST_TB_BLD  := $(NETLIST_DIR)/top
NETLIST_TB_BIN  := $(NETLIST_TB_BLD)/Vgdb_tb_top
NETLIST_TB_SV   := $(filter-out %/gdb_tb_sva.sv %/gdb_tb_bind.sv,$(TOP_SV))
NETLIST_TB_SRC  ?= $(GDB_ROOT)/rtl/gdb_pkg.sv $(NETLIST_FLAT)
NETLIST_TEST    ?= single

# Verilator and the C++ compile run as two steps, so the memory Verilator
# holds on the whole tile is freed before gcc starts. The model is compiled at
# -O0, because at -O1 its C++ takes several times longer to compile than the
# test takes to run.
NETLIST_VBUILD  ?= -j 2 -O1 --output-split 20000 --output-split-cfuncs 2000
NETLIST_COPT    ?= OPT_FAST=-O0 OPT_GLOBAL=-O1 OPT_SLOW=-O0

$(NETLIST_TB_BIN): $(filter-out -% +%,$(NETLIST_TB_SRC)) $(NETLIST_TB_SV) $(TOP_SVH) $(TOP_C) \
                   $(wildcard $(GDB_ROOT)/dv/model/*.h)
	@mkdir -p $(NETLIST_TB_BLD)
	/usr/bin/time -v -o $(NETLIST_TB_BLD)/convert_time.txt \
	  $(VERILATOR) $(filter-out --binary,$(VSIM_COMMON)) --main --exe $(NETLIST_VBUILD) \
	  --Mdir $(NETLIST_TB_BLD) --top-module gdb_tb_top -o Vgdb_tb_top \
	  --timescale 1ns/1ps +define+GDB_REDUCED +define+GDB_NETLIST \
	  -I$(TOP_TB) $(NETLIST_TB_SRC) $(NETLIST_TB_SV) $(TOP_C) \
	  -CFLAGS "-I$(GDB_ROOT)/dv/model -D_DEFAULT_SOURCE -DGDB_REDUCED" -LDFLAGS -lm
	@grep -h -E "Elapsed|Maximum resident" $(NETLIST_TB_BLD)/convert_time.txt
	/usr/bin/time -v -o $(NETLIST_TB_BLD)/build_time.txt \
	  $(MAKE) -C $(NETLIST_TB_BLD) -f Vgdb_tb_top.mk -j 2 $(NETLIST_COPT)
	@grep -h -E "Elapsed|Maximum resident" $(NETLIST_TB_BLD)/build_time.txt

# netlist-test runs every test of NETLIST_TESTS, netlist-single the one named
# by NETLIST_TEST
netlist-single: netlist-top-$(NETLIST_TEST)

netlist-top-%: $(NETLIST_TB_BIN)
	@mkdir -p $(NETLIST_TB_BLD)/$*
	cd $(NETLIST_TB_BLD)/$* && /usr/bin/time -v -o run_time.txt \
	  $(NETLIST_TB_BIN) +test=$* \
	  +outdir=$(NETLIST_TB_BLD)/$* +cases=$(TOP_CASES)/reduced $(VRUN_FLAGS); \
	  status=$$?; grep -h -E "Elapsed|Maximum resident" run_time.txt; exit $$status
