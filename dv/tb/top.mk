# -----------------------------------------------------------------------------
# dv/tb/top.mk : top-level testbench of gdb_top
# -----------------------------------------------------------------------------
# Every test drives the chip through its control port and memory port, checks
# each cascade beat and feeder sample against the C model and the counters at
# the end. Steps are of 1,280 cycles.
#   single    tail of one, 2,304 slots mapped, 52 steps
#   mid       position 3 of 7 with three upstream tiles, 384 slots, upstream
#             skew up to 32 beats both ways, cascade TREADY low 1 in 64, 30 steps
#   accuracy  tail of 7, dv/tests/cases/accuracy_scenario.txt, then accuracy.py
#   jitter    tail of 2, lane jitter 0..6 and skew 0..9 cycles, feeder TREADY
#             4 in 5, upstream skew alternating +64 and -64 beats, 30 steps
#   onesub    bank 0 all 2,304 slots on sub-channel 255 (50 steps), commit,
#             bank 1 on sub-channel 0 (30 steps), bins 0, 1 and 2,047 in both
#   clip      full-scale input, worst-case weights, saturation counters, 28 steps
#   reset     reset 9 steps into a run, a write in the first cycle after the
#             release, full setup again, 30 steps
#   commit    bank 0 for 26 steps, commit, bank 1 for 26 steps, then a wload
#             ending in SLVERR with a commit behind it (BANK_INVALID)
#   lanes     four lanes for 26 steps, then lane 6 stops, is disabled and the
#             tile realigns at the next strobe, 26 steps
#   mapecc    double-bit map error for 8 steps, re-map to the same and to a
#             free bin, 28 steps
#   mapzero   a bin written for 30 steps, then 30 steps with a double-bit error
#             in its slot's map word, read as zero, then rewritten
#   casc-disable  head of 2, disables in mid-step with cascade TREADY low,
#             with TREADY high, and an enable set again while the beat waits
#   mon-head, mon-mid, mon-stall  the beacon of seven tiles at positions 0, 3
#             and 1, the last with cascade TREADY stalls on the monitored beats
#   sched-*   commits while enabled, each around one frame boundary from
#             frame 41 to 42 (seven tiles, hop 40, 64 maps per bank):
#     head, mid, tail      on time at positions 0, 3 and 6
#     late                 head, commit during step 253 of frame 41
#     tagerr-mid, -tail    wrong frame tag on upstream beat 0 of step 252
#     unannounced          position 3 armed, chain silent
#     missed               tail not armed, chain swaps, then returns (2 frames)
#     stranded             disable, preset and a past frame, then a commit
#     busy                 wload and map to sealed banks before and after
#                          COMMIT_DONE
#     driver               tail, full-bank wload, maps and commit in traffic
#     edge-head            head, commits 24, 6 and -2 cycles before the
#                          nominal output of step 252, one per frame
#     edge-mid, -tail      commit 6 cycles before the nominal output of
#                          step 0 of frame 42
#     casc                 position 3, upstream steps of another frame and
#                          past the skew FIFO, with and without an
#                          announcement
#   scrub-table head of two, traffic on bank 0, a remap and a wload of standby
#               rows with single-bit errors, each writing its row a few
#               cycles after the scrubber read it
#   scrub-swap  head of two, row 0 of bank 1 with single-bit errors, read by the
#               scrubber 3 cycles before bank 1 becomes active at frame 42
#   sched-cycle-*  commits that hit one cycle (seven tiles, as sched-*)
#     cycle-head-late      head, commit executed in the cycle step 252 of
#                          frame 41 starts, LATE
#     cycle-head-ontime    head, the same one cycle earlier, swap at frame 42
#     cycle-mid, -tail     commit executed in the last cycle of frame 41,
#                          swap at frame 42 with the chain
#     cycle-mid-late       position 3, commit executed at the decision point
#                          of frame 42, LATE, the chain swaps without it
#     casc-lag             position 3, upstream steps lagging past the local
#                          wait, beats and counter 31 against the model's
#                          pairing by beat timing
#     casc-wait            position 3, upstream steps lagging 72 to 79 and
#                          151 to 158 cycles, the same checks
#   lanes-overflow  lanes with counter 18 against the model, which counts the
#                   lanes of the first overflow cycle of an acquisition
#   tail-disable  tail of two at full traffic, disabled in mid-step with the
#               feeder held and enabled while the sample waits, then disabled
#               with feeder TREADY 4 in 5 and enabled three steps later
#   tail-blip   tail of two at full traffic, ENABLED low for 1, 2, 3, 5 and 8
#               cycles (3 at least, the shortest pulse of the control port)
#               at six points of a step and with the feeder held across the
#               enable, each in an acquisition of its own
#   head-blip   head of two, the same pulses at seven points and with the
#               cascade output held across the enable
#   buserr      SLVERR and DECERR on ring reads, table reads, status writes
#               and stats blocks, DECERR and OKAY on mon blocks, control
#               port SLVERR
#   cal-rules   head of 2, CAL_ADOPT while disabled, NEXT and a named frame
#               while enabled, CAL_BUSY while pending and in flight, LATE at
#               the write and at the acquisition start, cancelled by a
#               disable and by a preset, removed by a reset, register writes
#               in the first cycle after each reset, fine delay saturations
#               with the analysis FFT unscaled
#   fdly-align  head of 2, fdly_align_scenario.txt, single-element beamlets on
#               eight sub-channels without, with standby and with adopted
#               fine delays, phase and amplitude against element 0
#   fdly-settle head of 2, then tail of 1, gain, delay and fine delay set
#               adopted at the second frame, each output against a model
#               on the new set from the start, 64 steps after the adoption
#   fdly-settle-fine  the same with a new set that changes the fine delays
#               alone
#   cal-disable head of 2, adoptions at the acquisition start and at a named
#               frame, each ended in flight by a disable, then CAL_ADOPT
#               while disabled and a run on its set, and an acquisition on
#               FRAME_PRESET cut before step 0 and the frame after it
#   accuracy-fdly  accuracy with link delays and fine delays on all 112
#               elements, accuracy_fdly_scenario.txt, then accuracy.py
#   cov         J = 16 on the last 16 slots, one frame, result write under AW,
#               W and B backpressure (also reduced)
#   cov-rules   every refusal of a cov, COV_BUSY while armed and integrating,
#               J = 2 from slot 0 with a map mismatch
#   cov-abort   disables before the window (twice), 40 steps into it and in its
#               first step, SLVERR on an entry burst and DECERR on a header
#   cov-mon     tail of 2, J = 16 from an odd slot beside a mon, four upstream
#               steps degraded
#   cov-commit  three-frame window across a commit and a calibration adoption
#   cov-busy    COV_STATUS read back to back through every phase of a cov, its
#               result written with AWREADY, WREADY and BVALID held
#   cov-disable-sweep  ENABLE cleared at every cycle around the acceptance of a
#               cov, aborted or armed until the next enable, one run to its end
#   null        head of 2, a wanted tone and an interferer 30 dB above it on one
#               sub-channel, the element covariance of the first frame, nulling
#               weights from cov_null.py committed for the third frame and the
#               interferer's suppression there against the double model
#   null-seed2  the same with directions, bin and phases drawn from seed 2, on
#               simulator seed 2, 576 steps
#   null-two    the same with two interferers at other directions, 576 steps
#   casc-tagstep  position 1 of 3, upstream 32 beats late (8 reduced), one
#               upstream beat tagged with the next step in steps 6, 12 and 18
#               (beats 16, middle and last), 22 steps (also reduced)
#   casc-tagstep-first  the same with beats 1, 2 and 3 (also reduced)
#   role-casc   head of 2, a beat held on the cascade output across a disable
#               and a chain to the tail of 1 (also reduced)
#   role-feed   tail of 1, a sample held on the feeder port across a disable
#               and a chain to the head of 2 (also reduced)
#   hop         HOP_LATENCY 0x100, at the offset bound and past it, each read
#               back and followed by chain position 1 of 2 (also reduced)
#   shadow-repair  double-bit error in the shadow word of slot 1,230 of bank
#               1, found by the scrubber, rebuilt, then the slot unmapped and
#               its bin 1,511 mapped to slot 1,231
#   reduced-wgt-inject  ECC_INJECT weights written 3 to 14 cycles after the
#               last table beat of a one-slot wload, 8 steps
# +skew_mode=N, +casc_ready=N and +feed_ready=N in the run flags override the
# upstream skew pattern (3: -32, 4: +32, 5: +64, 6: -64 beats) and the TREADY
# patterns (0 always ready, 1 low 1 in 64, 2 high 4 in 5).

