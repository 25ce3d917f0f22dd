#!/usr/bin/env python3
# =============================================================================
# btp_power_ratio.py : power ratios of the masked runs
# =============================================================================

import argparse
import os
import re
import sys

# Least share of flop outputs, and of all cell outputs, whose activity must
# come from the simulation
MIN_FLOPS_ANNOTATED = 0.95
MIN_NETS_ANNOTATED = 0.5

NUMBER = r"[-+]?(?:\d+\.?\d*|\.\d+)(?:[eE][-+]?\d+)?"
GROUPS = ("Sequential", "Combinational", "Clock", "Macro", "Pad", "Total")
SECTIONS = ("Groups", "Units", "Engines", "Macros", "Paths", "Registers", "End")
# Rows of the register table printed, largest masked power first
REGISTER_ROWS = 40

# The runs come from the top-level Makefile. Every ratio is taken against the
# enabled run, the masked run is the target and any other run is printed for
# information.
REFERENCE_RUN = "enabled"
TARGET_RUN = "masked"
TARGET_PERCENT = 40.0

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
    # A flattened FIR array leaves its parts at the top, named u_fir.<part>
    if "u_fir" not in units:
        parts = [name for name in units if name.startswith("u_fir.")]
        if parts:
            units["u_fir"] = sum(units.pop(name) for name in parts)
    engines = parse_instances(path, sections["Engines"], "engine")
    macros = parse_instances(path, sections["Macros"], "macro")
    paths = parse_instances(path, sections["Paths"], "path")
    registers = parse_instances(path, sections["Registers"], "register")
    if not units or not engines or not macros or not paths or not registers:
        fail(path, "a unit, engine, macro, path or register table is empty")
    return {"groups": groups, "units": units, "engines": engines, "macros": macros,
            "paths": paths, "registers": registers, "counts": counts}


def ratio(on, off):
    return f"{100.0 * off / on:6.1f} %" if on > 0 else "       -"


def row(name, values):
    on = values[0]
    figures = " ".join(f"{value:12.4e}" for value in values)
    ratios = " ".join(f"{ratio(on, value):>9}" for value in values[1:])
    print(f"{name:32} {figures} {ratios}")


def parse_arguments():
    parser = argparse.ArgumentParser(description="Power ratios of the masked runs")
    parser.add_argument("--runs", nargs="+", required=True,
                        help="run names, each with a report RUN.rpt in the report folder")
    parser.add_argument("--report-dir", required=True)
    args = parser.parse_args()
    if len(set(args.runs)) != len(args.runs):
        raise SystemExit(f"a run is named twice: {' '.join(args.runs)}")
    for name in (REFERENCE_RUN, TARGET_RUN):
        if name not in args.runs:
            raise SystemExit(f"the runs {' '.join(args.runs)} lack the {name} run")
    return args


def main():
    args = parse_arguments()

    # Reference first, then the target, then the others in the order given
    runs = [REFERENCE_RUN, TARGET_RUN]
    runs += [name for name in args.runs if name not in runs]
    paths = [os.path.join(args.report_dir, f"{name}.rpt") for name in runs]
    missing = [path for path in paths if not os.path.isfile(path)]
    if missing:
        raise SystemExit(f"power report missing: {' '.join(missing)}")
    reports = [read_report(path) for path in paths]
    enabled = reports[0]
    for kind in ("units", "engines", "macros", "registers"):
        if any(set(report[kind]) != set(enabled[kind]) for report in reports[1:]):
            raise SystemExit(f"the reports list different {kind}")

    for name, report in zip(runs, reports):
        nets, flops = report["counts"]["nets"], report["counts"]["flop outputs"]
        print(f"{name:9} annotated: {nets[0]} of {nets[1]} cell outputs "
              f"({100.0 * nets[0] / nets[1]:.1f} %), {flops[0]} of {flops[1]} flop outputs "
              f"({100.0 * flops[0] / flops[1]:.1f} %)")

    # Groups and units
    def each(kind, name):
        return [report[kind][name] for report in reports]

    heads = " ".join(f"{name + ' W':>12}" for name in runs)
    ratio_heads = " ".join(f"{name:>9}" for name in runs[1:])
    print(f"\n{'dynamic power':32} {heads} {ratio_heads}")
    for name in GROUPS[:-1]:
        row(f"group {name}", [report["groups"][name][0] for report in reports])
    for name in sorted(enabled["units"], key=enabled["units"].get, reverse=True):
        row(f"unit {name}", each("units", name))
    engines = [sum(report["engines"].values()) for report in reports]
    row(f"FIR engines ({len(enabled['engines'])})", engines)
    if "u_fir" in enabled["units"]:
        row("FIR array less its engines",
            [report["units"]["u_fir"] - total for report, total in zip(reports, engines)])
    for name in sorted(enabled["engines"]):
        row(f"  {name}", each("engines", name))
    row(f"RAM macros ({len(enabled['macros'])})",
        [sum(report["macros"].values()) for report in reports])

    # Registers and clock gates, largest in the target run first
    masked = reports[1]
    print(f"\n{heads} {ratio_heads}  register or clock gate")
    by_masked = sorted(masked["registers"], key=masked["registers"].get, reverse=True)
    for name in by_masked[:REGISTER_ROWS]:
        values = each("registers", name)
        figures = " ".join(f"{value:12.4e}" for value in values)
        ratios = " ".join(f"{ratio(values[0], value):>9}" for value in values[1:])
        print(f"{figures} {ratios}  {name}")
    for kind in ("flops", "gates"):
        names = [name for name in enabled["registers"] if name.startswith(kind + ":")]
        row(f"all {kind} ({len(names)} rows)",
            [sum(report["registers"][name] for name in names) for report in reports])

    # Totals
    totals = [report["groups"]["Total"][0] for report in reports]
    leakage = [report["groups"]["Total"][1] for report in reports]
    print()
    for name, total, leak in zip(runs, totals, leakage):
        print(f"{name:9} dynamic power {total:.6g} W, leakage {leak:.6g} W")
    if totals[0] <= 0:
        raise SystemExit(f"no dynamic power in the {REFERENCE_RUN} run")
    percent = f"{100.0 * totals[1] / totals[0]:.1f}"
    print(f"POWER_RATIO {percent} % "
          f"({TARGET_RUN} / {REFERENCE_RUN}, target below {TARGET_PERCENT:.0f} %)")
    for name, total in zip(runs[2:], totals[2:]):
        print(f"{name.upper()}_RATIO {100.0 * total / totals[0]:.1f} % "
              f"({name} / {REFERENCE_RUN}, for information, not the target)")
    if float(percent) >= TARGET_PERCENT:
        raise SystemExit(f"POWER_RATIO {percent} % is not below the target of {TARGET_PERCENT:.0f} %")
    return 0


if __name__ == "__main__":
    sys.exit(main())
