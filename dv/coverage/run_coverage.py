#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : RTL and test plan coverage from the Verilator regression
# =============================================================================

import argparse
import os
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
BUILD = ROOT / "build" / "coverage"
RUNS = ROOT / "build" / "dv" / "verilator"
UNIT_LIST = ROOT / "dv" / "tests" / "unit.list"
LISTS = [ROOT / "dv" / "tests" / "tests.list", UNIT_LIST,
         ROOT / "dv" / "tests" / "random_start.list"]
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
KNOWN = ROOT / "dv" / "known_issues.list"
COVERGROUPS = "*/dv/tb/hf_coverage.svh"
THRESHOLD = 90.0

# A covergroup bin's name after the anonymous class prefix, and its count
BIN = re.compile(r"\x01h\x02__vlAnonCG_([^\x01']+)[^']*' (\d+)$")
SUMMARY = re.compile(r"^\s*(lines|branches)\.*:\s*([\d.]+)%\s*\((\d+) of (\d+)")


def tool(variable, default):
    return shlex.split(os.environ.get(variable, "").strip() or default)


def run(command, log=None):
    command = [str(c) for c in command]
    try:
        result = subprocess.run(command, cwd=BUILD, capture_output=True, text=True)
    except FileNotFoundError:
        sys.exit(f"FAIL cannot run {command[0]}")
    if log is not None:
        log.write_text("# " + " ".join(shlex.quote(c) for c in command) + "\n"
                       + result.stdout + result.stderr)
    if result.returncode != 0:
        sys.stdout.write(result.stdout + result.stderr)
        sys.exit(f"FAIL {command[0]} exited with {result.returncode}")
    return result.stdout + result.stderr


def names(path):
    for line in path.read_text().splitlines():
        fields = line.split("#", 1)[0].split()
        # The regression leaves out the runs of the formal configuration
        if fields and not (path != UNIT_LIST and len(fields) > 1 and fields[1] == "formal"):
            yield fields[0]


def known_names():
    known = set()
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                known.add(line.split()[0])
    return known


# Every coverage_off entry of the exclusions must follow its reason
def check_exclusions():
    lines = EXCLUSIONS.read_text().splitlines()
    for number, line in enumerate(lines, 1):
        if line.strip().startswith("coverage_off") and \
                (number < 2 or not lines[number - 2].strip().startswith("//")):
            sys.exit(f"FAIL {EXCLUSIONS.name}:{number}: an exclusion without a reason above it")


def summary(text, what):
    figures = {}
    for line in text.splitlines():
        match = SUMMARY.match(line)
        if match:
            figures[match.group(1)] = (float(match.group(2)), int(match.group(3)),
                                       int(match.group(4)))
    for kind in ("lines", "branches"):
        if kind not in figures:
            sys.exit(f"FAIL the summary of {what} has no {kind} figure")
    return figures


