# ==============================================================================
# Makefile : lint, test, elaboration, model checking, synthesis
# ==============================================================================

.DEFAULT_GOAL := all

include tools/tools.mk
-include model/model.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk
include formal/formal.mk

RTL_LIST     := rtl/hf.f
MACRO_MODELS := $(sort $(wildcard dv/models/hf_fake*_model.sv dv/models/fakeram*.sv dv/models/fakeregfile*.sv))
BUILD        := build
CONFIGS      := full reduced

define_full    :=
define_reduced := -DHF_CFG_REDUCED

.PHONY: all ci lint lint-verilator lint-slang lint-format test elab synth clean

all: ci

ci: lint test elab formal mutants coverage

# ==============================================================================
# Lint
# ==============================================================================

lint: lint-format lint-verilator lint-slang

# Every RTL file as the formatter writes it
lint-format:
	@echo "lint format"
	@status=0; for f in rtl/*.sv; do \
	  verible-verilog-format --verify $$f >/dev/null 2>&1 || { echo "not formatted: $$f"; status=1; }; \
	done; exit $$status

lint-verilator:
	@for cfg in $(CONFIGS); do \
	  echo "lint verilator $$cfg"; \
	  verilator --lint-only -Wall --top-module hf_top \
	    $$( [ $$cfg = reduced ] && echo $(define_reduced) ) \
	    rtl/lint/waivers.vlt $(MACRO_MODELS) -F $(RTL_LIST) || exit 1; \
	done

lint-slang:
	@for cfg in $(CONFIGS); do \
	  echo "lint slang $$cfg"; \
	  slang --quiet --top hf_top -Werror \
	    $$( [ $$cfg = reduced ] && echo $(define_reduced) ) \
	    $(MACRO_MODELS) -F $(RTL_LIST) || exit 1; \
	done

# ==============================================================================
# Simulation
# ==============================================================================

# Every test in the regression simulator, then the runs from a random start
# state in both simulators
test:
	python3 dv/run_tests.py --jobs $(shell nproc)
	python3 dv/run_tests.py --jobs $(shell nproc) --no-unit --random-start \
	  --list dv/tests/random_start.list
	python3 dv/run_tests.py --jobs $(shell nproc) --no-unit --random-start \
	  --list dv/tests/random_start.list --sim verilator

# ==============================================================================
# Elaboration by the synthesis front end
# ==============================================================================

elab:
	@mkdir -p $(BUILD)/elab
	$(HF_ELAB_CMD)

# ==============================================================================
# Full-size synthesis (outside CI)
# ==============================================================================

synth:
	@mkdir -p $(BUILD)/syn
	$(HF_SYNTH_CMD)

clean:
	rm -rf $(BUILD)
