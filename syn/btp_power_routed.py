#!/usr/bin/env python3
# =============================================================================
# btp_power_routed.py : block power from routed and synthesized units
# =============================================================================

import argparse
import os
import re
import sys

import btp_power_ratio as synthesized
from btp_routed import PARENTS, UNITS, path_matcher, read_manifest

READ_LINE = re.compile(r"^Annotated \d+ pin activities\.$")


def fail(text):
    raise SystemExit(f"btp_power_routed.py: {text}")


# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
def read_routed(path):
    """Dynamic power and annotation counts of each instance in one report."""
    if not os.path.isfile(path):
        fail(f"missing report {path}")
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    # The Liberty files draw warning 1212 on every read, as in make power
    errors = [line for line in lines if line.startswith("Error")
              or (line.startswith("Warning") and not line.startswith("Warning 1212"))]
    if errors:
        fail(f"{path}: {errors[0]}")
    starts = [index for index, line in enumerate(lines) if line.startswith("Instance ")]
    ends = [index for index, line in enumerate(lines) if line.strip() == "End"]
    counts = [line for line in lines if line.startswith("instances ")]
    if not starts or len(ends) != 1 or len(counts) != 1:
        fail(f"{path}: instance sections, instance count or End line missing")
    if int(counts[0].split()[1]) != len(starts):
        fail(f"{path}: {counts[0]} but {len(starts)} instance sections")

    instances = {}
    bounds = starts + [lines.index(counts[0])]
    for first, last in zip(bounds, bounds[1:]):
        name = lines[first].split(None, 1)[1].strip()
        body = [line for line in lines[first + 1:last] if not READ_LINE.match(line)]
        annotated = {}
        table = []
        for line in body:
            found = re.match(r"^annotated (nets|flop outputs) (\d+) of (\d+)$", line)
            if found:
                annotated[found.group(1)] = (int(found.group(2)), int(found.group(3)))
            else:
                table.append(line)
        if set(annotated) != {"nets", "flop outputs"}:
            fail(f"{path}: {name} without its annotation counts")
        groups = synthesized.parse_groups(f"{path} ({name})", table)
        instances[name] = {"dynamic": groups["Total"][0], "annotated": annotated}
    return instances


def synthesized_reports(directory, runs):
    reports = {}
    for run in runs:
        path = os.path.join(directory, f"{run}.rpt")
        if not os.path.isfile(path):
            fail(f"missing synthesized report {path} (make power)")
        reports[run] = synthesized.read_report(path)
    return reports


