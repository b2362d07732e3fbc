# -----------------------------------------------------------------------------
# dv/unit/py/unit.mk : flatness and isolation sweeps of the Python models
# -----------------------------------------------------------------------------

PY_DIR   := $(GDB_ROOT)/dv/py
PY_VENV  := $(BUILD)/venv
PYTHON   := $(PY_VENV)/bin/python
PY_STAMP := $(PY_VENV)/.installed

UNIT_TESTS += test-py test-py-fdly test-py-scenarios

.PHONY: test-py test-py-accuracy test-py-design test-py-fdly test-py-scenarios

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

# The committed scenarios of dv/tests/cases must equal a fresh run of their
# generators, written into the build folder. A file left unwritten fails too.
PY_SCEN_BLD  := $(BUILD)/py/scenarios
PY_SCEN_REF  := $(GDB_ROOT)/dv/tests/cases
PY_SCENARIOS := accuracy_scenario.txt accuracy_fdly_scenario.txt fdly_scenario.txt \
                fdly_align_scenario.txt

test-py-scenarios: $(PY_STAMP)
	@rm -rf $(PY_SCEN_BLD) && mkdir -p $(PY_SCEN_BLD)
	$(PYTHON) $(PY_DIR)/gen_accuracy_scenario.py --out-dir $(PY_SCEN_BLD)
	$(PYTHON) $(PY_DIR)/gen_accuracy_scenario.py --fine-delay --out-dir $(PY_SCEN_BLD)
	$(PYTHON) $(PY_DIR)/gen_fdly_scenario.py --out-dir $(PY_SCEN_BLD)
	$(PYTHON) $(PY_DIR)/gen_fdly_align_scenario.py --out-dir $(PY_SCEN_BLD)
	@status=0; for f in $(PY_SCENARIOS); do \
	  if diff -u $(PY_SCEN_REF)/$$f $(PY_SCEN_BLD)/$$f > $(PY_SCEN_BLD)/$$f.diff 2>&1; then \
	    echo "dv/tests/cases/$$f matches its generator"; \
	  else \
	    head -n 20 $(PY_SCEN_BLD)/$$f.diff; \
	    echo "FAIL: dv/tests/cases/$$f differs from its generator"; status=1; \
	  fi; \
	done; exit $$status
