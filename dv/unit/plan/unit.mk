# -----------------------------------------------------------------------------
# dv/unit/plan/unit.mk : test plan against the makefiles and cover points
# -----------------------------------------------------------------------------

UNIT_TESTS += test-plan

.PHONY: test-plan
test-plan:
	python3 $(GDB_ROOT)/dv/unit/plan/check_plan.py
