#!/usr/bin/env python3
# =============================================================================
# plant_faults.py : planted faults against the block assertions
# =============================================================================

import argparse
import os
import re
import shlex
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "plant"

# name, file, text and replacement (or a list of both), test, seed, assertion
# that must fire, and the configuration's define when it is not the reduced one
FAULTS = [
    ("rule7_dropped", "hf_sequencer.sv",
     "(fresh_zero[slot] && older_done[distance] && rank_clear));",
     "(fresh_zero[slot] && older_done[distance]));",
     "nh_reuse_hammer", 11, "a_rule7"),
    ("cpl_wrong_slot", "hf_sequencer.sv",
     "cpl_out_q <= cpl_q[next_slot];",
     "cpl_out_q <= cpl_q[next_slot+SLOT_W'(1)];",
     "smoke", 1, "a_cpl_order"),
    ("failed_after_write", "hf_sequencer.sv",
     "cpl_out_q <= cpl_q[next_slot];",
     "cpl_out_q <= cpl_q[next_slot];\n"
     "      if (cpl_q[next_slot].opcode == 8'h03) cpl_out_q.status <= ST_NOT_FOUND;",
     "modify_pivot", 6, "a_failed_quiet"),
    ("drain_short", "hf_reclaim_wait.sv",
     "done_q[i]  <= 1'b1;\n            timer_q[i] <= TIMER_W'(LOOKUP_LATENCY - 1);",
     "done_q[i]  <= 1'b1;\n            timer_q[i] <= TIMER_W'(2);",
     "collapse_reuse", 28, "a_chunk_drain"),
    ("reclaim_at_once", "hf_reclaim_wait.sv",
     [("done_q[free_idx]  <= done_now;", "done_q[free_idx]  <= 1'b1;"),
      ("timer_q[free_idx] <= TIMER_W'(LOOKUP_LATENCY - 1);", "timer_q[free_idx] <= '0;")],
     None, "collapse_reuse", 28, "a_chunk_reach"),
    ("pop_twice", "hf_chunk_alloc.sv",
     [("head_q      <= head_q + ID_W'(1);", "head_q      <= head_q;"),
      ("pop_err_q   <= meta_double || meta_rdata.allocated;", "pop_err_q   <= meta_double;")],
     None, "no_space", 14, "a_pop_free"),
    ("release_uncounted", "hf_chunk_alloc.sv",
     "free_count_q <= free_count_q + OCC_W'(list_op == LIST_PUSH) + OCC_W'(release_chunk) -",
     "free_count_q <= free_count_q + OCC_W'(list_op == LIST_PUSH) -",
     "collapse_reuse", 28, "a_pool_count"),
    ("inherited_dropped", "hf_level_stage.sv",
     "ctx_d.rt_valid  = header.valid;",
     "ctx_d.rt_valid  = 1'b0;",
     "small_tables", 30, "a_longest_match", "HF_CFG_FORMAL"),
]

# Faults against the block proof: name, file, text and replacement (or a
# list of both), property that must fail, and the bounded depth of the run
BLOCK_FAULTS = [
    ("free_count_short", "hf_chunk_alloc.sv",
     "free_count_q <= OCC_W'(POOL);", "free_count_q <= OCC_W'(POOL - 1);",
     "p_chunk_count", 20),
    ("cpl_wrong_slot", "hf_sequencer.sv",
     "cpl_out_q <= cpl_q[next_slot];", "cpl_out_q <= cpl_q[next_slot+SLOT_W'(1)];",
     "p_cpl_order", 20),
    ("pop_twice", "hf_chunk_alloc.sv",
     [("head_q      <= head_q + ID_W'(1);", "head_q      <= head_q;"),
      ("pop_err_q   <= meta_double || meta_rdata.allocated;", "pop_err_q   <= meta_double;")],
     None, "p_chunk_pop", 20),
]

