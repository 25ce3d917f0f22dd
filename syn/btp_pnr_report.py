#!/usr/bin/env python3
# =============================================================================
# btp_pnr_report.py : layout figures and pass criteria per unit
# =============================================================================

import argparse
import pathlib
import re
import sys


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    return path.read_text(encoding="utf-8", errors="replace")


def figure(text, pattern, name, last=False):
    found = re.findall(pattern, text, re.M)
    if not found:
        raise ReportError(f"no {name}")
    return float(found[-1] if last else found[0])


PORTS = r"(?:\{([^}]+)\}|([^\]\s]+))\]"


def port_delay_gaps(check, sdc):
    """Ports without both a minimum and a maximum delay in the sign-off SDC"""
    ports = re.findall(r"^port (INPUT|OUTPUT|INOUT) (\S+)$", check, re.M)
    if not ports:
        raise ReportError("no ports in check.rpt")
    clocks = set()
    for braced, bare in re.findall(r"^create_clock .*\[get_ports " + PORTS, sdc, re.M):
        clocks.update((braced or bare).split())
    delays = {}
    for line in sdc.splitlines():
        command = re.match(r"set_(input|output)_delay\s", line)
        if not command:
            continue
        bound = re.search(r"\s-(min|max)\s", line)
        names = re.search(r"\[get_ports " + PORTS + r"\s*$", line)
        if not bound or not names:
            raise ReportError(f"unparsed port delay: {line[:80]}")
        for name in (names.group(1) or names.group(2)).split():
            delays.setdefault((command.group(1).upper(), name), set()).add(bound.group(1))
    gaps = []
    for direction, name in ports:
        if name in clocks:
            continue
        if delays.get((direction, name), set()) != {"min", "max"}:
            gaps.append(name)
    return gaps


def step_usage(log_dir):
    """Run time in hours and peak memory in GB, from the flow's step logs"""
    logs = sorted(path for path in log_dir.glob("*.log") if not path.name.endswith(".tmp.log"))
    if not logs:
        raise ReportError("no step logs")
    seconds = 0.0
    memory_kb = 0
    for path in logs:
        usage = re.findall(r"^Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB", read(path), re.M)
        if not usage:
            raise ReportError(f"no run time in {path.name}")
        for wall, peak in usage:
            step = 0.0
            for part in wall.split(":"):
                step = step * 60 + float(part)
            seconds += step
            memory_kb = max(memory_kb, int(peak))
    return seconds / 3600, memory_kb / 1e6


def unit_figures(work, build, unit):
    run = work / unit
    base = f"asap7/btp_{build}_{unit}/base"
    check = read(run / "check.rpt")
    route_log = read(run / "logs" / base / "5_2_route.log")
    timing = {corner: read(run / f"timing_{corner}.rpt") for corner in ("slow", "fast")}
    sdc = read(run / "signoff.sdc")

    figures = {
        "cells": figure(check, r"^cells (\d+)$", "cell count"),
        "macros": figure(check, r"^macros (\d+)$", "macro count"),
        "area": figure(check, r"^die_area_um2 ([\d.]+)$", "die area"),
        "nets": figure(check, r"^signal_nets (\d+)$", "net count"),
        "unrouted": figure(check, r"^unrouted_nets (\d+)$", "unrouted net count"),
        "drc": figure(route_log, r"Number of violations = (\d+)", "router violation count", last=True),
        "port_gaps": len(port_delay_gaps(check, sdc)),
    }
    if not re.search(r"Complete detail routing", route_log):
        raise ReportError("detailed routing did not complete")
    figures["hours"], figures["memory_gb"] = step_usage(run / "logs" / base)

    for corner, text in timing.items():
        figures[f"{corner}_wns"] = figure(text, r"^wns max (\S+)$", f"{corner} setup WNS")
        figures[f"{corner}_tns"] = figure(text, r"^tns max (\S+)$", f"{corner} setup TNS")
        figures[f"{corner}_setup"] = figure(text, r"^worst slack max (\S+)$", f"{corner} setup slack")
        figures[f"{corner}_hold"] = figure(text, r"^worst slack min (\S+)$", f"{corner} hold slack")
    return figures


def failures(figures):
    failed = []
    if figures["unrouted"] != 0:
        failed.append("unrouted nets")
    if figures["drc"] != 0:
        failed.append("router DRC violations")
    if figures["port_gaps"] != 0:
        failed.append(f"{figures['port_gaps']:.0f} ports without min and max delay")
    for corner in ("slow", "fast"):
        if min(figures[f"{corner}_setup"], figures[f"{corner}_wns"], figures[f"{corner}_tns"]) < 0:
            failed.append(f"{corner} setup")
        if figures[f"{corner}_hold"] < 0:
            failed.append(f"{corner} hold")
    return failed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, type=pathlib.Path)
    parser.add_argument("units", nargs="+", help="unit:build pairs")
    args = parser.parse_args()

    header = (f"{'unit':10} {'build':6} {'cells':>7} {'macros':>6} {'area um2':>9} {'nets':>6} {'unrouted':>8} "
              f"{'DRC':>4} {'setup SS':>8} {'TNS SS':>7} {'hold SS':>7} {'setup FF':>8} {'TNS FF':>7} "
              f"{'hold FF':>7} {'hours':>5} {'GB':>5}  result")
    print(header)
    status = 0
    for pair in args.units:
        unit, _, build = pair.partition(":")
        try:
            f = unit_figures(args.work, build or "large", unit)
        except ReportError as error:
            print(f"{unit:10} {build:6} FAIL ({error})")
            status = 1
            continue
        failed = failures(f)
        status |= bool(failed)
        print(f"{unit:10} {build:6} {f['cells']:>7.0f} {f['macros']:>6.0f} {f['area']:>9.0f} {f['nets']:>6.0f} "
              f"{f['unrouted']:>8.0f} {f['drc']:>4.0f} {f['slow_setup']:>8.1f} {f['slow_tns']:>7.1f} "
              f"{f['slow_hold']:>7.1f} {f['fast_setup']:>8.1f} {f['fast_tns']:>7.1f} "
              f"{f['fast_hold']:>7.1f} {f['hours']:>5.2f} {f['memory_gb']:>5.1f}  "
              + ("FAIL (" + ", ".join(failed) + ")" if failed else "PASS"))
    return status


if __name__ == "__main__":
    sys.exit(main())
