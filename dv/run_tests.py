#!/usr/bin/env python3
# =============================================================================
# run_tests.py : Regression runner for the top-level and unit tests
# =============================================================================

import argparse
import hashlib
import os
import re
import shlex
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "dv"
DEFAULT_LIST = ROOT / "dv" / "tests" / "tests.list"
UNIT_LIST = ROOT / "dv" / "tests" / "unit.list"
KNOWN = ROOT / "dv" / "known_issues.list"
DEFAULT_LIMIT = 600
BUILD_LIMIT = 3600

FAIL_PATTERNS = re.compile(r"ERROR:|FATAL|\bError\b|%Error|[Aa]ssertion failed|TEST FAILED")
MEASURE = re.compile(r"^MEASURE\s+(\S+)\s+(\S+)\s+(\S+)\s*$")

# Configurations and their defines
CONFIGS = {"full": [], "reduced": ["HF_CFG_REDUCED"], "formal": ["HF_CFG_FORMAL"]}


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


def random_start_flags(seed):
    flags = os.environ.get("HF_SIM_RANDOM_START", "").strip()
    if not flags:
        sys.exit("HF_SIM_RANDOM_START is not set; it holds the simulator's options for a "
                 "random start state (see tools/)")
    return shlex.split(flags.replace("{seed}", str(seed)))


# =============================================================================
# Job slots
# =============================================================================


class Slots:
    """Slots of make's job server, so that runners that make starts side by
    side share its job count. The runner holds one slot of its own, and takes
    a token from the server for each further build or run at a time. Outside
    make, or with a server this does not read, --jobs alone sets the limit."""

    def __init__(self):
        self.fd = None
        self.own_free = True
        self.lock = threading.Lock()
        match = re.search(r"--jobserver-auth=fifo:(\S+)", os.environ.get("MAKEFLAGS", ""))
        if match:
            try:
                self.fd = os.open(match.group(1), os.O_RDWR)
            except OSError:
                self.fd = None

    def acquire(self):
        if self.fd is None:
            return None
        with self.lock:
            if self.own_free:
                self.own_free = False
                return b""
        return os.read(self.fd, 1)

    def release(self, token):
        if token is None:
            return
        if token == b"":
            with self.lock:
                self.own_free = True
        else:
            os.write(self.fd, token)


SLOTS = Slots()


def in_slot(function, *arguments):
    token = SLOTS.acquire()
    try:
        return function(*arguments)
    finally:
        SLOTS.release(token)


# =============================================================================
# Verilator
# =============================================================================

VERILATOR = shlex.split(os.environ.get("HF_VERILATOR", "verilator").strip() or "verilator")
VERILATOR_CONFIG = ROOT / "dv" / "coverage" / "coverage.vlt"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"

# Every model is instrumented for line, branch and covergroup coverage, so one
# build serves the regression and the coverage report, and a model whose
# sources and options are unchanged is not built again. X values are random
# where the design allows it, and the start state comes from the run's options.
VERILATOR_FLAGS = [
    "--binary", "--skip-identical", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style", "-DHF_TWO_STATE",
]


