#!/usr/bin/env python3
# =============================================================================
# btp_replay.py : stimulus and macro images for a netlist replay
# =============================================================================

import argparse
import os
import re
import sys

from btp_cells import parse

C_FIELDS = 18


def parse_netlist(path):
    """Instances of every module: {module: {instance: cell}}, names unescaped."""
    return {module: {instance: cell for cell, instance in instances}
            for module, instances in parse(path).items()}


def escape(name):
    return name if re.fullmatch(r"[A-Za-z_][\w$]*", name) else f"\\{name} "


def netlist_reference(modules, top, key):
    """Hierarchical reference of a macro in the netlist, from its RTL path."""
    parts = key.split(".")
    # The testbench and design instance names come first
    rest = ".".join(parts[2:])
    module = top
    reference = []
    while True:
        instances = modules.get(module)
        if instances is None:
            raise SystemExit(f"module {module} not in the netlist")
        if rest in instances and instances[rest].startswith("fakeram"):
            reference.append(escape(rest))
            return ".".join(reference)
        matches = [name for name in instances if rest.startswith(name + ".")]
        if not matches:
            raise SystemExit(f"no instance of {module} leads to {key}")
        name = max(matches, key=len)
        reference.append(escape(name))
        module = instances[name]
        rest = rest[len(name) + 1:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--record", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    lines = []
    images = {}
    last_store = None
    with open(args.record, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            fields = text.split()
            if not fields:
                continue
            if fields[0] == "C" and len(fields) == C_FIELDS + 1:
                lines.append(fields[1:])
            elif fields[0] == "M" and len(fields) == 4:
                images.setdefault(fields[1], {})[int(fields[2], 16)] = fields[3]
                last_store = len(lines)
            else:
                raise SystemExit(f"{args.record}:{number}: unparsed line")
    if not lines:
        raise SystemExit(f"{args.record}: no cycles recorded")
    if last_store is None:
        raise SystemExit(f"{args.record}: no macro image recorded")
    if last_store >= len(lines):
        raise SystemExit(f"{args.record}: macro images after the last cycle")

    with open(os.path.join(args.out, "stimulus.txt"), "w", encoding="utf-8") as handle:
        for index, fields in enumerate(lines):
            load = 1 if index == last_store else 0
            handle.write(" ".join(fields[:2] + [str(load)] + fields[2:]) + "\n")

    modules = parse_netlist(args.netlist)
    with open(os.path.join(args.out, "btp_replay_loads.svh"), "w", encoding="utf-8") as loads:
        for index, (key, words) in enumerate(sorted(images.items())):
            reference = netlist_reference(modules, "btp_top", key)
            image = os.path.abspath(os.path.join(args.out, f"macro_{index}.hex"))
            with open(image, "w", encoding="utf-8") as handle:
                for address in sorted(words):
                    handle.write(f"@{address:x} {words[address]}\n")
            loads.write(f'$readmemh("{image}", u_dut.{reference}.u_model.mem);\n')
    print(f"{len(lines)} cycles, {sum(int(f[1]) for f in lines)} in the window, "
          f"{len(images)} macro images")
    return 0


if __name__ == "__main__":
    sys.exit(main())
