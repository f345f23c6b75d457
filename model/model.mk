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
                 BACK_WAITS_OLDER ALONE_WAITS_OLDER SAME_WORD_HOLD PUSH_READ_WAITS

EXPECT_NEXTHOP_WAIT       := lookup result matches no version in its flight window
EXPECT_DRAIN_WAIT         := no chunk is reclaimed while a lookup can reach it
EXPECT_FRESH_FIRST        := arrays resolve to the reference once LIVE writes are performed
EXPECT_LIVE_IN_ORDER      := prefix reached the arrays
EXPECT_READ_WAITS         := command planned from stale data
EXPECT_RESTART_ON_WRITE   := command planned from stale data
EXPECT_SAME_CYCLE_COMPARE := command planned from stale data
EXPECT_PUSH_IN_CHECK      := command planned from stale data
EXPECT_BACK_WAITS_OLDER   := command planned from stale data\|arrays match the reference once writes are performed
EXPECT_ALONE_WAITS_OLDER  := command planned from stale data
EXPECT_SAME_WORD_HOLD     := arrays match the reference once writes are performed
EXPECT_PUSH_READ_WAITS    := arrays match the reference once writes are performed

.PHONY: model model-msg model-pipe model-pipe-latency4 model-pipe-latency4-live \
        model-pipe-wide model-pipe-orders model-variants model-planted

model: model-msg model-pipe model-pipe-latency4 model-pipe-latency4-live \
       model-pipe-wide model-pipe-orders model-variants model-planted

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

# Copies of the pipeline model with other sizes or orders
PIPE_SAFETY   := -e '/^liveness "every command completes"/,$$$$d'
PIPE_LATENCY4 := -e 's/^\(  LATENCY *\): 2;/\1: 4;/'
PIPE_NO_SCRUB := -e 's/^\(  SCRUBS *\): true;/\1: false;/'
PIPE_NO_COPY  := -e 's/^\(  COPIES *\): true;/\1: false;/'

PIPE_WIDE     := -e 's/^\(  IN_FLIGHT *\): 3;/\1: 4;/' -e 's/^\(  WALKS *\): 2;/\1: 3;/'

# Each edit must have taken, or the copy would run the full model again.
# The checks are given as NAME:VALUE.
define pipe_copy
$(MODEL_BUILD)/ordering_pipe_$(1).m: $(MODEL_SRC)/ordering_pipe.m
	@mkdir -p $(MODEL_BUILD)
	sed $(2) $$< > $$@
	@for check in $(3); do \
	  grep -q "^  $$$${check%%:*} *: $$$${check#*:};" $$@ || \
	  { echo "ordering_pipe_$(1): $$$$check not set"; rm -f $$@; exit 1; }; done
endef

# -----------------------------------------------------------------------------
# Full runs
# -----------------------------------------------------------------------------

model-msg: $(MODEL_BUILD)/ordering_msg
	timeout $(MODEL_TIMEOUT) $< > $<.log 2>&1 || { tail -40 $<.log; exit 1; }
	@grep -A2 "State Space Explored" $<.log

model-pipe: $(MODEL_BUILD)/ordering_pipe
	timeout $(MODEL_TIMEOUT) $< > $<.log 2>&1 || { tail -40 $<.log; exit 1; }
	@grep -A2 "State Space Explored" $<.log

# Read latency of 4, the design's array read and response head register.
# The safety run has the scrubber. The liveness pass of that size runs past
# the time limit, so liveness is checked on a copy without scrub reads. A
# scrub read-modify-write finishes as soon as no lookup takes the bank, so it
# cannot stop progress.
$(eval $(call pipe_copy,latency4,$(PIPE_LATENCY4) $(PIPE_SAFETY),LATENCY:4))
$(eval $(call pipe_copy,latency4_live,$(PIPE_LATENCY4) $(PIPE_NO_SCRUB),LATENCY:4 SCRUBS:false))

# Four commands in flight with three walks, safety only, without scrub reads,
# which only the same-word hold needs, and without copies, which the back
# walks alone
$(eval $(call pipe_copy,wide,$(PIPE_WIDE) $(PIPE_NO_SCRUB) $(PIPE_NO_COPY) $(PIPE_SAFETY),IN_FLIGHT:4 WALKS:3 SCRUBS:false COPIES:false))

# The rules must also hold with the hazard check made after the bank access
# of its cycle, and with the front offering its waiting reads oldest first
$(eval $(call pipe_copy,check_after_bank,$(PIPE_SAFETY) -e 's/^\(  CHECK_BEFORE_BANK *\): true;/\1: false;/',CHECK_BEFORE_BANK:false))
$(eval $(call pipe_copy,oldest_first,$(PIPE_SAFETY) -e 's/^\(  SAME_ARRAY_FIRST *\): true;/\1: false;/',SAME_ARRAY_FIRST:false))

