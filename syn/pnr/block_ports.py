#!/usr/bin/env python3
# ============================================================================
# block_ports.py : plain port names for a carved layout block
# ============================================================================

import json
import re
import sys

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------

if len(sys.argv) != 5:
    sys.exit("usage: block_ports.py BLOCK_JSON TOP OUT_JSON PORT_MAP")
in_json, top, out_json, port_map = sys.argv[1:]

with open(in_json) as handle:
    design = json.load(handle)

if top not in design["modules"]:
    sys.exit(f"block_ports: module {top} not found")
module = design["modules"][top]
ports = module["ports"]
netnames = module["netnames"]

# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------

# A carved port may carry a hierarchical name with brackets, which the
# layout tools would read as a bus bit, so every port gets a plain name.
inouts = [name for name, port in ports.items() if port["direction"] == "inout"]
if inouts:
    sys.exit(f"block_ports: {len(inouts)} inout ports, first {inouts[0]}")
if "clk" not in ports:
    sys.exit("block_ports: no clk port")

# ----------------------------------------------------------------------------
# Rename
# ----------------------------------------------------------------------------

# An input bit that no cell of the block reads gets no pin, because Yosys
# submod makes a port of every wire the block touches, bits it never reads
# included. A port is cut into runs of the bits it keeps.
used = set()
for cell in module["cells"].values():
    for pin, bits in cell["connections"].items():
        if cell["port_directions"].get(pin) != "output":
            used.update(bit for bit in bits if isinstance(bit, int))
for port in ports.values():
    if port["direction"] == "output":
        used.update(bit for bit in port["bits"] if isinstance(bit, int))

kept = {}
source_of = {}
dropped = 0
for name, port in ports.items():
    wire = netnames[name]
    offset, upto, bits = wire.get("offset", 0), wire.get("upto", 0), port["bits"]
    keep = [port["direction"] == "output" or name == "clk" or bit in used for bit in bits]
    if all(keep):
        kept[name] = port
        source_of[name] = (name, offset, upto)
        continue
    dropped += keep.count(False)
    start = None
    for index in range(len(bits) + 1):
        if index < len(bits) and keep[index]:
            start = index if start is None else start
            continue
        if start is not None:
            run = bits[start:index]
            first = offset + (len(bits) - index if upto else start)
            label = f"{name}_{first}"
            kept[label] = {"direction": port["direction"], "bits": run}
            # the flow writes a one-bit bus as a plain wire, so the pin counts from 0
            netnames[label] = {"bits": run, "offset": 0, "upto": upto}
            source_of[label] = (name, first, upto)
            start = None
ports = kept

taken = set(netnames)
renamed_ports = {}
sources = []
renamed = 0
for name, port in ports.items():
    plain = re.sub(r"_+", "_", re.sub(r"[^A-Za-z0-9_]", "_", name)).strip("_")
    # a name that starts with a digit breaks the SPEF reader of the report step
    if plain[:1].isdigit():
        plain = f"net_{plain}"
    if plain != name:
        base = plain
        index = 1
        while plain in taken or plain in renamed_ports:
            plain = f"{base}_{index}"
            index += 1
        netnames[plain] = netnames.pop(name)
        taken.add(plain)
        renamed += 1
    renamed_ports[plain] = port
    wire = netnames[plain]
    source, offset, upto = source_of[name]
    sources.append({"port": plain, "source": source, "direction": port["direction"],
                    "width": len(port["bits"]), "offset": wire.get("offset", 0), "upto": upto,
                    "source_offset": offset})
module["ports"] = renamed_ports

with open(out_json, "w") as handle:
    json.dump(design, handle)

# slice net of every port, for the port budgets
with open(port_map, "w") as handle:
    json.dump(sources, handle, indent=1)

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

bits = {"input": 0, "output": 0}
for port in renamed_ports.values():
    bits[port["direction"]] += len(port["bits"])
print(f"{top}: {len(renamed_ports)} ports ({renamed} renamed), "
      f"{bits['input']} input bits, {bits['output']} output bits, {dropped} unread input bits cut")