# Faults against the block harness in the simulator: name, file, text and
# replacement (or a list of both), and the harness assertion that must fire
HARNESS_FAULTS = [
    ("inherited_dropped", "hf_level_stage.sv",
     "ctx_d.rt_valid  = header.valid;", "ctx_d.rt_valid  = 1'b0;", "s_longest_match"),
    ("cpl_wrong_slot", "hf_sequencer.sv",
     "cpl_out_q <= cpl_q[next_slot];", "cpl_out_q <= cpl_q[next_slot+SLOT_W'(1)];",
     "s_cpl_order"),
    ("failed_after_write", "hf_sequencer.sv",
     "cpl_out_q <= cpl_q[next_slot];",
     "cpl_out_q <= cpl_q[next_slot];\n"
     "      if (cpl_q[next_slot].opcode == 8'h03) cpl_out_q.status <= ST_NOT_FOUND;",
     "s_failed_quiet"),
    ("reclaim_at_once", "hf_reclaim_wait.sv",
     [("done_q[free_idx]  <= done_now;", "done_q[free_idx]  <= 1'b1;"),
      ("timer_q[free_idx] <= TIMER_W'(LOOKUP_LATENCY - 1);", "timer_q[free_idx] <= '0;")],
     None, "s_chunk_reach"),
    ("pop_twice", "hf_chunk_alloc.sv",
     [("head_q      <= head_q + ID_W'(1);", "head_q      <= head_q;"),
      ("pop_err_q   <= meta_double || meta_rdata.allocated;", "pop_err_q   <= meta_double;")],
     None, "s_chunk_pop"),
    ("release_uncounted", "hf_chunk_alloc.sv",
     "free_count_q <= free_count_q + OCC_W'(list_op == LIST_PUSH) + OCC_W'(release_chunk) -",
     "free_count_q <= free_count_q + OCC_W'(list_op == LIST_PUSH) -",
     "s_chunk_count"),
    ("intake_unlimited", "hf_planner_front.sv",
     "(reserved < RESERVED_W'(SLOTS)) && (cpl_free_i > 9'(reserved));",
     "1'b1;",
     "s_queue"),
]

# The snapshot faults also drop the helper invariant, which would otherwise
# fail first, so that the lemma itself is seen to fail
TRACK_DROPPED = ("      p_track : assert (track_ok);\n", "")

