# -----------------------------------------------------------------------------
# dv/cov/cov.mk : line, branch and cover-point coverage
# -----------------------------------------------------------------------------
# Every simulation build carries COV_FLAGS, so each unit and top-level test
# writes its own coverage.dat. make coverage merges them with
# verilator_coverage and fails when a unit of rtl/ is below 90% of lines or
# branches after the exclusions of COV_EXCLUDE, or on a cover point of the
# test plan with no hit.

COV_BLD     := $(BUILD)/cov
COV_SRCS    := $(GDB_ROOT)/dv/cov/gdb_cov.vlt $(wildcard $(GDB_ROOT)/dv/cov/gdb_cov_*.sv)
COV_PLAN    := $(GDB_ROOT)/doc/test_plan.rst
COV_EXCLUDE := $(GDB_ROOT)/dv/cov/cov_exclude.txt
COV_MIN     ?= 90

# Cover points of the test plan that no test hits, each a line of the
# README's known issues. They are reported and do not fail the run.
COV_KNOWN ?=

# test=file pairs, one per run that counts. A test of TOP_KNOWN can stop at
# $fatal, which writes no coverage file, so its run does not count.
COV_RUNS  := test-bfm=$(BUILD)/bfm/coverage.dat \
             test-cmd=$(BUILD)/cmd/coverage.dat \
             test-cmd-cal=$(CMD_CAL_BLD)/coverage.dat \
             test-csc=$(BUILD)/csc/coverage.dat \
             test-ctrn=$(BUILD)/ctrn/run0.dat \
             test-ctrn=$(BUILD)/ctrn/run320.dat \
             test-ctrn=$(BUILD)/ctrn/run137.dat \
             test-fdly=$(BUILD)/fdly/coverage.dat \
             test-fft_a=$(BUILD)/fft_a/coverage.dat \
             test-fft_s=$(BUILD)/fft_s/coverage.dat \
             test-ingress=$(BUILD)/ingress/coverage.dat \
             test-mon=$(BUILD)/mon/coverage.dat \
             test-covar=$(BUILD)/covar/coverage.dat \
             test-pfb_a=$(BUILD)/pfb_a/coverage.dat \
             test-pfb_s=$(BUILD)/pfb_s/coverage.dat \
             test-scrub=$(BUILD)/scrub/coverage.dat \
             test-sw=$(BUILD)/sw/coverage.dat \
             $(foreach t,$(filter-out $(TOP_KNOWN),$(TOP_NAMES)),test-top-$(t)=$(TOP_BLD)/$(t)/coverage.dat) \
             test-top-chain=$(CHAIN_BLD)/chain3/chain/coverage.dat \
             test-top-accuracy-fdly=$(TOP_BLD)/accuracy-fdly/coverage.dat \
             test-top-chain-cut=$(CHAIN_BLD)/chain3/chain-cut/coverage.dat \
             test-top-chain-cal=$(CHAIN_BLD)/chain3/chain-cal/coverage.dat \
             test-top-chain-cal-preset=$(CHAIN_BLD)/chain3/chain-cal-preset/coverage.dat \
             test-top-chain-cal-reset=$(CHAIN_BLD)/chain3/chain-cal-reset/coverage.dat
COV_TESTS := $(sort $(foreach r,$(COV_RUNS),$(firstword $(subst =, ,$(r)))))

# Binaries whose rules name their sources rebuild when the cover points change
$(BUILD)/bfm/Vtb_gdb_bfm $(BUILD)/csc/Vtb_gdb_csc $(BUILD)/ctrn/Vtb_gdb_ctrn \
$(BUILD)/mon/Vtb_gdb_mon $(BUILD)/covar/Vtb_gdb_covar $(BUILD)/ingress/Vtb_gdb_ingress $(BUILD)/pfb_a/Vtb_gdb_pfb_a \
$(BUILD)/fdly/full/Vtb_gdb_fdly \
$(TOP_BIN) $(CHAIN_BLD)/chain3/Vchain3: $(COV_SRCS)

# The 64-frame run, the reduced configuration, the proofs' assertion twins,
# the netlist test and the mutant copies run without coverage. The 64-frame
# run is the longest of make test, and test-top-sched-driver runs the same
# kinds of case with coverage, with 64 maps and one commit in place of 512
# maps and 63 commits. The reduced tests are not in COV_RUNS. The cover points name
# RTL signals that a netlist does not keep.
$(CHAIN_BLD)/chain1/Vchain1 $(TOPR_BIN) formal-sva $(NETLIST_TB_BIN): VSIM_EXTRA :=
mutants: export COV_FLAGS :=

.PHONY: coverage coverage-report
coverage: $(COV_TESTS)
	$(MAKE) --no-print-directory coverage-report

# Reads the files of the last runs without running the tests again
coverage-report:
	@mkdir -p $(COV_BLD)
	rm -f $(COV_BLD)/merged.dat $(COV_BLD)/merged.info
	verilator_coverage --write $(COV_BLD)/merged.dat $(foreach r,$(COV_RUNS),$(lastword $(subst =, ,$(r))))
	verilator_coverage --write-info $(COV_BLD)/merged.info $(COV_BLD)/merged.dat
	python3 $(GDB_ROOT)/dv/cov/cov_report.py --dat $(COV_BLD)/merged.dat \
	  --exclude $(COV_EXCLUDE) --plan $(COV_PLAN) --min $(COV_MIN) --rtl $(GDB_ROOT)/rtl \
	  --known "$(COV_KNOWN)" $(COV_RUNS) \
	  >$(COV_BLD)/report.txt; status=$$?; cat $(COV_BLD)/report.txt; exit $$status
