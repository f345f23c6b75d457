# ==============================================================================
# coverage.mk : line and branch coverage of the RTL, test plan cover points
# ==============================================================================

.PHONY: coverage test-verilator

# The Verilator regression, then the report
coverage:
	python3 dv/coverage/run_coverage.py --jobs $(shell nproc)

test-verilator:
	python3 dv/run_tests.py --sim verilator --jobs $(shell nproc)
