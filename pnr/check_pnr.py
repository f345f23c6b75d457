#!/usr/bin/env python3
# ==============================================================================
# check_pnr.py : pass or fail on the layout flow's reports
# ==============================================================================
"""Reads the flow's reports of one layout run and fails on a missing report or
section, an unrouted net, a router DRC violation or a negative slack."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def fail(message):
    print(f"FAIL layout: {message}")
    return False


def check_summary(reports):
    path = reports / "hf_signoff.rpt"
    if not path.is_file():
        return fail(f"no {path.name}")
    text = path.read_text()
    good = True
    for corner in CORNERS:
        match = re.search(rf"^slack {corner}\s+setup_ps (\S+) hold_ps (\S+)$", text, re.M)
        if not match:
            good = fail(f"no slack line for corner {corner}")
            continue
        try:
            setup, hold = float(match.group(1)), float(match.group(2))
        except ValueError:
            good = fail(f"unparsed slack line for corner {corner}")
            continue
        if abs(setup) > 1e20 or abs(hold) > 1e20:
            good = fail(f"no timed path at corner {corner}")
        if setup < 0:
            good = fail(f"setup slack {setup:.1f} ps at corner {corner}")
        if hold < 0:
            good = fail(f"hold slack {hold:.1f} ps at corner {corner}")
        print(f"corner {corner}: setup slack {setup:.1f} ps, hold slack {hold:.1f} ps")
    nets = re.search(r"^signal_nets (\d+)$", text, re.M)
    unrouted = re.search(r"^unrouted_nets (\d+)$", text, re.M)
    if not nets or not unrouted:
        return fail("no routing summary")
    if int(nets.group(1)) == 0:
        good = fail("no signal net found")
    if int(unrouted.group(1)) != 0:
        good = fail(f"{unrouted.group(1)} unrouted nets")
    print(f"signal nets {nets.group(1)}, unrouted {unrouted.group(1)}")
    return good


def check_drc(reports):
    path = reports / "5_route_drc.rpt"
    if not path.is_file():
        return fail(f"no {path.name}")
    violations = sum(1 for line in path.read_text().splitlines()
                     if line.startswith("violation type"))
    print(f"router DRC violations {violations}")
    if violations:
        return fail(f"{violations} router DRC violations")
    return True


def check_final(reports):
    path = reports / "6_finish.rpt"
    if not path.is_file():
        return fail(f"no {path.name}")
    text = path.read_text()
    good = True
    for section in ("finish report_worst_slack", "finish report_checks -path_delay max",
                    "finish report_checks -path_delay min"):
        if section not in text:
            good = fail(f"no section '{section}' in {path.name}")
    return good


def main(folder):
    reports = Path(folder)
    if not reports.is_dir():
        return 1 if not fail(f"no report folder {reports}") else 0
    results = [check_final(reports), check_drc(reports), check_summary(reports)]
    if all(results):
        print("PASS layout")
        return 0
    return 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
