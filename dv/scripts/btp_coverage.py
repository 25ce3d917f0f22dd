#!/usr/bin/env python3
# =============================================================================
# btp_coverage.py : RTL line, branch and cover-point report
# =============================================================================

import argparse
import fnmatch
import os
import subprocess
import sys

GOAL_PERCENT = 90.0
WAIVERS = "dv/coverage_waivers.txt"
KNOWN_ISSUES = "dv/tests/known_failures.txt"
COVER_FILE = "dv/tb/btp_cover.sv"
WORST_FILES = 8

# Decision arms among Verilator's coverage points: both arms of every if,
# else-if and ?: and every case item
BRANCH_COMMENTS = ("if", "else", "elsif", "case", "cond_then", "cond_else")


def load_waivers(path):
    waivers = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = line.split(None, 1)
            if len(fields) < 2:
                raise SystemExit(f"{path}:{number}: an exclusion needs a reason: {line}")
            where = fields[0]
            pattern, _, lines = where.partition(":")
            if lines:
                first, _, last = lines.partition("-")
                span = (int(first), int(last or first))
            else:
                span = (1, 10**9)
            waivers.append({"text": where, "pattern": pattern, "span": span, "used": 0})
    return waivers


def waived(waivers, path, line):
    for waiver in waivers:
        if fnmatch.fnmatch(path, waiver["pattern"]) and \
                waiver["span"][0] <= line <= waiver["span"][1]:
            waiver["used"] += 1
            return True
    return False


