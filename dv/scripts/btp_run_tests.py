#!/usr/bin/env python3
# =============================================================================
# btp_run_tests.py : run the simulation tests of both builds
# =============================================================================

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

KNOWN_FAILURES = "dv/tests/known_failures.txt"
WALL_LIMIT_S = 900
wall_limit = WALL_LIMIT_S
UNIT_TESTS = {
    "fir_unit": "fir_obj/Vbtp_fir_tb",
    "readout_unit": "readout_obj/Vbtp_readout_tb",
}

# Longest runs, longest first. They start before the rest, large build first,
# so that none of them is left to run alone at the end of the step.
LONG_TESTS = ["soak", "raw_load", "random", "raw_freeze", "playback", "pulses", "playback_resets"]

# Randomized tests that a full run starts once per fixed seed, each under the
# name test_seedN. Run alone with --only, they take --seed.
FIXED_SEEDS = {"soak": [1, 2, 3]}


def load_known_failures(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if fields[0] in ("mutant", "coverage", "formal"):
                continue
            if len(fields) < 3:
                raise SystemExit(f"{path}: a known failure needs build, test and reason: {line}")
            known[(fields[0], fields[1])] = fields[2]
    return known


def list_tests(binary):
    # A coverage build writes its data at exit, here to nowhere
    result = subprocess.run([binary, "+list_tests", f"+verilator+coverage+file+{os.devnull}"],
                            capture_output=True, text=True, timeout=120, check=False)
    names = re.findall(r"^TEST_NAME (\S+)$", result.stdout, re.MULTILINE)
    if result.returncode != 0 or not names:
        raise SystemExit(f"{binary} +list_tests gave no test names (exit {result.returncode})")
    return names


def seeded_name(name, seed):
    return f"{name}_seed{seed}"


def base_name(name):
    return re.sub(r"_seed\d+$", "", name)


def start_rank(job):
    build, name = job[0], base_name(job[1])
    rank = LONG_TESTS.index(name) if name in LONG_TESTS else len(LONG_TESTS)
    return rank, build != "large"


def run_one(job):
    build, name, command, log_path, pass_pattern = job
    start = time.monotonic()
    try:
        result = subprocess.run(command, capture_output=True, text=True,
                                timeout=wall_limit, check=False)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace") if isinstance(
            expired.stdout, bytes) else (expired.stdout or "")
        output += f"\nwall-clock limit of {wall_limit} s reached\n"
        code = -1
    with open(log_path, "w", encoding="utf-8") as handle:
        handle.write(" ".join(command) + "\n")
        handle.write(output)
    passed = code == 0 and re.search(pass_pattern, output, re.MULTILINE) is not None
    return build, name, passed, output, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--builds", nargs="+", required=True)
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", nargs="*", default=[])
    parser.add_argument("--strict", action="store_true",
                        help="count known failures as failures (mutant runs)")
    parser.add_argument("--coverage", action="store_true",
                        help="run the coverage builds and keep one data file per test")
    parser.add_argument("--seeds", nargs="*", type=int, default=[],
                        help="run each selected top-level test once per seed")
    parser.add_argument("--plusargs", nargs="*", default=[],
                        help="extra plusargs of the top-level tests, without the plus")
    parser.add_argument("--wall-limit", type=int, default=WALL_LIMIT_S,
                        help="wall-clock limit of one run in seconds")
    args = parser.parse_args()
    global wall_limit
    wall_limit = args.wall_limit
    prefix = "cov_" if args.coverage else ""

    known = {} if args.strict else load_known_failures(KNOWN_FAILURES)
    jobs = []

    # Job list
    for build in args.builds:
        build_dir = os.path.join(args.build_dir, build)
        vectors = os.path.join(build_dir, "vectors")
        logs = os.path.join(build_dir, "logs")
        os.makedirs(logs, exist_ok=True)
        coverage_dir = os.path.join(build_dir, "coverage")
        if args.coverage:
            shutil.rmtree(coverage_dir, ignore_errors=True)
            os.makedirs(coverage_dir)
        tb = os.path.join(build_dir, prefix + "obj", "Vbtp_tb")
        wanted_top = not args.only or any(name not in UNIT_TESTS for name in args.only)
        top_names = list_tests(tb) if wanted_top else []
        for name in top_names:
            if args.only and name not in args.only:
                continue
            if args.seeds:
                runs = [(seeded_name(name, seed), seed) for seed in args.seeds]
            elif name in FIXED_SEEDS and not args.only:
                runs = [(seeded_name(name, seed), seed) for seed in FIXED_SEEDS[name]]
            else:
                runs = [(name, args.seed)]
            for run_name, seed in runs:
                command = [tb, f"+test={name}", f"+seed={seed}", f"+vectors={vectors}",
                           "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
                command += [f"+{plusarg}" for plusarg in args.plusargs]
                if args.coverage:
                    command.append(f"+verilator+coverage+file+{coverage_dir}/{run_name}.dat")
                jobs.append((build, run_name, command, os.path.join(logs, f"{run_name}.log"),
                             rf"^TEST PASSED {re.escape(name)}\b"))
        for name, binary in UNIT_TESTS.items():
            if args.only and name not in args.only:
                continue
            command = [os.path.join(build_dir, prefix + binary), f"+vectors={vectors}",
                       f"+seed={args.seed}", "+verilator+rand+reset+2",
                       f"+verilator+seed+{args.seed}"]
            if args.coverage:
                command.append(f"+verilator+coverage+file+{coverage_dir}/{name}.dat")
            jobs.append((build, name, command, os.path.join(logs, f"{name}.log"),
                         rf"^TEST PASSED {name}\b"))

    # Run
    order = {(job[0], job[1]): index for index, job in enumerate(jobs)}
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, job) for job in sorted(jobs, key=start_rank)]
        for future in concurrent.futures.as_completed(futures):
            build, name, passed, output, seconds = future.result()
            results.append((build, name, passed, output))
            state = "PASS" if passed else "FAIL"
            if not passed and (build, name) in known:
                state = "KNOWN"
            print(f"{state:5} {build:5} {name:16} {seconds:6.0f} s", flush=True)
    results.sort(key=lambda result: order[(result[0], result[1])])

    # Test list of the coverage run, which the coverage report checks
    if args.coverage:
        for build in args.builds:
            path = os.path.join(args.build_dir, build, "coverage", "tests.txt")
            with open(path, "w", encoding="utf-8") as handle:
                for result_build, name, passed, _ in results:
                    if result_build == build:
                        handle.write(f"{name} {'passed' if passed else 'failed'}\n")

    # Verdicts of a full run, which the mutant runner takes for the unmutated RTL
    if not args.only:
        for build in args.builds:
            path = os.path.join(args.build_dir, build, "results.txt")
            with open(path, "w", encoding="utf-8") as handle:
                handle.write(f"seed {args.seed}\n")
                for result_build, name, passed, _ in results:
                    if result_build == build:
                        handle.write(f"{name} {'passed' if passed else 'failed'}\n")

    # Measured figures
    print()
    for build, name, passed, output in results:
        for line in output.splitlines():
            if line.startswith(("STATS ", "LATENCY ", "ACCURACY ", "MAXDIFF ")):
                print(f"{build:5} {name:12} {line}")

    # Summary
    failed = [(b, n) for b, n, p, _ in results if not p and (b, n) not in known]
    known_failed = [(b, n) for b, n, p, _ in results if not p and (b, n) in known]
    fixed = [(b, n) for b, n, p, _ in results if p and (b, n) in known]
    passed = sum(1 for _, _, p, _ in results if p)
    print()
    for build, name in known_failed:
        print(f"known failure: {build} {name}: {known[(build, name)]}")
    for build, name in fixed:
        print(f"listed as a known failure but passed: {build} {name}")
    for build, name in failed:
        print(f"failed: {build} {name} (log in {args.build_dir}/{build}/logs/{name}.log)")
    if args.seeds:
        for build in args.builds:
            for name in sorted({base_name(n) for b, n, _, _ in results if b == build}):
                runs = [p for b, n, p, _ in results if b == build and base_name(n) == name]
                print(f"{build} {name}: {sum(runs)} of {len(runs)} seeds passed")
    print(f"tests: {passed} passed, {len(failed)} failed")
    if known_failed:
        print(f"known failures, not counted as failed: {len(known_failed)}")
    return 1 if failed or not results else 0


if __name__ == "__main__":
    sys.exit(main())
