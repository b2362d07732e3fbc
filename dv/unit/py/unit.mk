# -----------------------------------------------------------------------------
# dv/unit/py/unit.mk : flatness and isolation sweeps of the Python models
# -----------------------------------------------------------------------------

PY_DIR   := $(GDB_ROOT)/dv/py
PY_VENV  := $(BUILD)/venv
PYTHON   := $(PY_VENV)/bin/python
PY_STAMP := $(PY_VENV)/.installed

UNIT_TESTS += test-py

.PHONY: test-py test-py-accuracy test-py-design

# NumPy and SciPy go into a private environment so the host Python is untouched
$(PY_STAMP):
	python3 -m venv $(PY_VENV)
	$(PYTHON) -m pip install --quiet numpy scipy
	touch $@

test-py: $(PY_STAMP)
	BUILD=$(BUILD) $(PYTHON) $(PY_DIR)/targets.py

test-py-accuracy: $(PY_STAMP)
	BUILD=$(BUILD) $(PYTHON) $(PY_DIR)/accuracy.py --c-model $(BUILD)/py/accuracy_c

test-py-design: $(PY_STAMP)
	$(PYTHON) $(PY_DIR)/design_prototypes.py --check
