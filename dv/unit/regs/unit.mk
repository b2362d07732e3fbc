# -----------------------------------------------------------------------------
# dv/unit/regs/unit.mk : register header against the interface document
# -----------------------------------------------------------------------------

UNIT_TESTS += test-regs

.PHONY: test-regs
test-regs:
	python3 $(GDB_ROOT)/dv/unit/regs/check_regs.py
