# ==============================================================================
# formal.mk : proofs of the write queues, sequencer and allocator
# ==============================================================================

FORMAL_SRC   := $(CURDIR)/formal
FORMAL_BUILD := $(CURDIR)/build/formal
FORMAL_JOBS  ?= 3

# Proof runs as file.task, longest first so that three slots finish together
FORMAL_RUNS := hf_sequencer.prove     hf_chunk_alloc.cover  hf_sequencer.cover \
               hf_chunk_alloc.bmc     hf_reclaim_wait.cover hf_sequencer.rule7 \
               hf_sequencer.progress  hf_write_queue.prove  hf_write_queue.cover \
               hf_reclaim_wait.prove  hf_chunk_alloc.count

# The same properties as concurrent assertions, on random stimulus, one
# simulation at a time
FORMAL_TBS  := hf_write_queue_formal_tb hf_reclaim_wait_formal_tb \
               hf_chunk_alloc_formal_tb hf_sequencer_formal_tb

FORMAL_RESULTS := $(FORMAL_BUILD)/sim.result $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_RUNS)))

.PHONY: formal formal-jobs

# Every run goes ahead after a failure. sby exits non-zero on a failed,
# undecided or errored run, and a run without a result line fails.
formal:
	@mkdir -p $(FORMAL_BUILD)/sim
	@rm -f $(FORMAL_RESULTS)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) formal-jobs >/dev/null 2>&1; \
	failed=0; \
	for result in $(FORMAL_RESULTS); do \
	  if [ -s $$result ]; then cat $$result; else echo "formal $$(basename $$result .result): FAIL (no result)"; fi; \
	  grep -q FAIL $$result 2>/dev/null && failed=1; [ -s $$result ] || failed=1; \
	done; \
	echo "formal: $$(( $$(date +%s) - start )) s in all"; \
	exit $$failed

formal-jobs: $(FORMAL_RESULTS)

$(FORMAL_BUILD)/sim.result:
	@failed=0; : > $@.part; \
	for tb in $(FORMAL_TBS); do \
	  start=$$(date +%s); \
	  if (cd $(FORMAL_BUILD)/sim && $(HF_SIM) -F $(FORMAL_SRC)/formal.f -D HF_CFG_FORMAL \
	        --top $$tb --seed 1 > $$tb.log 2>&1); then \
	    echo "formal sim $$tb: PASS in $$(( $$(date +%s) - start )) s" >> $@.part; \
	  else \
	    echo "formal sim $$tb: FAIL (see $(FORMAL_BUILD)/sim/$$tb.log)" >> $@.part; \
	  fi; \
	done; \
	mv $@.part $@

$(FORMAL_BUILD)/%.result:
	@file=$(basename $*); task=$(subst .,,$(suffix $*)); dir=$(FORMAL_BUILD)/$*; \
	start=$$(date +%s); \
	if (cd $(FORMAL_SRC) && sby -f $$file.sby -d $$dir $$task > $$dir.log 2>&1); then \
	  status=PASS; \
	else \
	  status=FAIL; \
	fi; \
	echo "formal $$file $$task: $$status in $$(( $$(date +%s) - start )) s" > $@
