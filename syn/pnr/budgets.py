#!/usr/bin/env python3
# ============================================================================
# budgets.py : port budgets of the layout blocks
# ============================================================================

import argparse
import json
import math
import re
import sys

TOLERANCE = 0.05

# Each side of an edge keeps at least this much of the slack of its net
# (ps), or half the slack where there is less. A side whose synthesized
# path is short still gains wire and buffer delay in layout, which a share
# in proportion to its delay would not cover.
MARGIN = 150.0


class BudgetError(Exception):
    pass


# ----------------------------------------------------------------------------
# Names
# ----------------------------------------------------------------------------

def base_name(name):
    """Signal name without its bus range and bit index (close_view[111:78][80])."""
    return re.sub(r"(\[[0-9:]+\])+$", "", name.replace("\\", "").strip())


def numbered(name):
    return re.fullmatch(r"_\d+_", base_name(name)) is not None


def bit_names(name, width, offset, upto):
    """Names of the bits of a wire as Yosys writes them, LSB first."""
    if width == 1 and offset == 0:
        return [name]
    indices = range(offset + width - 1, offset - 1, -1) if upto else range(offset, offset + width)
    return [f"{name}[{index}]" for index in indices]


def read_sdc_values(path):
    values = {}
    with open(path) as handle:
        for line in handle:
            match = re.match(r"\s*set\s+(period|input_max|output_max)\s+(\S+)", line)
            if match:
                values[match.group(1)] = float(match.group(2))
    if len(values) != 3:
        raise BudgetError(f"period, input_max or output_max missing from {path}")
    return values


# ----------------------------------------------------------------------------
# Slice nets between blocks
# ----------------------------------------------------------------------------

def block_rules(pairs):
    """Unit instances of each block, as in mk/pnr.mk (u_X with its u_X_u_* children, less -child)."""
    return {block: units.split() for block, units in pairs}


def block_of(instance, rules):
    found = set()
    for block, units in rules.items():
        taken = any(instance == f"u_{unit}" or instance.startswith(f"u_{unit}_u_")
                    for unit in units if not unit.startswith("-"))
        dropped = any(instance == f"u_{unit[1:]}" for unit in units if unit.startswith("-"))
        if taken and not dropped:
            found.add(block)
    if len(found) != 1:
        raise BudgetError(f"unit instance {instance} is in {len(found)} layout blocks")
    return found.pop()


def slice_edges(path):
    """Every net bit of the slice module that leaves its sender's block.

    The slice module has every layout block moved into a module of its own
    (eyd_pnr_<block>), whose ports are named after the slice nets. The
    sender and receivers are a block, "top" for the slice's own logic, or
    "port" for a slice port. Returns {bit: (name, aliases, sender, receivers)},
    the name being that of the block ports on the net.
    """
    with open(path) as handle:
        module = json.load(handle)["modules"]["eyd_slice"]

    aliases = {}
    for name, wire in module["netnames"].items():
        if wire.get("hide_name"):
            continue
        for bit, label in zip(wire["bits"], bit_names(name, len(wire["bits"]), wire.get("offset", 0),
                                                      wire.get("upto", 0))):
            if isinstance(bit, int):
                aliases.setdefault(bit, []).append(label)

    drivers = {}
    readers = {}
    port_names = {}
    for name, port in module["ports"].items():
        for bit in port["bits"]:
            if isinstance(bit, int):
                (drivers if port["direction"] == "input" else readers).setdefault(bit, set()).add("port")
    for name, cell in module["cells"].items():
        if cell["type"].startswith("eyd_slice_"):
            raise BudgetError(f"unit instance {name} is in no layout block")
        owner = cell["type"][len("eyd_pnr_"):] if cell["type"].startswith("eyd_pnr_") else "top"
        for pin, bits in cell["connections"].items():
            direction = cell["port_directions"][pin]
            wire = module["netnames"].get(pin) if owner != "top" else None
            if owner != "top" and (wire is None or wire["bits"] != bits):
                raise BudgetError(f"port {pin} of block {owner} is not a slice net of its own name")
            labels = bit_names(pin, len(bits), wire.get("offset", 0), wire.get("upto", 0)) if wire else []
            for index, bit in enumerate(bits):
                if not isinstance(bit, int):
                    continue
                (drivers if direction == "output" else readers).setdefault(bit, set()).add(owner)
                if labels:
                    port_names.setdefault(bit, set()).add(labels[index])

    edges = {}
    for bit, owners in readers.items():
        sender = drivers.get(bit, set())
        names = sorted(port_names.get(bit, set()))
        if len(sender) != 1:
            if sender or owners != {"port"}:
                raise BudgetError(f"net {(names or aliases.get(bit, [bit]))[0]} has {len(sender)} drivers")
            continue
        if len(names) > 1:
            raise BudgetError(f"block ports of one net have several names ({' '.join(names)})")
        sender = next(iter(sender))
        receivers = owners - {sender}
        if receivers:
            name = names[0] if names else sorted(aliases.get(bit, [f"bit{bit}"]))[0]
            edges[bit] = (name, aliases.get(bit, []), sender, receivers)
    return edges