def load_known_issues(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            fields = line.split(None, 3)
            if len(fields) == 4 and fields[0] == "coverage":
                known[(fields[1], fields[2])] = fields[3].strip()
    return known


def is_rtl(path):
    return path.startswith("rtl/") and not path.startswith("rtl/sva/")


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            body, _, count = line.rstrip("\n").rpartition("' ")
            fields = {}
            for item in body[3:].split("\x01"):
                key, sep, value = item.partition("\x02")
                if sep:
                    fields[key] = value
            fields["count"] = int(count)
            points.append(fields)
    return points


def read_info_lines(path):
    lines = {}
    current = None
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.strip()
            if line.startswith("SF:"):
                current = os.path.relpath(line[3:]) if os.path.isabs(line[3:]) else line[3:]
            elif line.startswith("DA:") and current is not None:
                number, count = line[3:].split(",")[:2]
                key = (current, int(number))
                lines[key] = lines.get(key, 0) + int(count)
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report_build(build, build_dir, waivers, known):
    coverage_dir = os.path.join(build_dir, build, "coverage")
    problems = []
    listed = []

    # Data of every test of the run
    manifest = os.path.join(coverage_dir, "tests.txt")
    if not os.path.exists(manifest):
        print(f"{build}: no coverage run found ({manifest} missing)")
        return ["no coverage run"], []
    data_files = []
    with open(manifest, encoding="utf-8") as handle:
        for line in handle:
            name, state = line.split()
            path = os.path.join(coverage_dir, f"{name}.dat")
            if os.path.exists(path):
                data_files.append(path)
            elif state == "passed":
                problems.append(f"passed test {name} wrote no coverage data")
            else:
                print(f"{build}: test {name} failed and wrote no coverage data, "
                      "so its coverage is not counted")
    if not data_files:
        return problems + ["no coverage data"], []

    # Merge and export with verilator_coverage
    merged = os.path.join(coverage_dir, "merged.dat")
    info = os.path.join(coverage_dir, "merged.info")
    subprocess.run(["verilator_coverage", "--write", merged] + data_files, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", info, merged], check=True,
                   stdout=subprocess.DEVNULL)
    points = read_points(merged)
    info_lines = read_info_lines(info)

    # Lines and branches per RTL file
    files = {}
    for (path, number), count in info_lines.items():
        if not is_rtl(path) or waived(waivers, path, number):
            continue
        entry = files.setdefault(path, {"lines": 0, "lines_hit": 0, "branches": {},
                                        "missed_lines": []})
        entry["lines"] += 1
        if count:
            entry["lines_hit"] += 1
        else:
            entry["missed_lines"].append(number)
    for point in points:
        path = point.get("f", "")
        path = os.path.relpath(path) if os.path.isabs(path) else path
        if point.get("t") not in ("line", "branch") or not is_rtl(path):
            continue
        if point.get("o") not in BRANCH_COMMENTS:
            continue
        number = int(point.get("l", "0"))
        if waived(waivers, path, number):
            continue
        entry = files.setdefault(path, {"lines": 0, "lines_hit": 0, "branches": {},
                                        "missed_lines": []})
        key = (number, point.get("n", ""), point.get("o"))
        entry["branches"][key] = entry["branches"].get(key, 0) + point["count"]

    if not files:
        return problems + ["no RTL coverage points found"], []

    total_lines = sum(e["lines"] for e in files.values())
    hit_lines = sum(e["lines_hit"] for e in files.values())
    total_branches = sum(len(e["branches"]) for e in files.values())
    hit_branches = sum(sum(1 for c in e["branches"].values() if c) for e in files.values())
    line_percent = percent(hit_lines, total_lines)
    branch_percent = percent(hit_branches, total_branches)

    print(f"{build}: {len(data_files)} test data files, {len(files)} RTL files")
    print(f"{build}: lines    {hit_lines:6d} of {total_lines:6d}  {line_percent:5.1f} %")
    print(f"{build}: branches {hit_branches:6d} of {total_branches:6d}  {branch_percent:5.1f} %")

    # Worst files
    ranked = sorted(files.items(), key=lambda item: percent(item[1]["lines_hit"],
                                                            item[1]["lines"]))
    print(f"{build}: worst-covered files (lines, branches, first missed lines)")
    for path, entry in ranked[:WORST_FILES]:
        branches = entry["branches"]
        hit = sum(1 for c in branches.values() if c)
        missed = ",".join(str(n) for n in entry["missed_lines"][:8])
        print(f"  {path:40} {percent(entry['lines_hit'], entry['lines']):5.1f} % "
              f"{percent(hit, len(branches)):5.1f} %  {missed}")

    for kind, value in (("lines", line_percent), ("branches", branch_percent)):
        if value >= GOAL_PERCENT:
            continue
        text = f"{kind} at {value:.1f} %, below the goal of {GOAL_PERCENT:.0f} %"
        if (build, kind) in known:
            listed.append(f"{text} (known issue: {known[(build, kind)]})")
        else:
            problems.append(text)

    # Cover points of the test plan
    covers = []
    for point in points:
        if point.get("f") != COVER_FILE:
            continue
        if point.get("t") == "user":
            covers.append((point.get("o", "?"), point["count"]))
        elif point.get("t") == "covergroup":
            covers.append((point.get("h", "?"), point["count"]))
    if not covers:
        problems.append(f"no cover points of {COVER_FILE} in the data")
    hit_covers = sum(1 for _, count in covers if count)
    print(f"{build}: cover points {hit_covers} of {len(covers)} hit")
    for name, count in sorted(covers):
        print(f"  {'hit ' if count else 'MISS'} {count:9d}  {name}")
        if count:
            if (build, f"cover:{name}") in known:
                print(f"  listed as a known issue but hit: {name}")
            continue
        if (build, f"cover:{name}") in known:
            listed.append(f"cover point {name} missed (known issue: "
                          f"{known[(build, 'cover:' + name)]})")
        else:
            problems.append(f"cover point {name} missed")
    return problems, listed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--builds", nargs="+", required=True)
    parser.add_argument("--build-dir", required=True)
    args = parser.parse_args()

    waivers = load_waivers(WAIVERS)
    known = load_known_issues(KNOWN_ISSUES)
    failed = False
    listed_total = 0
    for build in args.builds:
        problems, listed = report_build(build, args.build_dir, waivers, known)
        listed_total += len(listed)
        for text in listed:
            print(f"{build}: {text}")
        for text in problems:
            print(f"{build}: FAILED: {text}")
        failed = failed or bool(problems)
        print()

    for waiver in waivers:
        if not waiver["used"]:
            print(f"exclusion {waiver['text']} matches no coverage point in these builds")
    summary = "FAILED" if failed else "passed"
    if listed_total:
        summary += f", {listed_total} misses listed as known issues"
    print(f"coverage: {summary}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
