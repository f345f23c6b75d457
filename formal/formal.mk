# ==============================================================================
# formal.mk : proofs of the units and of the block at the formal size
# ==============================================================================

FORMAL_SRC   := $(CURDIR)/formal
FORMAL_BUILD := $(CURDIR)/build/formal
FORMAL_JOBS  ?= 3

# Runs that decide within a few minutes, as file.task, longest first so that
# the slots finish together. These run in CI.
FORMAL_RUNS := hf_sequencer.progress  hf_sequencer.ages_nh \
               hf_sequencer.ages_group hf_sequencer.ages_level hf_sequencer.rule7 \
               hf_inv_pool.prove      hf_inv_fifo.cmd       hf_inv_fifo.cpl \
               hf_inv_latency.ontime  hf_inv_latency.stray  hf_sequencer.cover \
               hf_write_queue.prove   hf_reclaim_wait.prove hf_chunk_alloc.count \
               hf_write_queue.cover

# Deeper and slower runs, outside CI. The block's bounded run of depth 16
# is here too, because it alone took most of the CI budget, and its depth-20
# run covers it.
FORMAL_DEEP_RUNS := hf_top.deep           hf_top.bmc            hf_sequencer.prove    hf_chunk_alloc.cover \
                    hf_chunk_alloc.bmc    hf_reclaim_wait.cover

# Invariant 1 by assume-guarantee: the walk over free array contents, the
# decoders it takes as given, the lookup bank at the write port and the
# snapshot lemma of the write discipline
FORMAL_AG_RUNS := hf_ag_secded.entry    hf_ag_walk.prove      hf_ag_secded.nh \
                  hf_ag_snapshot.prove  hf_ag_secded.header   hf_ag_secded.group \
                  hf_ag_secded.bucket   hf_ag_bank.prove \
                  hf_ag_secded.entry_syndrome hf_ag_secded.header_syndrome \
                  hf_ag_secded.nh_syndrome    hf_ag_secded.group_syndrome \
                  hf_ag_secded.bucket_syndrome
FORMAL_AG_DEEP_RUNS := hf_ag_walk.cover hf_ag_snapshot.cover hf_ag_bank.cover

FORMAL_RUNS      += $(FORMAL_AG_RUNS)
FORMAL_DEEP_RUNS += $(FORMAL_AG_DEEP_RUNS)

# Planner contracts: each part against its neighbours' contracts without a
# depth bound, the plan's p_start and the whole planner by bounded runs. The
# split and push engine runs are built with three levels, so that a round
# pops two chunks and a level lies below the seed level, but for the push
# engine's wake run.
FORMAL_PLANNER_RUNS      := hf_ag_planner_front.prove hf_ag_planner_push.prove \
                            hf_ag_planner_push.busy   hf_ag_planner_push.idle \
                            hf_ag_planner_push.wake   hf_ag_planner_split.prove \
                            hf_ag_planner_meta.prove
FORMAL_PLANNER_DEEP_RUNS := hf_ag_planner.bmc hf_ag_planner_write.bmc hf_ag_planner_write.steady \
                            hf_ag_planner_plan.pushes hf_ag_planner_plan.calls \
                            hf_ag_planner_plan.lifecycle hf_ag_planner_plan.start \
                            hf_ag_planner_plan.cover \
                            hf_ag_planner_split.cover hf_ag_planner_meta.cover \
                            hf_ag_planner_push.cover

FORMAL_RUNS      += $(FORMAL_PLANNER_RUNS)
FORMAL_DEEP_RUNS += $(FORMAL_PLANNER_DEEP_RUNS)

# Contracts of the bank scheduler, the banked RAM and the completion FIFO,
# which the block invariants take as given
FORMAL_CONTRACT_RUNS := hf_chunk_alloc.scrub hf_ag_sched.prove     hf_ag_sched.starve \
                        hf_ag_sched.idle     hf_ag_sched.reads     hf_ag_sched.hammer \
                        hf_cpl_fifo.order    hf_ag_mem.lookup_reg \
                        hf_ag_mem.lookup_comb hf_cpl_fifo.head8    hf_cpl_fifo.head \
                        hf_cpl_fifo.order8
FORMAL_CONTRACT_DEEP_RUNS := hf_cpl_fifo.order8bmc hf_cpl_fifo.head64 \
                             hf_ag_sched.cover  hf_ag_mem.cover    hf_cpl_fifo.cover

FORMAL_RUNS      += $(FORMAL_CONTRACT_RUNS)
FORMAL_DEEP_RUNS += $(FORMAL_CONTRACT_DEEP_RUNS)