# Faults against the invariant-1 proofs: name, file under the repository,
# text and replacement (or a list of both), proof file, task, depth of its
# run from reset (None keeps the file's), and the property that must fail
# with a counterexample. The snapshot faults weaken the write discipline in a
# copy of its harness.
AG_FAULTS = [
    ("ent_double_ignored", "rtl/hf_level_stage.sv",
     "      if (ent_double) begin\n        ctx_d.err = 1'b1;",
     "      if (1'b0) begin\n        ctx_d.err = 1'b1;",
     "hf_ag_walk", "prove", 34, "p_walk_stages"),
    ("inherited_dropped", "rtl/hf_level_stage.sv",
     "ctx_d.rt_valid  = header.valid;", "ctx_d.rt_valid  = 1'b0;",
     "hf_ag_walk", "prove", 34, "p_walk_stages"),
    ("bypass_reads", "rtl/hf_level_stage.sv",
     "return valid && !bypass && (ipv6 || IPV4_LEVEL);", "return valid && (ipv6 || IPV4_LEVEL);",
     "hf_ag_walk", "prove", 34, "p_walk_l0"),
    ("header_bank_from_key", "rtl/hf_level_stage.sv",
     "hdr_acc_o.bank = ctx_i.chunk[BANK_W-1:0];", "hdr_acc_o.bank = ctx_i.key[BANK_W-1:0];",
     "hf_ag_walk", "prove", 34, "p_walk_l1"),
    ("nh_bank_shifted", "rtl/hf_resolver.sv",
     "nh_acc_o.bank = ctx_i.rt_nh[BANK_W-1:0];", "nh_acc_o.bank = ctx_i.rt_nh[BANK_W:1];",
     "hf_ag_walk", "prove", 34, "p_walk_nh"),
    ("group_read_always", "rtl/hf_ecmp.sv",
     "group_acc_o.req  = ctx_i.valid && ctx_i.ecmp;", "group_acc_o.req  = ctx_i.valid;",
     "hf_ag_walk", "prove", 34, "p_walk_group"),
    ("result_tag_flipped", "rtl/hf_resolver.sv",
     "result_d.tag    = ecmp_rsp_i.tag;", "result_d.tag    = ecmp_rsp_i.tag ^ TAG_W'(1);",
     "hf_ag_walk", "prove", 34, "p_walk_result"),
    ("bucket_bank_shifted", "rtl/hf_ecmp.sv",
     "bucket_acc_o.bank = index_q[BANK_W-1:0];", "bucket_acc_o.bank = index_q[BANK_W:1];",
     "hf_ag_walk", "bucket", 34, "p_walk_bucket"),
    ("check_bit_double", "rtl/hf_secded_dec.sv",
     "assign check_hit = ($countones(syndrome) == 1);", "assign check_hit = 1'b0;",
     "hf_ag_secded", "header", None, "p_secded_single"),
    ("data_bit_inverted", "rtl/hf_secded_dec.sv",
     "assign data_o    = data_in ^ flip;", "assign data_o    = data_in ^ flip ^ DATA_W'(1);",
     "hf_ag_secded", "header", None, "p_secded_clean"),
    ("double_never", "rtl/hf_secded_dec.sv",
     "assign double_o  = (syndrome != '0) & ~single_o;", "assign double_o  = 1'b0;",
     "hf_ag_secded", "header", None, "p_secded_double"),
    ("syndrome_nonlinear", "rtl/hf_secded_dec.sv",
     "syndrome[row] = check_in[row] ^ (^(data_in & ROWS[row][DATA_W-1:0]));",
     "syndrome[row] = check_in[row] ^ (^(data_in & ROWS[row][DATA_W-1:0])) ^\n"
     "                      ((row == 0) && data_in[0] && data_in[1]);",
     "hf_ag_secded", "entry_syndrome", None, "p_secded_syndrome"),
    ("lookup_bank_ignored", "rtl/hf_bank_sched.sv",
     "assign use0 = cand_live[0] && !(lk_req_i && (lk_bank_i == cand_q[0].bank));",
     "assign use0 = cand_live[0];",
     "hf_ag_bank", "prove", 8, "p_bank_lookup"),
    ("done_at_read", "rtl/hf_bank_sched.sv",
     "((grant.hot[REQ_OP] && grant.we) ||", "((grant.hot[REQ_OP]) ||",
     "hf_ag_bank", "prove", 8, "p_bank_done"),
    ("live_after_unlink", "formal/hf_ag_snapshot_formal.sv",
     [("if (l1_live_i) begin\n          chunk_ok &= (state_q[c] == CHUNK_LINKED) && !unlink[c];",
       "if (l1_live_i) begin\n          chunk_ok &= (state_q[c] != CHUNK_FREE);"), TRACK_DROPPED],
     None, "hf_ag_snapshot", "prove", 26, "p_snapshot"),
    ("fresh_anywhere", "formal/hf_ag_snapshot_formal.sv",
     [("chunk_ok &= (state_q[c] == CHUNK_LINKED) && !unlink[c];\n        end else begin\n"
       "          chunk_ok &= (state_q[c] == CHUNK_FREE) || (state_q[c] == CHUNK_OWNED);\n"
       "        end\n      end\n      if (link[c]) begin",
       "chunk_ok &= (state_q[c] == CHUNK_LINKED) && !unlink[c];\n        end\n      end\n"
       "      if (link[c]) begin"), TRACK_DROPPED],
     None, "hf_ag_snapshot", "prove", 26, "p_snapshot"),
    ("rule7_ignored", "formal/hf_ag_snapshot_formal.sv",
     [("if (live_rank[r] && (rank_age_q[lower] < DRAIN)) begin", "if (1'b0) begin"), TRACK_DROPPED],
     None, "hf_ag_snapshot", "prove", 26, "p_snapshot"),
    ("lookup_bank_written", "formal/hf_ag_snapshot_formal.sv",
     [("if (starting && l0_we_i && (l0_table_i == watch_table_i)) begin", "if (1'b0) begin"),
      TRACK_DROPPED],
     None, "hf_ag_snapshot", "prove", 26, "p_snapshot"),
    ("root_with_entry", "formal/hf_ag_snapshot_formal.sv",
     [("      order_ok &= !(root_we_i && l0_we_i);\n", ""), TRACK_DROPPED],
     None, "hf_ag_snapshot", "prove", 26, "p_snapshot"),
    ("drain_ignored", "formal/hf_ag_snapshot_formal.sv",
     "((state_q[c] == CHUNK_DRAIN) && (drain_age_q[c] == DRAIN))", "(state_q[c] == CHUNK_DRAIN)",
     "hf_ag_snapshot", "prove", 26, "p_track"),
    ("second_parent", "formal/hf_ag_snapshot_formal.sv",
     "chunk_ok &= (parents_d[c] == 5'd1);", "chunk_ok &= 1'b1;",
     "hf_ag_snapshot", "prove", 26, "p_links"),
]


