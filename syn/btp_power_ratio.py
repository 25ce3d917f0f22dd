#!/usr/bin/env python3
# =============================================================================
# btp_power_ratio.py : masked-to-enabled power ratio from two reports
# =============================================================================

import re
import sys

# Least share of flop outputs, and of all cell outputs, whose activity must
# come from the simulation
MIN_FLOPS_ANNOTATED = 0.95
MIN_NETS_ANNOTATED = 0.5

NUMBER = r"[-+]?(?:\d+\.?\d*|\.\d+)(?:[eE][-+]?\d+)?"
GROUPS = ("Sequential", "Combinational", "Clock", "Macro", "Pad", "Total")
SECTIONS = ("Groups", "Units", "Engines", "Macros", "Registers", "End")
# Rows of the register table printed, largest masked power first
REGISTER_ROWS = 40

# Lines that carry no figure: table heads, rules and blank lines
HEAD = re.compile(r"^\s*(Group\s+)?Internal\s+Switching\s+Leakage\s+Total\s*$|"
                  r"^\s*Power\s+Power\s+Power\s+Power\s+\(Watts\)\s*$|^\s*-+\s*$|^\s*$")
GROUP_ROW = re.compile(rf"^(\w+)\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})(\s+{NUMBER}%)?\s*$")
SHARE_ROW = re.compile(rf"^\s+({NUMBER}%\s+)+{NUMBER}%\s*$")
INSTANCE_ROW = re.compile(rf"^\s*({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+(\S+)\s*$")


def fail(path, text):
    raise SystemExit(f"{path}: {text}")


def split_sections(path, text):
    """Text of each section, from its title line to the next title."""
    lines = text.splitlines()
    starts = {}
    for name in SECTIONS:
        found = [i for i, line in enumerate(lines) if line.strip() == name]
        if len(found) != 1:
            fail(path, f"section {name} found {len(found)} times")
        starts[name] = found[0]
    order = [starts[name] for name in SECTIONS]
    if order != sorted(order):
        fail(path, "sections out of order")
    return {name: lines[starts[name] + 1:starts[SECTIONS[i + 1]]]
            for i, name in enumerate(SECTIONS[:-1])}


def parse_groups(path, lines):
    groups = {}
    for line in lines:
        if HEAD.match(line) or SHARE_ROW.match(line):
            continue
        found = GROUP_ROW.match(line)
        if not found or found.group(1) not in GROUPS:
            fail(path, f"unparsed line in the group table: {line!r}")
        internal, switching, leakage = (float(found.group(i)) for i in (2, 3, 4))
        groups[found.group(1)] = (internal + switching, leakage)
    missing = [name for name in GROUPS if name not in groups]
    if missing:
        fail(path, f"group table without {', '.join(missing)}")
    return groups


def parse_instances(path, lines, what):
    rows = {}
    for line in lines:
        if HEAD.match(line):
            continue
        found = INSTANCE_ROW.match(line)
        if not found:
            fail(path, f"unparsed line in the {what} table: {line!r}")
        rows[found.group(5)] = float(found.group(1)) + float(found.group(2))
    return rows


def read_report(path):
    with open(path, encoding="utf-8") as handle:
        text = handle.read()

    counts = {}
    for kind in ("nets", "flop outputs"):
        found = re.search(rf"^annotated {kind} (\d+) of (\d+)$", text, re.MULTILINE)
        if not found:
            fail(path, f"no count of annotated {kind}")
        counts[kind] = (int(found.group(1)), int(found.group(2)))
    for kind, least in (("flop outputs", MIN_FLOPS_ANNOTATED), ("nets", MIN_NETS_ANNOTATED)):
        annotated, total = counts[kind]
        if total == 0 or annotated / total < least:
            fail(path, f"only {annotated} of {total} {kind} annotated, below {least:.0%}")

    sections = split_sections(path, text)
    groups = parse_groups(path, sections["Groups"])
    units = parse_instances(path, sections["Units"], "unit")
    engines = parse_instances(path, sections["Engines"], "engine")
    macros = parse_instances(path, sections["Macros"], "macro")
    registers = parse_instances(path, sections["Registers"], "register")
    if not units or not engines or not macros or not registers:
        fail(path, "a unit, engine, macro or register table is empty")
    return {"groups": groups, "units": units, "engines": engines, "macros": macros,
            "registers": registers, "counts": counts}