# Update progress of one bank scheduler and its write queue, without a
# depth bound. The head run is in the deep set because its PDR run takes
# from under two minutes to over twenty with the load of the machine.
FORMAL_PROGRESS_RUNS      := hf_ag_progress.prove
FORMAL_PROGRESS_DEEP_RUNS := hf_ag_progress.head hf_ag_progress.cover

FORMAL_RUNS      += $(FORMAL_PROGRESS_RUNS)
FORMAL_DEEP_RUNS += $(FORMAL_PROGRESS_DEEP_RUNS)

# Counters split into a low part and a high part: every read sees the whole
# count
FORMAL_RUNS += hf_event_counter.wrap hf_event_counter.saturate

# The longest runs of make formal start first, so that the slots finish
# together
FORMAL_LONGEST := hf_chunk_alloc.scrub    hf_sequencer.progress   hf_sequencer.ages_group \
                  hf_sequencer.ages_nh    hf_sequencer.ages_level hf_inv_pool.prove \
                  hf_ag_sched.prove       hf_ag_walk.prove        hf_ag_secded.entry
FORMAL_RUNS    := $(foreach run,$(FORMAL_LONGEST),$(filter $(run),$(FORMAL_RUNS))) \
                  $(filter-out $(FORMAL_LONGEST),$(FORMAL_RUNS))

# The same properties as concurrent assertions, on random stimulus, one
# simulation at a time
FORMAL_TBS  := hf_write_queue_formal_tb hf_reclaim_wait_formal_tb \
               hf_chunk_alloc_formal_tb hf_sequencer_formal_tb hf_top_formal_tb \
               hf_ag_walk_formal_tb hf_ag_snapshot_formal_tb hf_ag_secded_formal_tb \
               hf_ag_bank_formal_tb \
               hf_inv_pool_formal_tb hf_inv_latency_formal_tb hf_inv_fifo_formal_tb \
               hf_ag_sched_formal_tb hf_ag_progress_formal_tb hf_ag_mem_formal_tb \
               hf_cpl_fifo_formal_tb hf_event_counter_formal_tb
FORMAL_TBS  += hf_ag_planner_front_formal_tb hf_ag_planner_formal_tb \
               hf_ag_planner_write_formal_tb

# Testbenches of the harnesses built with three levels
FORMAL_DEEP_TBS := hf_ag_planner_split_formal_tb hf_ag_planner_push_formal_tb

FORMAL_RESULTS      := $(FORMAL_BUILD)/sim.result $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_RUNS)))
FORMAL_DEEP_RESULTS := $(addprefix $(FORMAL_BUILD)/,$(addsuffix .result,$(FORMAL_DEEP_RUNS)))

.PHONY: formal formal-deep formal-jobs formal-deep-jobs

# Every run goes ahead after a failure. sby exits non-zero on a failed,
# undecided or errored run, and a run without a result line fails.
define formal_report
	@mkdir -p $(FORMAL_BUILD)/sim
	@rm -f $(1)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(2) >/dev/null 2>&1; \
	failed=0; \
	for result in $(1); do \
	  if [ -s $$result ]; then cat $$result; else echo "formal $$(basename $$result .result): FAIL (no result)"; fi; \
	  grep -q FAIL $$result 2>/dev/null && failed=1; [ -s $$result ] || failed=1; \
	done; \
	echo "$(3): $$(( $$(date +%s) - start )) s in all"; \
	exit $$failed
endef

formal:
	$(call formal_report,$(FORMAL_RESULTS),formal-jobs,formal)

formal-deep:
	$(call formal_report,$(FORMAL_DEEP_RESULTS),formal-deep-jobs,formal-deep)

formal-jobs: $(FORMAL_RESULTS)

formal-deep-jobs: $(FORMAL_DEEP_RESULTS)

$(FORMAL_BUILD)/sim.result:
	@failed=0; : > $@.part; \
	for tb in $(FORMAL_TBS) $(FORMAL_DEEP_TBS); do \
	  start=$$(date +%s); levels=2; \
	  case " $(FORMAL_DEEP_TBS) " in *" $$tb "*) levels=3 ;; esac; \
	  if (cd $(FORMAL_BUILD)/sim && $(HF_SIM) -F $(FORMAL_SRC)/formal.f -D HF_CFG_FORMAL \
	        -D HF_FORMAL_LEVELS=$$levels --top $$tb --seed 1 > $$tb.log 2>&1); then \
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