# ----------------------------------------------------------------------------
# Budget table
# ----------------------------------------------------------------------------

def read_edge_timing(path, rules):
    """Arrival of each net and the latest time each receiving block needs it."""
    def value(text):
        number = float(text)
        return None if math.isinf(number) or abs(number) > 1e20 else number

    nets = {}
    current = None
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words or words[0] == "port":
                continue
            if words[0] == "net":
                current = nets.setdefault(words[1].replace("\\", ""), {"arrival": None, "required": {}})
                continue
            if words[0] != "pin" or len(words) != 7 or current is None:
                raise BudgetError(f"{path}: unparsed line: {line.strip()}")
            unit, direction = words[1], words[2]
            rise, fall, rise_slack, fall_slack = (value(word) for word in words[3:])
            if direction == "output":
                arrivals = [time for time in (rise, fall) if time is not None]
                if arrivals:
                    current["arrival"] = max(arrivals)
            else:
                block = "top" if unit == "-" else block_of(unit, rules)
                required = [time + slack for time, slack in ((rise, rise_slack), (fall, fall_slack))
                            if time is not None and slack is not None]
                if required:
                    current["required"][block] = min(required + [current["required"].get(block, math.inf)])
    return nets


def split(period, arrival, demand):
    """Due time of a net at the block edge, its slack shared by both sides."""
    slack = period - arrival - demand
    margin = min(MARGIN, max(slack, 0.0) / 2)
    due = period * arrival / (arrival + demand) if arrival + demand > 0 else period / 2
    return min(max(due, arrival + margin), period - demand - margin)


def make_table(args):
    sdc = read_sdc_values(args.sdc)
    period = sdc["period"]
    rules = block_rules(args.block)
    edges = slice_edges(args.slice)
    timing = read_edge_timing(args.timing, rules)

    signals = {}
    matched = 0
    for bit, (name, aliases, sender, receivers) in edges.items():
        if name == "clk" or not ({sender} | receivers) & set(rules):
            continue
        net = next((timing[alias] for alias in [name] + aliases if alias in timing), None)
        matched += net is not None
        arrival = (net or {}).get("arrival") or 0.0
        demand = 0.0
        for block, required in ((net or {}).get("required") or {}).items():
            if block in receivers:
                demand = max(demand, period - required)
        entry = signals.setdefault(base_name(name), {"arrival": 0.0, "demand": 0.0, "senders": set(),
                                                     "receivers": set(), "bits": 0})
        entry["arrival"] = max(entry["arrival"], arrival)
        entry["demand"] = max(entry["demand"], demand)
        entry["senders"].add(sender)
        entry["receivers"] |= receivers
        entry["bits"] += 1

    rows = []
    tight = []
    for base in sorted(signals):
        entry = signals[base]
        senders, receivers = entry["senders"], entry["receivers"]
        if "port" in senders:
            if senders != {"port"}:
                raise BudgetError(f"{base} is driven by a slice port and by {' '.join(sorted(senders))}")
            due = sdc["input_max"]
        else:
            due = split(period, entry["arrival"], entry["demand"])
            if "port" in receivers:
                due = min(due, period - sdc["output_max"])
        if numbered(base) and ({*senders, *receivers} & set(args.reduced)):
            due = period / 2
            if entry["arrival"] > due or entry["demand"] > period - due:
                tight.append(base)
        rows.append((base, due, entry))

    if tight:
        raise BudgetError(f"{len(tight)} numbered nets of the reduced blocks do not fit half the period "
                          f"({', '.join(tight[:5])}), so they need a name in the RTL")

    with open(args.output, "w") as handle:
        handle.write(TABLE_HEAD.format(source=args.source))
        handle.write(f"period    {period:.1f}\nnumbered  {period / 2:.1f}\n\n")
        width = max(len(row[0]) for row in rows)
        handle.write(f"# {'signal':{width - 2}s}  {'due':>7s}  {'arrival':>7s}  {'demand':>7s}  "
                     f"{'bits':>5s}  senders > receivers\n")
        for base, due, entry in rows:
            handle.write(f"{base:{width}s}  {due:7.1f}  {entry['arrival']:7.1f}  {entry['demand']:7.1f}  "
                         f"{entry['bits']:5d}  {','.join(sorted(entry['senders']))} > "
                         f"{','.join(sorted(entry['receivers']))}\n")
    print(f"budgets: {len(rows)} signals, {len(edges)} net bits between blocks, "
          f"{matched} of them timed in synthesis")


