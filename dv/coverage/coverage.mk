# ==============================================================================
# coverage.mk : line and branch coverage of the RTL, test plan cover points
# ==============================================================================

.PHONY: coverage test-verilator

COVERAGE_JOBS ?= $(shell nproc)

# The Verilator regression, then the report
coverage:
	python3 dv/coverage/run_coverage.py --jobs $(COVERAGE_JOBS)

test-verilator:
	python3 dv/run_tests.py --sim verilator --jobs $(shell nproc)

# Seed sweep of the random and hammer tests, outside CI: ten further seeds
# of each in Verilator, then three in the regression simulator
SWEEP_JOBS ?= 3

.PHONY: sweep
sweep:
	python3 dv/run_tests.py --list dv/tests/sweep.list --no-unit --seeds 10 --sim verilator \
	  --jobs $(SWEEP_JOBS) --build-jobs $(SWEEP_JOBS); \
	status=$$?; \
	python3 dv/run_tests.py --list dv/tests/sweep.list --no-unit --seeds 3 \
	  --jobs $(SWEEP_JOBS) && exit $$status
