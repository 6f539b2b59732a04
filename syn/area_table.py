#!/usr/bin/env python3
# ============================================================================
# area_table.py : per-unit generic gate count from yosys stat -json
# ============================================================================

import json
import sys

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------

if len(sys.argv) != 3:
    sys.exit("usage: area_table.py STAT_JSON TOP")

with open(sys.argv[1]) as handle:
    stat = json.load(handle)

modules = {name.lstrip("\\"): data for name, data in stat["modules"].items()}
top = sys.argv[2]
if top not in modules:
    sys.exit(f"area_table.py: top module {top} not in {sys.argv[1]}")


def cell_types(name):
    return {t.lstrip("\\"): int(n) for t, n in modules[name]["num_cells_by_type"].items()}


# ----------------------------------------------------------------------------
# Totals below each module
# ----------------------------------------------------------------------------

totals = {}


def total(name):
    """Gates, flops and macros of one module with everything below it."""
    if name in totals:
        return totals[name]
    gates = flops = macros = 0
    for kind, count in cell_types(name).items():
        if kind in modules:
            sub = total(kind)
            gates += count * sub[0]
            flops += count * sub[1]
            macros += count * sub[2]
        elif kind.startswith("$"):
            gates += count
            if "DFF" in kind or "DLATCH" in kind:
                flops += count
        else:
            macros += count
    totals[name] = (gates, flops, macros)
    return totals[name]


def own(name):
    return sum(n for kind, n in cell_types(name).items()
               if kind.startswith("$"))


# instances of every module in the tree under top
instances = {top: 1}


def count_instances(name, times):
    for kind, count in cell_types(name).items():
        if kind in modules:
            instances[kind] = instances.get(kind, 0) + times * count
            count_instances(kind, times * count)


count_instances(top, 1)

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

rows = sorted(instances, key=lambda m: -total(m)[0] * instances[m])
print(f"{'module':<44} {'inst':>5} {'gates':>10} {'own':>10} {'flops':>9} {'macros':>6}")
for name in rows:
    gates, flops, macros = total(name)
    label = name if len(name) <= 44 else name[:41] + "..."
    print(f"{label:<44} {instances[name]:>5} {gates * instances[name]:>10} "
          f"{own(name) * instances[name]:>10} {flops * instances[name]:>9} "
          f"{macros * instances[name]:>6}")
gates, flops, macros = total(top)
print(f"TOTAL {top}: {gates} generic gates, {flops} flops, {macros} macros")
