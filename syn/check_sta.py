#!/usr/bin/env python3
# ==============================================================================
# check_sta.py : pass or fail on the netlist timing summary
# ==============================================================================
"""Fails on a missing or unparsed summary, or on a negative setup slack."""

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
    if slack < 0:
        print(f"FAIL timing: worst setup slack {slack:.1f} ps")
        return 1
    print(f"PASS timing: worst setup slack {slack:.1f} ps")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
