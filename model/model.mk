# =============================================================================
# model.mk : ordering protocol model checks
# =============================================================================

# Included ahead of the main targets, so it must not take the default goal.
MODEL_GOAL    := $(.DEFAULT_GOAL)

MODEL_SRC     := model
MODEL_BUILD   := build/model
RUMUR         ?= rumur
MODEL_CC      ?= cc
MODEL_CFLAGS  ?= -O2 -mcx16 -std=gnu11
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 300

# -----------------------------------------------------------------------------
# Rule switches and the error that each one's removal must produce
# -----------------------------------------------------------------------------

MSG_SWITCHES  := NEXTHOP_WAIT DRAIN_WAIT FRESH_FIRST LIVE_IN_ORDER
PIPE_SWITCHES := READ_WAITS RESTART_ON_WRITE SAME_CYCLE_COMPARE PUSH_IN_CHECK \
                 BACK_WAITS_OLDER ALONE_WAITS_OLDER SAME_WORD_HOLD RESPONSE_GUARD

EXPECT_NEXTHOP_WAIT       := lookup result matches no version in its flight window
EXPECT_DRAIN_WAIT         := no chunk is reclaimed while a lookup can reach it
EXPECT_FRESH_FIRST        := arrays resolve to the reference once LIVE writes are performed
EXPECT_LIVE_IN_ORDER      := prefix reached the arrays
EXPECT_READ_WAITS         := command planned from stale data
EXPECT_RESTART_ON_WRITE   := command planned from stale data
EXPECT_SAME_CYCLE_COMPARE := command planned from stale data
EXPECT_PUSH_IN_CHECK      := command planned from stale data
EXPECT_BACK_WAITS_OLDER   := command planned from stale data
EXPECT_ALONE_WAITS_OLDER  := command planned from stale data
EXPECT_SAME_WORD_HOLD     := arrays match the reference once writes are performed
EXPECT_RESPONSE_GUARD     := command planned from stale data

# A response can outlive its walk only with a read latency of 3 or more
VARIANT_SED_RESPONSE_GUARD := -e 's/^\(  LATENCY *\): 2;/\1: 3;/'

.PHONY: model model-msg model-pipe model-pipe-latency4 model-variants

model: model-msg model-pipe model-pipe-latency4 model-variants

# -----------------------------------------------------------------------------
# Verifier build
# -----------------------------------------------------------------------------

$(MODEL_BUILD)/%.c: $(MODEL_SRC)/%.m
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) --threads $(MODEL_THREADS) --output $@ $<

$(MODEL_BUILD)/%.c: $(MODEL_BUILD)/%.m
	$(RUMUR) --threads $(MODEL_THREADS) --output $@ $<

$(MODEL_BUILD)/%: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

.PRECIOUS: $(MODEL_BUILD)/%.c $(MODEL_BUILD)/%.m

# -----------------------------------------------------------------------------
# Full runs
# -----------------------------------------------------------------------------

model-msg: $(MODEL_BUILD)/ordering_msg
	timeout $(MODEL_TIMEOUT) $< > $<.log 2>&1 || { tail -40 $<.log; exit 1; }
	@grep -A2 "State Space Explored" $<.log

model-pipe: $(MODEL_BUILD)/ordering_pipe
	timeout $(MODEL_TIMEOUT) $< > $<.log 2>&1 || { tail -40 $<.log; exit 1; }
	@grep -A2 "State Space Explored" $<.log

# Read latency of 4, the design's array read and response head register, in
# which a response outlives a restarted walk; safety only, because the
# liveness pass of this size runs past the time limit
$(MODEL_BUILD)/ordering_pipe_latency4.m: $(MODEL_SRC)/ordering_pipe.m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^\(  LATENCY *\): 2;/\1: 4;/' -e '/^liveness "every command completes"/,$$d' $< > $@
	grep -q '^  LATENCY *: 4;' $@

model-pipe-latency4: $(MODEL_BUILD)/ordering_pipe_latency4
	timeout $(MODEL_TIMEOUT) $< > $<.log 2>&1 || { tail -40 $<.log; exit 1; }
	@grep -A2 "State Space Explored" $<.log

# -----------------------------------------------------------------------------
# Variants with one rule dropped, each of which must fail as expected
# -----------------------------------------------------------------------------

define model_variant
$(MODEL_BUILD)/ordering_$(1)_$(2).m: $(MODEL_SRC)/ordering_$(1).m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^\(  $(2) *\): true;/\1: false;/' $(VARIANT_SED_$(2)) $$< > $$@
	grep -q '^  $(2) *: false;' $$@

model-variants: model-variant-$(1)-$(2)

.PHONY: model-variant-$(1)-$(2)
model-variant-$(1)-$(2): $(MODEL_BUILD)/ordering_$(1)_$(2)
	@if timeout $(MODEL_TIMEOUT) $$< > $$<.log 2>&1; then \
	  echo "ordering_$(1) without $(2): no error found"; exit 1; fi
	@grep -q "$(EXPECT_$(2))" $$<.log || { \
	  echo "ordering_$(1) without $(2): unexpected result"; tail -40 $$<.log; exit 1; }
	@echo "ordering_$(1) without $(2): $(EXPECT_$(2))"
endef

$(foreach s,$(MSG_SWITCHES),$(eval $(call model_variant,msg,$(s))))
$(foreach s,$(PIPE_SWITCHES),$(eval $(call model_variant,pipe,$(s))))

.DEFAULT_GOAL := $(MODEL_GOAL)