class Model:
    def __init__(self, top, sources, config):
        self.top = top
        self.sources = sources
        self.config = config
        name = f"{top}.{config}"
        digest = hashlib.sha1(" ".join(map(str, sources)).encode()).hexdigest()[:6]
        self.folder = BUILD / "verilator" / "models" / f"{name}.{digest}"
        self.binary = self.folder / "obj" / f"V{top}"
        self.state = "not built"

    def build(self, threads):
        self.folder.mkdir(parents=True, exist_ok=True)
        # Verilator reads a configuration file by its extension, so the
        # exclusions are copied to one
        exclusions = self.folder / "exclusions.vlt"
        if not exclusions.exists() or exclusions.read_text() != EXCLUSIONS.read_text():
            exclusions.write_text(EXCLUSIONS.read_text())
        command = VERILATOR + VERILATOR_FLAGS + [
            "--top-module", self.top, "-Mdir", "obj", "-j", str(threads),
            str(VERILATOR_CONFIG), str(exclusions),
        ]
        # Unit benches run for seconds, so they are compiled without
        # optimization, which builds several times faster
        if self.top != "tb_top":
            command += ["-MAKEFLAGS", "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"]
        command += [f"-D{define}" for define in CONFIGS[self.config]] + self.sources
        log = self.folder / "build.log"
        start = time.time()
        with log.open("w") as out:
            out.write("# " + " ".join(shlex.quote(c) for c in command) + "\n")
            out.flush()
            try:
                code = subprocess.run(command, cwd=self.folder, stdout=out,
                                      stderr=subprocess.STDOUT, timeout=BUILD_LIMIT).returncode
            except subprocess.TimeoutExpired:
                code = None
            except FileNotFoundError as error:
                out.write(f"cannot run: {error}\n")
                code = 127
        if code is None:
            self.state = f"build time-out after {BUILD_LIMIT} s"
        elif code != 0 or not self.binary.exists():
            self.state = f"build failed (exit {code})"
        else:
            self.state = "built"
        print(f"{'build ' + self.folder.name:48} {self.state:24} {time.time() - start:8.1f} s",
              flush=True)


# =============================================================================
# Runs
# =============================================================================


class Job:
    def __init__(self, name, sources, top, seed, config, plusargs, limit, pass_lines,
                 random_start):
        self.name = name
        self.sources = sources
        self.top = top
        self.seed = seed
        self.config = config
        self.plusargs = plusargs
        self.limit = limit
        self.pass_lines = pass_lines
        self.random_start = random_start
        self.model = None
        self.base = name


def run_one(job, sim):
    if sim == "verilator":
        folder = BUILD / "verilator" / job.name
        folder.mkdir(parents=True, exist_ok=True)
        data = folder / "coverage.dat"
        if data.exists():
            data.unlink()
        if job.model.state != "built":
            return "not run, " + job.model.state, 0.0, [], folder / "sim.log"
        command = [str(job.model.binary), f"+verilator+seed+{job.seed}",
                   f"+verilator+rand+reset+{2 if job.random_start else 0}",
                   f"+verilator+coverage+file+{data}"]
    else:
        folder = BUILD / job.name
        folder.mkdir(parents=True, exist_ok=True)
        command = simulator() + job.sources + ["--top", job.top, "--seed", str(job.seed)]
        for define in CONFIGS[job.config]:
            command += ["-D", define]
        if job.random_start:
            command += random_start_flags(job.seed)
    command += job.plusargs
    log = folder / "sim.log"
    start = time.time()
    with log.open("w") as out:
        out.write("# " + " ".join(shlex.quote(c) for c in command) + "\n")
        out.flush()
        try:
            code = subprocess.run(command, cwd=folder, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=job.limit).returncode
            timed_out = False
        except subprocess.TimeoutExpired:
            code, timed_out = None, True
    elapsed = time.time() - start
    (folder / "elapsed").write_text(f"{elapsed:.1f}\n")
    text = log.read_text(errors="replace")
    measures = [m.groups() for m in (MEASURE.match(l) for l in text.splitlines()) if m]
    if timed_out:
        verdict = f"time-out after {job.limit} s"
    elif code != 0:
        verdict = f"exit {code}"
    elif FAIL_PATTERNS.search(text.split("\n", 1)[1] if "\n" in text else ""):
        verdict = "failure in log"
    elif not any(re.search(p, text, re.M) for p in job.pass_lines):
        verdict = "no pass line"
    elif sim == "verilator" and not (folder / "coverage.dat").exists():
        verdict = "no coverage data"
    else:
        verdict = "pass"

    # Only passing runs count towards coverage
    if sim == "verilator" and verdict != "pass" and (folder / "coverage.dat").exists():
        (folder / "coverage.dat").replace(folder / "coverage.failed.dat")
    return verdict, elapsed, measures, log


