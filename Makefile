# ==============================================================================
# Makefile : lint, test, elaboration, model checking, synthesis, layout
# ==============================================================================

.DEFAULT_GOAL := all

include tools/tools.mk
-include model/model.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk
include formal/formal.mk
include pnr/units.mk

RTL_LIST     := rtl/hf.f
MACRO_MODELS := $(sort $(wildcard dv/models/hf_fake*_model.sv dv/models/fakeram*.sv dv/models/fakeregfile*.sv))
BUILD        := build
CONFIGS      := full reduced formal

define_full    :=
define_reduced := -DHF_CFG_REDUCED
define_formal  := -DHF_CFG_FORMAL

# Define of the configuration named by the shell variable cfg
cfg_define = $$(case $$cfg in reduced) echo $(define_reduced);; formal) echo $(define_formal);; esac)

.PHONY: all ci lint lint-verilator lint-slang lint-format test test-sim elab elab-full elab-formal \
        synth synth-units synth-reduced pnr pnr-block pnr-block-report eqcheck gls clean pnr-% eqcheck-% ci-%

all: ci

# ==============================================================================
# Continuous integration
# ==============================================================================

# The steps run side by side in one pool of job slots, one per core, so that
# the proofs and the mutant runs overlap the simulations. Both regression
# runners take their builds and runs from the same slots. The random start
# runs of make test in Verilator are made by make coverage, from its model.
CI_STEPS := lint elab test-sim coverage formal mutants
CI_JOBS  ?= $(shell nproc)

ci:
	@$(MAKE) --no-print-directory -k -O -j$(CI_JOBS) $(addprefix ci-,$(CI_STEPS))

ci-%:
	@start=$$(date +%s); status=0; $(MAKE) --no-print-directory $* || status=$$?; \
	  echo "ci step $*: $$( [ $$status -eq 0 ] && echo pass || echo FAIL) in $$(( $$(date +%s) - start )) s"; \
	  exit $$status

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
	    $(cfg_define) \
	    rtl/lint/waivers.vlt $$( [ $$cfg = formal ] && echo rtl/lint/waivers_formal.vlt ) \
    $(MACRO_MODELS) -F $(RTL_LIST) || exit 1; \
	done

lint-slang:
	@for cfg in $(CONFIGS); do \
	  echo "lint slang $$cfg"; \
	  slang --quiet --top hf_top -Werror \
	    $(cfg_define) \
	    $(MACRO_MODELS) -F $(RTL_LIST) || exit 1; \
	done

# ==============================================================================
# Simulation
# ==============================================================================

# Every test in the regression simulator, then the runs from a random start
# state in both simulators
test: test-sim
	python3 dv/run_tests.py --jobs $(shell nproc) --no-unit --random-start \
	  --list dv/tests/random_start.list --sim verilator

# The regression simulator's part of make test, in one pool of runs
test-sim:
	python3 dv/run_tests.py --jobs $(shell nproc) --random-start-list dv/tests/random_start.list

# ==============================================================================
# Elaboration by the synthesis front end
# ==============================================================================

# The full configuration, then the formal one
elab: elab-full elab-formal

elab-full elab-formal:
	@mkdir -p $(BUILD)/elab
	@echo "$@"
	$(HF_ELAB_CMD)

elab-formal: RTL_LIST := formal/hf_formal.f

# ==============================================================================
# Synthesis and netlist timing (outside CI)
# ==============================================================================

SYN_FULL    := $(BUILD)/syn/full
SYN_REDUCED := $(BUILD)/syn/reduced

# Full size: slow-corner timing of the written netlist must meet the clock
synth:
	@mkdir -p $(BUILD)
	$(HF_SYNTH_CMD) full $(SYN_FULL) > $(BUILD)/syn-full.log 2>&1 || { tail -20 $(BUILD)/syn-full.log; exit 1; }
	HF_STA_NETLIST=$(SYN_FULL)/hf_top.v HF_STA_REPORT=$(SYN_FULL)/sta.rpt \
	  $(HF_STA_CMD) syn/sta.tcl > $(SYN_FULL)/sta.log 2>&1 || { tail -20 $(SYN_FULL)/sta.log; exit 1; }
	python3 syn/check_sta.py $(SYN_FULL)/sta.rpt