TOP_BLD    := $(BUILD)/top
TOP_TB     := $(GDB_ROOT)/dv/tb
TOP_RTL_F  ?= $(GDB_ROOT)/rtl/gdb_top.f
TOP_BIN    := $(TOP_BLD)/Vgdb_tb_top
TOP_CASES  := $(GDB_ROOT)/dv/tests/cases
TOP_COMMON := $(TOP_TB)/gdb_tb_sva.sv $(TOP_TB)/gdb_tb_bind.sv \
              $(TOP_TB)/common/gdb_axi_mem.sv $(TOP_TB)/common/gdb_axil_drv.sv \
              $(TOP_TB)/common/gdb_tb_tile.sv $(TOP_TB)/common/gdb_tb_lanes.sv \
              $(TOP_TB)/common/gdb_tb_edge_mon.sv
TOP_SV     := $(TOP_COMMON) $(TOP_TB)/gdb_tb_top.sv
TOP_SVH    := $(TOP_TB)/gdb_tb_dpi.svh $(wildcard $(TOP_TB)/gdb_tests_*.svh)
TOP_C      := $(TOP_TB)/gdb_tb_dpi.c $(TOP_TB)/gdb_tb_dpi_mon.c \
              $(TOP_TB)/gdb_tb_dpi_cov.c $(MODEL_C)
