#!/usr/bin/env python3
# =============================================================================
# cov_report.py : coverage figures and cover points from Verilator data
# =============================================================================
"""Merges the coverage data of the runs with verilator_coverage and checks it.

Line coverage counts the Verilator line points of rtl/*.sv. Branch coverage
counts the Verilator branch points (both arms of every if and of every
conditional operator) and the case-item line points of the same files. A
point is identified by file, line, column and kind, so the instances of a
module and the builds that contain it share one point. Cover points are the
cover properties of dv/cov, named by module and label without the instance
path. The run fails on any test failure, missing or stray data, unparsed
line, stale exclusion, cover point missing from the test plan or not hit, and
on figures below the targets.
"""

import argparse
import glob
import os
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
RTL_FILE = re.compile(r"^rtl/[^/]+\.sv$")
COVER_FILE = re.compile(r"^dv/cov/[^/]+\.sv$")
COVER_NAME = re.compile(r"^(?:.*\.)?u_cov_\w+\.(.+)$")
PLAN_ROW = re.compile(r"^``(ptd_cov_\w+\.[^`]+)``\s")
DATA_LINE = re.compile(r"^C '(.*)' (\d+)$")
BUILD_NAME = "cov"


def fail(errors, text):
    errors.append(text)
    print(f"FAIL {text}")


def target_of(command):
    """Test target of a run, from the path of its binary under the build."""
    binary = command.split()[0] if command.split() else ""
    parts = os.path.normpath(binary).split(os.sep)
    if BUILD_NAME not in parts[:-1]:
        return None
    unit = parts[parts.index(BUILD_NAME) + 1]
    return "test-top" if unit.startswith("tb_") else f"test-{unit}"


def run_label(command):
    """Target and test of a run, for the table of cover points."""
    words = command.split()
    target = target_of(command) or "?"
    for word in words[1:]:
        for prefix in ("+test=", "+vectors=", "+cases=", "+seed="):
            if word.startswith(prefix):
                value = os.path.basename(word[len(prefix):])
                return f"{target} {os.path.splitext(value)[0]}"
    return target


def cover_module(point):
    """Module of a cover point; a parameterized copy carries a suffix."""
    return point.get("page", "").split("/")[-1].split("__")[0]


def cover_hits(path):
    """Cover points that one run hit."""
    hits = set()
    with open(path) as handle:
        for raw in handle:
            if "dv/cov/" not in raw:
                continue
            match = DATA_LINE.match(raw.rstrip("\n"))
            if not match or int(match.group(2)) == 0:
                continue
            point = parse_point(match.group(1))
            name = COVER_NAME.match(point.get("h", ""))
            if point.get("t") == "user" and name:
                hits.add(f"{cover_module(point)}.{name.group(1)}")
    return hits


def parse_point(key):
    fields = {}
    for item in key.split("\x01"):
        if not item:
            continue
        name, _, value = item.partition("\x02")
        fields[name] = value
    return fields


def read_exclusions(path, errors):
    """Rows of file | source text | reason; the text pins the line."""
    rows = []
    if not os.path.exists(path):
        fail(errors, f"no exclusion file {path}")
        return rows
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            parts = [p.strip() for p in line.split("|")]
            if len(parts) != 3 or not all(parts):
                fail(errors, f"{path}:{number}: unparsed exclusion")
                continue
            rows.append({"file": parts[0], "text": parts[1], "reason": parts[2], "used": 0})
    return rows


def read_known(path):
    """Known failures: run or target name and the text its failure carries."""
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split(None, 1)
                if words and not words[0].startswith("#"):
                    known[words[0]] = words[1].strip() if len(words) > 1 else ""
    return known