TABLE_HEAD = """\
# ============================================================================
# budgets.txt : due time of every slice net at a layout block edge
# ============================================================================
# Generated by make pnr-budgets (syn/pnr/edge_timing.tcl and
# syn/pnr/budgets.py table) from {source}.
# A block takes the due time of a signal as the maximum input delay of its
# input ports and the period less it as the maximum output delay of its
# output ports. Arrival is the latest WC arrival of the signal at the edge
# and demand the period less the earliest required time beyond it (ps).
# Nets named by number (_0260_) are numbered otherwise in the reduced
# slice, so one that reaches a block of it is due at half the period on
# both sides, and the other numbered rows hold only for the carving of the
# commit named above (budgets.py check compares their blocks).
"""


def read_table(path):
    period = None
    half = None
    due = {}
    blocks = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if words[0] == "period":
                period = float(words[1])
            elif words[0] == "numbered":
                half = float(words[1])
            elif len(words) == 8 and words[6] == ">":
                due[words[0]] = float(words[1])
                blocks[words[0]] = (set(words[5].split(",")), set(words[7].split(",")))
            else:
                raise BudgetError(f"{path}: unparsed line: {line.strip()}")
    if period is None or half is None:
        raise BudgetError(f"{path}: no period or numbered line")
    return period, half, due, blocks


# ----------------------------------------------------------------------------
# Port budgets of one block
# ----------------------------------------------------------------------------

def make_ports(args):
    period, half, due, _ = read_table(args.table)
    with open(args.port_map) as handle:
        ports = json.load(handle)

    lines = []
    missing = []
    for port in ports:
        if port["port"] == "clk":
            continue
        base = base_name(port["source"])
        time = half if numbered(base) and args.reduced else due.get(base)
        if time is None:
            missing.append(port["source"])
            continue
        delay = time if port["direction"] == "input" else period - time
        shape = (port["width"], port["offset"], port["upto"])
        for bit, source in zip(bit_names(port["port"], *shape), bit_names(port["source"], *shape)):
            lines.append(f"{port['direction']:6s}  {delay:7.1f}  {bit}  {source}")
    if missing:
        raise BudgetError(f"no budget for {len(missing)} ports of the block: {' '.join(missing[:8])}")

    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def read_ports(path):
    ports = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) != 4:
                raise BudgetError(f"{path}: unparsed line: {line.strip()}")
            ports.append((words[0], float(words[1]), words[3]))
    return ports


# ----------------------------------------------------------------------------
# Check of every block edge
# ----------------------------------------------------------------------------

class Block:
    """The budgets that one block applies, by slice net name or by signal."""

    def __init__(self, name, path, reduced, half):
        self.name = name
        self.reduced = reduced
        self.half = half
        self.by_bit = {"input": {}, "output": {}}
        self.by_base = {"input": {}, "output": {}}
        for direction, delay, source in read_ports(path):
            self.by_bit[direction][source] = delay
            self.by_base[direction].setdefault(base_name(source), set()).add(delay)

    def budget(self, names, direction):
        """Delay applied to the slice net of these names, None without one.

        A block of the reduced slice has its own names for the nets, so a net
        is found there by signal name, and a net named by number takes the
        half period that the block gives every such port.
        """
        if not self.reduced:
            found = {self.by_bit[direction][name] for name in names if name in self.by_bit[direction]}
        else:
            found = set()
            for name in names:
                found |= self.by_base[direction].get(base_name(name), set())
            if not found and names and all(numbered(name) for name in names):
                numbered_delays = {delay for base, delays in self.by_base[direction].items()
                                   if numbered(base) for delay in delays}
                period = 2 * self.half
                found = {self.half if direction == "input" else period - self.half} if numbered_delays else set()
                if numbered_delays - found:
                    raise BudgetError(f"{self.name}: numbered {direction} ports without the half period")
        if len(found) > 1:
            raise BudgetError(f"{self.name}: {direction} budgets {sorted(found)} for one net ({names[0]})")
        return next(iter(found), None)