TOP_NAMES  := single mid accuracy jitter onesub clip reset commit lanes mapecc \
              sched-head sched-mid sched-tail sched-late sched-tagerr-mid \
              sched-tagerr-tail sched-unannounced sched-missed sched-stranded \
              sched-busy sched-driver sched-edge-head sched-edge-mid \
              sched-edge-tail sched-casc sched-cycle-head-late \
              sched-cycle-head-ontime sched-cycle-mid sched-cycle-tail \
              sched-cycle-mid-late sched-casc-lag sched-casc-wait lanes-overflow \
              mon mon7 monrules stats \
              wgterr ports mon-head mon-mid mon-stall casc-disable mapzero \
              scrub-table scrub-swap buserr tail-disable tail-blip head-blip \
              cal-rules fdly-align fdly-settle fdly-settle-fine cal-disable \
              cov cov-rules cov-abort cov-mon cov-commit cov-busy cov-disable-sweep \
              casc-tagstep casc-tagstep-first role-casc role-feed hop shadow-repair
TOP_BEACON := mon mon7 monrules mon-head mon-mid mon-stall

# rebuild when any RTL file changes
TOP_RTL    := $(wildcard $(GDB_ROOT)/rtl/*.sv $(GDB_ROOT)/rtl/*/*.sv $(GDB_ROOT)/rtl/*/*.svh)

$(TOP_BIN): $(TOP_SV) $(TOP_C) $(TOP_SVH) $(TOP_RTL_F) $(TOP_RTL) \
            $(wildcard $(GDB_ROOT)/dv/model/*.h)
	@mkdir -p $(TOP_BLD)
	$(VERILATOR) $(VSIM_FLAGS) $(TOP_BLD) --top-module gdb_tb_top -o Vgdb_tb_top \
	  -I$(TOP_TB) -I$(GDB_ROOT)/rtl/common -f $(TOP_RTL_F) $(TOP_SV) $(TOP_C) \
	  -CFLAGS "-I$(GDB_ROOT)/dv/model -D_DEFAULT_SOURCE" -LDFLAGS -lm
	@$(call VSIM_SIZE_CHECK,$(TOP_BLD),$(TOP_BIN))

# Tests that fail on the current RTL, each listed in the README's known
# issues. Their failure is printed and does not stop make test.
TOP_KNOWN  ?=

define TOP_TEST_RULE
.PHONY: test-top-$(1)
test-top-$(1): $(TOP_BIN)
	@mkdir -p $(TOP_BLD)/$(1)
	cd $(TOP_BLD)/$(1) && $(TOP_BIN) +test=$(1) +outdir=$(TOP_BLD)/$(1) \
	  +cases=$(TOP_CASES) $(VRUN_FLAGS) \
	  $(if $(filter $(1),$(TOP_KNOWN)),|| echo "test-top-$(1) FAILED (known issue in the README)")
endef

$(foreach t,$(filter-out accuracy $(TOP_BEACON),$(TOP_NAMES)),$(eval $(call TOP_TEST_RULE,$(t))))

# beacon scenario from mon_pointing.py, and its pointing estimate after the run
define TOP_BEACON_RULE
.PHONY: test-top-$(1)
test-top-$(1): $(TOP_BIN) $(PY_STAMP)
	@mkdir -p $(TOP_BLD)/$(1)
	$(PYTHON) $(GDB_ROOT)/dv/py/mon_pointing.py scenario $(TOP_BLD)/$(1) --tiles $(2)
	cd $(TOP_BLD)/$(1) && $(TOP_BIN) +test=$(1) +outdir=$(TOP_BLD)/$(1) \
	  +cases=$(TOP_CASES) $(VRUN_FLAGS); \
	  status=$$$$?; $(if $(3),$(PYTHON) $(GDB_ROOT)/dv/py/mon_pointing.py check \
	  $(TOP_BLD)/$(1) --tiles $(2) || status=1;) exit $$$$status
endef

$(eval $(call TOP_BEACON_RULE,mon,1,check))
$(eval $(call TOP_BEACON_RULE,mon7,7,check))
$(eval $(call TOP_BEACON_RULE,monrules,1,))
$(eval $(call TOP_BEACON_RULE,mon-head,7,))
$(eval $(call TOP_BEACON_RULE,mon-mid,7,))
$(eval $(call TOP_BEACON_RULE,mon-stall,7,))

.PHONY: test-top-accuracy
test-top-accuracy: $(TOP_BIN) $(PY_STAMP)
	@mkdir -p $(TOP_BLD)/accuracy
	cd $(TOP_BLD)/accuracy && $(TOP_BIN) +test=accuracy +outdir=$(TOP_BLD)/accuracy \
	  +cases=$(TOP_CASES) $(VRUN_FLAGS); \
	  status=$$?; $(PYTHON) $(GDB_ROOT)/dv/py/accuracy.py $(TOP_BLD)/accuracy || status=1; \
	  exit $$status

.PHONY: test-top-accuracy-fdly
test-top-accuracy-fdly: $(TOP_BIN) $(PY_STAMP)
	@mkdir -p $(TOP_BLD)/accuracy-fdly
	cd $(TOP_BLD)/accuracy-fdly && $(TOP_BIN) +test=accuracy-fdly \
	  +outdir=$(TOP_BLD)/accuracy-fdly +cases=$(TOP_CASES) $(VRUN_FLAGS); \
	  status=$$?; $(PYTHON) $(GDB_ROOT)/dv/py/accuracy.py $(TOP_BLD)/accuracy-fdly \
	  --scenario $(TOP_CASES)/accuracy_fdly_scenario.txt || status=1; \
	  exit $$status

# closed-loop nulling: the run calls cov_null.py for the scenario, the weights
# and the check, each with the case $(2), on simulator seed $(3)
define TOP_NULL_RULE
.PHONY: test-top-$(1)
test-top-$(1): $(TOP_BIN) $(PY_STAMP)
	@mkdir -p $(TOP_BLD)/$(1)
	cd $(TOP_BLD)/$(1) && $(TOP_BIN) +test=$(1) +outdir=$(TOP_BLD)/$(1) \
	  +cases=$(TOP_CASES) +python=$(PYTHON) +nullpy=$(GDB_ROOT)/dv/py/cov_null.py \
	  +nullcase=$(2) +seed=$(3) $(filter-out +verilator+seed+%,$(VRUN_FLAGS)) \
	  +verilator+seed+$(3)
endef

TOP_NULL   := null null-seed2 null-two
$(eval $(call TOP_NULL_RULE,null,base,$(SEED)))
$(eval $(call TOP_NULL_RULE,null-seed2,seed2,2))
$(eval $(call TOP_NULL_RULE,null-two,two,$(SEED)))

TOP_TESTS += $(addprefix test-top-,$(TOP_NAMES) $(TOP_NULL)) test-top-accuracy-fdly

# -----------------------------------------------------------------------------
# Reduced layout configuration (GDB_REDUCED): the same testbench, RTL and
# model at the smaller dimensions of gdb_pkg, with their own prototypes
# -----------------------------------------------------------------------------
TOPR_BLD   := $(BUILD)/top-reduced
TOPR_BIN   := $(TOPR_BLD)/Vgdb_tb_top
TOPR_CASES := $(TOP_CASES)/reduced
TOPR_NAMES := single commit sched-driver cov casc-tagstep casc-tagstep-first role-casc role-feed \
              hop wgt-inject

$(TOPR_BIN): $(TOP_SV) $(TOP_C) $(TOP_SVH) $(TOP_RTL_F) $(TOP_RTL) \
             $(wildcard $(GDB_ROOT)/dv/model/*.h)
	@mkdir -p $(TOPR_BLD)
	$(VERILATOR) $(VSIM_FLAGS) $(TOPR_BLD) --top-module gdb_tb_top -o Vgdb_tb_top \
	  +define+GDB_REDUCED -I$(TOP_TB) -I$(GDB_ROOT)/rtl/common -f $(TOP_RTL_F) \
	  $(TOP_SV) $(TOP_C) \
	  -CFLAGS "-I$(GDB_ROOT)/dv/model -D_DEFAULT_SOURCE -DGDB_REDUCED" -LDFLAGS -lm

define TOPR_TEST_RULE
.PHONY: test-top-reduced-$(1)
test-top-reduced-$(1): $(TOPR_BIN)
	@mkdir -p $(TOPR_BLD)/$(1)
	cd $(TOPR_BLD)/$(1) && $(TOPR_BIN) +test=$(1) +outdir=$(TOPR_BLD)/$(1) \
	  +cases=$(TOPR_CASES) $(VRUN_FLAGS)
endef

$(foreach t,$(TOPR_NAMES),$(eval $(call TOPR_TEST_RULE,$(t))))

TOP_TESTS += $(addprefix test-top-reduced-,$(TOPR_NAMES))