def failed_as_known(known, label, build, summary_logs):
    """A listed run excused only when it failed with the text of its entry.

    A top-level run is judged by the first line of its result file, any
    other target by the first FAIL line of its log.
    """
    target, _, name = label.partition(" ")
    if target == "test-top":
        expected = known.get(name, "")
        path = os.path.join(build, "top", f"{name}.result")
        prefix = f"FAIL {name}: "
    else:
        expected = known.get(target, "")
        path = os.path.join(summary_logs, f"{target}.log")
        prefix = "FAIL"
    if not expected:
        return False
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        first = next((line for line in handle if line.startswith(prefix)), "")
    return expected in first[len(prefix):]


def source_line(cache, path, number):
    if path not in cache:
        with open(path) as handle:
            cache[path] = handle.read().splitlines()
    lines = cache[path]
    return lines[number - 1].strip() if 0 < number <= len(lines) else ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--summary", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--top-list", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--no-rtl", default="")
    parser.add_argument("--stops", default="")
    args = parser.parse_args()
    errors = []
    global BUILD_NAME
    BUILD_NAME = os.path.basename(os.path.normpath(args.build))

    # Test results
    targets = []
    if not os.path.exists(args.summary):
        fail(errors, f"no test summary {args.summary}")
    else:
        with open(args.summary) as handle:
            for line in handle:
                result, _, target = line.strip().partition(" ")
                target = target.strip()
                targets.append(target)
                if result not in ("PASS", "XFAIL", "XPASS"):
                    fail(errors, f"{target}: {result}")
    if not targets:
        fail(errors, "no test target ran")
    if os.path.exists("coverage.dat"):
        fail(errors, "coverage.dat in the working directory, a run wrote no named file")

    known = read_known(args.known)
    summary_logs = os.path.splitext(args.summary)[0]
    no_rtl = set(args.no_rtl.split())
    stops = {stop.replace(":", " ", 1) for stop in args.stops.split()}

    # Data files. An empty file is a run that stopped before writing its data,
    # which only the listed checker runs and known failures may do.
    data_files = []
    contributed = set()
    labels = {}
    for path in sorted(glob.glob(os.path.join(args.data, "run_*.dat"))):
        command_path = path[:-4] + ".cmd"
        command = open(command_path).read().strip() if os.path.exists(command_path) else ""
        if not command:
            fail(errors, f"{path}: no command line beside the data")
            continue
        label = run_label(command)
        if os.path.getsize(path) == 0:
            if label in stops:
                print(f"stopped as expected, no data: {label}")
            elif failed_as_known(known, label, args.build, summary_logs):
                print(f"known failure stopped, no data: {label}")
            else:
                fail(errors, f"{label}: run stopped without writing its data")
            continue
        data_files.append(path)
        contributed.add(target_of(command))
        labels[path] = label
    for target in targets:
        if target not in contributed and target not in no_rtl:
            fail(errors, f"{target}: no coverage data")

    # Every top-level run of the list leaves its own data
    if "test-top" in targets:
        top_runs = []
        with open(args.top_list) as handle:
            for line in handle:
                words = line.split()
                if words and not words[0].startswith("#"):
                    top_runs.append(words[0])
        seen = set(labels.values())
        for name in top_runs:
            label = f"test-top {name}"
            if label not in seen and not failed_as_known(known, label, args.build, summary_logs):
                fail(errors, f"test-top {name}: no coverage data")
    print(f"runs with data: {len(data_files)}")
    if not data_files:
        fail(errors, "no coverage data")
        return 1

    # Merge with the standard tool, and annotate the sources for reading
    merged = os.path.join(args.build, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data_files, check=True,
                   stdout=subprocess.DEVNULL)
    annotate = os.path.join(args.build, "annotate")
    subprocess.run(["verilator_coverage", "--annotate", annotate, merged], check=True,
                   stdout=subprocess.DEVNULL)

    # Points
    code_points = {}
    cover_points = {}
    with open(merged) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = DATA_LINE.match(line)
            if not match:
                fail(errors, f"{merged}:{number}: unparsed line")
                continue
            point = parse_point(match.group(1))
            count = int(match.group(2))
            path = os.path.normpath(point.get("f", ""))
            kind = point.get("t", "")
            if RTL_FILE.match(path) and kind in ("line", "branch"):
                key = (path, int(point.get("l", 0)), point.get("n", ""), kind, point.get("o", ""))
                code_points[key] = code_points.get(key, 0) + count
            elif COVER_FILE.match(path) and kind == "user":
                name = COVER_NAME.match(point.get("h", ""))
                if not name:
                    fail(errors, f"{merged}:{number}: cover point outside a cover module")
                    continue
                full = f"{cover_module(point)}.{name.group(1)}"
                cover_points[full] = cover_points.get(full, 0) + count

    # Exclusions
    exclusions = read_exclusions(args.exclusions, errors)
    cache = {}
    line_hit = line_all = branch_hit = branch_all = 0
    missed = {}
    for (path, line, _, kind, comment), count in code_points.items():
        text = source_line(cache, path, line)
        excluded = None
        for row in exclusions:
            if row["file"] == path and row["text"] == text:
                excluded = row
                break
        if excluded:
            excluded["used"] += 1
            continue
        is_line = kind == "line"
        is_branch = kind == "branch" or (kind == "line" and comment == "case")
        if is_line:
            line_all += 1
            line_hit += count > 0
        if is_branch:
            branch_all += 1
            branch_hit += count > 0
        if count == 0:
            missed.setdefault(path, []).append(line)
    for row in exclusions:
        if not row["used"]:
            fail(errors, f"exclusion matches no point: {row['file']} | {row['text']}")
        else:
            print(f"excluded {row['used']} points: {row['file']} | {row['text']} | {row['reason']}")

    line_pct = 100.0 * line_hit / line_all if line_all else 0.0
    branch_pct = 100.0 * branch_hit / branch_all if branch_all else 0.0

    print("\nPoints not reached, by file:")
    for path in sorted(missed):
        lines = sorted(set(missed[path]))
        print(f"  {path}: {len(missed[path])} points, lines {' '.join(map(str, lines))}")

    # Cover points against the test plan
    planned = []
    if not os.path.exists(args.plan):
        fail(errors, f"no test plan {args.plan}")
    else:
        with open(args.plan) as handle:
            for line in handle:
                match = PLAN_ROW.match(line)
                if match:
                    planned.append(match.group(1))
    hit_by = {}
    for path in data_files:
        for name in cover_hits(path):
            hit_by.setdefault(name, set()).add(labels[path])

    print("\nCover points:")
    for name in sorted(set(planned) | set(cover_points)):
        count = cover_points.get(name)
        if name not in planned:
            fail(errors, f"cover point {name} is not in the test plan")
        if count is None:
            fail(errors, f"cover point {name} of the test plan is not in the data")
        elif count == 0:
            fail(errors, f"cover point {name} not hit")
        else:
            tests = sorted(hit_by.get(name, ()))
            shown = ", ".join(tests[:3]) + (f" and {len(tests) - 3} more" if len(tests) > 3 else "")
            print(f"  hit {count:>9}  {name}  ({shown})")

    print(f"\nline coverage   {line_hit}/{line_all} = {line_pct:.2f}% (target {LINE_TARGET}%)")
    print(f"branch coverage {branch_hit}/{branch_all} = {branch_pct:.2f}% (target {BRANCH_TARGET}%)")
    hit_points = sum(1 for c in cover_points.values() if c > 0)
    print(f"cover points    {hit_points}/{len(cover_points)} hit")
    if line_pct < LINE_TARGET:
        fail(errors, f"line coverage {line_pct:.2f}% below {LINE_TARGET}%")
    if branch_pct < BRANCH_TARGET:
        fail(errors, f"branch coverage {branch_pct:.2f}% below {BRANCH_TARGET}%")

    print("FAIL coverage" if errors else "PASS coverage")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