define pipe_run
model-pipe-$(1): $(MODEL_BUILD)/ordering_pipe_$(2)
	timeout $(MODEL_TIMEOUT) $$< > $$<.log 2>&1 || { tail -40 $$<.log; exit 1; }
	@grep -A2 "State Space Explored" $$<.log
endef

$(eval $(call pipe_run,latency4,latency4))
$(eval $(call pipe_run,latency4-live,latency4_live))
$(eval $(call pipe_run,wide,wide))
$(eval $(call pipe_run,check-after-bank,check_after_bank))
$(eval $(call pipe_run,oldest-first,oldest_first))

model-pipe-orders: model-pipe-check-after-bank model-pipe-oldest-first

# -----------------------------------------------------------------------------
# Variants with one rule dropped, each of which must fail as expected
# -----------------------------------------------------------------------------

define model_variant
$(MODEL_BUILD)/ordering_$(1)_$(2).m: $(MODEL_SRC)/ordering_$(1).m
	@mkdir -p $(MODEL_BUILD)
	sed -e 's/^\(  $(2) *\): true;/\1: false;/' $$< > $$@
	grep -q '^  $(2) *: false;' $$@

model-variants: model-variant-$(1)-$(2)

.PHONY: model-variant-$(1)-$(2)
model-variant-$(1)-$(2): $(MODEL_BUILD)/ordering_$(1)_$(2)
	@if timeout $(MODEL_TIMEOUT) $$< > $$<.log 2>&1; then \
	  echo "ordering_$(1) without $(2): no error found"; exit 1; fi
	@grep -q "$(EXPECT_$(2))" $$<.log || { \
	  echo "ordering_$(1) without $(2): unexpected result"; tail -40 $$<.log; exit 1; }
	@echo "ordering_$(1) without $(2): $$$$(grep -m1 -o "$(EXPECT_$(2))" $$<.log)"
endef

# -----------------------------------------------------------------------------
# Planted faults for the properties that no rule switch breaks
# -----------------------------------------------------------------------------

PLANTED := youngest_first left_in_front push_never_leaves

PLANT_youngest_first    := -e 's/^\(    if \)b = IN_FLIGHT & \(s < count then\)/\1\2/' \
                           -e 's/^\(    older_done :=\) OlderDone(b);/\1 true;/' $(PIPE_SAFETY)
PLANT_left_in_front     := -e 's/^\(    cmd\[s\].phase :=\) PUSH;/\1 FRONT;/' \
                           -e '/^  undefine cmd\[s\].kind;/d' $(PIPE_SAFETY)
PLANT_push_never_leaves := -e '/^        PushWrite(s, passed);/d'

EXPECT_youngest_first    := planned in sequence order
EXPECT_left_in_front     := writes queued only by planned commands
EXPECT_push_never_leaves := every command completes

# A line of the model that each fault removes
GONE_youngest_first      := older_done := OlderDone(b);
GONE_left_in_front       := cmd[s].phase := PUSH;
GONE_push_never_leaves   := PushWrite(s, passed);

define model_planted
$(MODEL_BUILD)/ordering_pipe_plant_$(1).m: $(MODEL_SRC)/ordering_pipe.m
	@mkdir -p $(MODEL_BUILD)
	sed $(PLANT_$(1)) $$< > $$@
	@! grep -qF "$(GONE_$(1))" $$@ || \
	  { echo "ordering_pipe_plant_$(1): fault not planted"; rm -f $$@; exit 1; }

model-planted: model-planted-$(1)

.PHONY: model-planted-$(1)
model-planted-$(1): $(MODEL_BUILD)/ordering_pipe_plant_$(1)
	@if timeout $(MODEL_TIMEOUT) $$< > $$<.log 2>&1; then \
	  echo "ordering_pipe with $(1): no error found"; exit 1; fi
	@grep -q "$(EXPECT_$(1))" $$<.log || { \
	  echo "ordering_pipe with $(1): unexpected result"; tail -40 $$<.log; exit 1; }
	@echo "ordering_pipe with $(1): $(EXPECT_$(1))"
endef

$(foreach p,$(PLANTED),$(eval $(call model_planted,$(p))))

$(foreach s,$(MSG_SWITCHES),$(eval $(call model_variant,msg,$(s))))
$(foreach s,$(PIPE_SWITCHES),$(eval $(call model_variant,pipe,$(s))))

.DEFAULT_GOAL := $(MODEL_GOAL)
