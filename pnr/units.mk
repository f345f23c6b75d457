# ==============================================================================
# units.mk : layout units and their parameters
# ==============================================================================

# A unit laid out with other than its default parameters has a name of its
# own, the module it is made from, and the parameters as NAME=VALUE. Levels
# count from 0 (level 16) as in the package.

# Level stages
HF_MODULE_hf_level_stage_l24 := hf_level_stage
HF_PARAMS_hf_level_stage_l24 := LEVEL=1
HF_MODULE_hf_level_stage_l32 := hf_level_stage
HF_PARAMS_hf_level_stage_l32 := LEVEL=2
HF_MODULE_hf_level_stage_l40 := hf_level_stage
HF_PARAMS_hf_level_stage_l40 := LEVEL=3
HF_MODULE_hf_level_stage_l48 := hf_level_stage
HF_PARAMS_hf_level_stage_l48 := LEVEL=4
HF_MODULE_hf_level_stage_l56 := hf_level_stage
HF_PARAMS_hf_level_stage_l56 := LEVEL=5
HF_MODULE_hf_level_stage_l64 := hf_level_stage
HF_PARAMS_hf_level_stage_l64 := LEVEL=6

# Chunk allocator and drain wait of level 24, the largest pool
HF_MODULE_hf_chunk_alloc_l24 := hf_chunk_alloc
HF_PARAMS_hf_chunk_alloc_l24 := LEVEL=1
HF_MODULE_hf_reclaim_wait_l24 := hf_reclaim_wait
HF_PARAMS_hf_reclaim_wait_l24 := ID_W=9 SLOTS=8

# Level-56 entry array: eight banks of 256 rows of 96 bits, one macro each
HF_MODULE_hf_array_l56 := hf_array
HF_PARAMS_hf_array_l56 := ARRAY=5 ROWS=256

# Bank scheduler of the level-16 entry array
HF_MODULE_hf_bank_sched_l16 := hf_bank_sched
HF_PARAMS_hf_bank_sched_l16 := ARRAY=0 ROWS=8192

# Planner parts, with the widths and counts the planner gives them
HF_PARAMS_hf_planner_front := WALKS=6 SLOTS=8 SLOT_W=3
HF_PARAMS_hf_planner_port  := PUSH_TAG_W=10 FRONT_TAG_W=4
HF_PARAMS_hf_planner_plan  := WQ_IDX_W=3 WORDS_W=15
HF_PARAMS_hf_push          := RD_TAG_W=10

hf_module = $(or $(HF_MODULE_$(1)),$(1))

# ------------------------------------------------------------------------------
# Floorplans
# ------------------------------------------------------------------------------

# The list RAM is a 2048-row macro 167 um tall, more than the side of a
# square core at 40%
HF_UTILIZATION_hf_chunk_alloc_l24 := 25

# Pin-bound planner parts: a core at 40% has too short an edge for their
# ports at one pin a track
HF_UTILIZATION_hf_planner_split := 25
HF_UTILIZATION_hf_planner_back  := 25
HF_UTILIZATION_hf_planner_meta  := 7
