#!/usr/bin/env python3
# ==============================================================================
# check_pnr.py : pass or fail on the layout flow's reports
# ==============================================================================
"""Reads the flow's reports of one layout run and fails on a missing report or
section, an unrouted net, a router DRC violation, a negative setup, hold,
recovery or removal slack, or recovery and removal left untimed.

  check_pnr.py REPORT_DIR      one unit
  check_pnr.py --block WORK    the whole block, stage by stage
"""

import re
import sys
from collections import defaultdict
from pathlib import Path

CORNERS = ("WC", "BC")

# Flow steps of each make stage, by the prefix of their logs
STAGES = (
    ("synth", ("1_",)),
    ("floorplan", ("2_",)),
    ("place", ("3_",)),
    ("cts", ("4_",)),
    ("grt", ("5_1_",)),
    ("route", ("5_2_", "5_3_")),
    ("finish", ("6_",)),
)

PATH_LINE = re.compile(r"^path (\S+)\s+(setup|hold)\s+(\S+) (\S+) (\S+)$", re.M)


def fail(message):
    print(f"FAIL layout: {message}")
    return False


# ------------------------------------------------------------------------------
# Reports of a finished run
# ------------------------------------------------------------------------------

def read_slack(path):
    """Slack lines of a timing summary, as {corner: (setup, hold)}."""
    text = path.read_text()
    slacks = {}
    good = True
    for corner in CORNERS:
        match = re.search(rf"^slack {corner}\s+setup_ps (\S+) hold_ps (\S+)$", text, re.M)
        if not match:
            good = fail(f"no slack line for corner {corner} in {path.name}")
            continue
        try:
            setup, hold = float(match.group(1)), float(match.group(2))
        except ValueError:
            good = fail(f"unparsed slack line for corner {corner} in {path.name}")
            continue
        if abs(setup) > 1e20 or abs(hold) > 1e20:
            good = fail(f"no timed path at corner {corner} in {path.name}")
            continue
        slacks[corner] = (setup, hold)
    return slacks, good


def read_async(path):
    """Recovery and removal lines of a timing summary, as {corner: (recovery,
    removal)}. A corner without a timed recovery or removal path fails."""
    text = path.read_text()
    slacks = {}
    good = True
    for corner in CORNERS:
        match = re.search(rf"^async {corner}\s+pins (\d+) recovery_ps (\S+) removal_ps (\S+)$",
                          text, re.M)
        if not match:
            good = fail(f"no recovery and removal line for corner {corner} in {path.name}")
            continue
        if int(match.group(1)) == 0:
            good = fail(f"no register set or clear pin at corner {corner} in {path.name}")
            continue
        if "untimed" in (match.group(2), match.group(3)):
            good = fail(f"recovery or removal not timed at corner {corner} in {path.name}")
            continue
        try:
            recovery, removal = float(match.group(2)), float(match.group(3))
        except ValueError:
            good = fail(f"unparsed recovery and removal line for corner {corner} in {path.name}")
            continue
        slacks[corner] = (recovery, removal)
    return slacks, good


def check_slack(path, label):
    if not path.is_file():
        return fail(f"no {path.name}")
    slacks, good = read_slack(path)
    for corner, (setup, hold) in slacks.items():
        print(f"{label}corner {corner}: setup slack {setup:.1f} ps, hold slack {hold:.1f} ps")
        if setup < 0:
            good = fail(f"{label}setup slack {setup:.1f} ps at corner {corner}")
        if hold < 0:
            good = fail(f"{label}hold slack {hold:.1f} ps at corner {corner}")
    slacks, async_good = read_async(path)
    good = good and async_good
    for corner, (recovery, removal) in slacks.items():
        print(f"{label}corner {corner}: recovery slack {recovery:.1f} ps, "
              f"removal slack {removal:.1f} ps")
        if recovery < 0:
            good = fail(f"{label}recovery slack {recovery:.1f} ps at corner {corner}")
        if removal < 0:
            good = fail(f"{label}removal slack {removal:.1f} ps at corner {corner}")
    return good


def check_summary(reports, label=""):
    path = reports / "hf_signoff.rpt"
    good = check_slack(path, label)
    if not path.is_file():
        return False
    text = path.read_text()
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


def check_unit(folder):
    reports = Path(folder)
    if not reports.is_dir():
        fail(f"no report folder {reports}")
        return 1
    results = [check_final(reports), check_drc(reports), check_summary(reports)]
    if all(results):
        print("PASS layout")
        return 0
    return 1


# ------------------------------------------------------------------------------
# Whole block
# ------------------------------------------------------------------------------

def seconds(text):
    total = 0.0
    for part in text.split(":"):
        total = total * 60 + float(part)
    return total


def flow_stage(logs, prefixes):
    """Summed elapsed time and largest peak memory of a stage's flow steps,
    and the steps that started but wrote no final log."""
    elapsed, peak, steps, open_steps = 0.0, 0, 0, []
    for log in sorted(logs.glob("*.log")):
        if not log.name.startswith(prefixes):
            continue
        if log.name.endswith(".tmp.log"):
            if not log.with_name(log.name.replace(".tmp.log", ".log")).is_file():
                open_steps.append(log.name.replace(".tmp.log", ""))
            continue
        match = re.search(r"Elapsed time: (\S+)\[h:\]min:sec\..*Peak memory: (\d+)KB",
                          log.read_text(errors="replace"))
        if match:
            elapsed += seconds(match.group(1))
            peak = max(peak, int(match.group(2)))
            steps += 1
    return elapsed, peak, steps, open_steps


