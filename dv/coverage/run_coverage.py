#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : RTL line and branch coverage with Verilator
# =============================================================================

import argparse
import fnmatch
import os
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
BUILD = ROOT / "build" / "coverage"
RTL = ROOT / "rtl"
RTL_LIST = RTL / "hf.f"
MODELS_LIST = ROOT / "dv" / "models" / "models.f"
UNIT_DIR = ROOT / "dv" / "unit"
TB_LIST = ROOT / "dv" / "tb" / "tb.f"
TB_DPI = ROOT / "dv" / "tb" / "hf_regs_dpi.c"
TESTS_LIST = ROOT / "dv" / "tests" / "tests.list"
CONFIG = ROOT / "dv" / "coverage" / "coverage.vlt"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
KNOWN = ROOT / "dv" / "known_issues.list"

THRESHOLD = 90.0
SEED = 1
UNIT_LIMIT = 900
BUILD_LIMIT = 3600
TOP_LIMIT_DEFAULT = 600

# The simulators differ in speed, so the top-level time limits of the test
# list are stretched by this factor for the instrumented build.
TOP_LIMIT_SCALE = 3

FAIL_PATTERNS = re.compile(r"%Error|%Fatal|ERROR:|FATAL|[Aa]ssertion failed|TEST FAILED|^FAIL")
PASS_PATTERNS = re.compile(r"^(PASS|TEST PASSED)\b", re.M)
DEFINES = {"full": [], "reduced": ["-DHF_CFG_REDUCED"]}

# =============================================================================
# Tools
# =============================================================================


def verilator():
    return shlex.split(os.environ.get("HF_VERILATOR", "verilator").strip() or "verilator")


def verilator_coverage():
    command = os.environ.get("HF_VERILATOR_COVERAGE", "").strip()
    if command:
        return shlex.split(command)
    return [verilator()[0] + "_coverage"]


def run_logged(command, log, cwd, limit):
    start = time.time()
    with log.open("w") as out:
        out.write("# " + " ".join(shlex.quote(str(c)) for c in command) + "\n")
        out.flush()
        try:
            code = subprocess.run([str(c) for c in command], cwd=cwd, stdout=out,
                                  stderr=subprocess.STDOUT, timeout=limit).returncode
        except subprocess.TimeoutExpired:
            code = None
        except FileNotFoundError as error:
            out.write(f"cannot run: {error}\n")
            code = 127
    return code, time.time() - start


# =============================================================================
# Benches and runs
# =============================================================================


class Bench:
    def __init__(self, name, top, sources, config):
        self.name = name
        self.top = top
        self.sources = sources
        self.config = config
        self.folder = BUILD / name
        self.binary = self.folder / "obj" / f"V{top}"
        self.state = "not built"


class Run:
    def __init__(self, name, bench, plusargs, limit, census=False):
        self.name = name
        self.bench = bench
        self.plusargs = plusargs
        self.limit = limit
        self.census = census
        self.data = BUILD / "data" / f"{name}.dat"
        self.state = "not run"
        self.seconds = 0.0


def unit_benches():
    benches = []
    runs = []
    for listfile in sorted(UNIT_DIR.glob("*/tb.f")):
        unit = listfile.parent.name
        top = f"tb_{unit}"
        bench = Bench(top, top, ["-F", RTL_LIST, "-F", MODELS_LIST, "-F", listfile], "reduced")
        benches.append(bench)
        runs.append(Run(unit, bench, [f"+seed={SEED}"], UNIT_LIMIT))
    return benches, runs


# The design alone, run without stimulus, lists every coverage point of the
# RTL. Its counts are cleared, so it adds to the totals but covers nothing.
def census_bench():
    bench = Bench("hf_top.census", "hf_top", ["-F", RTL_LIST, "-F", MODELS_LIST], "reduced")
    return bench, Run("census", bench, [], UNIT_LIMIT, census=True)


def top_benches():
    benches = {}
    runs = []
    for number, line in enumerate(TESTS_LIST.read_text().splitlines(), 1):
        fields = line.split("#", 1)[0].split()
        if not fields:
            continue
        if len(fields) not in (3, 4) or fields[1] not in DEFINES:
            sys.exit(f"{TESTS_LIST.name}:{number}: cannot parse '{line}'")
        name, config, seed = fields[:3]
        limit = int(fields[3]) if len(fields) == 4 else TOP_LIMIT_DEFAULT
        if config not in benches:
            sources = ["-F", RTL_LIST, "-F", MODELS_LIST, "-F", TB_LIST, TB_DPI]
            benches[config] = Bench(f"tb_top.{config}", "tb_top", sources, config)
        plusargs = [f"+TEST={name.split('.')[0]}", f"+SEED={seed}"]
        runs.append(Run(f"top.{name}", benches[config], plusargs, limit * TOP_LIMIT_SCALE))
    return list(benches.values()), runs


