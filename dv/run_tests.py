#!/usr/bin/env python3
# =============================================================================
# run_tests.py : Regression runner for the top-level and unit tests
# =============================================================================

import argparse
import os
import re
import shlex
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "dv"
DEFAULT_LIST = ROOT / "dv" / "tests" / "tests.list"
UNIT_LIST = ROOT / "dv" / "tests" / "unit.list"
KNOWN = ROOT / "dv" / "known_issues.list"
DEFAULT_LIMIT = 600

FAIL_PATTERNS = re.compile(r"ERROR:|FATAL|\bError\b|%Error|[Aa]ssertion failed|TEST FAILED")
MEASURE = re.compile(r"^MEASURE\s+(\S+)\s+(\S+)\s+(\S+)\s*$")


def read_rows(path, columns):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split()
        if len(fields) < columns[0] or len(fields) > columns[1]:
            sys.exit(f"{path.name}:{number}: cannot parse '{line}'")
        rows.append(fields)
    return rows


def read_known():
    known = {}
    if KNOWN.exists():
        for number, line in enumerate(KNOWN.read_text().splitlines(), 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            name, _, reason = text.partition(" ")
            if not reason.strip():
                sys.exit(f"known_issues.list:{number}: '{name}' has no reason")
            known[name] = reason.strip()
    return known


def simulator():
    command = os.environ.get("HF_SIM", "").strip()
    if not command:
        sys.exit("HF_SIM is not set; it names the simulator command (see tools/)")
    return shlex.split(command)


def run_one(name, sources, top, seed, reduced, plusargs, limit, pass_lines):
    folder = BUILD / name
    folder.mkdir(parents=True, exist_ok=True)
    log = folder / "sim.log"
    command = simulator() + sources + ["--top", top, "--seed", str(seed)]
    if reduced:
        command += ["-D", "HF_CFG_REDUCED"]
    command += plusargs
    start = time.time()
    with log.open("w") as out:
        out.write("# " + " ".join(shlex.quote(c) for c in command) + "\n")
        out.flush()
        try:
            code = subprocess.run(command, cwd=folder, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=limit).returncode
            timed_out = False
        except subprocess.TimeoutExpired:
            code, timed_out = None, True
    elapsed = time.time() - start
    text = log.read_text(errors="replace")
    measures = [m.groups() for m in (MEASURE.match(l) for l in text.splitlines()) if m]
    if timed_out:
        verdict = f"time-out after {limit} s"
    elif code != 0:
        verdict = f"exit {code}"
    elif FAIL_PATTERNS.search(text.split("\n", 1)[1] if "\n" in text else ""):
        verdict = "failure in log"
    elif not any(re.search(p, text, re.M) for p in pass_lines):
        verdict = "no pass line"
    else:
        verdict = "pass"
    return verdict, elapsed, measures, log


def main():
    parser = argparse.ArgumentParser(description="Run the Henna-FIB regression.")
    parser.add_argument("--list", type=Path, default=DEFAULT_LIST, help="test list")
    parser.add_argument("--only", nargs="*", help="names of the tests to run")
    parser.add_argument("--no-unit", action="store_true", help="skip the unit tests")
    parser.add_argument("--jobs", type=int, default=1, help="simulations run at once")
    args = parser.parse_args()

    known = read_known()
    jobs = []
    for fields in read_rows(args.list, (3, 4)):
        name, config, seed = fields[:3]
        if config not in ("full", "reduced"):
            sys.exit(f"{args.list.name}: configuration '{config}' of {name} is not full or reduced")
        limit = int(fields[3]) if len(fields) == 4 else DEFAULT_LIMIT
        test = name.split(".")[0]
        sources = ["-F", str(ROOT / "rtl" / "hf.f"), "-F", str(ROOT / "dv" / "models" / "models.f"),
                   "-F", str(ROOT / "dv" / "tb" / "tb.f"), str(ROOT / "dv" / "tb" / "hf_regs_dpi.c")]
        plusargs = [f"+TEST={test}", f"+SEED={seed}"]
        jobs.append((name, sources, "tb_top", int(seed), config == "reduced", plusargs, limit,
                     [r"^TEST PASSED"]))
    if not args.no_unit and UNIT_LIST.exists():
        for fields in read_rows(UNIT_LIST, (3, 4)):
            name, top, listfile = fields[:3]
            config = fields[3] if len(fields) == 4 else "full"
            if config not in ("full", "reduced"):
                sys.exit(f"{UNIT_LIST.name}: configuration '{config}' of {name} is not full or reduced")
            sources = ["-F", str(ROOT / "rtl" / "hf.f"), "-F", str(ROOT / "dv" / "models" / "models.f"),
                       "-F", str(ROOT / listfile)]
            jobs.append((name, sources, top, 1, config == "reduced", [], DEFAULT_LIMIT,
                         [r"^TEST PASSED", r"^PASS\s*$"]))
    if args.only:
        jobs = [j for j in jobs if j[0] in args.only]
        if not jobs:
            sys.exit("no test matches --only")

    rows = []
    all_measures = []
    failed = False
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda job: run_one(*job), jobs))
    for job, (verdict, elapsed, measures, log) in zip(jobs, results):
        name = job[0]
        if verdict == "pass":
            state = "PASS (listed, can be removed)" if name in known else "PASS"
        elif name in known:
            state = "KNOWN " + verdict
        else:
            state = "FAIL " + verdict
            failed = True
        rows.append((name, state, elapsed, log))
        all_measures += [(name,) + m for m in measures]
        print(f"{name:32} {state:40} {elapsed:8.1f} s", flush=True)

    print()
    print(f"{'test':32} {'result':40} {'time':>10}")
    print("-" * 84)
    for name, state, elapsed, log in rows:
        print(f"{name:32} {state:40} {elapsed:8.1f} s")
    print("-" * 84)
    for name, measure, value, unit in all_measures:
        print(f"MEASURE {measure} {value} {unit} ({name})")
    passed = sum(1 for r in rows if r[1].startswith("PASS"))
    print(f"{passed} passed, {len(rows) - passed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
