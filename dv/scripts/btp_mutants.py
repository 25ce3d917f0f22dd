#!/usr/bin/env python3
# =============================================================================
# btp_mutants.py : draw and run one-line RTL mutants
# =============================================================================

import argparse
import concurrent.futures
import csv
import glob
import os
import re
import shutil
import subprocess
import sys
import tempfile

UNIT_FILES = {
    "ingress": "rtl/ingress/*.sv",
    "fir": "rtl/fir/*.sv",
    "peak": "rtl/peak/*.sv",
    "framer": "rtl/framer/*.sv",
    "control": "rtl/control/*.sv",
    "history": "rtl/history/*.sv",
    "readout": "rtl/readout/*.sv",
}

# Fixed operator list: the first one that applies to a drawn line is used
OPERATORS = [
    (r" == ", " != "),
    (r" != ", " == "),
    (r" && ", " || "),
    (r" \|\| ", " && "),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" < ", " <= "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " | "),
    (r"~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|enable|_en\b|state|count|phase|ptr|pointer|pending|locked|"
    r"req|ack|start|busy|active|warm|used|mask|sched|slot|relock|strobe|error|scrub|"
    r"ready|sel\b|bank|beat")

SKIP_LINE = re.compile(
    r"^\s*(//|input|output|inout|logic|wire|reg|localparam|parameter|typedef|module|"
    r"endmodule|import|`|end\b|begin\b|else\s*begin|endcase|endgenerate|generate|"
    r"genvar|function|endfunction|return|\)|\(|default:\s*;)")

KNOWN_FAILURES = "dv/tests/known_failures.txt"

FIELDS = ["id", "unit", "class", "file", "line", "old", "new", "test", "waiver"]


def candidate_lines(unit):
    found = []
    for path in sorted(glob.glob(UNIT_FILES[unit])):
        with open(path, encoding="utf-8") as handle:
            for number, text in enumerate(handle, start=1):
                code = text.split("//")[0].rstrip()
                if not code.strip() or SKIP_LINE.match(code):
                    continue
                if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                    found.append((unit, path, number, text.rstrip("\n")))
    return found


def mutate(text):
    code, _, comment = text.partition("//")
    for pattern, replacement in OPERATORS:
        if re.search(pattern, code):
            mutated = re.sub(pattern, replacement, code, count=1)
            return mutated + (("//" + comment) if comment else "")
    return None


def shuf(items, count):
    with tempfile.NamedTemporaryFile("w", delete=False, suffix=".txt") as handle:
        for index in range(len(items)):
            handle.write(f"{index}\n")
        name = handle.name
    try:
        picked = subprocess.run(["shuf", "-n", str(count), name], capture_output=True,
                                text=True, check=True).stdout.split()
    finally:
        os.unlink(name)
    return [items[int(index)] for index in picked]


def load_known_survivors(path):
    known = {}
    if os.path.exists(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                fields = line.split(None, 2)
                if len(fields) == 3 and fields[0] == "mutant":
                    known[fields[1]] = fields[2].strip()
    return known


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, encoding="utf-8", newline="") as handle:
        rows = [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]
    return rows


def draw(args):
    rows = read_table(args.table)
    taken = {(row["file"], row["line"]) for row in rows}
    tests = dict(item.split("=", 1) for item in args.tests)
    control, data = [], []
    for unit in args.units:
        for item in candidate_lines(unit):
            if (item[1], str(item[2])) in taken:
                continue
            (control if CONTROL_WORDS.search(item[3]) else data).append(item)
    half = args.count // 2
    drawn = [("control", item) for item in shuf(control, half)]
    drawn += [("data", item) for item in shuf(data, args.count - half)]
    next_id = 1 + max([int(row["id"]) for row in rows] or [0])
    for line_class, (unit, path, number, text) in drawn:
        rows.append({"id": str(next_id), "unit": unit, "class": line_class, "file": path,
                     "line": str(number), "old": text.strip(),
                     "new": mutate(text).strip(), "test": tests[unit], "waiver": ""})
        next_id += 1
    with open(args.table, "w", encoding="utf-8", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line faults applied to a copy of the RTL.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(drawn)} rows added to {args.table}")
    return 0


def run_row(row, build_dir, seed):
    work = os.path.join(build_dir, f"m{int(row['id']):03d}")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ("rtl", "dv"):
        shutil.copytree(folder, os.path.join(work, folder))
    shutil.copy("Makefile", work)

    # Apply the fault to the copy
    target = os.path.join(work, row["file"])
    with open(target, encoding="utf-8") as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved; a unique match elsewhere in the file is used
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line gone", ""
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(target, "w", encoding="utf-8") as handle:
        handle.writelines(lines)

    # Build and run the chosen test
    build = "large"
    outcome, log = "survived", ""
    for test in row["test"].split("+"):
        command = ["make", "-s", "-C", work, "BUILD_DIR=build", "SIM_CFLAGS=-O0",
                   f"SEED={seed}", "JOBS=1", "test-one", f"TEST={test}", f"BUILD={build}"]
        result = subprocess.run(command, capture_output=True, text=True, check=False,
                                timeout=3600)
        log += result.stdout + result.stderr
        if "BUILD FAILED" in log:
            return row, "build error", log
        if result.returncode != 0:
            outcome = f"killed by {test}"
            break
    return row, outcome, log


def run(args):
    rows = read_table(args.table)
    if not rows:
        print(f"no mutants in {args.table}")
        return 1
    selected = [row for row in rows if row["unit"] in args.units]
    os.makedirs(args.build_dir, exist_ok=True)
    survivors, problems, killed = [], [], 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, row, args.build_dir, args.seed) for row in selected]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, log = future.result()
            with open(os.path.join(args.build_dir, f"m{int(row['id']):03d}.log"), "w",
                      encoding="utf-8") as handle:
                handle.write(log)
            print(f"mutant {row['id']:>3} {row['unit']:8} {row['file']}:{row['line']}: {outcome}",
                  flush=True)
            if outcome.startswith("killed"):
                killed += 1
            elif outcome == "survived":
                survivors.append(row)
            else:
                problems.append((row, outcome))
    known = load_known_survivors(KNOWN_FAILURES)
    waived = [row for row in survivors if row["waiver"]]
    listed = [row for row in survivors if not row["waiver"] and row["id"] in known]
    unwaived = [row for row in survivors if not row["waiver"] and row["id"] not in known]
    for row in waived:
        print(f"survivor {row['id']} waived: {row['waiver']}")
    for row in listed:
        print(f"survivor {row['id']} in the known-issues list: {known[row['id']]}")
    for row in unwaived:
        print(f"survivor {row['id']} has no test, proof or listing")
    for row, outcome in problems:
        print(f"mutant {row['id']} could not be judged: {outcome}")
    print(f"mutants: {killed} killed, {len(survivors)} survived ({len(waived)} waived, "
          f"{len(listed)} listed as known issues), {len(problems)} not run, "
          f"of {len(selected)} selected")
    return 1 if unwaived or problems or len(waived) > 2 else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--table", required=True)
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--units", nargs="+", default=list(UNIT_FILES))
    draw_parser.add_argument("--tests", nargs="+", required=True,
                             help="unit=test[+test] pairs")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--table", required=True)
    run_parser.add_argument("--build-dir", required=True)
    run_parser.add_argument("--units", nargs="+", default=list(UNIT_FILES))
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