def main():
    parser = argparse.ArgumentParser(description="Run the Henna-FIB regression.")
    parser.add_argument("--list", type=Path, default=DEFAULT_LIST, help="test list")
    parser.add_argument("--only", nargs="*", help="names of the tests to run")
    parser.add_argument("--no-unit", action="store_true", help="skip the unit tests")
    parser.add_argument("--jobs", type=int, default=1, help="simulations run at once")
    parser.add_argument("--sim", choices=("default", "verilator"), default="default",
                        help="the simulator of HF_SIM, or Verilator")
    parser.add_argument("--random-start", action="store_true",
                        help="start every register and memory of the design at random values")
    parser.add_argument("--random-start-list", type=Path,
                        help="also run this list's tests from a random start state")
    parser.add_argument("--config", choices=("list", "full", "reduced"), default="list",
                        help="configuration of every run, or each run's own from its list")
    parser.add_argument("--seeds", type=int, default=0,
                        help="run each top-level test on this many further seeds instead of "
                             "its list seed (seed + 1000, seed + 2000, ...), named NAME.sSEED")
    parser.add_argument("--build-jobs", type=int, default=os.cpu_count() or 1,
                        help="compile units and compile jobs of a top-level Verilator model")
    args = parser.parse_args()

    known = read_known()
    prefix = "verilator." if args.sim == "verilator" else ""
    def configuration(config):
        return config if args.config == "list" else args.config

    # A run of the formal configuration keeps its own key width and level
    # shape, so one configuration for every run leaves it out, by name
    left_out = []
    jobs = []
    top_lists = [(args.list, args.random_start)]
    if args.random_start_list:
        top_lists.append((args.random_start_list, True))
    for list_file, random_start in top_lists:
        for fields in read_rows(list_file, (3, 4)):
            name, config, seed = fields[:3]
            if config not in CONFIGS:
                sys.exit(f"{list_file.name}: configuration '{config}' of {name} is not one of "
                         f"{', '.join(CONFIGS)}")
            limit = int(fields[3]) if len(fields) == 4 else DEFAULT_LIMIT
            test = name.split(".")[0]
            sources = ["-F", str(ROOT / "rtl" / "hf.f"), "-F", str(ROOT / "dv" / "models" / "models.f"),
                       "-F", str(ROOT / "dv" / "tb" / "tb.f"), str(ROOT / "dv" / "tb" / "hf_regs_dpi.c")]
            if config == "formal" and args.config != "list":
                left_out.append(name)
                continue
            runs = [(name, int(seed))]
            if args.seeds > 0:
                runs = [(f"{name}.s{int(seed) + 1000 * k}", int(seed) + 1000 * k)
                        for k in range(1, args.seeds + 1)]
            for run_name, run_seed in runs:
                plusargs = [f"+TEST={test}", f"+SEED={run_seed}"]
                job = Job(run_name, sources, "tb_top", run_seed, configuration(config),
                          plusargs, limit, [r"^TEST PASSED"], random_start)
                job.base = name
                jobs.append(job)
    if not args.no_unit and UNIT_LIST.exists():
        for fields in read_rows(UNIT_LIST, (3, 4)):
            name, top, listfile = fields[:3]
            config = fields[3] if len(fields) == 4 else "full"
            if config not in CONFIGS:
                sys.exit(f"{UNIT_LIST.name}: configuration '{config}' of {name} is not one of "
                         f"{', '.join(CONFIGS)}")
            sources = ["-F", str(ROOT / "rtl" / "hf.f"), "-F", str(ROOT / "dv" / "models" / "models.f"),
                       "-F", str(ROOT / listfile)]
            jobs.append(Job(name, sources, top, 1, configuration(config), [], DEFAULT_LIMIT,
                            [r"^TEST PASSED", r"^PASS\s*$"], args.random_start))
    if args.only:
        jobs = [j for j in jobs if j.name in args.only or j.base in args.only]
        left_out = [name for name in left_out if name in args.only]
    for name in left_out:
        print(f"{prefix + name:40} left out: formal configuration, not run in {args.config}",
              flush=True)
        if not jobs:
            sys.exit("no test matches --only")

    # Longest runs first, by their last time or else their limit, so that no
    # long run starts at the end
    def expected(job):
        folder = BUILD / "verilator" / job.name if args.sim == "verilator" else BUILD / job.name
        try:
            return float((folder / "elapsed").read_text())
        except (OSError, ValueError):
            return float(job.limit)

    in_list_order = list(jobs)
    jobs.sort(key=lambda job: -expected(job))

    # A bench that Verilator cannot build is listed with a reason that starts
    # with "not built", and is neither built nor run
    skipped = []
    if args.sim == "verilator":
        skipped = [j for j in jobs if known.get(prefix + j.name, "").startswith("not built")]
        jobs = [j for j in jobs if j not in skipped]

    # Verilator: one model per top, configuration and source list, built
    # before the runs. The top-level models take the longest and every
    # top-level run waits for them, so they start at once, split into one
    # compile unit per core. The split is kept apart from --jobs, because a
    # model built with other options is not reused. The unit benches build
    # beside them on one thread each.
    if args.sim == "verilator":
        models = {}
        for job in jobs:
            key = (job.top, job.config, tuple(job.sources))
            if key not in models:
                models[key] = Model(job.top, job.sources, job.config)
            job.model = models[key]
        tops = [model for model in models.values() if model.top == "tb_top"]
        units = [model for model in models.values() if model.top != "tb_top"]
        top_builder = ThreadPoolExecutor(max_workers=max(1, len(tops)))
        unit_builder = ThreadPoolExecutor(max_workers=max(1, min(len(units), args.jobs // 2)))
        built = {id(model): top_builder.submit(in_slot, model.build, max(1, args.build_jobs))
                 for model in tops}
        built.update({id(model): unit_builder.submit(in_slot, model.build, 1) for model in units})

    # The runs of a model join the queue, longest first, once it is built
    rows = []
    all_measures = []
    failed = False
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        runs = {}
        if args.sim == "verilator":
            for done in as_completed(built.values()):
                model = next(m for m in models.values() if built[id(m)] is done)
                for job in jobs:
                    if job.model is model:
                        runs[id(job)] = pool.submit(in_slot, run_one, job, args.sim)
        else:
            for job in jobs:
                runs[id(job)] = pool.submit(in_slot, run_one, job, args.sim)
        results = [runs[id(job)].result() for job in jobs]
    for job in skipped:
        rows.append((prefix + job.name, "KNOWN not built", 0.0, None))
        print(f"{prefix + job.name:40} {'KNOWN not built':40} {0.0:8.1f} s", flush=True)
    outcome = dict(zip(map(id, jobs), results))
    for job in in_list_order:
        if id(job) not in outcome:
            continue
        verdict, elapsed, measures, log = outcome[id(job)]
        # A failure listed for every simulator also stands in Verilator
        name = prefix + job.name
        listed = name in known or job.name in known
        if verdict == "pass":
            if name in known:
                state = "PASS (listed, can be removed)"
            elif listed:
                state = "PASS (listed for every simulator)"
            else:
                state = "PASS"
        elif listed:
            state = "KNOWN " + verdict
        else:
            state = "FAIL " + verdict
            failed = True
        rows.append((name, state, elapsed, log))
        all_measures += [(name,) + m for m in measures]
        print(f"{name:40} {state:40} {elapsed:8.1f} s", flush=True)

    print()
    print(f"{'test':40} {'result':40} {'time':>10}")
    print("-" * 92)
    for name, state, elapsed, log in rows:
        print(f"{name:40} {state:40} {elapsed:8.1f} s")
    print("-" * 92)
    for name, measure, value, unit in all_measures:
        print(f"MEASURE {measure} {value} {unit} ({name})")
    passed = sum(1 for r in rows if r[1].startswith("PASS"))
    print(f"{passed} passed, {len(rows) - passed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