def run_ag_fault(fault):
    name, file, text, replacement, proof, task, depth, prop = fault
    folder = BUILD / ("ag_" + name)
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    shutil.copytree(ROOT / "formal", folder / "formal")
    target = folder / file
    source = target.read_text()
    edits = text if isinstance(text, list) else [(text, replacement)]
    for old, new in edits:
        if source.count(old) != 1:
            return name, "not planted: text not found once", None
        source = source.replace(old, new)
    target.write_text(source)
    script = (folder / "formal" / f"{proof}.sby").read_text()
    if depth is not None:
        script = re.sub(rf"^{task}: depth \d+$", f"{task}: depth {depth}", script, flags=re.M)
    (folder / "formal" / f"{proof}.sby").write_text(script)
    log = folder / "sby.log"
    with log.open("w") as out:
        try:
            subprocess.run(["sby", "-f", f"{proof}.sby", "-d", str(folder / "run"), task],
                           cwd=folder / "formal", stdout=out, stderr=subprocess.STDOUT,
                           timeout=3600)
        except subprocess.TimeoutExpired:
            return name, "time-out", log
    text = log.read_text(errors="replace")
    if "DONE (FAIL" in text and re.search(rf"failed assertion \S*\b{prop}\b", text):
        return name, f"{prop} failed", log
    return name, f"{prop} did not fail", log


