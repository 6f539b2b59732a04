#!/usr/bin/env python3
# ============================================================================
# budgets.py : port budgets of the layout blocks
# ============================================================================

import argparse
import json
import math
import os
import re
import subprocess
import sys

TOLERANCE = 0.05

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


def source_shape(port):
    """Width, offset and order of the slice net bits on a block port."""
    return port["width"], port.get("source_offset", port["offset"]), port["upto"]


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

def slice_edges(path, reads=None):
    """Every net bit of the slice module that leaves its sender's block.

    The slice module has every layout block moved into a module of its own
    (eyd_pnr_<block>), whose ports are named after the slice nets. The
    sender and receivers are a block, "top" for the slice's own logic, or
    "port" for a slice port. Returns {bit: (name, aliases, sender, receivers)},
    the name being that of the block ports on the net. A block is a receiver
    only where reads(block, name) holds, because block_ports.py gives no pin
    to an input bit that the block never reads.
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
                if direction != "output" and reads and owner in reads and labels \
                        and not reads[owner](labels[index]):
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

class Sta:
    """OpenSTA session fed on its standard input, one command batch at a time."""

    MARK = "budgets.py-done"

    def __init__(self, command):
        self.process = subprocess.Popen(command, stdin=subprocess.PIPE, stdout=subprocess.PIPE,
                                        stderr=subprocess.STDOUT, text=True)

    def run(self, script):
        self.process.stdin.write(f"{script}\nputs {self.MARK}\n")
        self.process.stdin.flush()
        lines = []
        for line in self.process.stdout:
            if line.strip() == self.MARK:
                return lines
            lines.append(line.rstrip())
        raise BudgetError("sta ended: " + " | ".join(lines[-5:]))

    def close(self):
        self.process.stdin.close()
        self.process.wait()


def tcl_list(names):
    return "{" + " ".join(names) + "}"


def read_block_ports(path):
    with open(path) as handle:
        return [port for port in json.load(handle) if port["port"] != "clk"]


def wrapper(blocks):
    """Module that holds every block, each of its ports cut out to a port of its own."""
    ports, body = [], []
    for name, _, port_map in blocks:
        connections = []
        for port in read_block_ports(port_map):
            width, offset, upto = port["width"], port["offset"], port["upto"]
            span = "" if width == 1 and offset == 0 else (
                f"[{offset}:{offset + width - 1}] " if upto else f"[{offset + width - 1}:{offset}] ")
            ports.append(f"  {port['direction']} {span}{name}__{port['port']}")
            connections.append(f"    .{port['port']}({name}__{port['port']})")
        connections.append("    .clk(clk)")
        body.append(f"  eyd_pnr_{name} u_{name} (\n" + ",\n".join(connections) + "\n  );")
    return ("module eyd_pnr_budget_top (\n  input clk,\n" + ",\n".join(ports) + "\n);\n"
            + "\n".join(body) + "\nendmodule\n")


def read_bits(netlist):
    """Input port bits that the synthesized block reads, by port name."""
    with open(netlist) as handle:
        text = handle.read()
    widths = {name: (int(high or 0), int(low or 0)) for high, low, name in
              re.findall(r"^\s*input\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);", text, flags=re.M)}
    body = re.sub(r"^module .*?;$", "", text, count=1, flags=re.M | re.S)
    body = re.sub(r"^\s*(?:input|output|wire)\b.*$|^\s*\(\*.*\*\)$", "", body, flags=re.M)
    read = {}
    for name, (high, low) in widths.items():
        bits = set()
        for match in re.finditer(r"\b%s\b(\s*\[(\d+)(?::(\d+))?\])?" % re.escape(name), body):
            if match.group(1) is None:
                bits.update(range(min(high, low), max(high, low) + 1))
            else:
                first, last = int(match.group(2)), int(match.group(3) or match.group(2))
                bits.update(range(min(first, last), max(first, last) + 1))
        read[name] = bits
    return read


def make_table(args):
    sdc = read_sdc_values(args.sdc)
    period = sdc["period"]
    reduced = set(args.reduced)
    reads = {}
    for name, _, port_map in args.block:
        bits = set()
        for port in read_block_ports(port_map):
            if port["direction"] == "input":
                bits.update(bit_names(port["source"], *source_shape(port)))
        bases = {base_name(bit) for bit in bits}
        reads[name] = (lambda bits, bases, small: lambda net: (
            (base_name(net) in bases or numbered(net)) if small else net in bits))(bits, bases, name in reduced)
    edges = slice_edges(args.slice, reads)

    # signals and their fixed due times
    signals = {}
    for bit, (name, _, sender, receivers) in edges.items():
        if name == "clk":
            continue
        if "top" in {sender} | receivers:
            raise BudgetError(f"net {name} reaches logic outside every layout block")
        entry = signals.setdefault(base_name(name), {"senders": set(), "receivers": set(), "bits": 0})
        entry["senders"].add(sender)
        entry["receivers"] |= receivers
        entry["bits"] += 1
    for base, entry in signals.items():
        if "port" in entry["senders"]:
            if entry["senders"] != {"port"}:
                raise BudgetError(f"{base} is driven by a slice port and by a block")
            entry["fixed"] = sdc["input_max"]
        elif numbered(base) and entry["senders"] & reduced:
            entry["fixed"] = period / 2
        entry["latest"] = period - sdc["output_max"] if "port" in entry["receivers"] else period - args.floor
        # a block of the reduced slice takes such a net at half the period
        if numbered(base) and entry["receivers"] & reduced:
            entry["latest"] = min(entry["latest"], period / 2)
        entry["due"] = entry.get("fixed", min(period / 2, entry["latest"]))

    # port bits of every block by signal
    groups = {}
    for name, netlist, port_map in args.block:
        read = read_bits(netlist)
        for port in read_block_ports(port_map):
            shape = (port["width"], port["offset"], port["upto"])
            if port["direction"] == "input":
                if port["port"] not in read:
                    raise BudgetError(f"input {port['port']} is not in the netlist of {name}")
                indices = range(port["offset"], port["offset"] + port["width"])
                used = [index in read[port["port"]] or (port["width"] == 1 and read[port["port"]])
                        for index in (reversed(indices) if port["upto"] else indices)]
            else:
                used = [True] * port["width"]
            base = base_name(port["source"])
            key = base
            if numbered(base) and name in reduced:
                key = f"{name}:{base}"
                signals.setdefault(key, {"senders": set(), "receivers": set(), "bits": 0,
                                         "fixed": period / 2, "due": period / 2, "local": True})
            elif base not in signals:
                raise BudgetError(f"port {port['source']} of {name} is on no slice net between blocks")
            side = "out" if port["direction"] == "output" else "in"
            # a bit that the synthesized block never reads has no timed path
            groups.setdefault((key, side), []).extend(
                f"{name}__{bit}" for bit, keep in zip(bit_names(port["port"], *shape), used) if keep)

    groups = {key: ports for key, ports in groups.items() if ports}
    folder = os.path.dirname(os.path.abspath(args.output_report))
    top = os.path.join(folder, "budget_top.v")
    with open(top, "w") as handle:
        handle.write(wrapper(args.block))

    sta = Sta(args.sta)
    setup = [f"read_liberty {lib}" for lib in args.libs]
    setup += [f"read_verilog {netlist}" for _, netlist, _ in args.block]
    setup += [f"read_verilog {top}", "link_design eyd_pnr_budget_top",
              f"create_clock -name clk -period {period} [get_ports clk]",
              f"set_input_delay -min {args.input_min} -clock clk [all_inputs -no_clocks]",
              f"set_output_delay -min {args.output_min} -clock clk [all_outputs]"]
    keys = sorted(groups)
    setup.append("foreach port [concat [all_inputs] [all_outputs]] { set named([get_full_name $port]) $port }")
    for index, (key, side) in enumerate(keys):
        setup.append(f"set group({index}) {{}}; foreach name {tcl_list(groups[(key, side)])} "
                     f"{{ lappend group({index}) $named($name) }}")
    setup.append("proc slacks {} { global group; foreach index [array names group] "
                 "{ set worst INF; foreach port $group($index) { set slack [get_property $port slack_max]; "
                 "if {$worst eq \"INF\" || ($slack ne \"INF\" && $slack < $worst)} { set worst $slack } }; "
                 "puts \"slack $index $worst\" } }")
    lines = sta.run("\n".join(setup))
    errors = [line for line in lines if line.startswith("Error")]
    if errors:
        raise BudgetError("sta: " + " | ".join(errors[:5]))

    def apply_and_time():
        commands = []
        for index, (key, side) in enumerate(keys):
            due = signals[key]["due"]
            if side == "in":
                commands.append(f"set_input_delay -max {due:.1f} -clock clk $group({index})")
            else:
                commands.append(f"set_output_delay -max {period - due:.1f} -clock clk $group({index})")
        commands.append("slacks")
        slack = {}
        for line in sta.run("\n".join(commands)):
            words = line.split()
            if len(words) == 3 and words[0] == "slack":
                value = float(words[2]) if words[2] != "INF" and abs(float(words[2])) < 1e20 else None
                slack[keys[int(words[1])]] = value
        if len(slack) != len(keys):
            raise BudgetError(f"sta gave {len(slack)} of {len(keys)} group slacks")
        return slack

    # Each due time moves by half the difference of the worst slacks on its
    # two sides, so that both blocks keep the same share of the path slack.
    for step in range(args.steps):
        slack = apply_and_time()
        worst = sorted((value, key) for key, value in slack.items() if value is not None)[:args.show]
        print(f"budgets: step {step + 1}, worst " + ", ".join(
            f"{key[0]} {key[1]} {value:.1f} (due {signals[key[0]]['due']:.1f})" for value, key in worst), flush=True)
        moved = 0.0
        for key, entry in signals.items():
            if "fixed" in entry:
                continue
            sent, taken = slack.get((key, "out")), slack.get((key, "in"))
            if sent is None and taken is None:
                continue
            sent = args.cap if sent is None else min(sent, args.cap)
            taken = args.cap if taken is None else min(taken, args.cap)
            due = entry["due"] + args.gain * (taken - sent) / 2
            due = min(max(due, args.floor), entry["latest"])
            moved = max(moved, abs(due - entry["due"]))
            entry["due"] = round(due, 1)
        if moved < 0.5:
            break
    slack = apply_and_time()
    if args.paths:
        worst = sorted((value, key) for key, value in slack.items() if value is not None)[:10]
        commands = []
        for value, key in worst:
            index = keys.index(key)
            flag = "-from" if key[1] == "in" else "-to"
            commands.append(f"report_checks -path_delay max {flag} $group({index}) -fields {{fanout}} -digits 1")
        with open(args.paths, "w") as handle:
            handle.write("\n".join(sta.run("\n".join(commands))) + "\n")
    sta.close()

    # worst slack of every block at its edge, without wires
    worst = {}
    for (key, side), ports in groups.items():
        value = slack.get((key, side))
        if value is None:
            continue
        for block in {port.split("__")[0] for port in ports}:
            worst[block] = min(worst.get(block, math.inf), value)
    with open(args.output_report, "w") as handle:
        handle.write(f"balance steps {step + 1}\n")
        for block in sorted(worst):
            handle.write(f"block {block:12s} worst edge slack {worst[block]:8.1f} ps\n")
    low = [block for block, value in worst.items() if value < 0.0]
    if low:
        raise BudgetError(f"no split of the cycle leaves {' '.join(sorted(low))} a positive slack at its edge")

    rows = [(base, entry) for base, entry in sorted(signals.items()) if not entry.get("local")]
    with open(args.output, "w") as handle:
        handle.write(TABLE_HEAD.format(source=args.source))
        handle.write(f"period    {period:.1f}\nnumbered  {period / 2:.1f}\n\n")
        width = max(len(base) for base, _ in rows)
        handle.write(f"# {'signal':{width - 2}s}  {'due':>7s}  {'send':>7s}  {'receive':>7s}  "
                     f"{'bits':>5s}  senders > receivers\n")
        for base, entry in rows:
            sent = slack.get((base, "out"))
            taken = slack.get((base, "in"))
            handle.write(f"{base:{width}s}  {entry['due']:7.1f}  "
                         f"{'-' if sent is None else f'{sent:.1f}':>7s}  "
                         f"{'-' if taken is None else f'{taken:.1f}':>7s}  {entry['bits']:5d}  "
                         f"{','.join(sorted(entry['senders']))} > {','.join(sorted(entry['receivers']))}\n")
    print(f"budgets: {len(rows)} signals, {len(edges)} net bits between blocks, {step + 1} balance steps")
    with open(args.output_report) as handle:
        print(handle.read(), end="")


TABLE_HEAD = """\
# ============================================================================
# budgets.txt : due time of every slice net at a layout block edge
# ============================================================================
# Generated by make pnr-budgets (syn/pnr/budgets.py table) from {source}.
# A block takes the due time of a signal as the maximum input delay of its
# input ports and the period less it as the maximum output delay of its
# output ports. The due times are set so that the worst slack of the
# sending block at the signal (send) equals that of its receivers
# (receive), both timed on the synthesized block netlists without wires
# (ps). Nets named by number (_0260_) are numbered otherwise in the reduced
# slice, so a block of it takes or sends such a net at half the period, and
# a net that it takes is due no later than that at the other blocks. The
# other numbered rows hold only for the carving of the commit named above
# (budgets.py check compares their blocks).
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
        for bit, source in zip(bit_names(port["port"], *shape), bit_names(port["source"], *source_shape(port))):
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

    def reads(self, name):
        if not self.reduced:
            return name in self.by_bit["input"]
        return base_name(name) in self.by_base["input"] or numbered(name)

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
    blocks = {name: Block(name, path, name in args.reduced, half) for name, path in args.ports}
    edges = slice_edges(args.slice, {name: block.reads for name, block in blocks.items()})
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
    counts = {"between blocks": 0, "from slice inputs": 0, "to slice outputs": 0}
    for bit, (label, _, sender, receivers) in sorted(edges.items(), key=lambda item: item[1][0]):
        if label == "clk":
            continue
        if "top" in {sender} | receivers:
            failures.append(f"{label}: reaches logic outside every layout block")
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
                    # A block of the reduced slice takes a numbered net at half
                    # the period, which the sender's earlier due time covers.
                    later = blocks[receiver].reduced and numbered(label) and not blocks[sender].reduced
                    if later and output is not None and output + delay < period - TOLERANCE:
                        failures.append(f"{label}: {sender} output {output:.1f} ps + {receiver} input "
                                        f"{delay:.1f} ps is less than the period")
                    elif not later and output is not None and abs(output + delay - period) > TOLERANCE:
                        failures.append(f"{label}: {sender} output {output:.1f} ps + {receiver} input "
                                        f"{delay:.1f} ps is not the period")
                elif sender == "port":
                    counts["from slice inputs"] += 1
                    if abs(delay - sdc["input_max"]) > TOLERANCE:
                        failures.append(f"{label}: {receiver} input {delay:.1f} ps, slice input "
                                        f"{sdc['input_max']:.1f} ps")
            elif receiver == "port" and sender in blocks:
                counts["to slice outputs"] += 1
                if output is not None and output < sdc["output_max"] - TOLERANCE:
                    failures.append(f"{label}: {sender} output {output:.1f} ps, slice output "
                                    f"{sdc['output_max']:.1f} ps")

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

    table = commands.add_parser("table", help="budget table balanced on the block netlists")
    table.add_argument("--slice", required=True, help="slice module with every block moved out (JSON)")
    table.add_argument("--sdc", required=True, help="slice SDC, for the period and port budgets")
    table.add_argument("--block", nargs=3, action="append", required=True,
                       metavar=("BLOCK", "NETLIST", "PORT_MAP"), help="synthesized block and its port map")
    table.add_argument("--reduced", nargs="*", default=[], help="blocks cut from the reduced slice")
    table.add_argument("--libs", nargs="+", required=True, help="WC Liberty files")
    table.add_argument("--sta", nargs="+", default=["sta", "-no_splash", "-no_init"])
    table.add_argument("--input-min", type=float, default=50.0)
    table.add_argument("--output-min", type=float, default=-50.0)
    table.add_argument("--floor", type=float, default=100.0, help="earliest due time of a signal (ps)")
    table.add_argument("--cap", type=float, default=1000.0, help="slack taken for a side without a path")
    table.add_argument("--gain", type=float, default=0.8)
    table.add_argument("--steps", type=int, default=25)
    table.add_argument("--paths", help="worst paths at the block edges")
    table.add_argument("--show", type=int, default=1, help="worst signals printed at each step")
    table.add_argument("--source", required=True, help="run named in the table header")
    table.add_argument("--output", required=True)
    table.add_argument("--output-report", required=True, help="worst edge slack per block")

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
