#!/usr/bin/env python3
# ============================================================================
# carve.py : tag flat slice cells with their unit for submod
# ============================================================================

import argparse
import json
import re
from collections import Counter, defaultdict

# ----------------------------------------------------------------------------
# Arguments
# ----------------------------------------------------------------------------

parser = argparse.ArgumentParser()
parser.add_argument("flat_json", help="write_json of the flat elaboration")
parser.add_argument("hier_list", help="ls output of the keep-hierarchy read")
parser.add_argument("out_json", help="flat design with submod attributes")
parser.add_argument("--top", default="eyd_slice")
parser.add_argument("--split", default="",
                    help="units carved one level deeper, comma separated")
parser.add_argument("--report", help="cells and weight per group")
parser.add_argument("--script", help="yosys renames of the unit instances")
parser.add_argument("--cut", action="store_true",
                    help="black boxes were cut into ports (expose -evert)")
args = parser.parse_args()

split_units = {unit for unit in args.split.split(",") if unit}

# ----------------------------------------------------------------------------
# Instance tree
# ----------------------------------------------------------------------------

module_of = {"": args.top}
with open(args.hier_list) as handle:
    for line in handle:
        match = re.match(r"\s*(\w+)\$" + args.top + r"\.(\S+)$", line)
        if match:
            module_of[match.group(2)] = match.group(1)

instances_of = defaultdict(list)
for path, module in module_of.items():
    instances_of[module].append(path)


def owner(components):
    """Deepest instance path that is a prefix of the scope components."""
    path = ""
    best = ""
    for component in components:
        path = component if not path else path + "." + component
        if path in module_of:
            best = path
    return best


# ----------------------------------------------------------------------------
# Named nets
# ----------------------------------------------------------------------------

with open(args.flat_json) as handle:
    design = json.load(handle)
top = design["modules"][args.top]
cells = top["cells"]

bit_owners = defaultdict(set)
wire_owner = {}
for name, net in top["netnames"].items():
    if name.startswith("$"):
        continue
    hdlname = net.get("attributes", {}).get("hdlname")
    components = hdlname.split(" ") if hdlname else name.split(".")
    inst = owner(components[:-1])
    wire_owner[name] = inst
    for bit in net["bits"]:
        if isinstance(bit, int):
            bit_owners[bit].add(inst)


def cell_bits(cell):
    for bits in cell["connections"].values():
        for bit in bits:
            if isinstance(bit, int):
                yield bit


# ----------------------------------------------------------------------------
# Owner of each cell
# ----------------------------------------------------------------------------

cell_owner = {}
tied = {}
for name, cell in cells.items():
    match = re.match(r"\$(?:driver\$|memory\\?)([^$]+)", name)
    if not match and not name.startswith("$"):
        match = re.match(r"\\?(.+)", name)
    if match:
        components = match.group(1).split(".")
        inst = owner(components[:-1])
        if inst or len(components) == 1:
            cell_owner[name] = inst
            continue

    src = cell.get("attributes", {}).get("src", "")
    module = re.sub(r"\.sv$", "", src.split("|")[0].split(":")[0].split("/")[-1])
    if module not in instances_of:
        continue
    votes = Counter(inst for bit in cell_bits(cell) for inst in bit_owners.get(bit, ())
                    if module_of[inst] == module)
    if votes:
        most = max(votes.values())
        leaders = sorted(inst for inst, count in votes.items() if count == most)
        if len(leaders) == 1:
            cell_owner[name] = leaders[0]
        else:
            tied[name] = leaders
    elif len(instances_of[module]) == 1:
        cell_owner[name] = instances_of[module][0]

bit_cells = defaultdict(list)
for name, cell in cells.items():
    for bit in cell_bits(cell):
        bit_cells[bit].append(name)


def pick(votes):
    """Owner with the most votes, the first in name order on a tie."""
    return min(votes, key=lambda inst: (-votes[inst], inst))


# A cell whose named nets tie between instances of its module, such as the
# reset multiplexer of a FIFO word that sees no named net but rst_n, goes
# to the instance of the cells it shares an unnamed net with (the storage
# it drives). Each round reads the owners of the round before, so the order
# of the cells does not matter.
def settle_ties():
    while tied:
        settled = {}
        for name, leaders in tied.items():
            votes = Counter()
            for bit in cell_bits(cells[name]):
                if bit in bit_owners:
                    continue
                for other in bit_cells[bit]:
                    inst = cell_owner.get(other)
                    for leader in leaders:
                        if inst is not None and (inst == leader or inst.startswith(leader + ".")):
                            votes[leader] += 1
            if votes:
                settled[name] = pick(votes)
        if not settled:
            return
        cell_owner.update(settled)
        for name in settled:
            del tied[name]


