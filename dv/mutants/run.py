#!/usr/bin/env python3
# =============================================================================
# run.py : Run each mutant against its test on a copy
# =============================================================================

import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
from common import HERE, ROOT, TABLE, UNITS, fail, locate, read_names, read_table
from equiv import equivalence_list, prove

BUILD = ROOT / "build" / "mutants"
TESTS = ROOT / "dv" / "tests" / "tests.list"
MAX_WAIVERS = 2
MARK = "MUTANT COPY RUNNING"
HEAD_BYTES = 200000
TAIL_BYTES = 20000
PASS_LINE = re.compile(r"^(PASS|TEST PASSED)\s*$", re.M)
FAIL_LINE = re.compile(r"^(FAIL|TEST FAILED)\b", re.M)
PROBLEM = re.compile(r"^.*(error|fatal|fail|timed out).*$", re.I | re.M)


def simulator():
    command = os.environ.get("HF_SIM", "").strip()
    if not command:
        fail("HF_SIM is not set; it names the simulator command (see tools/)")
    return shlex.split(command)


def test_setup(test):
    """Folders to copy, sources, top module and options of one test."""
    sources = ["-F", "rtl/hf.f", "-F", "dv/models/models.f"]
    if test.startswith("top:"):
        name = test[4:]
        rows = [line.split() for line in TESTS.read_text().splitlines()
                if line.split("#", 1)[0].strip()]
        match = [fields for fields in rows if fields[0] == name and len(fields) >= 3]
        if not match:
            fail(f"top-level test {name} is not in dv/tests/tests.list")
        _, config, seed = match[0][:3]
        options = ["--seed", seed, f"+TEST={name.split('.')[0]}", f"+SEED={seed}"]
        if config == "reduced":
            options += ["-D", "HF_CFG_REDUCED"]
        elif config == "formal":
            options += ["-D", "HF_CFG_FORMAL"]
        return (["rtl", "dv/models", "dv/tb", "include"],
                sources + ["-F", "dv/tb/tb.f", "dv/tb/hf_regs_dpi.c"], "tb_top", options)
    if not (ROOT / "dv" / "unit" / test / "tb.f").exists():
        fail(f"unit test {test} has no dv/unit/{test}/tb.f")
    return (["rtl", "dv/models", f"dv/unit/{test}", "include"],
            sources + ["-F", f"dv/unit/{test}/tb.f"], f"tb_{test}",
            ["--seed", "1", "-D", "HF_CFG_REDUCED"])


def list_paths(list_file, root, seen):
    """Every path named by a file list, followed through -F and -f."""
    tokens = [token for line in list_file.read_text().splitlines()
              for token in re.split(r"//|#", line, maxsplit=1)[0].split()]
    paths = []
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-F", "-f"):
            index += 1
            base = list_file.parent if token == "-F" else root
            child = (base / tokens[index]).resolve()
            if child not in seen:
                seen.add(child)
                paths += [child] + list_paths(child, root, seen)
        elif token.startswith("+incdir+"):
            paths.append((list_file.parent / token[8:]).resolve())
        elif not token.startswith(("+", "-", "//", "#")):
            paths.append((list_file.parent / token).resolve())
        index += 1
    return paths


def make_copy(folder, test, row=None):
    """Copy the tree a test needs into folder, and apply the row's fault."""
    copied, sources, top, options = test_setup(test)
    if folder.exists():
        shutil.rmtree(folder)
    for name in copied:
        if (ROOT / name).exists():
            shutil.copytree(ROOT / name, folder / name)

    # A file list that reaches outside the copy would build the unchanged design
    for index, token in enumerate(sources):
        if token == "-F":
            listed = folder / sources[index + 1]
            for path in [listed] + list_paths(listed, folder, set()):
                if not path.is_relative_to(folder.resolve()):
                    return None, f"file list names {path} outside the copy"

    note = ""
    if row:
        path = folder / row["file"]
        if not path.exists():
            return None, "line gone (file removed)"
        lines = path.read_text().splitlines(keepends=True)
        number, note = locate(lines, row)
        if number is None:
            return None, note
        old = lines[number - 1]
        indent = old[:len(old) - len(old.lstrip())]
        lines[number - 1] = indent + row["new"] + "\n"
        path.write_text("".join(lines))

        # The copy must differ from the design on that one line only
        changed = [i for i, (a, b) in enumerate(zip(lines, (ROOT / row["file"]).read_text()
                                                     .splitlines(keepends=True))) if a != b]
        if changed != [number - 1]:
            return None, "fault not applied as a single-line change"

    # A bound probe shows that the copy built and started to run
    probe = folder / "mutant_probe.sv"
    probe.write_text(f"module hf_mutant_probe;\n  initial $display(\"{MARK}\");\nendmodule\n\n"
                     f"bind {top} hf_mutant_probe u_mutant_probe ();\n")
    command = simulator() + sources + [probe.name, "--top", top] + options
    return command, note


