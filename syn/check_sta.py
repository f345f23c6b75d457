#!/usr/bin/env python3
# ==============================================================================
# check_sta.py : pass or fail on the netlist timing summary
# ==============================================================================
"""Fails on a missing or unparsed summary, on a negative setup, hold, recovery
or removal slack, or on recovery and removal left untimed."""

import re
import sys

NOT_TIMED = 1e29


def group_table(text):
    """Prints the worst setup slack of each path group, None when unparsed."""
    lines = re.findall(r"^group_setup_ps\s+(.*)$", text, re.M)
    if not lines:
        print("FAIL timing: no path group slacks in the report")
        return None
    rows = []
    for line in lines:
        fields = line.split()
        if len(fields) == 2 and fields[1] == "untimed":
            rows.append((fields[0], "not timed", ""))
            continue
        try:
            name, worst, failing = fields[0], float(fields[1]), int(fields[2])
        except (IndexError, ValueError):
            print(f"FAIL timing: unparsed group line '{line}'")
            return None
        rows.append((name, f"{worst:.1f}", str(failing)))
    print(f"{'path group':<16} {'worst setup (ps)':>16} {'failing':>8}")
    for name, worst, failing in rows:
        print(f"{name:<16} {worst:>16} {failing:>8}")
    return rows


def main(path):
    try:
        text = open(path, encoding="utf-8").read()
    except OSError as error:
        print(f"FAIL timing: no report ({error})")
        return 1
    match = re.search(r"^worst_setup_ps\s+(\S+)$", text, re.M)
    if not match:
        print(f"FAIL timing: no worst setup slack in {path}")
        return 1
    try:
        slack = float(match.group(1))
    except ValueError:
        print(f"FAIL timing: unparsed slack '{match.group(1)}'")
        return 1
    if slack >= NOT_TIMED:
        print("FAIL timing: no path was timed")
        return 1
    groups = group_table(text)
    if groups is None:
        return 1
    checks = release_checks(text)
    if checks is None:
        return 1
    hold, recovery, removal = checks
    good = True
    for name, value in (("setup", slack), ("hold", hold), ("recovery", recovery),
                        ("removal", removal)):
        if value < 0:
            print(f"FAIL timing: worst {name} slack {value:.1f} ps")
            good = False
    if not good:
        return 1
    print(f"PASS timing: worst setup slack {slack:.1f} ps, hold {hold:.1f} ps, "
          f"recovery {recovery:.1f} ps, removal {removal:.1f} ps")
    return 0


def release_checks(text):
    """Worst hold, recovery and removal slack, None when missing or unparsed."""
    match = re.search(r"^worst_hold_ps\s+(\S+)$", text, re.M)
    if not match:
        print("FAIL timing: no worst hold slack in the report")
        return None
    try:
        hold = float(match.group(1))
    except ValueError:
        print(f"FAIL timing: unparsed hold slack '{match.group(1)}'")
        return None
    trees = re.search(r"^reset_trees\s+(.*)$", text, re.M)
    wide = re.search(r"^reset_wide_nets\s+(\d+)$", text, re.M)
    if not trees or not wide:
        print("FAIL timing: no reset tree summary in the report")
        return None
    print(f"reset trees: {trees.group(1)}")
    if int(wide.group(1)) != 0:
        print(f"FAIL timing: {wide.group(1)} reset nets over the fan-out limit after the trees")
        return None
    values = []
    for check in ("recovery", "removal"):
        match = re.search(rf"^worst_{check}_ps\s+(.*)$", text, re.M)
        if not match:
            print(f"FAIL timing: no worst {check} slack in the report")
            return None
        fields = match.group(1).split()
        if fields == ["untimed"]:
            print(f"FAIL timing: {check} not timed at any register set or clear pin")
            return None
        try:
            worst, failing = float(fields[0]), int(fields[1])
        except (IndexError, ValueError):
            print(f"FAIL timing: unparsed {check} line '{match.group(1)}'")
            return None
        print(f"worst {check} slack {worst:.1f} ps, {failing} failing pins")
        values.append(worst)
    return hold, values[0], values[1]


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