def make_call(work, stage):
    """Wall-clock time, largest resident size and exit of one make call."""
    for name, done in ((f"{stage}.time", True), (f"{stage}.time.part", False)):
        path = work / name
        if not path.is_file():
            continue
        text = path.read_text()
        wall = re.search(r"Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)", text)
        rss = re.search(r"Maximum resident set size \(kbytes\): (\d+)", text)
        if wall and rss:
            return seconds(wall.group(1)), int(rss.group(1)), done
        return None, None, False
    return None, None, False


def unit_of(pin):
    """The unit of a pin: its instance path up to the first unit instance."""
    if "/" not in pin:
        return "port"
    parts = pin.rsplit("/", 1)[0].split(".")
    for index, part in enumerate(parts[:-1]):
        if part.startswith("u_"):
            return ".".join(parts[:index + 1])
    return "hf_top"


def report_counts(path, label):
    """Violating endpoints and design rule counts of a flow report."""
    if not path.is_file():
        return
    text = path.read_text()
    counts = []
    for name in ("setup violation count", "hold violation count", "max slew violation count",
                 "max cap violation count"):
        match = re.search(rf"^{name} (\d+)$", text, re.M)
        if match:
            counts.append(f"{name.replace(' violation count', '')} {match.group(1)}")
    if counts:
        print(f"{label}violating endpoints or pins: {', '.join(counts)}")


def report_paths(path, label):
    """Failing endpoints of a timing summary, grouped by start and end unit."""
    groups = defaultdict(list)
    for corner, check, slack, start, end in PATH_LINE.findall(path.read_text()):
        groups[(corner, check, unit_of(start), unit_of(end))].append((float(slack), start, end))
    if not groups:
        return
    print(f"{label}failing endpoints by unit, at most 200 a path group (corner, check, count, "
          "worst slack, start unit -> end unit, worst path)")
    for key, paths in sorted(groups.items(), key=lambda item: min(item[1])[0]):
        corner, check, start_unit, end_unit = key
        slack, start, end = min(paths)
        between = "between units" if start_unit != end_unit else "within unit"
        print(f"  {corner} {check:5} {len(paths):4} {slack:8.1f}  {start_unit} -> {end_unit} "
              f"({between})  {start} -> {end}")


def check_block(folder):
    work = Path(folder)
    logs = work / "logs/asap7/hf_top/base"
    reports = work / "reports/asap7/hf_top/base"
    if not logs.is_dir():
        fail(f"no log folder {logs}")
        return 1

    good = True
    reached = []
    missing = []
    print(f"{'stage':10} {'steps':>5} {'flow s':>8} {'flow peak MB':>12} "
          f"{'make wall s':>11} {'make peak MB':>12}  state")
    for stage, prefixes in STAGES:
        elapsed, peak, steps, open_steps = flow_stage(logs, prefixes)
        wall, rss, done = make_call(work, stage)
        if steps == 0 and not open_steps and wall is None:
            print(f"{stage:10} not started")
            missing.append(stage)
            continue
        if done and not open_steps:
            state = "done"
            reached.append(stage)
        elif wall is not None:
            state = "failed or stopped"
            missing.append(stage)
        else:
            state = "running" + (f" ({', '.join(open_steps)})" if open_steps else "")
            missing.append(stage)
        wall_text = f"{wall:11.0f}" if wall is not None else f"{'-':>11}"
        rss_text = f"{rss / 1024:12.0f}" if rss is not None else f"{'-':>12}"
        print(f"{stage:10} {steps:5} {elapsed:8.0f} {peak / 1024:12.0f} {wall_text} {rss_text}  {state}")
    if missing:
        good = fail(f"stages not finished: {' '.join(missing)}")

    # Timing after the clock tree and after global routing
    for stage, name, flow_report, label in (
            ("cts", "hf_cts.rpt", "4_cts_final.rpt", "after clock tree: "),
            ("grt", "hf_grt.rpt", "5_global_route.rpt", "after global route: ")):
        if stage not in reached:
            continue
        path = reports / name
        good = check_slack(path, label) and good
        report_counts(reports / flow_report, label)
        if path.is_file():
            report_paths(path, label)

    # Routing and the end
    if "route" in reached:
        good = check_drc(reports) and good
    if "finish" in reached:
        good = check_final(reports) and good
        good = check_summary(reports, "final: ") and good
        report_counts(reports / "6_finish.rpt", "final: ")
        if (reports / "hf_signoff.rpt").is_file():
            report_paths(reports / "hf_signoff.rpt", "final: ")

    if good:
        print("PASS layout")
        return 0
    return 1


if __name__ == "__main__":
    if len(sys.argv) == 3 and sys.argv[1] == "--block":
        sys.exit(check_block(sys.argv[2]))
    if len(sys.argv) == 2:
        sys.exit(check_unit(sys.argv[1]))
    print(__doc__)
    sys.exit(2)
