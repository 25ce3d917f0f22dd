#!/usr/bin/env python3
# =============================================================================
# btp_power_ratio.py : masked-to-enabled power ratio from two reports
# =============================================================================

import re
import sys

# Share of pins whose activity must come from the simulation
MIN_ANNOTATED = 0.5


def total_power(path):
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    found = re.search(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)", text, re.MULTILINE)
    if not found:
        raise SystemExit(f"{path}: no Total line in the power report")
    internal, switching, leakage, total = (float(value) for value in found.groups())
    from_vcd = re.search(r"^vcd\s+(\d+)", text, re.MULTILINE)
    missing = re.search(r"^unannotated\s+(\d+)", text, re.MULTILINE)
    if not from_vcd or not missing:
        raise SystemExit(f"{path}: no activity annotation summary in the power report")
    annotated, unannotated = int(from_vcd.group(1)), int(missing.group(1))
    share = annotated / (annotated + unannotated)
    note = f"{annotated} of {annotated + unannotated} pins annotated"
    if share < MIN_ANNOTATED:
        raise SystemExit(f"{path}: only {note}, so the power figure would be a guess")
    return internal + switching, leakage, note


def main():
    enabled, enabled_leak, enabled_note = total_power(sys.argv[1])
    masked, masked_leak, masked_note = total_power(sys.argv[2])
    print(f"dynamic power, all channels enabled: {enabled:.6g} W ({enabled_note})")
    print(f"dynamic power, 48 channels masked:   {masked:.6g} W ({masked_note})")
    print(f"leakage: {enabled_leak:.6g} W and {masked_leak:.6g} W")
    print(f"POWER_RATIO {100.0 * masked / enabled:.1f} %")
    return 0


if __name__ == "__main__":
    sys.exit(main())
