# ==============================================================================
# formal.mk : proofs of the write queues, sequencer and allocator
# ==============================================================================

FORMAL_SRC   := $(CURDIR)/formal
FORMAL_BUILD := $(CURDIR)/build/formal

# Proof runs as file:task, in the order they are run
FORMAL_RUNS := hf_write_queue:prove    hf_write_queue:cover \
               hf_reclaim_wait:prove   hf_reclaim_wait:cover \
               hf_chunk_alloc:count    hf_chunk_alloc:bmc    hf_chunk_alloc:cover \
               hf_sequencer:prove      hf_sequencer:progress hf_sequencer:cover

# The same properties as concurrent assertions, on random stimulus
FORMAL_TBS  := hf_write_queue_formal_tb hf_reclaim_wait_formal_tb \
               hf_chunk_alloc_formal_tb hf_sequencer_formal_tb

.PHONY: formal

# Every testbench and run goes ahead after a failure. sby exits non-zero on
# a failed, undecided or errored run.
formal:
	@mkdir -p $(FORMAL_BUILD)/sim
	@failed=0; \
	for tb in $(FORMAL_TBS); do \
	  if (cd $(FORMAL_BUILD)/sim && $(HF_SIM) -F $(FORMAL_SRC)/formal.f -D HF_CFG_FORMAL \
	        --top $$tb --seed 1 > $$tb.log 2>&1); then \
	    echo "formal sim $$tb: PASS"; \
	  else \
	    echo "formal sim $$tb: FAIL (see $(FORMAL_BUILD)/sim/$$tb.log)"; failed=1; \
	  fi; \
	done; \
	for run in $(FORMAL_RUNS); do \
	  file=$${run%%:*}; task=$${run##*:}; dir=$(FORMAL_BUILD)/$${file#hf_}_$$task; \
	  start=$$(date +%s); \
	  if (cd $(FORMAL_SRC) && sby -f $$file.sby -d $$dir $$task > $$dir.log 2>&1); then \
	    status=PASS; \
	  else \
	    status=FAIL; failed=1; \
	  fi; \
	  echo "formal $$file $$task: $$status in $$(( $$(date +%s) - start )) s"; \
	done; \
	exit $$failed