def check(args):
    sdc = read_sdc_values(args.sdc)
    period, half, _, table_blocks = read_table(args.table)
    if abs(period - sdc["period"]) > TOLERANCE:
        raise BudgetError(f"table period {period} differs from the slice period {sdc['period']}")
    edges = slice_edges(args.slice)
    blocks = {name: Block(name, path, name in args.reduced, half) for name, path in args.ports}
    laid_out = {owner for _, _, sender, receivers in edges.values() for owner in {sender} | receivers}
    if laid_out - {"top", "port"} - set(blocks):
        raise BudgetError(f"no port budgets for {' '.join(sorted(laid_out - {'top', 'port'} - set(blocks)))}")

    failures = []
    numbered_blocks = {}
    for label, _, sender, receivers in edges.values():
        if numbered(label) and label != "clk":
            found = numbered_blocks.setdefault(base_name(label), (set(), set()))
            found[0].add(sender)
            found[1].update(receivers)
    for base, found in sorted(numbered_blocks.items()):
        if base in table_blocks and table_blocks[base] != found:
            failures.append(f"{base}: table row for {','.join(sorted(table_blocks[base][0]))} > "
                            f"{','.join(sorted(table_blocks[base][1]))}, the slice has "
                            f"{','.join(sorted(found[0]))} > {','.join(sorted(found[1]))} "
                            "(numbering changed, make pnr-budgets)")
    counts = {"between blocks": 0, "from slice inputs": 0, "to slice outputs": 0, "to or from slice logic": 0}
    for bit, (label, _, sender, receivers) in sorted(edges.items(), key=lambda item: item[1][0]):
        if label == "clk":
            continue
        names = [label]
        output = blocks[sender].budget(names, "output") if sender in blocks else None
        if sender in blocks and output is None:
            failures.append(f"{label}: no output budget in {sender}")
        for receiver in sorted(receivers):
            if receiver in blocks:
                delay = blocks[receiver].budget(names, "input")
                if delay is None:
                    failures.append(f"{label}: no input budget in {receiver}")
                elif sender in blocks:
                    counts["between blocks"] += 1
                    if output is not None and abs(output + delay - period) > TOLERANCE:
                        failures.append(f"{label}: {sender} output {output:.1f} ps + {receiver} input "
                                        f"{delay:.1f} ps is not the period")
                elif sender == "port":
                    counts["from slice inputs"] += 1
                    if abs(delay - sdc["input_max"]) > TOLERANCE:
                        failures.append(f"{label}: {receiver} input {delay:.1f} ps, slice input "
                                        f"{sdc['input_max']:.1f} ps")
                else:
                    counts["to or from slice logic"] += 1
            elif receiver == "port" and sender in blocks:
                counts["to slice outputs"] += 1
                if output is not None and output < sdc["output_max"] - TOLERANCE:
                    failures.append(f"{label}: {sender} output {output:.1f} ps, slice output "
                                    f"{sdc['output_max']:.1f} ps")
            elif receiver == "top" and sender in blocks:
                counts["to or from slice logic"] += 1

    for name, count in counts.items():
        print(f"budget check: {count:6d} edges {name}")
    if failures:
        print(f"FAIL {len(failures)} edges")
        for failure in failures[:40]:
            print(f"  {failure}")
        return 1
    print("PASS every block edge sums to the period")
    return 0


# ----------------------------------------------------------------------------
# Command line
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    table = commands.add_parser("table", help="budget table from the synthesized slice")
    table.add_argument("--slice", required=True, help="slice module of the carved netlist (JSON)")
    table.add_argument("--timing", required=True, help="edge_timing.txt of the synthesized slice")
    table.add_argument("--sdc", required=True, help="slice SDC, for the period and port budgets")
    table.add_argument("--block", nargs=2, action="append", required=True, metavar=("BLOCK", "UNITS"))
    table.add_argument("--reduced", nargs="*", default=[], help="blocks cut from the reduced slice")
    table.add_argument("--source", required=True, help="run named in the table header")
    table.add_argument("--output", required=True)

    ports = commands.add_parser("ports", help="port budgets of one block")
    ports.add_argument("--table", required=True)
    ports.add_argument("--port-map", required=True, help="port map of block_ports.py")
    ports.add_argument("--reduced", action="store_true", help="block cut from the reduced slice")
    ports.add_argument("--output", required=True)

    edges = commands.add_parser("check", help="every block edge sums to the period")
    edges.add_argument("--slice", required=True)
    edges.add_argument("--sdc", required=True)
    edges.add_argument("--table", required=True)
    edges.add_argument("--ports", nargs=2, action="append", required=True, metavar=("BLOCK", "FILE"))
    edges.add_argument("--reduced", nargs="*", default=[])

    args = parser.parse_args()
    try:
        if args.command == "table":
            make_table(args)
        elif args.command == "ports":
            make_ports(args)
        else:
            return check(args)
    except (OSError, ValueError, KeyError, BudgetError) as error:
        print(f"budgets.py: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
