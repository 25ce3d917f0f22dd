#!/usr/bin/env python3
# =============================================================================
# btp_macro_edges.py : macro clock edges without ce_in in a netlist run
# =============================================================================

import argparse
import re
import sys

from btp_cells import expand, parse

SUMMARY = re.compile(r"^MACRO_EDGES (\d+) (\d+) (\d+) (\S.*)$")
REPORT = "clocked without ce_in"


def macro_count(path, top):
    modules = parse(path)
    if top not in modules:
        raise SystemExit(f"{path}: module {top} not found")
    return expand(modules, top, {})["macros"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", default="btp_top")
    args = parser.parse_args()

    expected = macro_count(args.netlist, args.top)
    if expected == 0:
        raise SystemExit(f"{args.netlist}: no macro found")

    # Summary lines and printed reports
    counts = {}
    reports = 0
    with open(args.log, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, start=1):
            if line.startswith("MACRO_EDGES"):
                found = SUMMARY.match(line.rstrip("\n"))
                if not found:
                    raise SystemExit(f"{args.log}:{number}: unparsed macro summary")
                path = found.group(4).strip()
                if path in counts:
                    raise SystemExit(f"{args.log}:{number}: second summary of {path}")
                counts[path] = (int(found.group(1)), int(found.group(2)), int(found.group(3)))
            elif REPORT in line:
                reports += 1

    edges = sum(edge for edge, _, _ in counts.values())
    without = sum(bad for _, bad, _ in counts.values())
    unknown = sum(level for _, _, level in counts.values())
    print(f"macro clocks: {len(counts)} of {expected} macros counted, {edges} edges, "
          f"{without} without ce_in, {unknown} to an unknown level with ce_in unknown, "
          f"{reports} reports in the log")

    # Verdict
    status = 0
    if len(counts) != expected:
        print(f"FAIL macro clocks: {len(counts)} summaries for {expected} macros in the netlist")
        status = 1
    if without != 0 or reports != 0:
        for path, (_, bad, _) in sorted(counts.items()):
            if bad:
                print(f"  {bad:8} edges without ce_in: {path}")
        print("FAIL macro clocks: edges without ce_in")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
