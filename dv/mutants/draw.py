#!/usr/bin/env python3
# =============================================================================
# draw.py : Draw mutant lines and append them to the table
# =============================================================================

import argparse
import re
import subprocess
import sys
from collections import OrderedDict, deque
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
from common import (COLUMNS, HEADER, HERE, NOT_DRAWN, ROOT, TABLE, UNIT_MAP, apply,
                    fail, read_operators, read_table, split_comment)

TOTAL = 30
CONTROL = 15
RANDOM_SOURCE = HERE / "random.bin"

DECLARATION = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|longint|shortint|input|output|inout|parameter|"
    r"localparam|typedef|genvar|module|endmodule|package|endpackage|import|export|function|"
    r"endfunction|task|endtask|interface|endinterface)\b"
    r"|^(?!return\b|else\b|end\b|begin\b)[\w:]+(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*\s*(;|,|=[^=])")
ASSERTION = re.compile(r"\b(assert|assume|cover|property|endproperty|sequence|endsequence)\b"
                       r"|`HF_ASSERT")
RESET_TEST = re.compile(r"^(end\s+else\s+)?if\s*\(\s*!\s*rst_n\w*\s*\)")
CONDITION = re.compile(r"\b(if|case|casez|casex|while)\s*\(")
TARGET = re.compile(r"^(?:[A-Z]\w*(?:\s*,\s*[A-Z]\w*)*\s*:(?!:)\s*)?(?:assign\s+)?\.?"
                    r"([A-Za-z_][\w.]*)(?:\[[^\]]*\])*\s*(?:<=|=(?!=)|\(|:(?!:))")
CONTROL_WORD = re.compile(
    r"^(\w*valid|\w*ready|\w*req|request|gnt|grant|ack|en|enable|busy|done|full|empty|count|"
    r"cnt|ptr|push|pop|start|stall|held|hold|commit|abort|pend|pending|inflight|credit|wait|"
    r"idle|irq|last|init|issue|active|live|emit|state|fsm)$")


# Candidate lines
def candidates(path, operators):
    """Yield (line number, stripped text, applicable operators) for one file."""
    block_comment = False
    depth = 0
    skip_region = False
    in_typedef = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if block_comment:
            block_comment = "*/" not in text
            continue
        if text.startswith("/*"):
            block_comment = "*/" not in text
            continue
        if text.startswith("`ifndef SYNTHESIS"):
            skip_region = True
        if skip_region:
            skip_region = not text.startswith("`endif")
            continue
        code, _ = split_comment(text)

        # Assertion macros may span lines: skip until the brackets close
        if depth > 0 or ASSERTION.search(code):
            depth = max(0, depth + code.count("(") - code.count(")"))
            continue
        if in_typedef or code.startswith("typedef"):
            in_typedef = not re.search(r"}\s*\w+\s*;|^typedef[^{]*;", code)
            continue

        # Every test fails at once on a broken reset test, which proves nothing
        if not code or code.startswith("`") or "\t" in text or DECLARATION.search(code) \
                or RESET_TEST.match(code):
            continue
        applicable = [op for op in operators if apply(op, text) is not None]
        if applicable:
            yield number, text, applicable


def classify(code):
    if CONDITION.search(code):
        return "control"
    match = TARGET.match(code)
    if match:
        for part in re.split(r"[._]", match.group(1).lower()):
            if CONTROL_WORD.match(part):
                return "control"
    return "data"


def rtl_files():
    listed = []
    for line in (ROOT / "rtl" / "hf.f").read_text().splitlines():
        name = line.strip()
        if not name or name.startswith(("+", "-", "#", "//")):
            continue
        if name not in UNIT_MAP and name not in NOT_DRAWN:
            fail(f"rtl/hf.f lists {name}, which has no unit in the mutant unit map")
        if name in UNIT_MAP:
            listed.append(name)
    for name in UNIT_MAP:
        if name not in listed:
            print(f"note: {name} is not in rtl/hf.f and is not drawn from")
    return listed


def changed_lines(revision, file):
    """Line numbers of file that were added or changed since the revision."""
    result = subprocess.run(["git", "diff", "-U0", revision, "--", file], cwd=ROOT,
                            capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"cannot read the changes of {file} since {revision}: {result.stderr.strip()}")
    lines = set()
    for hunk in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        start = int(hunk.group(1))
        count = 1 if hunk.group(2) is None else int(hunk.group(2))
        lines.update(range(start, start + count))
    return lines


