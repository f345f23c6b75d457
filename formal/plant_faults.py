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
     [("head_q <= head_q + ID_W'(1);", "head_q <= head_q;"),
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
     [("head_q <= head_q + ID_W'(1);", "head_q <= head_q;"),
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
     [("head_q <= head_q + ID_W'(1);", "head_q <= head_q;"),
      ("pop_err_q   <= meta_double || meta_rdata.allocated;", "pop_err_q   <= meta_double;")],
     None, "s_chunk_pop"),
    ("release_uncounted", "hf_chunk_alloc.sv",
     "free_count_q <= free_count_q + OCC_W'(list_op == LIST_PUSH) + OCC_W'(release_chunk) -",
     "free_count_q <= free_count_q + OCC_W'(list_op == LIST_PUSH) -",
     "s_chunk_count"),
]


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
    target = folder / "rtl" / file
    source = target.read_text()
    edits = text if isinstance(text, list) else [(text, replacement)]
    for old, new in edits:
        if source.count(old) != 1:
            return False
        source = source.replace(old, new)
    target.write_text(source)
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
    args = parser.parse_args()
    if args.block:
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
