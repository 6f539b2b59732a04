#!/usr/bin/env python3
# ============================================================================
# carve_check.py : carved slice against its flat elaboration
# ============================================================================

import re
import sys
from collections import Counter

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------

if len(sys.argv) != 7:
    sys.exit("usage: carve_check.py FLAT_STAT FLAT_CHECK CARVED_CHECK "
             "REFLAT_STAT REFLAT_CHECK CARVED_V")
flat_stat, flat_check, carved_check, reflat_stat, reflat_check, carved_v = sys.argv[1:]


def cell_types(path):
    counts = Counter()
    seen = False
    with open(path) as handle:
        for line in handle:
            match = re.match(r"\s+(\d+)\s+(\S+)\s*$", line)
            if match and not match.group(2).endswith("wires") and match.group(2) not in (
                    "wire", "public", "cells", "ports", "$scopeinfo"):
                counts[match.group(2)] += int(match.group(1))
                seen = True
    if not seen:
        sys.exit(f"carve_check.py: no cell counts in {path}")
    return counts


def problems(path):
    """Warnings of a yosys check, with the hierarchy taken out of names."""
    found = None
    warnings = Counter()
    with open(path) as handle:
        for line in handle:
            match = re.match(r"Found and reported (\d+) problems", line)
            if match:
                found = int(match.group(1))
            elif line.startswith("Warning:"):
                text = re.sub(r"\$flatten\\[^.]+\.|eyd_(?:slice|llc)_[A-Za-z0-9_]+\.", "", line.strip())
                warnings[text] += 1
    if found is None:
        sys.exit(f"carve_check.py: no problem count in {path}")
    return found, warnings


failures = []

# ----------------------------------------------------------------------------
# Same cells after flattening
# ----------------------------------------------------------------------------

flat = cell_types(flat_stat)
reflat = cell_types(reflat_stat)
for kind in sorted(set(flat) | set(reflat)):
    if flat[kind] != reflat[kind]:
        failures.append(f"{kind}: {flat[kind]} flat, {reflat[kind]} carved")

# ----------------------------------------------------------------------------
# Same undriven and multiply driven nets
# ----------------------------------------------------------------------------

flat_found, flat_warnings = problems(flat_check)
for label, path in (("carved", carved_check), ("carved and flattened", reflat_check)):
    found, warnings = problems(path)
    if found != flat_found:
        failures.append(f"check: {flat_found} problems flat, {found} {label}")
    if label != "carved" and warnings != flat_warnings:
        failures.append(f"check: warnings of the {label} design differ from the flat one")

# ----------------------------------------------------------------------------
# No inout and no constant x on an instance port
# ----------------------------------------------------------------------------

inouts = 0
tied = 0
instance = False
with open(carved_v) as handle:
    for line in handle:
        if line.startswith("  inout"):
            inouts += 1
        if re.match(r"  eyd_slice_\S+ \S+ \(", line):
            instance = True
        elif instance and line.startswith("  );"):
            instance = False
        elif instance and re.search(r"\d+'[bh][x?]|\bx\b", line):
            tied += 1
if inouts:
    failures.append(f"{inouts} inout ports in the carved design")
if tied:
    failures.append(f"{tied} unit port connections carry x")

# ----------------------------------------------------------------------------
# Verdict
# ----------------------------------------------------------------------------

macros = {kind: count for kind, count in reflat.items() if kind.startswith("fake")}
print("carve: " + ", ".join(f"{count} {kind}" for kind, count in sorted(macros.items()))
      + f", {sum(reflat.values())} cells, {flat_found} check problems as flat")
for failure in failures:
    print("carve: " + failure)
sys.exit(1 if failures else 0)
