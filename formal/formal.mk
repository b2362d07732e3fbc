# -----------------------------------------------------------------------------
# formal.mk : SymbiYosys proofs and their SVA twins in Verilator
# -----------------------------------------------------------------------------

SBY           ?= sby
FORMAL_BUILD  := $(BUILD)/formal
# FORMAL_EXCLUDE names .sby files to leave out of a run
FORMAL_EXCLUDE ?=
FORMAL_SBY    := $(filter-out $(addprefix $(GDB_ROOT)/formal/,$(FORMAL_EXCLUDE)), \
                   $(sort $(wildcard $(GDB_ROOT)/formal/*.sby)))
FORMAL_SVA    := fifo secded ctrn sw csc csc_order own bank cal

# Checks that fail or stay undecided on the current RTL, each with a line in
# the README's known issues. They are reported and leave the target passing,
# and one that passes fails the target until it is taken off the list.
FORMAL_KNOWN  :=

.PHONY: formal formal-sva formal-eqy

# Proof files run at once. The .sby timeouts are wall-clock limits, so on a
# small machine the proofs must not all share its cores with the rest of CI.
FORMAL_JOBS   ?= $(shell nproc)

# -----------------------------------------------------------------------------
# Proofs: every task of every .sby, all in parallel
# -----------------------------------------------------------------------------
# A task without a PASS status (FAIL, UNKNOWN, TIMEOUT, ERROR or no status at
# all) counts as failed. Paths in the .sby files are relative to formal/.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@for sby_file in $(FORMAL_SBY); do echo $$sby_file; done | \
	  xargs -P $(FORMAL_JOBS) -I{} sh -c 'job=$$(basename {} .sby); \
	    echo "formal: $$job"; \
	    rm -rf $(FORMAL_BUILD)/$${job}_* $(FORMAL_BUILD)/$$job; \
	    cd $(GDB_ROOT)/formal && $(SBY) -f --prefix $(FORMAL_BUILD)/$$job {} \
	      > $(FORMAL_BUILD)/$$job.log 2>&1; true'
	@passed=0; failed=0; known=0; \
	for sby_file in $(FORMAL_SBY); do \
	  job=$$(basename $$sby_file .sby); \
	  tasks=$$($(SBY) --dumptasks $$sby_file); \
	  names=$$(for task in $$tasks; do echo $${job}_$$task; done); \
	  for name in $${names:-$$job}; do \
	    status=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$$name/status 2>/dev/null); \
	    status=$${status:-ERROR}; \
	    listed=0; note=""; \
	    case " $(FORMAL_KNOWN) " in *" $$name "*) listed=1;; esac; \
	    if [ $$listed -eq 1 ] && [ "$$status" != PASS ]; then \
	      note=" (known failure, see the README)"; known=$$((known + 1)); \
	    elif [ $$listed -eq 1 ]; then \
	      note=" (listed as known, take it off FORMAL_KNOWN)"; failed=$$((failed + 1)); \
	    elif [ "$$status" = PASS ]; then passed=$$((passed + 1)); \
	    else failed=$$((failed + 1)); fi; \
	    printf '%-32s %s%s\n' $$name $$status "$$note"; \
	  done; \
	done; \
	echo "formal: $$passed passed, $$known known failures, $$failed failed"; \
	test $$failed -eq 0

# -----------------------------------------------------------------------------
# One proof file: make formal-<name> runs every task of formal/gdb_<name>.sby
# -----------------------------------------------------------------------------
formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/gdb_$*_* $(FORMAL_BUILD)/gdb_$*
	@cd $(GDB_ROOT)/formal && $(SBY) -f --prefix $(FORMAL_BUILD)/gdb_$* gdb_$*.sby \
	  > $(FORMAL_BUILD)/gdb_$*.log 2>&1; true
	@failed=0; tasks=$$($(SBY) --dumptasks $(GDB_ROOT)/formal/gdb_$*.sby); \
	names=$$(for task in $$tasks; do echo gdb_$*_$$task; done); \
	for name in $${names:-gdb_$*}; do \
	  status=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$$name/status 2>/dev/null); \
	  status=$${status:-ERROR}; \
	  [ "$$status" = PASS ] || failed=$$((failed + 1)); \
	  printf '%-32s %s\n' $$name $$status; \
	done; \
	test $$failed -eq 0

# -----------------------------------------------------------------------------
# SVA twins: each harness under random drive for a few thousand cycles
# -----------------------------------------------------------------------------
FORMAL_SVA_SRC_fifo      := formal/gdb_fifo_formal.sv
FORMAL_SVA_SRC_secded    := formal/gdb_secded_formal.sv
FORMAL_SVA_SRC_ctrn      := -f rtl/ctrn/ctrn.f formal/gdb_ctrn_formal.sv
FORMAL_SVA_SRC_sw        := -f rtl/sw/sw.f formal/gdb_sw_formal.sv
FORMAL_SVA_SRC_csc       := -f rtl/csc/csc.f formal/gdb_csc_formal.sv
FORMAL_SVA_SRC_csc_order := -f rtl/csc/csc.f formal/gdb_csc_formal.sv
FORMAL_SVA_SRC_own       := -f rtl/cmd/cmd.f -f rtl/bfm/bfm.f -f rtl/sw/sw.f formal/gdb_own_formal.sv
FORMAL_SVA_SRC_bank      := -f rtl/cmd/cmd.f -f rtl/bfm/bfm.f formal/gdb_bank_formal.sv
FORMAL_SVA_SRC_cal       := -f rtl/ingress/ingress.f rtl/cmd/gdb_cmd_cal.sv formal/gdb_cal_formal.sv

formal-sva:
	@mkdir -p $(FORMAL_BUILD)/sva
	$(foreach name,$(FORMAL_SVA),\
	  $(VERILATOR) $(VSIM_FLAGS) $(FORMAL_BUILD)/sva/$(name) -f rtl/common.f \
	    $(FORMAL_SVA_SRC_$(name)) formal/gdb_$(name)_formal_tb.sv \
	    --top-module gdb_$(name)_formal_tb -o Vtb > $(FORMAL_BUILD)/sva/$(name).log && \
	  $(FORMAL_BUILD)/sva/$(name)/Vtb $(VRUN_FLAGS) &&) true

# -----------------------------------------------------------------------------
# Equivalence of the waived mutants with the original, outside make formal
# -----------------------------------------------------------------------------
FORMAL_EQY ?= m38 m49

formal-eqy:
	@for id in $(FORMAL_EQY); do \
	  BUILD=$(BUILD) $(GDB_ROOT)/formal/eqy_mutant.sh $$id || exit 1; \
	done
