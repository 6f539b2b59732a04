#!/usr/bin/env python3
# ============================================================================
# pnr_check.py : pass or fail of one unit layout report
# ============================================================================

import re
import sys

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------

if len(sys.argv) != 3:
    sys.exit("usage: pnr_check.py PNR_RPT RUN_SECONDS")
report_path, seconds_path = sys.argv[1:]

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

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

print("\n".join(lines))
if minutes is not None:
    print(f"  {'flow run time':22s} {minutes:12.0f} min")
if failures:
    print("FAIL")
    for failure in failures:
        print(f"  {failure}")
    sys.exit(1)
print("PASS")