# Faults against the unbounded proofs: name, file, text and replacement (or a
# list of both), run as sby file and task, the property that must fail, and
# optionally the depth of the run
PROOF_FAULTS = [
    ("reclaim_at_once", "hf_reclaim_wait.sv",
     [("done_q[free_idx]  <= done_now;", "done_q[free_idx]  <= 1'b1;"),
      ("timer_q[free_idx] <= TIMER_W'(LOOKUP_LATENCY - 1);", "timer_q[free_idx] <= '0;")],
     None, "hf_reclaim_wait", "prove", "p_ready_drained"),
    ("drain_short", "hf_reclaim_wait.sv",
     "done_q[i]  <= 1'b1;\n            timer_q[i] <= TIMER_W'(LOOKUP_LATENCY - 1);",
     "done_q[i]  <= 1'b1;\n            timer_q[i] <= TIMER_W'(2);",
     "hf_inv_pool", "bmc", "p_release_owner"),
    ("pop_twice", "hf_chunk_alloc.sv",
     [("head_q      <= head_q + ID_W'(1);", "head_q      <= head_q;"),
      ("pop_err_q   <= meta_double || meta_rdata.allocated;", "pop_err_q   <= meta_double;")],
     None, "hf_inv_pool", "bmc", "p_pop_free"),
    # The copy also shortens the drain to 4 cycles, which the cleaning order
    # does not depend on, so that the bounded run reaches a cleaning
    ("clean_from_head", "hf_chunk_alloc.sv",
     [("list_addr = tail_q;", "list_addr = head_q;"),
      ("hf_pkg.sv", "localparam int unsigned LOOKUP_LATENCY = 32;",
       "localparam int unsigned LOOKUP_LATENCY = 4;")],
     None, "hf_inv_pool", "bmc", "p_release_owner"),
    # The same fault with the design's drain, in the directed bounded run
    ("clean_from_head_32", "hf_chunk_alloc.sv",
     "list_addr = tail_q;", "list_addr = head_q;",
     "hf_inv_pool", "reach", "p_release_owner"),
    ("free_count_short", "hf_chunk_alloc.sv",
     "free_count_q <= OCC_W'(POOL);", "free_count_q <= OCC_W'(POOL - 1);",
     "hf_inv_pool", "bmc", "p_count"),
    ("rule7_dropped", "hf_sequencer.sv",
     "(fresh_zero[slot] && older_done[distance] && rank_clear));",
     "(fresh_zero[slot] && older_done[distance]));",
     "hf_sequencer", "rule7", "p_rule7", 6),
    ("failed_after_write", "hf_sequencer.sv",
     "cpl_out_q <= cpl_q[next_slot];",
     "cpl_out_q <= cpl_q[next_slot];\n"
     "      if (cpl_q[next_slot].opcode == 8'h03) cpl_out_q.status <= ST_NOT_FOUND;",
     "hf_sequencer", "prove", "p_done_in_order", 8),
    ("fifo_read_in_write", "hf_ecc_fifo.sv",
     "assign read_issue = (TWO_PORT || !ram_write) && (stored_q != '0) &&",
     "assign read_issue = (stored_q != '0) &&",
     "hf_inv_fifo", "cmd", "p_fifo_order"),
    ("intake_unlimited", "hf_planner_front.sv",
     "(reserved < RESERVED_W'(SLOTS)) && (cpl_free_i > 9'(reserved));", "1'b1;",
     "hf_ag_planner_front", "bmc", "p_intake"),
    ("fail_reported_ok", "hf_planner_end.sv",
     "end_cpl_q.status <= status_q;", "end_cpl_q.status <= ST_OK;",
     "hf_ag_planner_plan", "lifecycle", "p_status"),
    ("range_write_fresh", "hf_planner_emit.sv",
     "op_q        <= make_op(seq_i, WQ_LIVE, addr_i, write_lanes_i, WORD_DATA_W'(word_i));",
     "op_q        <= make_op(seq_i, WQ_FRESH, addr_i, write_lanes_i, WORD_DATA_W'(word_i));",
     "hf_ag_planner_plan", "pushes", "p_fresh_chunk"),
    ("pop_ignores_pool", "hf_planner_split.sv",
     "if (pool_free_i[level] == '0) begin", "if (1'b0) begin",
     "hf_ag_planner_split", "prove", "p_pop_req"),
    ("link_wrong_level", "hf_planner_split.sv",
     "assign link_id = level_id(new_id_q, leaf_level_q + 1'b1);",
     "assign link_id = level_id(new_id_q, leaf_level_q);",
     "hf_ag_planner_split", "prove", "p_split_link"),
    ("reclaim_seq_next", "hf_planner_meta.sv",
     "reclaim_seq_o[level] = seq_i;", "reclaim_seq_o[level] = seq_i + 1'b1;",
     "hf_ag_planner_meta", "prove", "p_meta_reclaim"),
    ("idle_with_rebuild", "hf_push.sv",
     "!stage_valid_q && !rebuild_q && !rd_valid_q;", "!stage_valid_q && !rd_valid_q;",
     "hf_ag_planner_push", "busy", "p_push_busy"),
    ("lookup_lost_in_init", "hf_lookup_fe.sv",
     "ctx_d.valid     = valid_i;", "ctx_d.valid     = valid_i && init_done_i;",
     "hf_inv_latency", "ontime", "p_result_on_time"),
]