def main():
    parser = argparse.ArgumentParser(description="Measure coverage in Verilator.")
    parser.add_argument("--jobs", type=int, default=1, help="simulations run at once")
    parser.add_argument("--build-jobs", type=int, help="passed on to run_tests.py")
    parser.add_argument("--report-only", action="store_true",
                        help="report from the data of the last regression")
    parser.add_argument("--runs", nargs="+", metavar="NAME",
                        help="report from the data of these runs only, without a verdict on "
                             "the figures")
    args = parser.parse_args()
    if args.runs:
        args.report_only = True
    BUILD.mkdir(parents=True, exist_ok=True)
    check_exclusions()
    failed = False

    # The regression in Verilator writes one data file per passing run
    start = time.time()
    if not args.report_only:
        code = subprocess.run([sys.executable, str(ROOT / "dv" / "run_tests.py"), "--sim",
                               "verilator", "--config", "reduced", "--random-start-list",
                               str(LISTS[2]), "--jobs", str(args.jobs)]
                              + (["--build-jobs", str(args.build_jobs)] if args.build_jobs else []),
                              cwd=ROOT).returncode
        if code != 0:
            print("FAIL a run of the Verilator regression failed")
            failed = True
    regression_time = time.time() - start

    # A data file older than this regression is left from an earlier one
    known = known_names()
    data = []
    for name in args.runs or []:
        file = RUNS / name / "coverage.dat"
        if not file.exists():
            sys.exit(f"FAIL {name} left no coverage data in {file.parent}")
        data.append(file)
    for path in [] if args.runs else LISTS:
        for name in names(path):
            file = RUNS / name / "coverage.dat"
            if file.exists() and (args.report_only or file.stat().st_mtime >= start):
                data.append(file)
            elif f"verilator.{name}" in known or name in known:
                print(f"KNOWN {name} failed in Verilator, so its coverage is not counted")
            else:
                print(f"FAIL verilator.{name} left no coverage data")
                failed = True
    if not data:
        sys.exit("FAIL no coverage data")

    # Merge, then split into the RTL and the test plan's covergroups
    start = time.time()
    verilator_coverage = tool("HF_VERILATOR_COVERAGE", "verilator_coverage")
    lcov = tool("HF_LCOV", "lcov") + ["--branch-coverage"]
    run(verilator_coverage + ["--write", "merged.dat"] + data, BUILD / "merge.log")
    run(verilator_coverage + ["--write-info", "merged.info", "merged.dat"], BUILD / "info.log")
    # lcov prints no summary with --quiet, so only the extracts are quiet
    run(lcov + ["--quiet", "--extract", "merged.info", "*/rtl/*", "--output-file", "rtl.info"],
        BUILD / "rtl.log")
    run(lcov + ["--quiet", "--extract", "merged.info", COVERGROUPS, "--output-file", "plan.info"],
        BUILD / "plan.log")
    rtl = summary(run(lcov + ["--summary", "rtl.info"]), "rtl/")

    # Readable outputs: annotated RTL and an HTML report. The bins are counted
    # from the merged data, one point each, because the conversion to a
    # tracefile merges some of them.
    run(verilator_coverage + ["--annotate", "annotated", "--annotate-min", "1", "merged.dat"],
        BUILD / "annotate.log")
    run(tool("HF_GENHTML", "genhtml") + ["--branch-coverage", "--quiet", "--output-directory",
                                         "html", "rtl.info", "plan.info"], BUILD / "html.log")
    groups = {}
    missed = []
    for line in (BUILD / "merged.dat").read_text(errors="replace").splitlines():
        if "\x01t\x02covergroup" not in line:
            continue
        match = BIN.search(line)
        if not match:
            sys.exit(f"FAIL cannot parse the covergroup point {line!r}")
        name, count = match.group(1), int(match.group(2))
        group = groups.setdefault(name.split(".")[0], [0, 0])
        group[0] += count > 0
        group[1] += 1
        if count == 0:
            missed.append(name)
    if not groups:
        sys.exit("FAIL the merged data holds no covergroup point")
    (BUILD / "missed_bins.txt").write_text("\n".join(sorted(missed)) + "\n")
    (BUILD / "covergroups.txt").write_text("".join(
        f"{name:24} {hit:6} {total:6} {100.0 * hit / total:7.1f}%\n"
        for name, (hit, total) in sorted(groups.items())))
    hit = sum(group[0] for group in groups.values())
    total = sum(group[1] for group in groups.values())
    plan = (100.0 * hit / total, hit, total)
    report_time = time.time() - start

    print()
    print(f"{'figure':24} {'covered':>9} {'points':>9} {'percent':>9}")
    rows = [("RTL lines", rtl["lines"]), ("RTL branches", rtl["branches"]),
            ("Cover point bins", plan)]
    for label, (percent, hit, total) in rows:
        print(f"{label:24} {hit:9} {total:9} {percent:8.1f}%")
    print()
    print(f"{'covergroup':24} {'hit':>6} {'bins':>6} {'percent':>8}")
    print((BUILD / "covergroups.txt").read_text(), end="")
    print()
    print(f"{len(data)} runs merged, missed bins in {BUILD / 'missed_bins.txt'}, "
          f"report in {BUILD / 'html'}")
    if not args.report_only:
        print(f"regression in Verilator {regression_time:.0f} s, report {report_time:.0f} s")
    # A part of the regression gives figures only
    if args.runs:
        print(f"missed bins of these runs: {', '.join(sorted(missed)) or 'none'}")
        return 0
    # A shortfall listed as the known issue "coverage" is reported, not failed
    for label, (percent, _, _) in rows[:2]:
        if percent < THRESHOLD:
            verdict = "KNOWN" if "coverage" in known else "FAIL"
            print(f"{verdict} {label.lower()} at {percent:.1f}%, under {THRESHOLD:.0f}%")
            failed = failed or verdict == "FAIL"
    # Every bin of the test plan's cover points must be hit
    if plan[1] < plan[2]:
        verdict = "KNOWN" if "coverage.cover_points" in known else "FAIL"
        print(f"{verdict} cover point bins at {plan[0]:.1f}%, {plan[2] - plan[1]} of {plan[2]} "
              f"missed: {', '.join(sorted(missed))}")
        failed = failed or verdict == "FAIL"
    print(f"COVERAGE line {rtl['lines'][0]:.1f}%")
    print(f"COVERAGE branch {rtl['branches'][0]:.1f}%")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
