#!/usr/bin/env python3
# =============================================================================
# btp_formal.py : run the SymbiYosys proofs, one line per property
# =============================================================================

import argparse
import csv
import io
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

FORMAL_DIR = os.path.dirname(os.path.abspath(__file__))
KNOWN_FAILURES = os.path.join(FORMAL_DIR, "..", "tests", "known_failures.txt")
SBY_FILES = ["btp_readout.sby", "btp_framer.sby", "btp_fir.sby", "btp_control.sby"]


# -----------------------------------------------------------------------------
# sby file sections
# -----------------------------------------------------------------------------
def read_sections(path):
    sections = {}
    name = None
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            if line.startswith("[") and line.endswith("]"):
                name = line[1:-1]
                sections[name] = []
            elif name is not None:
                sections[name].append(line)
    return sections


def task_lines(lines, task):
    chosen = []
    for line in lines:
        head, colon, rest = line.partition(":")
        if colon and " " not in head.strip() and head.strip() and not rest.startswith("="):
            if head.strip() == task:
                chosen.append(rest.strip())
            continue
        chosen.append(line)
    return chosen


def describe_engine(sections, task):
    engine = " ".join(task_lines(sections.get("engines", []), task))
    options = dict(
        line.split(None, 1) for line in task_lines(sections.get("options", []), task)
    )
    mode = options.get("mode", "")
    depth = options.get("depth", "20")
    if mode == "bmc":
        return engine, "BMC depth %s" % depth
    if engine.startswith("smtbmc"):
        return engine, "unbounded (k-induction, k=%s)" % depth
    return engine, "unbounded"


# Known failing properties: formal, unit, task, property, reason
def load_known_failures(path):
    known = {}
    with open(path) as handle:
        for line in handle:
            fields = line.split(None, 4)
            if fields and fields[0] == "formal":
                if len(fields) < 5:
                    raise SystemExit("%s: a formal failure needs unit, task, property and "
                                     "reason: %s" % (path, line.strip()))
                known[tuple(fields[1:4])] = fields[4].strip()
    return known


# -----------------------------------------------------------------------------
# Proof runs
# -----------------------------------------------------------------------------
def run_task(build_dir, sby_file, task):
    unit = sby_file[len("btp_"):-len(".sby")]
    # Each task gets its own status database, because parallel runs that
    # share one fail on the database lock.
    prefix = os.path.join(build_dir, "%s_%s" % (unit, task), unit)
    workdir = "%s_%s" % (prefix, task)
    start = time.time()
    with open(os.path.join(build_dir, "%s_%s.log" % (unit, task)), "w") as log:
        subprocess.run(
            ["sby", "-f", "--prefix", prefix, sby_file, task],
            cwd=FORMAL_DIR,
            stdout=log,
            stderr=subprocess.STDOUT,
            env=dict(os.environ, TMPDIR="/tmp"),
        )
    seconds = time.time() - start

    verdict = "ERROR"
    status_path = os.path.join(workdir, "status")
    if os.path.exists(status_path):
        with open(status_path) as handle:
            verdict = (handle.read().split() or ["ERROR"])[0]

    report = subprocess.run(
        ["sby", "--statusfmt", "csv", "--latest", workdir],
        cwd=FORMAL_DIR,
        capture_output=True,
        text=True,
    )
    properties = []
    for row in csv.DictReader(io.StringIO(report.stdout)):
        if row.get("task_name") == task and row.get("kind") == "ASSERT":
            properties.append((row["name"].split(".")[-1], row["status"]))
    return unit, task, verdict, properties, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--units", nargs="*", help="readout framer fir control")
    args = parser.parse_args()

    build_dir = os.path.abspath(args.build_dir)
    os.makedirs(build_dir, exist_ok=True)

    runs = []
    for sby_file in SBY_FILES:
        if args.units and sby_file[len("btp_"):-len(".sby")] not in args.units:
            continue
        sections = read_sections(os.path.join(FORMAL_DIR, sby_file))
        for task in sections["tasks"]:
            runs.append((sby_file, task, describe_engine(sections, task)))

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_task, build_dir, sby_file, task) for sby_file, task, _ in runs]
        results = [future.result() for future in futures]

    # A task counts as a known failure only when it failed on listed properties
    known = load_known_failures(KNOWN_FAILURES)
    failed = 0
    known_failed = 0
    for (_, _, (engine, depth)), (unit, task, verdict, properties, seconds) in zip(runs, results):
        failing = [name for name, status in properties if status == "FAIL"]
        listed = verdict == "FAIL" and failing and all(
            (unit, task, name) in known for name in failing)
        if listed:
            known_failed += 1
        elif verdict != "PASS" or not properties:
            failed += 1
        if not properties:
            properties = [("(no property reported)", verdict)]
        for name, status in properties:
            result = status if verdict == "PASS" else "%s (task %s)" % (status, verdict)
            if (unit, task, name) in known and status == "FAIL":
                result += " known"
            print("%-8s %-12s %-24s %-13s %-30s %-24s %5.0f s" %
                  (unit, task, name, engine, depth, result, seconds))
        for name in failing:
            if (unit, task, name) in known:
                print("known failure %s %s %s: %s" % (unit, task, name, known[(unit, task, name)]))

    proved = len(results) - failed - known_failed
    print("FORMAL %s: %d of %d tasks proved, %d failed on known issues" %
          ("PASSED" if failed == 0 else "FAILED", proved, len(results), known_failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