# Faults against the contract proofs of the bank scheduler, the banked RAM,
# the completion FIFO and the allocator's free map: name, file under the
# repository, text and replacement (or a list of both), proof file, task, and
# the property that must fail. A PDR run names no property when its trace
# cannot be converted, and each of these runs holds one property, or one per
# contract, so a failed PDR run counts for the property it holds.
CONTRACT_FAULTS = [
    ("ineligible_performed", "rtl/hf_bank_sched.sv",
     "assign op_mine = op_valid_i && op_eligible_i && (op_i.array == ARRAY);",
     "assign op_mine = op_valid_i && (op_i.array == ARRAY);",
     "hf_ag_sched", "prove", "p_sched_done"),
    ("read_grant_blocked", "rtl/hf_bank_sched.sv",
     "assign rd_gnt_o = grant.valid && grant.hot[REQ_READ];",
     "assign rd_gnt_o = cand_q[0].valid && cand_q[0].hot[REQ_READ];",
     "hf_ag_sched", "prove", "p_sched_read"),
    ("rmw_done_missing", "rtl/hf_bank_sched.sv",
     "((grant.hot[REQ_OP] && grant.we) || (grant.hot[REQ_RMW_WRITE] && rmw_q.is_op));",
     "(grant.hot[REQ_OP] && grant.we);",
     "hf_ag_sched", "idle", "p_sched_idle"),
    ("update_read_bank", "rtl/hf_banked_ram.sv",
     "up_bank_q <= up_acc_i.bank;", "up_bank_q <= up_acc_i.bank + 1'b1;",
     "hf_ag_mem", "lookup_reg", "p_mem_update"),
    ("read_stage_bypass_dropped", "rtl/hf_cpl_fifo.sv",
     "assign late_bypass = push_i && !bypass && (stored_q == '0) && "
     "(slots_held < LEVEL_WIDTH'(SLOTS));",
     "assign late_bypass = 1'b0;",
     "hf_cpl_fifo", "head8", "p_cpl_head"),
    ("fetch_from_ram_only", "rtl/hf_cpl_fifo.sv",
     "fetch_code_q <= read_ram_q ? bank_rdata[read_addr_q[0]] : late_code_q;",
     "fetch_code_q <= bank_rdata[read_addr_q[0]];",
     "hf_cpl_fifo", "order8bmc", "p_cpl_order"),
    ("entry_fence_dropped", "rtl/hf_chunk_alloc.sv",
     "assign pop_fenced = (scrub_ent_i.req && scrub_ent_id == pop_id_q) ||",
     "assign pop_fenced = 1'b0 && (scrub_ent_i.req && scrub_ent_id == pop_id_q) ||",
     "hf_chunk_alloc", "bmc", "p_scrub_free"),
    ("map_read_stale", "rtl/hf_chunk_alloc.sv",
     "assign free_rd_bit = free_bit(free_map_q, free_wr_q, free_wr_id_q, free_wr_set_q, "
     "free_rd_id);",
     "assign free_rd_bit = free_map_q[free_rd_id];",
     "hf_chunk_alloc", "bmc", "p_scrub_free"),
    ("header_read_late", "rtl/hf_chunk_alloc.sv",
     "assign free_rd_hdr = hdr_late_q || !ent_req_q;", "assign free_rd_hdr = !ent_req_q;",
     "hf_chunk_alloc", "bmc", "p_scrub_free"),
    ("idle_slot_withheld", "rtl/hf_bank_sched.sv",
     "cand_live[k] = cand_q[k].valid && (!cand_q[k].spec || rd_mine);",
     "cand_live[k] = cand_q[k].valid && (!cand_q[k].spec || rd_mine) && "
     "!(cand_q[k].hot[REQ_OP] && !lk_req_i);",
     "hf_ag_progress", "prove", "p_progress_access"),
]


def run_contract_fault(fault):
    name, file, text, replacement, proof, task, prop = fault
    folder = BUILD / ("contract_" + name)
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    shutil.copytree(ROOT / "formal", folder / "formal")
    target = folder / file
    source = target.read_text()
    edits = text if isinstance(text, list) else [(text, replacement)]
    for old, new in edits:
        if source.count(old) != 1:
            return name, "not planted: text not found once", None
        source = source.replace(old, new)
    target.write_text(source)
    log = folder / "sby.log"
    with log.open("w") as out:
        try:
            subprocess.run(["sby", "-f", f"{proof}.sby", "-d", str(folder / "run"), task],
                           cwd=folder / "formal", stdout=out, stderr=subprocess.STDOUT,
                           timeout=3600)
        except subprocess.TimeoutExpired:
            return name, "time-out", log
    text = log.read_text(errors="replace")
    if "DONE (FAIL" in text and re.search(rf"failed assertion \S*\b{prop}\b", text):
        return name, f"{prop} failed", log
    if re.search(r"\(abc pdr\) returned FAIL", text):
        return name, f"{prop}, held by the PDR run, failed", log
    if "DONE (UNKNOWN" in text:
        return name, f"{prop} did not fail: the run ended undecided", log
    return name, f"{prop} did not fail", log