def run(folder, command, limit):
    """Run one simulation, keeping the head and tail of its output."""
    seen = {"ran": False, "pass": False, "fail": False, "detail": "", "first": "", "bytes": 0,
            "tail": ""}
    log = (folder / "sim.log").open("w")
    log.write("# " + " ".join(shlex.quote(c) for c in command) + "\n")

    # Read in large blocks: a mutant can print millions of lines, and a slow
    # reader would hold the simulator back until the wall-clock limit.
    def scan(text):
        if not seen["ran"]:
            before, mark, text = text.partition(MARK)
            found = PROBLEM.search(before)
            seen["first"] = seen["first"] or (found.group(0).strip() if found else "")
            seen["ran"] = bool(mark)
        if seen["ran"]:
            seen["pass"] |= bool(PASS_LINE.search(text))
            seen["fail"] |= bool(FAIL_LINE.search(text))
            if not seen["detail"]:
                found = PROBLEM.search(text)
                seen["detail"] = found.group(0).strip() if found else ""

    def read(stream):
        carry = b""
        while block := stream.read1(1 << 20):
            block = carry + block
            cut = block.rfind(b"\n") + 1
            carry = block[cut:]
            text = block[:cut].decode(errors="replace")
            room = HEAD_BYTES - seen["bytes"]
            if room > 0:
                log.write(text[:room])
            seen["bytes"] += len(text)
            seen["tail"] = (seen["tail"] + text[max(0, room):])[-TAIL_BYTES:]
            scan(text)
        scan(carry.decode(errors="replace"))

    start = time.time()
    process = subprocess.Popen(command, cwd=folder, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               start_new_session=True)
    reader = threading.Thread(target=read, args=(process.stdout,))
    reader.start()
    try:
        code = process.wait(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        code = None
    reader.join()
    elapsed = time.time() - start
    if seen["bytes"] > HEAD_BYTES:
        left_out = seen["bytes"] - HEAD_BYTES - len(seen["tail"])
        log.write(f"\n# ... {max(0, left_out)} characters left out ...\n" + seen["tail"])
    log.close()

    if code is None:
        return "timeout", elapsed, f"no result after {limit:.0f} s"
    if not seen["ran"]:
        return ("no-build" if code != 0 else "error"), elapsed, seen["first"] or f"exit {code}, no run"
    if code == 0 and seen["pass"] and not seen["fail"]:
        return "survived", elapsed, ""
    return "killed", elapsed, seen["detail"] or f"exit {code}"


def known_mutants():
    """Survivors listed as known issues (mutant.<id>), which do not fail CI."""
    known = set()
    path = ROOT / "dv" / "known_issues.list"
    if path.exists():
        for line in path.read_text().splitlines():
            name = line.split("#", 1)[0].split()
            if name and name[0].startswith("mutant."):
                known.add(name[0][len("mutant."):])
    return known


def main():
    parser = argparse.ArgumentParser(description="Run mutants against their tests.")
    parser.add_argument("--table", type=Path, default=TABLE, help="mutant table")
    parser.add_argument("--unit", action="append", help="run only this unit (repeatable)")
    parser.add_argument("--id", action="append", help="run only this mutant (repeatable)")
    parser.add_argument("--trial", action="store_true", help="allow a table that is not committed")
    args = parser.parse_args()

    rows = read_table(args.table)
    if not rows:
        fail(f"{args.table} holds no mutants")
    ci_units = [fields[0] for fields in read_names(HERE / "ci_units.txt", 1)]
    waivers = dict(read_names(HERE / "waivers.txt", 2))
    known = known_mutants()
    equivalent = equivalence_list()
    for unit in ci_units:
        if unit not in UNITS:
            fail(f"ci_units.txt names unknown unit {unit}")
    if len(waivers) > MAX_WAIVERS:
        fail(f"waivers.txt holds {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    for ident in waivers:
        if ident not in {row["id"] for row in rows}:
            fail(f"waivers.txt names unknown mutant {ident}")

    # The table must be committed before any run
    status = subprocess.run(["git", "status", "--porcelain", "--", str(args.table.resolve())],
                            cwd=ROOT, capture_output=True, text=True)
    committed = status.returncode == 0 and not status.stdout.strip() and subprocess.run(
        ["git", "ls-files", "--error-unmatch", str(args.table.resolve())], cwd=ROOT,
        capture_output=True).returncode == 0
    if not committed and not args.trial:
        fail(f"{args.table} is not committed; commit the table before any run")

    if args.unit:
        rows = [row for row in rows if row["unit"] in args.unit]
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    if not rows:
        fail("no mutant matches the selection")

    # Baseline: every test must pass on an unchanged copy
    BUILD.mkdir(parents=True, exist_ok=True)
    baseline = {}
    for test in sorted({row["test"] for row in rows}):
        folder = BUILD / "baseline" / test.replace(":", "_")
        command, note = make_copy(folder, test)
        if command is None:
            result, elapsed, detail = "error", 0.0, note
        else:
            result, elapsed, detail = run(folder, command, 600)
        baseline[test] = (result, elapsed, detail)
        print(f"baseline {test:20} {'pass' if result == 'survived' else result:10} {elapsed:7.1f} s "
              f"{detail}", flush=True)

    # Mutants
    results = []
    for row in rows:
        base_result, base_time, _ = baseline[row["test"]]
        folder = BUILD / row["id"]
        if base_result != "survived":
            result, elapsed, detail = "error", 0.0, "test fails on the unchanged design"
        else:
            command, note = make_copy(folder, row["test"], row)
            if command is None:
                result = "line gone" if note.startswith("line gone") else "error"
                elapsed, detail = 0.0, note
            else:
                limit = max(300.0, 20 * base_time)
                result, elapsed, detail = run(folder, command, limit)
                detail = "; ".join(part for part in (note, detail) if part)
                # A survivor listed as equivalent must be proved so
                if result == "survived" and row["id"] in equivalent:
                    proved, proof = prove(row, equivalent[row["id"]])
                    result = "equivalent" if proved else result
                    detail = "; ".join(part for part in (detail, proof) if part)
        results.append((row, result, elapsed, detail))
        print(f"{row['id']:5} {row['unit']:10} {row['test']:12} {result:9} {elapsed:7.1f} s  "
              f"{detail[:90]}", flush=True)

    # Report
    failed = []
    lines = [f"Mutant run of {args.table.name}" + ("" if committed else " (trial, table not committed)"),
             f"CI units: {' '.join(ci_units) or 'none'}", "",
             f"{'id':5} {'unit':10} {'class':8} {'test':12} {'result':10} {'time':>8}  detail",
             "-" * 100]
    for row, result, elapsed, detail in results:
        mark = ""
        if row["id"] in waivers and result != "killed":
            mark = "waived: " + waivers[row["id"]]
        elif row["id"] in known and result == "survived":
            mark = "KNOWN (listed in known_issues.list)"
        elif row["id"] in known:
            mark = "listed in known_issues.list, can be removed"
        elif row["unit"] in ci_units and result not in ("killed", "equivalent"):
            mark = "CI FAILURE"
            failed.append(row["id"])
        lines.append(f"{row['id']:5} {row['unit']:10} {row['class']:8} {row['test']:12} {result:10} "
                     f"{elapsed:7.1f} s  {'  '.join(p for p in (detail, mark) if p)}")
    lines += ["", f"{'test':20} {'baseline':>10} {'mutants':>8} {'mean time':>10}", "-" * 52]
    for test, (result, elapsed, _) in sorted(baseline.items()):
        times = [r[2] for r in results if r[0]["test"] == test and r[2] > 0]
        mean = f"{sum(times) / len(times):8.1f} s" if times else "-"
        lines.append(f"{test:20} {elapsed:8.1f} s {len(times):8} {mean:>10}")
    lines.append("")
    for name in ("killed", "equivalent", "survived", "timeout", "no-build", "line gone", "error"):
        lines.append(f"{name:10} {sum(1 for r in results if r[1] == name)}")
    lines.append(f"CI failures: {' '.join(failed) or 'none'}")
    (BUILD / "report.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines[-8:]))
    print(f"report: {BUILD / 'report.txt'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
