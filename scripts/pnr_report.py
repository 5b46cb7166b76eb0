#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : routed nets, DRC and slack of each laid-out unit
# =============================================================================
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SIGNOFF = {
    "design": re.compile(r"design (\S+)$"),
    "parasitics": re.compile(r"parasitics (spef|global_routing)$"),
    "nets": re.compile(r"nets (\d+) routed (\d+)$"),
    "slack": re.compile(r"(setup|hold) (WC|BC) (-?\d+(?:\.\d+)?)$"),
}
CELLS_LINE = re.compile(r"\s*(\d+)\s+\S+\s+cells$")
DRC_LINE = re.compile(r"(violation type: .*|\s+srcs: .*|\s+(comment|congestion information): .*|"
                      r"\s+bbox = .* on Layer \S+|\s*)$")


def read_signoff(path):
    values = {}
    for line in path.read_text().splitlines():
        for key, pattern in SIGNOFF.items():
            match = pattern.match(line)
            if match:
                values.setdefault(key, []).append(match.groups())
                break
        else:
            raise ValueError(f"{path}: unparsed line: {line!r}")
    slack = {(check, corner): float(value) for check, corner, value in values.get("slack", [])}
    if "nets" not in values or len(slack) != 2 * len(CORNERS):
        raise ValueError(f"{path}: nets or slack lines missing")
    nets, routed = map(int, values["nets"][0])
    return nets, routed, slack


def read_cells(path):
    counts = [int(match.group(1)) for match in map(CELLS_LINE.match, path.read_text().splitlines())
              if match]
    if not counts:
        raise ValueError(f"{path}: no cell count")
    return counts[0]


def read_drc(path):
    count = 0
    for line in path.read_text().splitlines():
        if not DRC_LINE.match(line):
            raise ValueError(f"{path}: unparsed line: {line!r}")
        count += line.startswith("violation type:")
    return count


STEP_LINE = re.compile(r"(\S+\.log):Elapsed time: (?:(\d+):)?(\d+):(\d+)(?:\.\d+)?\[h:\]min:sec\. "
                       r"CPU time: user \S+ sys \S+ \(\d+%\)\. Peak memory: (\d+)KB\.$")
TREE_LINE = re.compile(r"([0-9a-f]{7,40}(?:-modified)?)$")


def read_steps(path):
    seconds = 0
    peak_kb = 0
    for line in path.read_text().splitlines():
        match = STEP_LINE.match(line)
        if not match:
            raise ValueError(f"{path}: unparsed line: {line!r}")
        hours, minutes, secs = (int(v or 0) for v in match.group(2, 3, 4))
        seconds += 3600 * hours + 60 * minutes + secs
        peak_kb = max(peak_kb, int(match.group(5)))
    if not seconds:
        raise ValueError(f"{path}: no flow step")
    return seconds, peak_kb


def read_tree(path):
    lines = path.read_text().splitlines()
    if len(lines) != 1 or not TREE_LINE.match(lines[0]):
        raise ValueError(f"{path}: unparsed tree line")
    return lines[0]


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py SIGNOFF_DIR UNIT...")
    kept = Path(sys.argv[1])
    failed = False

    # Table
    heading = ["unit", "cells", "nets", "routed", "drc"]
    heading += [f"{check} {corner}" for corner in CORNERS for check in ("setup", "hold")]
    heading += ["tree", "h:mm", "peak GB"]
    print(f"{heading[0]:<24}" + "".join(f"{h:>10}" for h in heading[1:]))
    for unit in sys.argv[2:]:
        reports = kept / unit
        if not reports.is_dir():
            print(f"{unit:<24}  FAIL no kept reports")
            failed = True
            continue
        try:
            cells = read_cells(reports / "synth_stat.txt")
            nets, routed, slack = read_signoff(reports / "signoff.rpt")
            drc = read_drc(reports / "5_route_drc.rpt")
            seconds, peak_kb = read_steps(reports / "steps.txt")
            tree = read_tree(reports / "tree.txt")
        except (OSError, ValueError) as error:
            print(f"{unit:<24}  FAIL {error}")
            failed = True
            continue
        figures = [unit, cells, nets, routed, drc]
        figures += [f"{slack[(check, corner)]:.1f}" for corner in CORNERS
                    for check in ("setup", "hold")]
        figures += [tree, f"{seconds // 3600}:{seconds // 60 % 60:02d}", f"{peak_kb / 1048576:.1f}"]
        passed = routed == nets and drc == 0 and min(slack.values()) >= 0.0
        failed |= not passed
        print(f"{unit:<24}" + "".join(f"{str(f):>10}" for f in figures[1:]) +
              ("  pass" if passed else "  FAIL"))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
