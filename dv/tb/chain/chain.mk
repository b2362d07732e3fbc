# -----------------------------------------------------------------------------
# dv/tb/chain/chain.mk : chains of real tiles around frame-keyed commits
# -----------------------------------------------------------------------------
# chain     head, mid and tail on one element feed, a commit that swaps all
#           three at the same step, then a commit late at the head that the
#           mid and tail cancel, 520 steps from a preset frame
# hitless   tail of one at full load for 64 frames, a commit at every frame
#           boundary after a full wload and 512 maps of the standby bank
# hitless6  the same over six frames, for a quick look
# cut       head disabled in step 252 while the link to the mid is held, the
#           mid's short and silent steps, the head back at the next frame
# cal       every tile adopts its standby calibration at a named frame, a
#           late adoption, then the head keeps its set while the mid and tail
#           adopt, and a pending adoption cancelled by the disable
# calpreset every tile names a frame and the mid takes a preset at its frame
#           start, so the mid keeps its set, every tile adopts again and the
#           chain stays split, then the mid adopts alone
# calreset  every tile names a frame and the head is reset alone before it,
#           set up again and back at that frame on the reset set, then the
#           head adopts alone
# reset     the mid reset alone between clock edges while it shows a beat of
#           step 16 and back at the next frame, then the tail reset alone in
#           the same way while the mid shows that beat of step 272
# cov       element covariance of the first frame on the mid (eight lanes of
#           the head and eight of its own) and on the tail (lanes of all three
#           tiles), each block against the C model
# The port assertions of the top testbench are bound into every tile. Each
# chip's own assertions and the bound checks start once two edges in a row
# have sampled its reset low.

CHAIN_BLD   := $(BUILD)/chain
CHAIN_TB    := $(GDB_ROOT)/dv/tb/chain
CHAIN_SV    := $(GDB_ROOT)/dv/tb/gdb_tb_sva.sv $(GDB_ROOT)/dv/tb/gdb_tb_bind.sv \
               $(GDB_ROOT)/dv/tb/common/gdb_axi_mem.sv $(GDB_ROOT)/dv/tb/common/gdb_axil_drv.sv \
               $(GDB_ROOT)/dv/tb/common/gdb_tb_tile.sv $(GDB_ROOT)/dv/tb/common/gdb_tb_lanes.sv \
               $(GDB_ROOT)/dv/tb/common/gdb_tb_edge_mon.sv \
               $(CHAIN_TB)/gdb_tb_chain_tile.sv $(CHAIN_TB)/gdb_tb_chain.sv