def build(bench):
    bench.folder.mkdir(parents=True, exist_ok=True)
    command = verilator() + [
        "--binary", "--coverage-line", "--assert", "--timing", "-Wno-fatal",
        "--top-module", bench.top, "-Mdir", bench.folder / "obj",
        CONFIG,
        "-DHF_TWO_STATE", *DEFINES[bench.config],
        # One compilation unit without optimization builds several times
        # faster than the default split, and the tests are short.
        "--output-split", "0",
        "-MAKEFLAGS", "VM_PARALLEL_BUILDS=0 OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0",
        *bench.sources,
    ]
    if bench.binary.exists():
        bench.binary.unlink()
    code, seconds = run_logged(command, bench.folder / "build.log", bench.folder, BUILD_LIMIT)
    if code is None:
        bench.state = f"build time-out after {BUILD_LIMIT} s"
    elif code != 0 or not bench.binary.exists():
        bench.state = f"build failed (exit {code})"
    else:
        bench.state = "built"
    print(f"  build {bench.name:30} {bench.state:34} {seconds:7.1f} s", flush=True)


def simulate(run):
    folder = run.bench.folder
    log = folder / f"{run.name}.log"
    if run.bench.state != "built":
        run.state = "not run, " + run.bench.state
        return
    run.data.parent.mkdir(parents=True, exist_ok=True)
    if run.data.exists():
        run.data.unlink()
    command = [run.bench.binary, f"+verilator+seed+{SEED}",
               f"+verilator+coverage+file+{run.data}", *run.plusargs]
    code, run.seconds = run_logged(command, log, folder, run.limit)
    text = log.read_text(errors="replace").split("\n", 1)[-1]
    if code is None:
        run.state = f"time-out after {run.limit} s"
    elif code != 0:
        run.state = f"exit {code}"
    elif FAIL_PATTERNS.search(text):
        run.state = "failure in log"
    elif not run.census and not PASS_PATTERNS.search(text):
        run.state = "no pass line"
    elif not run.data.exists() or run.data.stat().st_size == 0:
        run.state = "no coverage data"
    else:
        run.state = "pass"
    if run.census and run.state == "pass":
        clear_counts(run.data)
    print(f"  run   {run.name:30} {run.state:34} {run.seconds:7.1f} s", flush=True)


# =============================================================================
# Coverage data
# =============================================================================


class Point:
    def __init__(self, fields, count):
        self.file = fields["f"]
        self.line = int(fields["l"])
        self.column = fields.get("n", "0")
        self.kind = fields.get("t", "")
        self.comment = fields.get("o", "")
        self.lines = expand_lines(fields.get("S", ""), self.line)
        self.count = count

    def key(self):
        return (self.file, self.line, self.column, self.kind, self.comment)

    def is_branch(self):
        return self.kind == "branch" or (self.kind == "line" and self.comment == "case")


def expand_lines(text, line):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {line}


def read_points(path):
    points = []
    for number, line in enumerate(path.read_text(encoding="latin-1").splitlines(), 1):
        if not line.startswith("C '"):
            if line.startswith("#") or not line.strip():
                continue
            sys.exit(f"{path}:{number}: cannot parse coverage line")
        body, _, count = line[3:].rpartition("' ")
        fields = {}
        for item in body.split("\x01"):
            if item:
                name, _, value = item.partition("\x02")
                fields[name] = value
        if "f" not in fields or "l" not in fields or not count.strip().isdigit():
            sys.exit(f"{path}:{number}: coverage point without file, line or count")
        points.append((Point(fields, int(count)), line))
    return points


def clear_counts(path):
    lines = []
    for line in path.read_text(encoding="latin-1").splitlines():
        if line.startswith("C '"):
            line = line[:line.rindex("' ") + 2] + "0"
        lines.append(line)
    path.write_text("\n".join(lines) + "\n", encoding="latin-1")


def rtl_name(path):
    try:
        return Path(path).resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return None


# =============================================================================
# Exclusions
# =============================================================================


class Exclusion:
    def __init__(self, number, pattern, where, reason):
        self.number = number
        self.pattern = pattern
        self.where = where
        self.reason = reason
        self.points = 0
        self.ranges = {}

    def lines_in(self, name, source):
        if name not in self.ranges:
            self.ranges[name] = select_lines(self.where, source, self.number)
        return self.ranges[name]