# Cells and registers per unit, from a full-size run that keeps the module
# borders (its netlist is not timed)
SYN_UNITS := $(BUILD)/syn/full-units

synth-units:
	@mkdir -p $(BUILD)
	HF_SYN_BY_UNIT=1 $(HF_SYNTH_CMD) full $(SYN_UNITS) > $(BUILD)/syn-units.log 2>&1 || { tail -20 $(BUILD)/syn-units.log; exit 1; }
	$(HF_UNIT_AREA_CMD) $(SYN_UNITS)/area.rpt hf_top | tee $(SYN_UNITS)/units.rpt

synth-reduced: $(SYN_REDUCED)/hf_top.v

$(SYN_REDUCED)/hf_top.v: $(shell sed -e '/^+/d' -e 's|^|rtl/|' $(RTL_LIST)) syn/hf_top.sdc tools/synth.tcl
	@mkdir -p $(BUILD)
	$(HF_SYNTH_CMD) reduced $(SYN_REDUCED) > $(BUILD)/syn-reduced.log 2>&1 || { tail -20 $(BUILD)/syn-reduced.log; exit 1; }

# ==============================================================================
# Layout of the reduced configuration, unit by unit (outside CI)
# ==============================================================================

# Each unit is laid out on its own from the same config and constraints, a
# check of minutes. The whole block (pnr-block below) needs 10 GB and more in
# its later stages. Units with parameters of their own are named in
# pnr/units.mk.
PNR_UNITS ?= hf_write_queue hf_sequencer hf_lookup_fe hf_level_stage hf_resolver hf_ecmp \
             hf_cmd_axi hf_level_stage_l24 hf_level_stage_l32 hf_level_stage_l40 \
             hf_level_stage_l48 hf_level_stage_l56 hf_level_stage_l64 hf_reclaim_wait_l24 \
             hf_errlog hf_array_l56 hf_bank_sched_l16 hf_scrubber hf_chunk_alloc_l24 \
             hf_cmd_fifo hf_planner_front hf_planner_port hf_planner_walk hf_planner_emit \
             hf_planner_split hf_planner_meta hf_planner_back hf_planner_plan hf_planner_end \
             hf_push_level hf_push hf_csr hf_cpl_fifo hf_telemetry
PNR_WORK  := $(BUILD)/pnr

pnr: $(addprefix pnr-,$(PNR_UNITS))
	$(MAKE) gls

pnr-%:
	@mkdir -p $(PNR_WORK)/$*
	$(HF_SYNTH_CMD) reduced $(BUILD)/syn/reduced-$* $(call hf_module,$*) $(HF_PARAMS_$*) \
	  > $(BUILD)/syn-reduced-$*.log 2>&1 \
	  || { tail -20 $(BUILD)/syn-reduced-$*.log; exit 1; }
	$(HF_PNR_ENV) $(MAKE) -C $(PNR_WORK)/$* -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/pnr/config.mk HF_UNIT=$* HF_MODULE=$(call hf_module,$*) \
	  HF_NETLIST=$(abspath $(BUILD))/syn/reduced-$*/$(call hf_module,$*).v \
	  > $(PNR_WORK)/$*/flow.log 2>&1 || { tail -30 $(PNR_WORK)/$*/flow.log; exit 1; }
	python3 pnr/check_pnr.py $(PNR_WORK)/$*/reports/asap7/$*/base
	$(MAKE) eqcheck-$*

# ==============================================================================
# Layout of the whole reduced block (outside CI)
# ==============================================================================

# The synthesized block goes through the flow one stage per make call, so that
# every finished stage keeps its results, logs and time. The flow would rebuild
# its copy of the netlist on every call, so the later calls take that copy as
# old (-o).
PNR_BLOCK         := $(abspath $(PNR_WORK))/hf_top
PNR_BLOCK_RESULTS := $(PNR_BLOCK)/results/asap7/hf_top/base
PNR_BLOCK_STAGES  := synth floorplan place cts grt route finish
PNR_BLOCK_FLOW     = $(MAKE) -C $(PNR_BLOCK) -f $(FLOW_HOME)/Makefile \
                     DESIGN_CONFIG=$(CURDIR)/pnr/config.mk WORK_HOME=$(PNR_BLOCK) \
                     HF_UNIT=hf_top HF_NETLIST=$(abspath $(SYN_REDUCED))/hf_top.v