def run_harness_fault(fault):
    name, file, text, replacement, assertion = fault
    folder = BUILD / ("harness_" + name)
    if not plant(folder, file, text, replacement):
        return name, "not planted: text not found once", None
    command = shlex.split(os.environ.get("HF_SIM", "")) + [
        "-F", str(folder / "rtl" / "hf.f"), str(ROOT / "formal" / "hf_top_formal.sv"),
        str(ROOT / "formal" / "hf_top_formal_tb.sv"), "--top", "hf_top_formal_tb",
        "--seed", "1", "-D", "HF_CFG_FORMAL"]
    log = folder / "sim.log"
    with log.open("w") as out:
        try:
            subprocess.run(command, cwd=folder, stdout=out, stderr=subprocess.STDOUT, timeout=1200)
        except subprocess.TimeoutExpired:
            return name, "time-out", log
    if re.search(rf"\b{assertion}\b", log.read_text(errors="replace")):
        return name, f"{assertion} fired", log
    return name, f"{assertion} did not fire", log


def plant(folder, file, text, replacement):
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    # An edit of three items names its own file
    edits = text if isinstance(text, list) else [(text, replacement)]
    for edit in edits:
        old, new = edit[-2:]
        target = folder / "rtl" / (edit[0] if len(edit) == 3 else file)
        source = target.read_text()
        if source.count(old) != 1:
            return False
        target.write_text(source.replace(old, new))
    return True


def run_block_fault(fault):
    name, file, text, replacement, prop, depth = fault
    folder = BUILD / ("block_" + name)
    if not plant(folder, file, text, replacement):
        return name, "not planted: text not found once", None
    (folder / "formal").mkdir()
    shutil.copy(ROOT / "formal" / "hf_top_formal.sv", folder / "formal")
    script = (ROOT / "formal" / "hf_top.sby").read_text()
    script = re.sub(r"^bmc: depth \d+$", f"bmc: depth {depth}", script, flags=re.M)
    (folder / "formal" / "hf_top.sby").write_text(script)
    log = folder / "sby.log"
    with log.open("w") as out:
        try:
            subprocess.run(["sby", "-f", "hf_top.sby", "-d", str(folder / "run"), "bmc"],
                           cwd=folder / "formal", stdout=out, stderr=subprocess.STDOUT,
                           timeout=3600)
        except subprocess.TimeoutExpired:
            return name, "time-out", log
    text = log.read_text(errors="replace")
    if "DONE (FAIL" in text and re.search(rf"\b{prop}\b", text):
        return name, f"{prop} failed", log
    return name, f"{prop} did not fail", log


def run_proof_fault(fault):
    name, file, text, replacement, sby, task, prop = fault[:7]
    folder = BUILD / ("proof_" + name)
    if not plant(folder, file, text, replacement):
        return name, "not planted: text not found once", None
    shutil.copytree(ROOT / "formal", folder / "formal")
    # A deeper base case, set in the copy, where the fault lies past the
    # proof's own depth
    if len(fault) > 7:
        script = folder / "formal" / (sby + ".sby")
        script.write_text(re.sub(rf"^{task}: depth \d+$", f"{task}: depth {fault[7]}",
                                 script.read_text(), flags=re.M))
    log = folder / "sby.log"
    with log.open("w") as out:
        try:
            subprocess.run(["sby", "-f", sby + ".sby", "-d", str(folder / "run"), task],
                           cwd=folder / "formal", stdout=out, stderr=subprocess.STDOUT,
                           timeout=3600)
        except subprocess.TimeoutExpired:
            return name, "time-out", log
    text = log.read_text(errors="replace")
    if "DONE (FAIL" in text and re.search(rf"\b{prop}\b", text):
        return name, f"{prop} failed", log
    # A PDR run holds one property and may end without a trace
    if re.search(r"\(abc pdr\) returned FAIL", text):
        return name, f"{prop}, the PDR run's only property, failed", log
    if "DONE (UNKNOWN" in text:
        return name, f"{prop} did not fail: the run ended undecided", log
    return name, f"{prop} did not fail", log