def select_lines(where, source, number):
    kind, _, value = where.partition(":")
    lines = set()
    if kind == "lines":
        first, _, last = value.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    elif kind == "function":
        start = None
        for index, text in enumerate(source, 1):
            if start is None and re.search(rf"\bfunction\b.*\b{re.escape(value)}\s*\(", text):
                start = index
            elif start is not None and re.search(r"\bendfunction\b", text):
                lines.update(range(start, index + 1))
                start = None
    elif kind == "match":
        expression = re.compile(value)
        lines.update(index for index, text in enumerate(source, 1) if expression.search(text))
    else:
        sys.exit(f"{EXCLUSIONS.name}:{number}: unknown selector '{where}'")
    return lines


def read_exclusions():
    exclusions = []
    if not EXCLUSIONS.exists():
        sys.exit(f"{EXCLUSIONS} is missing")
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3 or not fields[2].strip():
            sys.exit(f"{EXCLUSIONS.name}:{number}: every exclusion needs a file, a selector and a reason")
        exclusions.append(Exclusion(number, fields[0], fields[1], fields[2].strip()))
    return exclusions


def read_known():
    known = {}
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            text = line.strip()
            if text and not text.startswith("#"):
                name, _, reason = text.partition(" ")
                known[name] = reason.strip()
    return known


# =============================================================================
# Report
# =============================================================================


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges_of(lines):
    result = []
    for line in sorted(lines):
        if result and line == result[-1][1] + 1:
            result[-1][1] = line
        else:
            result.append([line, line])
    return result


def analyse(merged, exclusions):
    sources = {}
    kept = []
    merged_points = {}
    for point, raw in read_points(merged):
        name = rtl_name(point.file)
        if name is None or not name.startswith("rtl/"):
            continue
        if name not in sources:
            sources[name] = (ROOT / name).read_text(errors="replace").splitlines()
        excluded = False
        for exclusion in exclusions:
            if fnmatch.fnmatch(name, exclusion.pattern) and \
                    point.line in exclusion.lines_in(name, sources[name]):
                exclusion.points += 1
                excluded = True
                break
        if excluded:
            continue
        kept.append(raw)
        key = (name,) + point.key()[1:]
        if key in merged_points:
            merged_points[key].count += point.count
            merged_points[key].lines |= point.lines
        else:
            point.file = name
            merged_points[key] = point

    # Per-file lines and branches
    files = {}
    for point in merged_points.values():
        entry = files.setdefault(point.file, {"lines": {}, "branches": [0, 0], "missed": []})
        if point.kind == "line":
            for line in point.lines:
                entry["lines"][line] = entry["lines"].get(line, 0) + point.count
        if point.is_branch():
            entry["branches"][1] += 1
            if point.count:
                entry["branches"][0] += 1
            else:
                entry["missed"].append(point)

    listed = [line.strip() for line in RTL_LIST.read_text().splitlines()]
    listed = [f"rtl/{line}" for line in listed if line and not line.startswith(("+", "-", "#"))]
    return files, listed, kept