def matching(paths, pattern):
    matcher = path_matcher(pattern)
    return sorted(path for path in paths if matcher.match(path))


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--manifest", required=True)
    parser.add_argument("--routed", required=True, help="folder of the routed runs")
    parser.add_argument("--synth", required=True, help="folder of the make power reports")
    parser.add_argument("--runs", nargs="+", required=True)
    args = parser.parse_args()
    table_runs = (synthesized.REFERENCE_RUN, synthesized.TARGET_RUN, "scattered")
    if tuple(args.runs) != table_runs:
        fail(f"runs must be {' '.join(table_runs)}")

    manifest = read_manifest(args.manifest)
    if [unit["unit"] for unit in manifest] != list(UNITS):
        fail("the manifest does not list every unit of the block")
    synth = synthesized_reports(args.synth, args.runs)
    paths = synth["enabled"]["paths"]
    for run, report in synth.items():
        if set(report["paths"]) != set(paths):
            fail(f"the synthesized reports list different paths ({run})")

    # Unit figures, W per run
    rows = []
    unit_paths = []
    low_annotation = []
    for unit in manifest:
        name = unit["unit"]
        instances = matching(paths, UNITS[name][0])
        if not instances:
            fail(f"{name}: no instance {UNITS[name][0]} in the synthesized reports")
        unit_paths += instances
        synth_power = [sum(synth[run]["paths"][path] for path in instances) for run in args.runs]
        if unit["figure"] != "routed":
            rows.append((name, len(instances), "synthesized, no layout", synth_power, synth_power,
                         None))
            continue

        power = []
        least = 1.0
        for run in args.runs:
            report = read_routed(os.path.join(args.routed, run, f"{name}.rpt"))
            if sorted(report) != instances:
                fail(f"{name} ({run}): routed instances {sorted(report)[:3]}... do not match "
                     f"the {len(instances)} synthesized instances {instances[:3]}...")
            for instance, figures in report.items():
                done, total = figures["annotated"]["flop outputs"]
                share = done / total if total else 0.0
                least = min(least, share)
                if share < synthesized.MIN_FLOPS_ANNOTATED:
                    low_annotation.append(f"{name} {instance} ({run}): {done} of {total}")
            power.append(sum(figures["dynamic"] for figures in report.values()))
        rows.append((name, len(instances), "routed", power, synth_power, least))

    # Glue in the parents, from the synthesized figures
    glue = {}
    for parent in PARENTS:
        if not parent:
            continue
        if parent not in paths:
            fail(f"no path {parent} in the synthesized reports")
        inside = [path for path in unit_paths if path.startswith(parent + ".")]
        glue[parent] = [synth[run]["paths"][parent] - sum(synth[run]["paths"][path] for path in inside)
                        for run in args.runs]
    # The row "." holds every leaf cell, so the top's glue is what no path
    # below the top holds
    if "." not in paths:
        fail("no row . in the synthesized reports")
    tops = [path for path in paths if "." not in path]
    strays = [path for path in tops if path not in PARENTS and path not in unit_paths]
    if strays:
        fail(f"paths in no unit and no parent: {', '.join(strays)}")
    glue[""] = [synth[run]["paths"]["."] - sum(synth[run]["paths"][path] for path in tops)
                for run in args.runs]
    for parent, power in glue.items():
        rows.append((f"glue {PARENTS[parent]}", 1, "synthesized", power, power, None))

    # Printed table, mW
    print(f"{'unit':20} {'inst':>4}  {'figure':23} {'enabled':>9} {'masked':>9} {'scattered':>9} "
          f"{'masked':>7}  {'synthesized':>19}  {'flops':>6}")
    print(f"{'':20} {'':>4}  {'':23} {'mW':>9} {'mW':>9} {'mW':>9} {'%':>7}  "
          f"{'enabled / masked mW':>19}  {'annot.':>6}")
    for name, count, figure, power, synth_power, least in rows:
        share = f"{100.0 * power[1] / power[0]:6.1f} " if power[0] > 0 else "      - "
        annotation = f"{100.0 * least:5.1f}%" if least is not None else "     -"
        print(f"{name:20} {count:4}  {figure:23} {1e3 * power[0]:9.3f} {1e3 * power[1]:9.3f} "
              f"{1e3 * power[2]:9.3f} {share}  {1e3 * synth_power[0]:9.3f} {1e3 * synth_power[1]:9.3f}  "
              f"{annotation}")
    totals = [sum(row[3][index] for row in rows) for index in range(len(args.runs))]
    if totals[0] <= 0:
        fail("no dynamic power in the enabled run")
    synth_totals = [synth[run]["paths"]["."] for run in args.runs]
    print(f"{'block':20} {'':4}  {'':23} {1e3 * totals[0]:9.3f} {1e3 * totals[1]:9.3f} "
          f"{1e3 * totals[2]:9.3f} {100.0 * totals[1] / totals[0]:6.1f}   "
          f"{1e3 * synth_totals[0]:9.3f} {1e3 * synth_totals[1]:9.3f}")

    routed = sum(1 for unit in manifest if unit["figure"] == "routed")
    print()
    print("Dynamic power at the slow corner (SS). A routed figure comes from the unit's routed")
    print("netlist with its extracted parasitics and its own clock tree, and a synthesized figure")
    print("from the synthesized netlist of make power, without clock tree or wire parasitics. The")
    print("clock distribution between the units is in no figure.")
    print(f"routed units: {routed} of {len(manifest)}")
    percent = f"{100.0 * totals[1] / totals[0]:.1f}"
    print(f"POWER_RATIO_ROUTED {percent} % "
          f"(masked / enabled, target below {synthesized.TARGET_PERCENT:.0f} %)")
    print(f"SCATTERED_RATIO_ROUTED {100.0 * totals[2] / totals[0]:.1f} % "
          f"(scattered / enabled, for information, not the target)")
    if low_annotation:
        fail(f"flop outputs annotated below {synthesized.MIN_FLOPS_ANNOTATED:.0%}: "
             + "; ".join(low_annotation[:5]))
    if float(percent) >= synthesized.TARGET_PERCENT:
        fail(f"POWER_RATIO_ROUTED {percent} % is not below the target of "
             f"{synthesized.TARGET_PERCENT:.0f} %")
    return 0


if __name__ == "__main__":
    sys.exit(main())
