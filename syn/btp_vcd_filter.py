#!/usr/bin/env python3
# =============================================================================
# btp_vcd_filter.py : netlist signals only, for the power reader
# =============================================================================
"""Drop the real, parameter and integer variables of the macro models

Icarus dumps the parameters and the counters of the macro models beside the
netlist's own nets, and the VCD reader of OpenSTA stops with an error on a
real value. None of them is a net of the netlist, so they are removed with
every value change that names them."""

import argparse
import sys

DROPPED_TYPES = {"real", "parameter", "integer", "realtime", "time"}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--input", required=True)
    parser.add_argument("--output", required=True)
    args = parser.parse_args()

    dropped = set()
    kept_vars = 0
    dropped_lines = 0
    with open(args.input, "rb") as source, open(args.output, "wb") as target:
        # Definitions
        for line in source:
            if line.startswith(b"$var"):
                fields = line.split()
                if len(fields) < 5:
                    sys.exit(f"unparsed variable line: {line!r}")
                if fields[1].decode() in DROPPED_TYPES:
                    dropped.add(fields[3])
                    continue
                kept_vars += 1
            target.write(line)
            if line.startswith(b"$enddefinitions"):
                break
        else:
            sys.exit("no $enddefinitions in the input")

        # Value changes
        for line in source:
            head = line[:1]
            if head in b"bBrR" and head:
                fields = line.split()
                if len(fields) != 2:
                    sys.exit(f"unparsed value line: {line!r}")
                if fields[1] in dropped:
                    dropped_lines += 1
                    continue
                if head in b"rR":
                    sys.exit(f"real value on a kept variable: {line!r}")
            elif head in b"01xzXZ" and head:
                if line[1:].rstrip(b"\r\n") in dropped:
                    dropped_lines += 1
                    continue
            target.write(line)

    print(f"vcd filter: {kept_vars} variables kept, {len(dropped)} dropped, "
          f"{dropped_lines} value changes dropped")


if __name__ == "__main__":
    main()