def write_report(files, listed, exclusions, runs, path):
    total = {"lh": 0, "lt": 0, "bh": 0, "bt": 0}
    table = []
    detail = []
    for name in sorted(set(files) | set(listed)):
        entry = files.get(name)
        if entry is None:
            table.append(f"{name:32} {'no coverage points':>40}")
            continue
        line_hit = sum(1 for count in entry["lines"].values() if count)
        line_total = len(entry["lines"])
        branch_hit, branch_total = entry["branches"]
        total["lh"] += line_hit
        total["lt"] += line_total
        total["bh"] += branch_hit
        total["bt"] += branch_total
        table.append(f"{name:32} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):6.1f}%"
                     f" {branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}%")
        missed_lines = [line for line, count in entry["lines"].items() if not count]
        if missed_lines or entry["missed"]:
            source = (ROOT / name).read_text(errors="replace").splitlines()
            detail.append(f"{name}")
            for first, last in ranges_of(missed_lines):
                span = f"{first}" if first == last else f"{first}-{last}"
                detail.append(f"  line   {span:12} {source[first - 1].strip()[:70]}")
            for point in sorted(entry["missed"], key=lambda p: (p.line, p.column)):
                detail.append(f"  branch {point.line:<12} {point.comment:9} "
                              f"{source[point.line - 1].strip()[:60]}")
    line_percent = percent(total["lh"], total["lt"])
    branch_percent = percent(total["bh"], total["bt"])

    header = f"{'file':32} {'lines':>13} {'':7} {'branches':>13}"
    rule = "-" * 80
    summary = [header, rule] + table + [rule,
               f"{'total':32} {total['lh']:6}/{total['lt']:<6} {line_percent:6.1f}%"
               f" {total['bh']:6}/{total['bt']:<6} {branch_percent:6.1f}%"]
    text = ["Runs", rule]
    text += [f"{run.name:32} {run.state:36} {run.seconds:7.1f} s" for run in runs]
    text += ["", "Coverage of rtl/", *summary, "", "Exclusions", rule]
    text += [f"{e.pattern:24} {e.where:32} {e.points:5} points  {e.reason}" for e in exclusions]
    text += ["", "Uncovered lines and branches", rule] + detail
    path.write_text("\n".join(text) + "\n")
    return summary, line_percent, branch_percent, total


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description="Measure RTL line and branch coverage.")
    parser.add_argument("--only", nargs="*", help="names of the runs to make")
    parser.add_argument("--no-top", action="store_true", help="leave out the top-level tests")
    parser.add_argument("--report-only", action="store_true",
                        help="report from the data of earlier runs")
    args = parser.parse_args()

    exclusions = read_exclusions()
    known = read_known()
    BUILD.mkdir(parents=True, exist_ok=True)

    census, census_run = census_bench()
    benches, runs = unit_benches()
    benches.insert(0, census)
    runs.insert(0, census_run)
    if not args.no_top:
        top, top_runs = top_benches()
        benches += top
        runs += top_runs
    if args.only:
        runs = [run for run in runs if run.name in args.only]
        if not runs:
            sys.exit("no run matches --only")
        benches = [bench for bench in benches if any(run.bench is bench for run in runs)]

    # Builds one at a time, then their runs
    if args.report_only:
        for run in runs:
            run.state = "pass" if run.data.exists() else "no coverage data"
    else:
        for bench in benches:
            print(f"{bench.name}", flush=True)
            build(bench)
            for run in runs:
                if run.bench is bench:
                    simulate(run)
    if args.no_top:
        print("top-level tests left out (--no-top)")

    # Merge
    data = [run.data for run in runs if run.state == "pass"]
    if not data:
        print("no coverage data to merge")
        return 1
    merged = BUILD / "merged.dat"
    code, _ = run_logged(verilator_coverage() + ["--write", merged, *data],
                         BUILD / "merge.log", BUILD, 600)
    if code != 0 or not merged.exists():
        print(f"merging the coverage data failed, see {BUILD / 'merge.log'}")
        return 1

    # Figures and annotated sources of the RTL
    files, listed, kept = analyse(merged, exclusions)
    rtl_data = BUILD / "rtl.dat"
    rtl_data.write_text("# SystemC::Coverage-3\n" + "\n".join(kept) + "\n", encoding="latin-1")
    annotated = BUILD / "annotated"
    code, _ = run_logged(verilator_coverage() + ["--annotate", annotated, "--annotate-all",
                                                 "--annotate-min", "1", rtl_data],
                         BUILD / "annotate.log", BUILD, 600)
    if code != 0:
        print(f"annotation failed, see {BUILD / 'annotate.log'}")
        return 1
    report = BUILD / "report.txt"
    summary, line_percent, branch_percent, _ = write_report(files, listed, exclusions, runs, report)

    print()
    print("\n".join(summary))
    print(f"report {report}, annotated sources {annotated}")
    print(f"COVERAGE line {line_percent:.1f}%")
    print(f"COVERAGE branch {branch_percent:.1f}%")

    # Verdict
    failed = False
    for exclusion in exclusions:
        if exclusion.points == 0:
            print(f"FAIL exclusion on line {exclusion.number} of {EXCLUSIONS.name} matches nothing")
            failed = True
    for run in runs:
        if run.state != "pass":
            name = f"coverage.{run.name}"
            if name in known:
                print(f"KNOWN {run.name}: {run.state} ({known[name]})")
            else:
                print(f"FAIL {run.name}: {run.state}")
                failed = True
    if args.no_top or args.only:
        print("FAIL only part of the tests ran, so the total is no sign-off figure")
        failed = True
    if min(line_percent, branch_percent) < THRESHOLD:
        if "coverage" in known:
            print(f"KNOWN coverage under {THRESHOLD:.0f}% ({known['coverage']})")
        else:
            print(f"FAIL coverage under {THRESHOLD:.0f}%")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
