#!/usr/bin/env python3
# ============================================================================
# pnr_status.py : layout keys and verdict validity
# ============================================================================

import argparse
import hashlib
import os
import re
import subprocess
import sys

KEY_LENGTH = 16

# ----------------------------------------------------------------------------
# Layout key
# ----------------------------------------------------------------------------


def digest(text):
    return hashlib.sha256(text.encode()).hexdigest()[:KEY_LENGTH]


def renumber(text):
    """Names that Yosys numbers (net_0232, _0232_) renamed in order of first use."""
    names = {}
    return re.sub(r"\bnet_\d+(?:_\d+)?\b|\b_\d+_\b",
                  lambda match: names.setdefault(match.group(0), f"#{len(names)}"), text)


def netlist_key(path):
    """Hash of the block netlist, its modules in name order.

    Yosys numbers some names from counters of the whole slice, and some hold
    the path of the carved netlist and a line in it. Every name with a $ and
    every port named by number (net_0232) is therefore renamed in order of
    first use, one to one over the whole netlist, so the logic is kept.
    """
    with open(path) as handle:
        modules = re.findall(r"^module\s.*?^endmodule$", handle.read(), flags=re.M | re.S)
    if not modules:
        raise RuntimeError(f"no module in {path}")
    names = {}
    text = re.sub(r"\\\S*\$\S*|\bnet_\d+(?:_\d+)?\b",
                  lambda match: names.setdefault(match.group(0), f"\\${len(names)} "),
                  "\n".join(sorted(modules)))
    return digest(text)


def settings_key(root, block):
    """Hash of the variables that config.mk exports for one block.

    They are resolved in the flow's own makefile, so a value left to the
    platform gets the platform's. An empty value is left out, because the
    flow tests its hooks and adder map for a non-empty value. A file of the
    checkout named in a value (the SDC, a Tcl hook, the
    block's port budgets in its build folder) adds its contents, with the
    numbered names of the port budgets renamed as in the netlist key.
    VERILOG_FILES is the netlist, which has its own key.
    """
    root = os.path.abspath(root)
    config = os.path.join(root, "syn/pnr/config.mk")
    with open(config) as handle:
        names = set(re.findall(r"^export\s+(\w+)", handle.read(), flags=re.M)) - {"VERILOG_FILES"}
    names = sorted(names)

    show = "pnr-settings: ; @$(foreach name,%s,$(info setting $(name)=$(strip $($(name)))))" % " ".join(names)
    # A variable given on the make command line reaches the flow through
    # MAKEFLAGS, and so reaches the key.
    flow = os.path.join(os.environ.get("FLOW_HOME", ""), "Makefile")
    result = subprocess.run(["make", "-s", "--no-print-directory", "-f", flow, f"DESIGN_CONFIG={config}",
                             f"PNR_UNIT={block}", f"WORK_HOME={root}/build/pnr/{block}",
                             "--eval", show, "pnr-settings"],
                            cwd=root, capture_output=True, text=True)
    lines = [line[len("setting "):] for line in result.stdout.splitlines() if line.startswith("setting ")]
    if result.returncode != 0 or len(lines) != len(names):
        raise RuntimeError(f"flow settings of {block} not resolved in {root}: "
                           f"{' '.join(result.stderr.split())[-300:] or 'no output'}")

    text = []
    for line in lines:
        name, _, value = line.partition("=")
        if not value:
            continue
        words = [word[len(root) + 1:] if word.startswith(root + "/") else word for word in value.split()]
        text.append(f"{name}={' '.join(words)}")
        for word in words:
            if not os.path.isabs(word) and os.path.isfile(os.path.join(root, word)):
                with open(os.path.join(root, word)) as handle:
                    content = handle.read()
                if word.endswith("port_budgets.txt"):
                    content = renumber(content)
                text.append(f"file {word}\n{content}")
    return digest("\n".join(text))


def stamp():
    head = subprocess.run(["git", "rev-parse", "--short=7", "HEAD"], capture_output=True, text=True)
    if head.returncode != 0:
        raise RuntimeError("no git commit")
    dirty = subprocess.run(["git", "diff", "--quiet", "HEAD"]).returncode != 0
    return head.stdout.strip() + ("-dirty" if dirty else "")


# ----------------------------------------------------------------------------
# Verdicts
# ----------------------------------------------------------------------------

def read_verdicts(path):
    """Rows by block, empty for a row that does not fit the header."""
    rows = {}
    columns = ()
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields or line.startswith("#"):
                continue
            if fields[0] == "block":
                columns = fields
            else:
                rows[fields[0]] = dict(zip(columns, fields)) if len(fields) == len(columns) else {}
    return rows


def state_of(row, build, block):
    if row is None:
        return "no verdict"
    if not all(re.fullmatch(r"[0-9a-f]{%d}" % KEY_LENGTH, row.get(name, "")) for name in ("netlist", "settings")):
        return "row without layout key"
    try:
        changed = []
        if netlist_key(os.path.join(build, block, "eyd_pnr.v")) != row["netlist"]:
            changed.append("netlist")
        if settings_key(".", block) != row["settings"]:
            changed.append("settings")
    except (OSError, RuntimeError) as error:
        return f"not comparable ({error})"
    return " and ".join(changed) + " changed" if changed else "valid"


def check(table, build, blocks):
    verdicts = read_verdicts(table)
    invalid = []
    print(f"layout verdicts at {stamp()}")
    print(f"{'block':12s} {'verdict':8s} {'commit':14s} state")
    for block in blocks:
        row = verdicts.get(block)
        state = state_of(row, build, block)
        verdict = (row or {}).get("verdict", "-")
        print(f"{block:12s} {verdict:8s} {(row or {}).get('commit', '-'):14s} {state}")
        if verdict != "pass" or state != "valid":
            invalid.append(block)

    if invalid:
        print("FAIL no valid pass: " + " ".join(invalid))
        return 1
    print("PASS")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=("stamp", "key", "check"))
    parser.add_argument("blocks", nargs="*")
    parser.add_argument("--root", default=".", help="checkout whose settings are keyed")
    parser.add_argument("--netlist", help="block netlist to key")
    parser.add_argument("--table", help="verdict table")
    parser.add_argument("--build", help="folder of the block netlists")
    args = parser.parse_intermixed_args()

    try:
        if args.command == "stamp":
            print(stamp())
        elif args.command == "key":
            if len(args.blocks) != 1 or not args.netlist:
                parser.error("key needs one block and --netlist")
            netlist = netlist_key(args.netlist)
            settings = settings_key(args.root, args.blocks[0])
            print(f"netlist  {netlist}\nsettings {settings}")
        else:
            if not (args.blocks and args.table and args.build):
                parser.error("check needs blocks, --table and --build")
            return check(args.table, args.build, args.blocks)
    except (OSError, RuntimeError) as error:
        print(f"pnr_status.py: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
