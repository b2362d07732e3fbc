# -----------------------------------------------------------------------------
# mutants.mk : mutation testing on copies of the tree
# -----------------------------------------------------------------------------

# Tests whose mutant rows run. A unit joins once its own tests pass.
MUTANT_TESTS ?= test-ingress test-pfb_a test-fft_a test-fdly test-ctrn test-bfm test-csc test-sw \
                test-fft_s test-pfb_s test-cmd test-scrub test-mon test-covar
# Tests at once, one per core and at most four. The rows of one test run in
# turn in the folder of its base run, where the object cache holds every file
# the mutated line leaves alone. Every build and run has a wall-clock limit of
# an hour (TIMEOUT of run_mutants.sh), far above the minute or two it takes,
# because a unit build on two busy cores took over 15 minutes. A mutant that
# hangs the simulation is stopped by the testbench's cycle watchdog long
# before.
MUTANT_JOBS  ?= $(shell n=$$(nproc); [ $$n -gt 4 ] && n=4; echo $$n)

.PHONY: mutants mutants-draw

mutants:
	BUILD=$(BUILD) TESTS="$(MUTANT_TESTS)" JOBS=$(MUTANT_JOBS) \
	  $(GDB_ROOT)/dv/mutants/run_mutants.sh

# Keeps every row and only adds new ones
mutants-draw:
	python3 $(GDB_ROOT)/dv/mutants/draw_mutants.py
