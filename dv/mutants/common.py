# =============================================================================
# common.py : Mutant table, operators and unit map
# =============================================================================

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
HERE = ROOT / "dv" / "mutants"
TABLE = HERE / "mutants.tsv"
OPERATORS = HERE / "operators.txt"
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test"]
HEADER = ("# Deliberate one-line RTL faults for mutation testing. Each is applied only to\n"
          "# a copy of rtl/ under build/mutants/, never to the design itself.\n")

# RTL file            unit        unit test
UNIT_MAP = {
    "hf_cmd_axi.sv":      ("cmd",       "cmd_axi"),
    "hf_cmd_fifo.sv":     ("cmd",       "cmd_axi"),
    "hf_csr.sv":          ("cmd",       "csr"),
    "hf_cpl_fifo.sv":     ("cmd",       "csr"),
    "hf_ecc_fifo.sv":     ("cmd",       "cmd_axi"),
    "hf_fifo_head.sv":    ("cmd",       "cmd_axi"),
    "hf_errlog.sv":       ("cmd",       "csr"),
    "hf_planner.sv":      ("planner",   "planner"),
    "hf_planner_read.sv": ("planner",   "planner"),
    "hf_planner_eval.sv": ("planner",   "planner"),
    "hf_planner_decode.sv": ("planner", "planner"),
    "hf_planner_walk.sv": ("planner",   "planner"),
    "hf_planner_emit.sv": ("planner",   "planner"),
    "hf_planner_split.sv": ("planner",  "planner"),
    "hf_planner_meta.sv": ("planner",   "planner"),
    "hf_planner_back.sv": ("planner",   "planner"),
    "hf_planner_back_command.sv": ("planner", "planner"),
    "hf_planner_back_range.sv": ("planner", "planner"),
    "hf_planner_back_split.sv": ("planner", "planner"),
    "hf_planner_back_collapse.sv": ("planner", "planner"),
    "hf_planner_plan.sv": ("planner",   "planner"),
    "hf_planner_end.sv":  ("planner",   "planner"),
    "hf_planner_front.sv": ("planner",  "planner"),
    "hf_planner_port.sv": ("planner",   "planner"),
    "hf_push.sv":         ("planner",   "planner"),
    "hf_push_fifo.sv":    ("planner",   "planner"),
    "hf_push_frontier.sv": ("planner",  "planner"),
    "hf_push_level.sv":   ("planner",   "planner"),
    "hf_chunk_alloc.sv":  ("alloc",     "alloc"),
    "hf_chunk_meta.sv":   ("alloc",     "alloc"),
    "hf_reclaim_wait.sv": ("alloc",     "alloc"),
    "hf_write_queue.sv":  ("sequencer", "array"),
    "hf_sequencer.sv":    ("sequencer", "array"),
    "hf_root_hdr.sv":     ("sequencer", "array"),
    "hf_bank_sched.sv":   ("array",     "array"),
    "hf_array.sv":        ("array",     "array"),
    "hf_lookup_fe.sv":    ("lookup_fe", "lookup"),
    "hf_level_stage.sv":  ("level",     "lookup"),
    "hf_resolver.sv":     ("resolver",  "lookup"),
    "hf_ecmp.sv":         ("ecmp",      "lookup"),
    "hf_secded_enc.sv":   ("ecc",       "secded"),
    "hf_secded_dec.sv":   ("ecc",       "secded"),
    "hf_scrubber.sv":     ("ecc",       "scrubber"),
    "hf_scrubber_pkg.sv": ("ecc",       "scrubber"),
    "hf_scrubber_watch.sv": ("ecc",       "scrubber"),
    "hf_scrubber_match.sv": ("ecc",       "scrubber"),
    "hf_scrubber_report.sv": ("ecc",       "scrubber"),
    "hf_scrubber_filter.sv": ("ecc",       "scrubber"),
    "hf_scrubber_repair.sv": ("ecc",       "scrubber"),
    "hf_scrubber_walk.sv": ("ecc",       "scrubber"),
    "hf_ram_sp.sv":       ("memory",    "ram"),
    "hf_ram_1r1w.sv":     ("memory",    "ram"),
    "hf_ram_tiles.sv":    ("memory",    "ram"),
    "hf_banked_ram.sv":   ("memory",    "ram"),
    "hf_event_counter.sv": ("telemetry", "telemetry"),
    "hf_telemetry.sv":    ("telemetry", "telemetry"),
}

# Files that belong to no unit
NOT_DRAWN = {"hf_pkg.sv", "hf_rst_sync.sv", "hf_top.sv"}

UNITS = sorted({unit for unit, _ in UNIT_MAP.values()})


def fail(message):
    sys.exit(f"error: {message}")


def read_operators():
    operators = []
    for number, line in enumerate(OPERATORS.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        rewrite = fields[1].strip() if len(fields) == 2 else ""
        parts = rewrite[2:-1].split(rewrite[1:2] or "/") if len(rewrite) > 3 else []
        if not rewrite.startswith("s") or rewrite[-1] != rewrite[1] or len(parts) != 2:
            fail(f"operators.txt:{number}: cannot parse '{line}'")
        try:
            pattern = re.compile(parts[0])
        except re.error as error:
            fail(f"operators.txt:{number}: {error}")
        operators.append((fields[0], pattern, parts[1]))
    if not operators:
        fail("operators.txt holds no operator")
    return operators


def split_comment(text):
    code, mark, comment = text.partition("//")
    return code.rstrip(), (mark + comment if mark else "")


def apply(operator, text):
    """Rewrite the code part of one stripped line, or return None."""
    _, pattern, replacement = operator
    code, comment = split_comment(text)
    new, count = pattern.subn(replacement, code, count=1)
    if count == 0 or new == code:
        return None
    return new + (" " + comment if comment else "")


def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields == COLUMNS:
            continue
        if len(fields) != len(COLUMNS) or not fields[4].isdigit():
            fail(f"{path.name}:{number}: cannot parse row")
        row = dict(zip(COLUMNS, fields))
        row["line"] = int(row["line"])
        if row["unit"] not in UNITS:
            fail(f"{path.name}:{number}: unknown unit '{row['unit']}'")
        if row["class"] not in ("control", "data"):
            fail(f"{path.name}:{number}: class '{row['class']}' is not control or data")
        rows.append(row)
    ids = [row["id"] for row in rows]
    if len(set(ids)) != len(ids):
        fail(f"{path.name}: duplicate ids")
    return rows


def read_names(path, columns):
    """Rows of a small list file, '#' comments dropped."""
    rows = []
    if not path.exists():
        return rows
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if text:
            fields = text.split(None, columns - 1)
            if len(fields) != columns:
                fail(f"{path.name}:{number}: cannot parse '{line}'")
            rows.append(fields)
    return rows


def locate(lines, row):
    """Line number of a row's text in the current file, and a note.

    A line that moved is found by its text. Where the text stands on several
    lines, the one nearest the recorded number is taken, because edits above
    a statement shift it by a few lines without changing it.
    """
    number = row["line"]
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number, ""
    found = [i + 1 for i, line in enumerate(lines) if line.strip() == row["old"]]
    if not found:
        return None, "line gone"
    nearest = min(found, key=lambda candidate: (abs(candidate - number), candidate))
    return nearest, f"line moved from {number} to {nearest}"

