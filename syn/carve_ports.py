#!/usr/bin/env python3
# ============================================================================
# carve_ports.py : unit ports of the carved slice in a fixed order
# ============================================================================

import argparse
import json
import re
import sys

parser = argparse.ArgumentParser()
parser.add_argument("in_json", help="write_json after submod")
parser.add_argument("out_json", help="the same design, unit ports renamed and sorted")
parser.add_argument("--top", default="eyd_slice")
args = parser.parse_args()


def natural(text):
    return [int(part) if part.isdigit() else part for part in re.split(r"(\d+)", text)]


with open(args.in_json) as handle:
    design = json.load(handle)
modules = design["modules"]
top = modules[args.top]

instances = {}
for name, cell in top["cells"].items():
    if cell["type"].startswith(args.top + "_") and cell["type"] in modules:
        if cell["type"] in instances:
            sys.exit(f"carve_ports.py: unit {cell['type']} is placed twice")
        instances[cell["type"]] = name

# ----------------------------------------------------------------------------
# Numbered ports
# ----------------------------------------------------------------------------

# submod names a unit port that replaces an unnamed slice net n1, n2 in the
# order of the net objects in memory, which changes from run to run. The
# same names are dealt out again in the order of the first cell pin that
# each port reaches inside the unit, by cell name, pin and bit.
numbered = re.compile(r"n\d+")
taken = [name for name in top["netnames"] if numbered.fullmatch(name)]
if taken:
    sys.exit(f"carve_ports.py: slice net {taken[0]} looks like a numbered unit port")

renamed = 0
for module_name, instance in instances.items():
    module = modules[module_name]
    ports = [name for name in module["ports"] if numbered.fullmatch(name)]

    first_pin = {}
    for cell_name, cell in module["cells"].items():
        for pin, bits in cell["connections"].items():
            for index, bit in enumerate(bits):
                key = (natural(cell_name), cell_name, pin, index)
                if bit not in first_pin or key < first_pin[bit]:
                    first_pin[bit] = key
    order = {}
    for port in ports:
        keys = [first_pin[bit] for bit in module["ports"][port]["bits"] if bit in first_pin]
        if not keys:
            sys.exit(f"carve_ports.py: port {port} of {module_name} reaches no cell")
        order[port] = min(keys)

    source = dict(zip(sorted(ports, key=natural), sorted(ports, key=order.get)))
    renamed += sum(name != old for name, old in source.items())
    module["netnames"] = {name: module["netnames"][source.get(name, name)] for name in module["netnames"]}
    connections = top["cells"][instance]["connections"]
    top["cells"][instance]["connections"] = {name: connections[source.get(name, name)]
                                             for name in connections}

    # The port list follows name creation in Yosys, so it is sorted too.
    module["ports"] = {name: module["ports"][source.get(name, name)]
                       for name in sorted(module["ports"], key=lambda name: (natural(name), name))}

# ----------------------------------------------------------------------------
# Loose output bits
# ----------------------------------------------------------------------------

# An output bit that its unit does not drive is tied to a new one-bit net
# whose number follows the same memory order, so these nets are renamed in
# the order of the instance pin they hang on.
loose = {name: net for name, net in top["netnames"].items() if name.startswith("$auto$submod")}
pin_of = {}
for module_name, instance in instances.items():
    for pin, bits in top["cells"][instance]["connections"].items():
        for index, bit in enumerate(bits):
            pin_of.setdefault(bit, (natural(instance), natural(pin), pin, index))
order = {}
for name, net in loose.items():
    if len(net["bits"]) != 1 or net["bits"][0] not in pin_of:
        sys.exit(f"carve_ports.py: {name} is not one bit of a unit pin")
    order[name] = pin_of[net["bits"][0]]
mapping = dict(zip(sorted(loose, key=order.get), sorted(loose, key=natural)))
top["netnames"] = {mapping.get(name, name): net for name, net in top["netnames"].items()}

with open(args.out_json, "w") as handle:
    json.dump(design, handle)

print(f"carve_ports: {len(instances)} units, {renamed} numbered ports and "
      f"{len(loose)} loose output bits renamed")
