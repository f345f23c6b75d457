# ==============================================================================
# coverage.mk : line and branch coverage of the RTL
# ==============================================================================

.PHONY: coverage

coverage:
	python3 dv/coverage/run_coverage.py
