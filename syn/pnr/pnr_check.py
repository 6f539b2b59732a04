#!/usr/bin/env python3
# ============================================================================
# pnr_check.py : pass or fail of one unit layout report
# ============================================================================

import argparse
import glob
import os
import re
import sys

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------

parser = argparse.ArgumentParser()
parser.add_argument("report", help="pnr.rpt of report.tcl")
parser.add_argument("seconds", help="flow run time in seconds")
parser.add_argument("--logs", help="flow log folder, for the peak memory")
parser.add_argument("--record", help="verdict table to update")
parser.add_argument("--block", help="block name of the verdict row")
parser.add_argument("--commit", help="file holding the commit of the block netlist")
parser.add_argument("--key", help="file holding the layout key (pnr_status.py key)")
args = parser.parse_args()
if args.record and not (args.block and args.commit and args.logs and args.key):
    sys.exit("pnr_check.py: --record needs --block, --commit, --key and --logs")
report_path, seconds_path = args.report, args.seconds

with open(report_path) as handle:
    lines = handle.read().splitlines()

values = {}
slack = {}
for line in lines:
    match = re.match(r"\s+(\w\w)\s+(setup|hold)\s+wns\s+(\S+) ps\s+tns\s+(\S+) ps$", line)
    if match:
        slack[(match.group(1), match.group(2))] = (float(match.group(3)), float(match.group(4)))
        continue
    match = re.match(r"\s+([a-z][a-z ]+?)\s{2,}(\S+)( um2| um| %)?$", line)
    if match:
        values[match.group(1)] = match.group(2)

failures = []


def number(name):
    text = values.get(name)
    if text is None:
        failures.append(f"{name}: missing from the report")
        return None
    try:
        return float(text)
    except ValueError:
        failures.append(f"{name}: {text}")
        return None


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

if not lines or not lines[0].startswith("UNIT ") or lines[-1] != "END":
    failures.append("report is incomplete")
for section in ("SIZE", "ROUTING", "TIMING"):
    if section not in lines:
        failures.append(f"section {section} is missing")

cells = number("standard cells")
utilization = number("utilization")
signal_nets = number("signal nets")
routed = number("routed nets")
unrouted = number("unrouted nets")
drc_entries = number("drc report entries")
drc_log = number("drc log final")

if signal_nets is not None and signal_nets <= 0:
    failures.append("no signal nets")
if None not in (signal_nets, routed) and routed != signal_nets:
    failures.append(f"{int(signal_nets - routed)} of {int(signal_nets)} nets not routed")
if unrouted:
    failures.append(f"{int(unrouted)} unrouted nets")
if drc_entries:
    failures.append(f"{int(drc_entries)} DRC violations in the router report")
if drc_log:
    failures.append(f"{int(drc_log)} DRC violations in the router log")

# A corner without a timed path reports an infinite slack
for corner in ("WC", "BC"):
    for check in ("setup", "hold"):
        if (corner, check) not in slack:
            failures.append(f"{corner} {check}: missing from the report")
            continue
        wns, tns = slack[(corner, check)]
        if abs(wns) > 1e20:
            failures.append(f"{corner} {check}: no timed path")
        elif wns < 0.0 or tns < 0.0:
            failures.append(f"{corner} {check}: WNS {wns:.1f} ps, TNS {tns:.1f} ps")

try:
    with open(seconds_path) as handle:
        minutes = int(handle.read().strip()) / 60.0
except (OSError, ValueError):
    minutes = None
    failures.append("flow run time is missing")

# Every flow step log ends with the peak memory of its step
peak_kb = None
if args.logs:
    for path in glob.glob(os.path.join(args.logs, "*.log")):
        with open(path, errors="replace") as handle:
            for kb in re.findall(r"Peak memory: (\d+)KB", handle.read()):
                peak_kb = max(peak_kb or 0, int(kb))
    if peak_kb is None:
        failures.append("peak memory is missing from the flow logs")

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

print("\n".join(lines))
if minutes is not None:
    print(f"  {'flow run time':22s} {minutes:12.0f} min")
if peak_kb is not None:
    print(f"  {'peak memory':22s} {peak_kb / 1048576:12.1f} GB")


# ----------------------------------------------------------------------------
# Verdict table
# ----------------------------------------------------------------------------

TABLE_HEAD = """\
# ============================================================================
# verdicts.txt : last pnr_check.py verdict of every layout block
# ============================================================================
# Generated by make pnr-<block> (syn/pnr/pnr_check.py --record), one row per
# block, replaced at each judged run. The netlist and settings columns are
# the layout key of the run (syn/pnr/pnr_status.py key). The commit is that
# of the block netlist, with -dirty when the checkout differed from it.
"""
COLUMNS = ("block", "commit", "netlist", "settings", "verdict", "std_cells", "macros", "util_pct",
           "routed_nets", "drc", "setup_wns_wc_ps", "hold_wns_bc_ps", "peak_mem_gb", "run_min")


def figure(value, digits=0):
    if value is None:
        return "-"
    return f"{value:.{digits}f}"


def record(path):
    try:
        with open(args.commit) as handle:
            commit = handle.read().strip() or "unknown"
    except OSError:
        commit = "unknown"
    try:
        with open(args.key) as handle:
            key = dict(line.split(None, 1) for line in handle if line.strip())
    except (OSError, ValueError):
        key = {}
    key = {name: value.strip() for name, value in key.items()}
    if set(key) != {"netlist", "settings"}:
        sys.exit(f"pnr_check.py: no layout key in {args.key}")
    drc = None if drc_entries is None and drc_log is None else max(drc_entries or 0, drc_log or 0)
    row = (args.block, commit, key["netlist"], key["settings"], "fail" if failures else "pass",
           figure(cells), figure(number_or_none("macros")), figure(utilization, 1),
           figure(routed), figure(drc),
           figure(slack.get(("WC", "setup"), (None,))[0], 1),
           figure(slack.get(("BC", "hold"), (None,))[0], 1),
           figure(None if peak_kb is None else peak_kb / 1048576, 1), figure(minutes))
    rows = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if fields and not line.startswith("#") and fields[0] != "block":
                    rows[fields[0]] = fields
    rows[args.block] = list(row)
    widths = [max(len(str(item[index])) for item in [COLUMNS, *rows.values()] if index < len(item))
              for index in range(len(COLUMNS))]
    with open(path, "w") as handle:
        handle.write(TABLE_HEAD)
        for item in [COLUMNS, *(rows[name] for name in sorted(rows))]:
            handle.write("  ".join(str(text).ljust(width) for text, width in zip(item, widths)).rstrip() + "\n")


def number_or_none(name):
    try:
        return float(values[name])
    except (KeyError, ValueError):
        return None


if args.record:
    record(args.record)

if failures:
    print("FAIL")
    for failure in failures:
        print(f"  {failure}")
    sys.exit(1)
print("PASS")
