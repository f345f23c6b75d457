#!/usr/bin/env python3
# =============================================================================
# miter.py : mutant equivalence by a miter and k-induction
# =============================================================================

import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.dont_write_bytecode = True
sys.path.insert(0, str(Path(__file__).resolve().parent))
from common import HERE, ROOT, locate

BUILD = ROOT / "build" / "mutants" / "equiv"
MASKS = HERE / "miter"
DEPTH = 2
LIMIT = 3600
FF_TYPES = {"$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe", "$sdffce",
            "$dffsr", "$dffsre", "$ff"}
MASK = "equiv_read"

# =============================================================================
# Copies of the unit
# =============================================================================


def rtl_list():
    names = []
    for line in (ROOT / "rtl" / "hf.f").read_text().splitlines():
        name = line.strip()
        if name and not name.startswith(("+", "-", "#", "//")):
            names.append(name)
    return names


def register_name(row):
    match = re.match(r"\s*([A-Za-z_]\w*)\s*(\[[^\]]*\]\s*)*<=", row["new"])
    if not match:
        return None
    return match.group(1)


def side_copy(row, folder, mutate):
    """The unit file with the read mask added, and the fault on the gate side."""
    source = ROOT / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    number, _ = locate(lines, row)
    if number is None:
        return None
    if mutate:
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + row["new"].strip() + "\n"

    # The mask marks the bits of the register that can be read; it is a wire
    # in both copies and drives nothing
    last = max(i for i, line in enumerate(lines) if line.strip().startswith("endmodule"))
    register = register_name(row)
    mask = (MASKS / f"{row['id']}.sv").read_text()
    lines[last:last] = [f"  (* keep *) logic [$bits({register})-1:0] {MASK};\n", mask, "\n"]
    target = folder / source.name
    target.parent.mkdir(parents=True, exist_ok=True)
    target.write_text("".join(lines))
    return target


def prepare_script(row, folder, scope, parameters):
    # An unknown value, such as a read past the end of an array, would be a
    # free value in each copy, so both copies take it as zero
    rtl = ROOT / "rtl"
    options = " ".join(f"-G {value}" for value in parameters)
    others = " ".join(str(rtl / name) for name in rtl_list() if name != Path(row["file"]).name)
    script = []
    for side in ("gold", "gate"):
        script += [
            f"read_slang -DSYNTHESIS -Wno-error=index-oob -I {rtl} {others} "
            f"{folder / side / Path(row['file']).name} --top {scope} {options}",
            f"hierarchy -top {scope}", "proc", "flatten", "memory -nomap",
            "techmap -map +/techmap.v t:$shiftx", "setundef -zero", "opt_clean",
            f"rename {scope} {side}", f"design -stash {side}"
        ]
    script += [
        "design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
        "miter -equiv -flatten -make_assert gold gate miter", "hierarchy -top miter",
        "memory_map", "opt_clean", "write_rtlil miter.il"
    ]
    return "\n".join(script) + "\n"


# =============================================================================
# Register pairs
# =============================================================================


def sig_parts(text):
    """Splits an RTLIL signal into (wire, slice) parts; constants are None."""
    text = text.strip()
    if text.startswith("{"):
        text = text[1:text.rindex("}")]
    tokens = text.split()
    parts = []
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if re.match(r"^\d+'[01xzm-]*$", token):
            parts.append(None)
            index += 1
            continue
        select = ""
        if index + 1 < len(tokens) and tokens[index + 1].startswith("["):
            select = " " + tokens[index + 1]
            index += 1
        parts.append((token, select))
        index += 1
    return parts


def partner(name):
    """The gate-side name of a gold-side wire, with yosys' own numbering dropped."""
    if name.startswith("\\gold."):
        return "\\gate." + name[len("\\gold."):]
    match = re.match(r"^(\$memory\\)gold\.(.*?)(\$\d+)?$", name)
    if match:
        return match.group(1) + "gate." + match.group(2)
    return None


def strip_number(name):
    return re.sub(r"\$\d+$", "", name)


def register_pairs(text):
    """Gold and gate register outputs of the miter, matched by name."""
    wires = {}
    for match in re.finditer(r"^\s*wire (?:width (\d+) )?(?:.*? )?(\S+)\s*$", text, re.M):
        wires[match.group(2)] = int(match.group(1) or 1)
    outputs = {"gold": [], "gate": []}
    for match in re.finditer(r"^\s*cell (\$\w+) (\S+)\n(.*?)^\s*end\s*$", text, re.M | re.S):
        if match.group(1) not in FF_TYPES:
            continue
        q = re.search(r"^\s*connect \\Q (.+)$", match.group(3), re.M)
        for part in sig_parts(q.group(1)):
            if part is None:
                continue
            name, select = part
            side = "gold" if ("\\gold." in name) else "gate" if ("\\gate." in name) else None
            if side is None:
                return None, f"register {name} belongs to neither copy"
            outputs[side].append((name, select))
    gate_by_name = {}
    for name, select in outputs["gate"]:
        gate_by_name.setdefault((strip_number(name), select), name)
    pairs = []
    for name, select in outputs["gold"]:
        other = partner(name)
        found = gate_by_name.get((strip_number(other), select)) if other else None
        if found is None:
            return None, f"register {name}{select} has no partner in the mutant"
        pairs.append(((name, select), (found, select)))
    if len(pairs) != len(outputs["gate"]):
        return None, f"{len(pairs)} gold registers against {len(outputs['gate'])} in the mutant"
    return pairs, wires


