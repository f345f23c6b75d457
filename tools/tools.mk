# ==============================================================================
# tools.mk : simulator, synthesis, layout and equivalence commands
# ==============================================================================

# Simulator
HF_SIM          := poppy sim
HF_SIM_FLAGS    :=

# Random start state of the design in two states; {seed} takes the run's seed
HF_SIM_RANDOM_START := --two-state=random:{seed} --two-state-module hf_top

# Elaboration check: latches, loops, undriven and multiply driven nets, and
# reads that can pass the end of an array
HF_ELAB_CMD      = python3 tools/elab_check.py \
                     gatesyn lint --top hf_top --rules chip --no-latches \
                     $(addprefix --ours ,$(MACRO_MODELS)) -F $(RTL_LIST)

# Synthesis: tools/synth.tcl CONFIG OUT_DIR
HF_SYNTH_CMD     = gatesyn tools/synth.tcl

# Cells and registers per unit from the cell usage of a run that keeps the
# module borders: AREA_REPORT TOP
HF_UNIT_AREA_CMD = python3 tools/unit_area.py

# Timing of a written netlist
HF_STA_CMD       = sta -no_splash -exit

# Equivalence of a netlist against its RTL: CONFIG NETLIST STAGES WORK_DIR
HF_EQ_CMD        = sh tools/eqcheck.sh

# Layout: the stock flow runs on the router binary
HF_PNR_ENV       = OPENROAD_EXE=$(shell command -v laypnr)

# Gate-level simulation: the platform's cell models, without timing
HF_GLS_CELLS     = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                   $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
HF_GLS_FLAGS     = -nospecify

export HF_SIM
export HF_SIM_RANDOM_START