def shuffle(keys):
    if not RANDOM_SOURCE.exists():
        fail(f"random source {RANDOM_SOURCE.name} is missing")
    result = subprocess.run(["shuf", f"--random-source={RANDOM_SOURCE}"], input="\n".join(keys) + "\n",
                            capture_output=True, text=True)
    if result.returncode != 0:
        fail(f"shuf failed: {result.stderr.strip()}")
    shuffled = result.stdout.split()
    if sorted(shuffled) != sorted(keys):
        fail("shuf returned a different set of lines")
    return shuffled


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines into the mutant table.")
    parser.add_argument("--table", type=Path, default=TABLE, help="table to append to")
    parser.add_argument("--trial", action="store_true", help="allow uncommitted RTL changes")
    parser.add_argument("--unit", help="draw further rows from this unit's files only")
    parser.add_argument("--since", help="draw further rows from lines added or changed since this "
                        "git revision only")
    parser.add_argument("--add", type=int, default=0,
                        help="rows to add with --unit or --since, half control")
    args = parser.parse_args()
    further = args.unit is not None or args.since is not None
    if further != (args.add != 0):
        fail("--add goes with --unit or --since")
    if args.unit is not None and args.unit not in {unit for unit, _ in UNIT_MAP.values()}:
        fail(f"unknown unit {args.unit}")

    # Line numbers must refer to committed RTL
    status = subprocess.run(["git", "status", "--porcelain", "--", "rtl"], cwd=ROOT,
                            capture_output=True, text=True)
    if status.returncode != 0:
        fail("cannot read the state of rtl/ from git")
    if status.stdout.strip() and not args.trial:
        fail("rtl/ has uncommitted changes; draw from committed RTL")

    rows = read_table(args.table)
    control = sum(1 for row in rows if row["class"] == "control")
    need = {"control": max(0, CONTROL - control), "data": max(0, TOTAL - CONTROL - (len(rows) - control))}
    if further:
        need = {"control": (args.add + 1) // 2, "data": args.add // 2}
    if sum(need.values()) == 0:
        print(f"{args.table.name} already holds {len(rows)} rows ({control} control); nothing drawn")
        return 0

    # Candidates, in file list order
    operators = read_operators()
    taken = {(row["file"], row["old"]) for row in rows}
    pool = {}
    for name in rtl_files():
        if args.unit is not None and UNIT_MAP[name][0] != args.unit:
            continue
        file = f"rtl/{name}"
        changed = changed_lines(args.since, file) if args.since is not None else None
        for number, text, applicable in candidates(ROOT / file, operators):
            if changed is not None and number not in changed:
                continue
            if (file, text) not in taken:
                pool[f"{file}:{number}"] = (file, number, text, applicable)
    if not pool:
        fail("no candidate lines")

    # Shuffle once, then take the units in turn
    queues = OrderedDict()
    for key in shuffle(list(pool)):
        file = pool[key][0]
        queues.setdefault(UNIT_MAP[Path(file).name][0], deque()).append(pool[key])
    drawn = []
    while sum(need.values()) > 0 and any(queues.values()):
        for unit, queue in queues.items():
            while queue and sum(need.values()) > 0:
                file, number, text, applicable = queue.popleft()
                kind = classify(split_comment(text)[0])
                if need[kind] == 0:
                    continue
                operator = applicable[number % len(applicable)]
                drawn.append((unit, kind, file, number, text, apply(operator, text), operator[0]))
                need[kind] -= 1
                break
    if sum(need.values()) > 0:
        fail(f"candidates ran out with {need['control']} control and {need['data']} data rows missing")

    # Append only: existing rows keep their ids and text
    next_id = max([int(row["id"].lstrip("m")) for row in rows] + [0]) + 1
    new_file = not args.table.exists()
    args.table.parent.mkdir(parents=True, exist_ok=True)
    with args.table.open("a") as out:
        if new_file:
            out.write(HEADER + "\t".join(COLUMNS) + "\n")
        for offset, (unit, kind, file, number, text, new, name) in enumerate(drawn):
            ident = f"m{next_id + offset:02d}"
            test = UNIT_MAP[Path(file).name][1]
            out.write("\t".join([ident, unit, kind, file, str(number), text, new, test]) + "\n")
            print(f"{ident}  {unit:10} {kind:8} {file}:{number:<5} {name}")
    print(f"{len(drawn)} rows appended to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
