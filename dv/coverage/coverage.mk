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
