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
     "((fresh_q[slot] == '0) && older_done[distance] && rank_clear));",
     "((fresh_q[slot] == '0) && older_done[distance]));",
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
    args = parser.parse_args()
    if not os.environ.get("HF_SIM", "").strip():
        sys.exit("HF_SIM is not set; it names the simulator command (see tools/)")
    faults = [f for f in FAULTS if not args.only or f[0] in args.only]
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(run_fault, faults))
    failed = False
    for name, verdict, _ in results:
        print(f"{name:24} {verdict}")
        failed |= not verdict.endswith("fired") or "did not" in verdict
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
