#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : routed nets, DRC and slack of each laid-out unit
# =============================================================================
import argparse
import re
import subprocess
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SIGNOFF = {
    "design": re.compile(r"design (\S+)$"),
    "parasitics": re.compile(r"parasitics (spef|global_routing)$"),
    "latency": re.compile(r"latency (\d+) late (\d+\.\d) early (\d+\.\d)$"),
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
    if "nets" not in values or "latency" not in values or len(slack) != 2 * len(CORNERS):
        raise ValueError(f"{path}: nets, latency or slack lines missing")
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


# =============================================================================
# Tree of each row against the release
# =============================================================================
ROOT = Path(__file__).resolve().parent.parent
EQUIV_LINE = re.compile(r"equiv: (\S+) ([0-9a-f]{7,40}) ([0-9a-f]{40}) PASS \(.*\)$")


def git(*args):
    result = subprocess.run(["git", "-C", str(ROOT), *args], capture_output=True, text=True,
                            check=False)
    if result.returncode > 1:
        raise ValueError(f"git {' '.join(args)}: {result.stderr.strip()}")
    return result


def commit_of(name):
    result = git("rev-parse", "--verify", "--quiet", f"{name}^{{commit}}")
    if result.returncode:
        raise ValueError(f"no commit {name}")
    return result.stdout.strip()


# The logic files are those the flow reads for the piece: the RTL file list,
# the macro RAM wrappers, the piece's own wrapper, the cut, the flop map and
# config.mk. The other wrappers are read as well but elaborate other tops.
# The layout files add the constraints with the piece's own port arrivals,
# the clock-tree hook and the macro placement. The sign-off script is judged
# on its own tree (judge.txt).
def piece_files(piece, *trees):
    logic = {"rtl/ptd_default.f", "rtl/asap7", f"syn/{piece}.sv", "syn/cut.tcl",
             "syn/dff_map.v", "syn/config.mk"}
    for tree in trees:
        listed = git("show", f"{tree}:rtl/ptd_default.f")
        if listed.returncode:
            raise ValueError(f"no rtl/ptd_default.f in {tree}")
        logic.update(line.strip() for line in listed.stdout.splitlines() if line.strip())
    layout = {"syn/constraint.sdc", f"syn/budget/{piece}.tcl", "syn/cts_latency.tcl",
              f"syn/{piece}_macros.tcl"}
    return sorted(logic), sorted(layout)


def changed_files(old, new, files):
    result = git("diff", "--name-only", old, new, "--", *files)
    return result.stdout.split()


def read_equiv(path, piece, tree):
    if not path.is_file():
        return None
    lines = path.read_text().splitlines()
    match = EQUIV_LINE.match(lines[-1]) if len(lines) == 1 else None
    if not match or match.group(1) != piece:
        raise ValueError(f"{path}: unparsed proof line")
    if not commit_of(tree).startswith(commit_of(match.group(2))):
        raise ValueError(f"{path}: proof of tree {match.group(2)}, layout of {tree}")
    return match.group(3)


# A row passes on the release tree itself, on a tree without a change in the
# files of its piece, or on a proof from reset (equiv.txt, kept by
# scripts/equiv_piece.sh) of its tree against a proof tree whose logic files
# match the release, when its layout files match the release as well.
# Returns the note of the tree column and the reason of a failure.
def judge_tree(piece, tree, release, equiv_path):
    if tree.endswith("-modified"):
        return "", f"tree {tree} was not a commit"
    tree_commit = commit_of(tree)
    if tree_commit == release:
        return "", None
    logic, layout = piece_files(piece, tree_commit, release)
    layout_changed = changed_files(tree_commit, release, layout)
    changed = layout_changed + changed_files(tree_commit, release, logic)
    if not changed:
        return "same", None
    proof = read_equiv(equiv_path, piece, tree)
    if proof is None:
        return "", f"tree {tree} is not the release, changed {' '.join(changed[:4])}" + \
            (" ..." if len(changed) > 4 else "") + ", no proof from reset"
    logic_changed = changed_files(proof, release, piece_files(piece, proof, release)[0])
    if layout_changed or logic_changed:
        return "", f"tree {tree} proven against {proof[:7]}, changed since " + \
            " ".join((layout_changed + logic_changed)[:4])
    return f"eq {proof[:7]}", None


# Words of a Tcl script without its comment lines
def script_tokens(tree, path):
    result = git("show", f"{tree}:{path}")
    if result.returncode:
        raise ValueError(f"no {path} in {tree}")
    lines = (line for line in result.stdout.splitlines() if not line.lstrip().startswith("#"))
    return " ".join(lines).split()


# The sign-off script that wrote signoff.rpt must be the release's own, up to
# comments and white space
def judge_script(judge, release):
    if judge.endswith("-modified"):
        return f"judged by a sign-off script of no commit ({judge})"
    script = "syn/signoff.tcl"
    if script_tokens(commit_of(judge), script) != script_tokens(release, script):
        return f"judged by the sign-off script of {judge}, changed since"
    return None


def main():
    parser = argparse.ArgumentParser(description="layout table of the kept reports")
    parser.add_argument("--release", default="HEAD")
    parser.add_argument("kept")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    kept = Path(args.kept)
    release = commit_of(args.release)
    failed = False

    # Table
    heading = ["unit", "cells", "nets", "routed", "drc"]
    heading += [f"{check} {corner}" for corner in CORNERS for check in ("setup", "hold")]
    heading += ["tree", "h:mm", "peak GB"]
    print(f"release {release[:7]}")
    print(f"{heading[0]:<24}" + "".join(f"{h:>10}" for h in heading[1:]))
    for unit in args.units:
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
            judge = read_tree(reports / "judge.txt")
            judge_fault = judge_script(judge, release)
            note, tree_fault = judge_tree(unit, tree, release, reports / "equiv.txt")
        except (OSError, ValueError) as error:
            print(f"{unit:<24}  FAIL {error}")
            failed = True
            continue
        figures = [unit, cells, nets, routed, drc]
        figures += [f"{slack[(check, corner)]:.1f}" for corner in CORNERS
                    for check in ("setup", "hold")]
        figures += [tree, f"{seconds // 3600}:{seconds // 60 % 60:02d}", f"{peak_kb / 1048576:.1f}"]

        # Reasons
        faults = []
        if routed != nets:
            faults.append(f"{nets - routed} nets unrouted")
        if drc:
            faults.append(f"{drc} DRC violations")
        faults += [f"{check} {corner} {value:.1f} ps" for (check, corner), value in slack.items()
                   if value < 0.0]
        if tree_fault:
            faults.append(tree_fault)
        if judge_fault:
            faults.append(judge_fault)
        failed |= bool(faults)
        print(f"{unit:<24}" + "".join(f"{str(f):>10}" for f in figures[1:]) +
              (f"  FAIL {'; '.join(faults)}" if faults else f"  pass {note}".rstrip()))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
