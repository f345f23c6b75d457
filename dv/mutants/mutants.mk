# ==============================================================================
# mutants.mk : mutant draw and mutant run
# ==============================================================================

MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_ARGS  ?=

.PHONY: mutants-draw mutants

mutants-draw:
	python3 dv/mutants/draw.py --table $(MUTANT_TABLE)

mutants:
	python3 dv/mutants/run.py --table $(MUTANT_TABLE) $(MUTANT_ARGS)