CHAIN_C     := $(CHAIN_TB)/gdb_chain_dpi.c $(MODEL_C)
CHAIN_DEPS  := $(CHAIN_SV) $(CHAIN_C) $(CHAIN_TB)/gdb_chain_dpi.svh \
               $(GDB_ROOT)/dv/tb/common/gdb_cmd_lib.svh $(GDB_ROOT)/rtl/gdb_top.f \
               $(wildcard $(GDB_ROOT)/rtl/*.sv $(GDB_ROOT)/rtl/*/*.sv $(GDB_ROOT)/rtl/*/*.svh) \
               $(wildcard $(GDB_ROOT)/dv/model/*.h)
CHAIN_RUN   := +cases=$(GDB_ROOT)/dv/tests/cases $(VRUN_FLAGS)

# Model threads of the chain builds. Two threads did not shorten
# test-top-hitless6 on a loaded machine (README, known issues).
CHAIN3_THREADS ?= 1
CHAIN1_THREADS ?= 1

# $(1) binary name, $(2) number of tiles, $(3) model threads
define CHAIN_BUILD_RULE
$(CHAIN_BLD)/$(1)/V$(1): $(CHAIN_DEPS)
	@mkdir -p $(CHAIN_BLD)/$(1)
	$(VERILATOR) $$(VSIM_FLAGS) $(CHAIN_BLD)/$(1) --top-module gdb_tb_chain -o V$(1) \
	  $(if $(filter-out 1,$(3)),--threads $(3)) \
	  -GNumTiles=$(2) -I$(CHAIN_TB) -I$(GDB_ROOT)/dv/tb/common -I$(GDB_ROOT)/rtl/common \
	  -f $(GDB_ROOT)/rtl/gdb_top.f $(CHAIN_SV) $(CHAIN_C) \
	  -CFLAGS "-I$(GDB_ROOT)/dv/model -D_DEFAULT_SOURCE" -LDFLAGS -lm
	@$$(call VSIM_SIZE_CHECK,$(CHAIN_BLD)/$(1),$(CHAIN_BLD)/$(1)/V$(1))
endef

# The 64-frame run is the longest of make test and sets its length. At -O2
# it takes about a quarter less CPU time than at -O1, for 45 s more build.
$(CHAIN_BLD)/chain1/Vchain1: VSIM_OPT := -O2

$(eval $(call CHAIN_BUILD_RULE,chain3,3,$(CHAIN3_THREADS)))
$(eval $(call CHAIN_BUILD_RULE,chain1,1,$(CHAIN1_THREADS)))

.PHONY: test-top-chain test-top-hitless test-top-hitless6 test-top-chain-cut test-top-chain-cal \
        test-top-chain-cal-preset test-top-chain-cal-reset test-top-chain-reset \
        test-top-chain-cov
# Every test runs in a folder of its own beside its binary, so tests of one
# binary can run at once without overwriting each other's coverage file.
# $(1) test name, $(2) binary, $(3) test plusargs
define CHAIN_TEST_RUN
mkdir -p $(CHAIN_BLD)/$(2)/$(1)
cd $(CHAIN_BLD)/$(2)/$(1) && ../V$(2) $(3) $(CHAIN_RUN) \
  $(if $(filter $(1),$(TOP_KNOWN)),|| echo "test-top-$(1) FAILED (known issue in the README)")
endef

test-top-chain: $(CHAIN_BLD)/chain3/Vchain3
	$(call CHAIN_TEST_RUN,chain,chain3,+test=chain)

# hop latency 48: the head's beats lead the mid's local beats by about 40
# cycles when the head returns, close to the skew budget
test-top-chain-cut: $(CHAIN_BLD)/chain3/Vchain3
	$(call CHAIN_TEST_RUN,chain-cut,chain3,+test=cut +hop=48)

test-top-chain-cal: $(CHAIN_BLD)/chain3/Vchain3
	$(call CHAIN_TEST_RUN,chain-cal,chain3,+test=cal)

test-top-chain-cal-preset: $(CHAIN_BLD)/chain3/Vchain3
	$(call CHAIN_TEST_RUN,chain-cal-preset,chain3,+test=calpreset)

# hop latency 48, as in test-top-chain-cut, so that the head's beats lead the
# mid's when the head returns
test-top-chain-cal-reset: $(CHAIN_BLD)/chain3/Vchain3
	$(call CHAIN_TEST_RUN,chain-cal-reset,chain3,+test=calreset +hop=48)

# hop latency 48, so that the mid's beats lead the tail's when the mid returns
test-top-chain-reset: $(CHAIN_BLD)/chain3/Vchain3
	$(call CHAIN_TEST_RUN,chain-reset,chain3,+test=reset +hop=48)

test-top-chain-cov: $(CHAIN_BLD)/chain3/Vchain3
	$(call CHAIN_TEST_RUN,chain-cov,chain3,+test=cov)

# The binary is built inside the recipe, so the build and the 64-frame run
# hold one job slot from the start. As a prerequisite, make would build it
# first but start the run only after its first pass over every other target.
test-top-hitless:
	$(MAKE) --no-print-directory $(CHAIN_BLD)/chain1/Vchain1
	$(call CHAIN_TEST_RUN,hitless,chain1,+test=hitless +frames=64)

test-top-hitless6: $(CHAIN_BLD)/chain1/Vchain1
	$(call CHAIN_TEST_RUN,hitless6,chain1,+test=hitless +frames=6)

TOP_TESTS  += test-top-chain test-top-chain-cut test-top-chain-cal test-top-chain-cal-preset \
              test-top-chain-cal-reset test-top-chain-reset test-top-chain-cov test-top-hitless
LONG_TESTS += test-top-hitless
