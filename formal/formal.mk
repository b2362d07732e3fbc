# -----------------------------------------------------------------------------
# formal.mk : SymbiYosys proofs and their SVA twins in Verilator
# -----------------------------------------------------------------------------

SBY           ?= sby
FORMAL_BUILD  := $(BUILD)/formal
# FORMAL_EXCLUDE names .sby files to leave out of a run
FORMAL_EXCLUDE ?=
FORMAL_SBY    := $(filter-out $(addprefix $(GDB_ROOT)/formal/,$(FORMAL_EXCLUDE)), \
                   $(sort $(wildcard $(GDB_ROOT)/formal/*.sby)))
FORMAL_SVA    := fifo secded ctrn sw csc csc_order

# Checks that fail on the current RTL, each with a case for the designer.
# They still fail the target.
FORMAL_KNOWN  :=

.PHONY: formal formal-sva

# -----------------------------------------------------------------------------
# Proofs: every task of every .sby, all in parallel
# -----------------------------------------------------------------------------
# A task without a PASS status (FAIL, UNKNOWN, TIMEOUT, ERROR or no status at
# all) counts as failed. Paths in the .sby files are relative to formal/.
formal:
	@mkdir -p $(FORMAL_BUILD)
	@for sby_file in $(FORMAL_SBY); do \
	  job=$$(basename $$sby_file .sby); \
	  echo "formal: $$job"; \
	  rm -rf $(FORMAL_BUILD)/$${job}_* $(FORMAL_BUILD)/$$job; \
	  (cd $(GDB_ROOT)/formal && $(SBY) -f --prefix $(FORMAL_BUILD)/$$job $$sby_file \
	    > $(FORMAL_BUILD)/$$job.log 2>&1) & \
	done; \
	wait
	@passed=0; failed=0; \
	for sby_file in $(FORMAL_SBY); do \
	  job=$$(basename $$sby_file .sby); \
	  tasks=$$($(SBY) --dumptasks $$sby_file); \
	  names=$$(for task in $$tasks; do echo $${job}_$$task; done); \
	  for name in $${names:-$$job}; do \
	    status=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$$name/status 2>/dev/null); \
	    status=$${status:-ERROR}; \
	    note=""; \
	    case " $(FORMAL_KNOWN) " in *" $$name "*) note=" (known failure)";; esac; \
	    printf '%-32s %s%s\n' $$name $$status "$$note"; \
	    if [ "$$status" = PASS ]; then passed=$$((passed + 1)); \
	    else failed=$$((failed + 1)); fi; \
	  done; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# -----------------------------------------------------------------------------
# SVA twins: each harness under random drive for a few thousand cycles
# -----------------------------------------------------------------------------
FORMAL_SVA_SRC_fifo      := formal/gdb_fifo_formal.sv
FORMAL_SVA_SRC_secded    := formal/gdb_secded_formal.sv
FORMAL_SVA_SRC_ctrn      := -f rtl/ctrn/ctrn.f formal/gdb_ctrn_formal.sv
FORMAL_SVA_SRC_sw        := -f rtl/sw/sw.f formal/gdb_sw_formal.sv
FORMAL_SVA_SRC_csc       := -f rtl/csc/csc.f formal/gdb_csc_formal.sv
FORMAL_SVA_SRC_csc_order := -f rtl/csc/csc.f formal/gdb_csc_order_formal.sv

formal-sva:
	@mkdir -p $(FORMAL_BUILD)/sva
	$(foreach name,$(FORMAL_SVA),\
	  $(VERILATOR) $(VSIM_FLAGS) $(FORMAL_BUILD)/sva/$(name) -f rtl/common.f \
	    $(FORMAL_SVA_SRC_$(name)) formal/gdb_$(name)_formal_tb.sv \
	    --top-module gdb_$(name)_formal_tb -o Vtb > $(FORMAL_BUILD)/sva/$(name).log && \
	  $(FORMAL_BUILD)/sva/$(name)/Vtb $(VRUN_FLAGS) &&) true
