#!/usr/bin/env python3
# =============================================================================
# equiv.py : prove surviving mutants equivalent
# =============================================================================

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
from common import HERE, ROOT, TABLE, fail, locate, read_table
from miter import prove_sequential

BUILD = ROOT / "build" / "mutants" / "equiv"
MODELS = ROOT / "dv" / "models"
PROVED = "Successfully proved designs equivalent"


def macro_ports():
    """Port lists of the macro models, as black boxes for the proof."""
    text = []
    for path in sorted(MODELS.glob("fakeram7_*.sv")) + sorted(MODELS.glob("fakeregfile_*.sv")):
        match = re.search(r"module\s+(\w+)\s*\((.*?)\);", path.read_text(), re.S)
        if not match:
            fail(f"{path.name}: no port list found")
        text.append(f"(* blackbox *)\nmodule {match.group(1)} ({match.group(2)});\nendmodule\n")
    return "\n".join(text)


def rtl_list():
    """RTL file names of rtl/hf.f, package first as listed."""
    names = []
    for line in (ROOT / "rtl" / "hf.f").read_text().splitlines():
        name = line.strip()
        if name and not name.startswith(("+", "-", "#", "//")):
            names.append(name)
    return names


def mutated_copy(row, folder):
    source = ROOT / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    number, _ = locate(lines, row)
    if number is None:
        return None
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"].strip() + "\n"
    target = folder / "gate" / source.name
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text("".join(lines))
    return target


def prove(row, proof):
    """Returns (proved, note) for one mutant row."""
    parameters, scope = proof
    if scope is not None:
        return prove_sequential(row, parameters, scope)
    folder = BUILD / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    gate = mutated_copy(row, folder)
    if gate is None:
        return False, "line gone"
    (folder / "macros_bb.sv").write_text(macro_ports())
    top = Path(row["file"]).stem
    rtl = ROOT / "rtl"
    options = " ".join(f"-G {value}" for value in parameters)
    # Out-of-range constant indexes are errors to the reader by default, but
    # legal SystemVerilog, and some mutants make them
    # Every other RTL file is read as well, for the submodules
    common = f"read_slang -DSYNTHESIS -Wno-error=index-oob -I {rtl} {folder / 'macros_bb.sv'}"
    others = " ".join(str(rtl / name) for name in rtl_list() if name != Path(row["file"]).name)
    config = []
    for side, source in (("gold", ROOT / row["file"]), ("gate", gate)):
        config += [f"[{side}]",
                   f"{common} {others} {source} --top {top} {options}",
                   f"prep -top {top}",
                   "async2sync", ""]
    config += ["[strategy sat]", "use sat", "depth 5", ""]
    job = folder / f"{row['id']}.eqy"
    job.write_text("\n".join(config))
    result = subprocess.run(["eqy", "-f", job.name], cwd=folder, capture_output=True, text=True)
    log = result.stdout + result.stderr
    (folder / "eqy.log").write_text(log)
    if result.returncode == 0 and PROVED in log:
        return True, "proved equivalent"
    return False, f"not proved (see {folder / 'eqy.log'})"


def equivalence_list():
    """Mutant ids to be proved, each with its module parameters and the module
    of a sequential proof, or None for a proof by eqy."""
    proofs = {}
    for number, line in enumerate((HERE / "equivalent.txt").read_text().splitlines(), 1):
        fields = line.split("#", 1)[0].split()
        if not fields:
            continue
        if len(fields) not in (2, 3):
            fail(f"equivalent.txt:{number}: cannot parse '{line}'")
        parameters = [] if fields[1] == "-" else fields[1].split(",")
        proofs[fields[0]] = (parameters, fields[2] if len(fields) == 3 else None)
    return proofs


def main():
    parser = argparse.ArgumentParser(description="Prove listed mutants equivalent.")
    parser.add_argument("--table", type=Path, default=TABLE, help="mutant table")
    args = parser.parse_args()
    rows = {row["id"]: row for row in read_table(args.table)}
    status = 0
    for ident, proof in equivalence_list().items():
        if ident not in rows:
            fail(f"equivalent.txt names unknown mutant {ident}")
        proved, note = prove(rows[ident], proof)
        print(f"{ident:5} {rows[ident]['file']:28} {note}", flush=True)
        status |= 0 if proved else 1
    return status


if __name__ == "__main__":
    sys.exit(main())
