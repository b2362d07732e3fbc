# -----------------------------------------------------------------------------
# dv/unit/py/unit.mk : flatness and isolation sweeps of the Python models
# -----------------------------------------------------------------------------

PY_DIR   := $(GDB_ROOT)/dv/py
PY_VENV  := $(BUILD)/venv
PYTHON   := $(PY_VENV)/bin/python
PY_STAMP := $(PY_VENV)/.installed

UNIT_TESTS += test-py test-py-fdly

.PHONY: test-py test-py-accuracy test-py-design test-py-fdly

# NumPy and SciPy go into a private environment so the host Python is untouched
$(PY_STAMP):
	python3 -m venv $(PY_VENV)
	$(PYTHON) -m pip install --quiet numpy scipy
	touch $@

test-py: $(PY_STAMP)
	BUILD=$(BUILD) $(PYTHON) $(PY_DIR)/targets.py

test-py-accuracy: $(PY_STAMP)
	BUILD=$(BUILD) $(PYTHON) $(PY_DIR)/accuracy.py --c-model $(BUILD)/py/accuracy_c

# Fine delays: the one-tile realignment scenario in the double and C models,
# and the seven-tile accuracy scenario with a fine delay on every element
test-py-fdly: $(PY_STAMP)
	$(PYTHON) $(PY_DIR)/gen_fdly_scenario.py --check
	BUILD=$(BUILD) $(PYTHON) $(PY_DIR)/accuracy.py --c-model --aligned \
	  --scenario $(GDB_ROOT)/dv/tests/cases/fdly_scenario.txt $(BUILD)/py/fdly_c
	BUILD=$(BUILD) $(PYTHON) $(PY_DIR)/accuracy.py --c-model \
	  --scenario $(GDB_ROOT)/dv/tests/cases/accuracy_fdly_scenario.txt $(BUILD)/py/accuracy_fdly_c

test-py-design: $(PY_STAMP)
	$(PYTHON) $(PY_DIR)/design_prototypes.py --check