# Cells with neither a name nor a source take the owner most common among
# the cells that share a net with them.
def spread():
    unresolved = [name for name in cells if name not in cell_owner and name not in tied]
    for _ in range(50):
        if not unresolved:
            break
        pending = []
        for name in unresolved:
            votes = Counter(cell_owner[other] for bit in cell_bits(cells[name])
                            for other in bit_cells[bit] if other in cell_owner)
            if votes:
                cell_owner[name] = pick(votes)
            else:
                pending.append(name)
        if len(pending) == len(unresolved):
            break
        unresolved = pending
    return unresolved


# A tie can hang on a cell without a source, so ties are settled again once
# those have owners, and a tie left after that goes by name order.
tied_cells = len(tied)
settle_ties()
spread()
settle_ties()
named_ties = len(tied)
for name, leaders in tied.items():
    cell_owner[name] = leaders[0]
tied.clear()
unresolved = spread()
for name in unresolved:
    cell_owner[name] = ""


# ----------------------------------------------------------------------------
# Groups
# ----------------------------------------------------------------------------

def group_of(inst):
    if not inst:
        return None
    components = inst.split(".")
    for depth in range(len(components), 0, -1):
        prefix = ".".join(components[:depth])
        if prefix in split_units and depth < len(components):
            child = components[depth]
            # generate scopes carry no logic of their own, so step through
            rest = components[depth:]
            while rest and rest[0].startswith("g_") and len(rest) > 1:
                rest = rest[1:]
            child = rest[0]
            return (prefix + "." + child).replace(".", "_").replace("[", "_").replace("]", "")
    # The copies of a unit under a generate loop (g_agent_in[0].u_req_in)
    # form one group, because ABC takes as long for a small module as for
    # a few of them together.
    depth = 1
    while depth < len(components) and components[depth - 1].startswith("g_"):
        depth += 1
    path = re.sub(r"\[\d+\]", "", ".".join(components[:depth]))
    return re.sub(r"\W+", "_", path).strip("_")


def weight(cell):
    params = cell.get("parameters", {})
    for key in ("Y_WIDTH", "WIDTH"):
        if key in params:
            value = params[key]
            return int(value, 2) if isinstance(value, str) else int(value)
    return 1


groups = Counter()
group_cells = Counter()
for name, cell in cells.items():
    group = group_of(cell_owner[name])
    label = group or "(top)"
    groups[label] += weight(cell)
    group_cells[label] += 1
    if group:
        cell.setdefault("attributes", {})["submod"] = group

if args.report:
    with open(args.report, "w") as handle:
        handle.write(f"{'group':<40} {'cells':>8} {'bits':>9}\n")
        for label, bits in sorted(groups.items(), key=lambda item: (-item[1], item[0])):
            handle.write(f"{label:<40} {group_cells[label]:>8} {bits:>9}\n")
        handle.write(f"{'tied cells':<40} {tied_cells:>8}\n")
        handle.write(f"{'tied cells placed by name order':<40} {named_ties:>8}\n")
        handle.write(f"{'unresolved cells':<40} {len(unresolved):>8}\n")

if args.script:
    with open(args.script, "w") as handle:
        handle.write(f"cd {args.top}\n")
        for label in sorted(groups):
            if label != "(top)":
                handle.write(f"rename {args.top}_{label} {label}\n")
        handle.write("cd ..\n")

# Ports cut from a black box (g_slice[0].u_slice__req_valid) get plain
# names, so that the SDC can select them. A net that fed the same pin of
# every slice (cfg) or came straight from an input keeps only its first
# port, and a name for part of a cut port's net (egress timeout in cfg)
# is dropped, because submod leaves such copies undriven inside the unit
# that drives them.
if args.cut:
    seen_bits = set()
    for name in list(top["ports"]):
        bits = tuple(top["ports"][name]["bits"])
        if top["ports"][name]["direction"] == "output" and bits in seen_bits:
            del top["ports"][name]
            continue
        seen_bits.add(bits)
    port_bits = [set(bit for bit in port["bits"] if isinstance(bit, int))
                 for name, port in top["ports"].items() if re.search(r"\W", name)]
    for name in list(top["netnames"]):
        bits = set(bit for bit in top["netnames"][name]["bits"] if isinstance(bit, int))
        if name not in top["ports"] and any(bits < port for port in port_bits):
            del top["netnames"][name]
    for name in list(top["ports"]):
        plain = re.sub(r"\W+", "_", name).strip("_")
        if plain != name:
            top["ports"][plain] = top["ports"].pop(name)
            top["netnames"][plain] = top["netnames"].pop(name)

with open(args.out_json, "w") as handle:
    json.dump(design, handle)