def augment(text, pairs, register, wires):
    """Adds the register agreement as assertions, and as assumptions at the first step."""
    masks = [n for n in wires if re.fullmatch(r"\\gold\.(?:\S+\.)?" + MASK, n)]
    if len(masks) != 1:
        return None, f"{len(masks)} read masks found, one expected"
    path = masks[0][len("\\gold."):-len(MASK)]
    target = "\\gold." + path + register
    mask = masks[0]
    if wires.get(target) != wires[mask]:
        return None, f"read mask and register {register} differ in width or are missing"
    if "\\in_rst_ni" not in wires:
        return None, "the unit has no reset input rst_ni"

    cells = []
    serial = [0]

    def wire(bits):
        serial[0] += 1
        name = f"$equiv$w{serial[0]}"
        cells.append(f"  wire width {bits} {name}")
        return name

    def cell(kind, connections, parameters=(), name=None):
        serial[0] += 1
        cells.append(f"  cell {kind} {name or f'$equiv$c{serial[0]}'}")
        cells.extend(f"    parameter \\{key} {value}" for key, value in parameters)
        cells.extend(f"    connect \\{port} {signal}" for port, signal in connections)
        cells.append("  end")

    def width(signal):
        name, _, select = signal.partition(" ")
        if not select:
            return wires[name]
        bounds = select.strip("[]").split(":")
        return abs(int(bounds[0]) - int(bounds[-1])) + 1

    def binary(kind, a, b, bits, out_bits):
        y = wire(out_bits)
        cell(kind, [("A", a), ("B", b), ("Y", y)],
             [("A_SIGNED", 0), ("B_SIGNED", 0), ("A_WIDTH", bits), ("B_WIDTH", bits),
              ("Y_WIDTH", out_bits)])
        return y

    def unary(kind, a, bits):
        y = wire(1)
        cell(kind, [("A", a), ("Y", y)], [("A_SIGNED", 0), ("A_WIDTH", bits), ("Y_WIDTH", 1)])
        return y

    # One check per register, named after it; the mutated register agrees
    # wherever the mask marks it readable
    first = wire(1)
    cell("$initstate", [("Y", first)])
    checks = {}
    bits = 0
    for (gold, select), (gate, _) in pairs:
        size = width(gold + select)
        bits += size
        if gold == target:
            differ = binary("$xor", gold + select, gate + select, size, size)
            seen = binary("$and", differ, mask + select, size, size)
            same = unary("$logic_not", seen, size)
        else:
            same = binary("$eq", gold + select, gate + select, size, 1)
        checks.setdefault(gold, []).append(same)
    for number, (gold, parts) in enumerate(sorted(checks.items())):
        same = parts[0]
        for part in parts[1:]:
            same = binary("$logic_and", same, part, 1, 1)
        label = re.sub(r"[^A-Za-z0-9_]", "_", gold.lstrip("\\$"))
        cell("$assert", [("A", same), ("EN", "1'1")], name=f"\\agree_{number}_{label}")
        cell("$assume", [("A", same), ("EN", first)])

    # Both copies start in reset
    in_reset = unary("$logic_not", "\\in_rst_ni", 1)
    cell("$assume", [("A", in_reset), ("EN", first)])

    end = text.rindex("\nend")
    return text[:end] + "\n" + "\n".join(cells) + text[end:], (len(checks), bits)


# =============================================================================
# Proof
# =============================================================================


def prove_sequential(row, parameters, scope):
    """Returns (proved, note) for one mutant, proved by a miter at module scope."""
    folder = BUILD / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    register = register_name(row)
    if register is None:
        return False, "no register assigned on the mutated line"
    if not (MASKS / f"{row['id']}.sv").exists():
        return False, f"no read mask {MASKS.name}/{row['id']}.sv"
    for side in ("gold", "gate"):
        if side_copy(row, folder / side, side == "gate") is None:
            return False, "line gone"

    (folder / "miter.ys").write_text(prepare_script(row, folder, scope, parameters))
    result = subprocess.run(["yosys", "-q", "-l", "miter.log", "miter.ys"], cwd=folder,
                            capture_output=True, text=True, timeout=LIMIT)
    if result.returncode != 0 or not (folder / "miter.il").exists():
        return False, f"miter not built (see {folder / 'miter.log'})"
    text = (folder / "miter.il").read_text()
    pairs, wires = register_pairs(text)
    if pairs is None:
        return False, wires
    augmented, counts = augment(text, pairs, register, wires)
    if augmented is None:
        return False, counts
    (folder / "strong.il").write_text(augmented)

    job = "\n".join([
        "[options]", "mode prove", f"depth {DEPTH}", "",
        "[engines]", "smtbmc bitwuzla", "",
        "[script]", "read_rtlil strong.il", "prep -top miter", "",
        "[files]", "strong.il", ""
    ])
    (folder / "miter.sby").write_text(job)
    try:
        result = subprocess.run(["sby", "-f", "miter.sby"], cwd=folder, capture_output=True,
                                text=True, timeout=LIMIT)
    except subprocess.TimeoutExpired:
        return False, f"proof time-out after {LIMIT} s"
    log = result.stdout + result.stderr
    (folder / "sby.log").write_text(log)
    registers, bits = counts
    if result.returncode == 0 and re.search(r"DONE \(PASS, rc=0\)", log):
        return True, (f"proved equivalent by k-induction at depth {DEPTH} on {scope} "
                      f"({registers} registers, {bits} bits)")
    return False, f"not proved (see {folder / 'sby.log'})"
