#!/usr/bin/env python3
# =============================================================================
# btp_power_ratio.py : masked-to-enabled power ratio from two reports
# =============================================================================

import re
import sys

# Share of nets and of flop outputs whose activity must come from simulation
MIN_ANNOTATED = 0.5

NUMBER = r"([-+0-9.eE]+)"


def read_report(path):
    with open(path, encoding="utf-8") as handle:
        text = handle.read()

    # Annotation
    counts = {}
    for kind in ("nets", "flop outputs"):
        found = re.search(rf"^annotated {kind} (\d+) of (\d+)$", text, re.MULTILINE)
        if not found:
            raise SystemExit(f"{path}: no count of annotated {kind}")
        annotated, total = int(found.group(1)), int(found.group(2))
        if total == 0 or annotated / total < MIN_ANNOTATED:
            raise SystemExit(f"{path}: only {annotated} of {total} {kind} annotated, "
                             "so the power figure would be a guess")
        counts[kind] = (annotated, total)

    # Design total
    found = re.search(rf"^Total\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}", text, re.MULTILINE)
    if not found:
        raise SystemExit(f"{path}: no Total line in the power report")
    internal, switching, leakage, _ = (float(value) for value in found.groups())

    # Units
    units = {}
    _, _, tail = text.partition("\nUnits\n")
    for line in tail.splitlines():
        fields = line.split()
        if len(fields) == 5 and re.fullmatch(NUMBER, fields[0]):
            units[fields[4]] = float(fields[0]) + float(fields[1])
    if not units:
        raise SystemExit(f"{path}: no per-unit power")
    return internal + switching, leakage, counts, units


def main():
    enabled, enabled_leak, enabled_counts, enabled_units = read_report(sys.argv[1])
    masked, masked_leak, masked_counts, masked_units = read_report(sys.argv[2])

    for name, counts in (("enabled", enabled_counts), ("masked", masked_counts)):
        nets, flops = counts["nets"], counts["flop outputs"]
        print(f"{name:8} annotated: {nets[0]} of {nets[1]} nets, "
              f"{flops[0]} of {flops[1]} flop outputs")

    print(f"\n{'unit':28} {'enabled W':>12} {'masked W':>12} {'ratio':>7}")
    for unit in sorted(enabled_units, key=enabled_units.get, reverse=True):
        on, off = enabled_units[unit], masked_units.get(unit, 0.0)
        ratio = f"{100.0 * off / on:6.1f}%" if on > 0 else "      -"
        print(f"{unit:28} {on:12.4e} {off:12.4e} {ratio}")

    print(f"\ndynamic power, all channels enabled: {enabled:.6g} W")
    print(f"dynamic power, 48 channels masked:   {masked:.6g} W")
    print(f"leakage: {enabled_leak:.6g} W and {masked_leak:.6g} W")
    print(f"POWER_RATIO {100.0 * masked / enabled:.1f} %")
    return 0


if __name__ == "__main__":
    sys.exit(main())