def run_fault(fault):
    name, file, text, replacement, test, seed, assertion = fault[:7]
    define = fault[7] if len(fault) > 7 else "HF_CFG_REDUCED"
    folder = BUILD / name
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    target = folder / "rtl" / file
    source = target.read_text()
    edits = text if isinstance(text, list) else [(text, replacement)]
    for old, new in edits:
        if source.count(old) != 1:
            return name, "not planted: text not found once", None
        source = source.replace(old, new)
    target.write_text(source)
    command = shlex.split(os.environ.get("HF_SIM", "")) + [
        "-F", str(folder / "rtl" / "hf.f"), "-F", str(ROOT / "dv" / "models" / "models.f"),
        "-F", str(ROOT / "dv" / "tb" / "tb.f"), str(ROOT / "dv" / "tb" / "hf_regs_dpi.c"),
        "--top", "tb_top", "--seed", str(seed), "-D", define,
        f"+TEST={test}", f"+SEED={seed}"]
    log = folder / "sim.log"
    with log.open("w") as out:
        try:
            subprocess.run(command, cwd=folder, stdout=out, stderr=subprocess.STDOUT, timeout=1200)
        except subprocess.TimeoutExpired:
            return name, "time-out", log
    text = log.read_text(errors="replace")
    if re.search(rf"\b{assertion}\b", text):
        return name, f"{assertion} fired", log
    return name, f"{assertion} did not fire", log


def main():
    parser = argparse.ArgumentParser(description="Plant faults in copies of the RTL.")
    parser.add_argument("--only", nargs="*", help="faults to plant")
    parser.add_argument("--jobs", type=int, default=2, help="simulations run at once")
    parser.add_argument("--block", action="store_true",
                        help="plant the faults against the block proof instead")
    parser.add_argument("--harness", action="store_true",
                        help="plant the faults against the block harness in the simulator")
    parser.add_argument("--ag", action="store_true",
                        help="plant the faults against the invariant-1 proofs instead")
    parser.add_argument("--proof", action="store_true",
                        help="plant the faults against the unbounded proofs instead")
    parser.add_argument("--contract", action="store_true",
                        help="plant the faults against the scheduler, RAM, completion FIFO "
                        "and free map proofs instead")
    args = parser.parse_args()
    if args.ag:
        faults = [f for f in AG_FAULTS if not args.only or f[0] in args.only]
        runner = run_ag_fault
    elif args.contract:
        faults = [f for f in CONTRACT_FAULTS if not args.only or f[0] in args.only]
        runner = run_contract_fault
    elif args.proof:
        faults = [f for f in PROOF_FAULTS if not args.only or f[0] in args.only]
        runner = run_proof_fault
    elif args.block:
        faults = [f for f in BLOCK_FAULTS if not args.only or f[0] in args.only]
        runner = run_block_fault
    elif args.harness:
        if not os.environ.get("HF_SIM", "").strip():
            sys.exit("HF_SIM is not set; it names the simulator command (see tools/)")
        faults = [f for f in HARNESS_FAULTS if not args.only or f[0] in args.only]
        runner = run_harness_fault
    else:
        if not os.environ.get("HF_SIM", "").strip():
            sys.exit("HF_SIM is not set; it names the simulator command (see tools/)")
        faults = [f for f in FAULTS if not args.only or f[0] in args.only]
        runner = run_fault
    if not faults:
        sys.exit("no fault matches --only")
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(runner, faults))
    failed = False
    for name, verdict, _ in results:
        print(f"{name:24} {verdict}")
        failed |= "did not" in verdict or not (verdict.endswith("fired") or
                                               verdict.endswith("failed"))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