def row(name, on, off):
    ratio = f"{100.0 * off / on:6.1f} %" if on > 0 else "       -"
    print(f"{name:32} {on:12.4e} {off:12.4e} {ratio}")


def main():
    if len(sys.argv) != 3:
        raise SystemExit("usage: btp_power_ratio.py ENABLED_REPORT MASKED_REPORT")
    enabled = read_report(sys.argv[1])
    masked = read_report(sys.argv[2])
    for kind in ("units", "engines", "macros", "registers"):
        if set(enabled[kind]) != set(masked[kind]):
            raise SystemExit(f"the two reports list different {kind}")

    for name, report in (("enabled", enabled), ("masked", masked)):
        nets, flops = report["counts"]["nets"], report["counts"]["flop outputs"]
        print(f"{name:8} annotated: {nets[0]} of {nets[1]} cell outputs "
              f"({100.0 * nets[0] / nets[1]:.1f} %), {flops[0]} of {flops[1]} flop outputs "
              f"({100.0 * flops[0] / flops[1]:.1f} %)")

    print(f"\n{'dynamic power':32} {'enabled W':>12} {'masked W':>12} {'ratio':>8}")
    for name in GROUPS[:-1]:
        row(f"group {name}", enabled["groups"][name][0], masked["groups"][name][0])
    for name in sorted(enabled["units"], key=enabled["units"].get, reverse=True):
        row(f"unit {name}", enabled["units"][name], masked["units"][name])
    engines_on = sum(enabled["engines"].values())
    engines_off = sum(masked["engines"].values())
    row(f"FIR engines ({len(enabled['engines'])})", engines_on, engines_off)
    fir = [name for name in enabled["units"] if name == "u_fir"]
    if fir:
        row("FIR array less its engines", enabled["units"]["u_fir"] - engines_on,
            masked["units"]["u_fir"] - engines_off)
    for name in sorted(enabled["engines"]):
        row(f"  {name}", enabled["engines"][name], masked["engines"][name])
    row(f"RAM macros ({len(enabled['macros'])})", sum(enabled["macros"].values()),
        sum(masked["macros"].values()))

    print(f"\n{'enabled W':>12} {'masked W':>12} {'ratio':>8}  register or clock gate")
    by_masked = sorted(masked["registers"], key=masked["registers"].get, reverse=True)
    for name in by_masked[:REGISTER_ROWS]:
        on, off = enabled["registers"][name], masked["registers"][name]
        ratio = f"{100.0 * off / on:6.1f} %" if on > 0 else "       -"
        print(f"{on:12.4e} {off:12.4e} {ratio}  {name}")
    for kind in ("flops", "gates"):
        names = [name for name in enabled["registers"] if name.startswith(kind + ":")]
        row(f"all {kind} ({len(names)} rows)", sum(enabled["registers"][name] for name in names),
            sum(masked["registers"][name] for name in names))

    total_on = enabled["groups"]["Total"][0]
    total_off = masked["groups"]["Total"][0]
    print(f"\ndynamic power, all channels enabled: {total_on:.6g} W")
    print(f"dynamic power, 3 in 4 channels masked: {total_off:.6g} W")
    print(f"leakage: {enabled['groups']['Total'][1]:.6g} W and "
          f"{masked['groups']['Total'][1]:.6g} W")
    print(f"POWER_RATIO {100.0 * total_off / total_on:.1f} %")
    return 0


if __name__ == "__main__":
    sys.exit(main())