pnr-block: $(PNR_BLOCK)/finish.time
	python3 pnr/check_pnr.py --block $(PNR_BLOCK)

pnr-block-report:
	python3 pnr/check_pnr.py --block $(PNR_BLOCK)

$(PNR_BLOCK)/synth.time: $(SYN_REDUCED)/hf_top.v
$(PNR_BLOCK)/floorplan.time: $(PNR_BLOCK)/synth.time
$(PNR_BLOCK)/place.time: $(PNR_BLOCK)/floorplan.time
$(PNR_BLOCK)/cts.time: $(PNR_BLOCK)/place.time
$(PNR_BLOCK)/grt.time: $(PNR_BLOCK)/cts.time
$(PNR_BLOCK)/route.time: $(PNR_BLOCK)/grt.time
$(PNR_BLOCK)/finish.time: $(PNR_BLOCK)/route.time

# Wall-clock time and peak memory of each call go beside its log
$(addprefix $(PNR_BLOCK)/,$(addsuffix .time,$(PNR_BLOCK_STAGES))): $(PNR_BLOCK)/%.time:
	@mkdir -p $(PNR_BLOCK)
	$(HF_PNR_ENV) /usr/bin/time -v -o $@.part $(PNR_BLOCK_FLOW) \
	  $(if $(filter-out synth,$*),-o $(PNR_BLOCK_RESULTS)/1_2_yosys.v -o $(PNR_BLOCK_RESULTS)/1_2_yosys.sdc) \
	  $* > $(PNR_BLOCK)/flow-$*.log 2>&1 || { tail -30 $(PNR_BLOCK)/flow-$*.log; exit 1; }
	mv $@.part $@

# ==============================================================================
# Netlist checks (outside CI)
# ==============================================================================

# A routed unit against its RTL
eqcheck-%:
	$(HF_EQ_CMD) reduced $(PNR_WORK)/$*/results/asap7/$*/base/6_final.v \
	  $(BUILD)/syn/reduced-$*/stages $(BUILD)/eqcheck/$* $(call hf_module,$*) $(HF_PARAMS_$*)

eqcheck: $(addprefix eqcheck-,$(PNR_UNITS))

# The synthesized netlist in the simulator: one top-level test, and reset
# from an unknown state
GLS_NETLIST ?= $(abspath $(SYN_REDUCED))/hf_top.v
GLS_SOURCES  = -D HF_CFG_REDUCED $(HF_GLS_FLAGS) -F $(CURDIR)/dv/gls/gls.f $(HF_GLS_CELLS) $(GLS_NETLIST)

gls: synth-reduced
	@rm -rf $(BUILD)/gls && mkdir -p $(BUILD)/gls/smoke $(BUILD)/gls/reset
	cd $(BUILD)/gls/smoke && $(HF_SIM) $(GLS_SOURCES) -F $(CURDIR)/dv/gls/tb.f \
	  $(CURDIR)/dv/tb/hf_regs_dpi.c --top tb_top --seed 1 +TEST=smoke +SEED=1 > sim.log 2>&1; \
	  status=$$?; grep -q "^TEST PASSED" sim.log && [ $$status -eq 0 ] || { tail -20 sim.log; echo "FAIL gls smoke"; exit 1; }
	cd $(BUILD)/gls/reset && $(HF_SIM) $(GLS_SOURCES) -F $(CURDIR)/dv/gls/reset.f \
	  --top tb_gls_reset --seed 1 > sim.log 2>&1; \
	  status=$$?; grep -q "^TEST PASSED" sim.log && [ $$status -eq 0 ] || { tail -20 sim.log; echo "FAIL gls reset"; exit 1; }
	@echo "PASS gls: smoke and reset from unknown state on the synthesized netlist"

clean:
	rm -rf $(BUILD)
