#!/usr/bin/env python3
# =============================================================================
# gl_inline_check.py : inlined netlist against the original, by module
# =============================================================================
"""Usage: gl_inline_check.py MODELS ORIGINAL INLINED OUTDIR RAM_MODELS LIBERTY...

Modules are chosen until every cell function of the netlist is covered
(drive strengths of one function share a model body). Child instances are
cut to ports on both sides, and the cells take their Liberty functions.
Every net that both sides name is cut as well, so each cell is proven on
its own inputs. A proof that runs past GL_INLINE_TIMEOUT seconds fails.
"""

import os
import re
import subprocess
import sys
import time

CELL = re.compile(r"^  (\w+_ASAP7_75t_R) ")
CHILD = re.compile(r"^  (\\\S+|\w+) +(\\\S+ |\w+) *\($")


def modules(path):
    """Return {name: text} of every module of a netlist."""
    result = {}
    name = None
    lines = []
    with open(path) as source:
        for line in source:
            if line.startswith("module "):
                name = line.split()[1].split("(")[0]
                lines = [line]
            elif name is not None:
                lines.append(line)
                if line.startswith("endmodule"):
                    result[name] = "".join(lines)
                    name = None
    return result


def cell_types(text):
    return {match.group(1) for match in map(CELL.match, text.splitlines(True)) if match}


def header(text):
    """Return the module line and port declarations of a module."""
    kept = []
    in_header = True
    for line in text.splitlines(True):
        if in_header:
            kept.append(line)
            in_header = not line.rstrip().endswith(");")
        elif re.match(r"\s+(input|output|inout)\b", line):
            kept.append(line)
    return "(* blackbox *)\n" + "".join(kept) + "endmodule\n"


def renamed(text, name):
    first, rest = text.split("\n", 1)
    return re.sub(r"^module (\\\S+|\w+)", "module " + name, first) + "\n" + rest


def main():
    if len(sys.argv) < 7:
        sys.exit("usage: gl_inline_check.py MODELS ORIGINAL INLINED OUTDIR RAM_MODELS LIBERTY...")
    models_path, original_path, inlined_path, outdir, ram_models = sys.argv[1:6]
    liberty = sys.argv[6:]
    limit = int(os.environ.get("GL_INLINE_TIMEOUT", "300"))
    with open(models_path) as handle:
        bodies = re.findall(r"^module (\w+) (.*?)^endmodule", handle.read(), re.M | re.S)
    function = {name: body for name, body in bodies}
    original = modules(original_path)
    inlined = modules(inlined_path)
    if set(original) != set(inlined):
        sys.exit("FAIL gl_inline: module lists differ")

    # Cover every cell function, most new functions per cell first
    types = {
        name: {function.get(cell, cell) for cell in cell_types(text)}
        for name, text in original.items()
    }
    cells = {name: sum(map(bool, map(CELL.match, text.splitlines()))) for name, text in original.items()}
    wanted = set().union(*types.values())
    chosen = []
    covered = set()
    while covered != wanted:
        best = max(types, key=lambda name: len(types[name] - covered) / max(cells[name], 1))
        chosen.append(best)
        covered |= types[best]

    failures = 0
    for index, name in enumerate(chosen):
        children = set()
        for line in original[name].splitlines():
            match = CHILD.match(line)
            if match and not CELL.match(line) and match.group(1) in original:
                children.add(match.group(1))
        prefix = f"{outdir}/module_{index}"
        with open(prefix + "_stubs.v", "w") as handle:
            handle.write("".join(header(original[child]) for child in sorted(children)))
        with open(prefix + "_gold.v", "w") as handle:
            handle.write(renamed(original[name], "gold"))
        with open(prefix + "_gate.v", "w") as handle:
            handle.write(renamed(inlined[name], "gate"))
        script = [f"read_liberty -ignore_miss_func {path}" for path in liberty]
        script += [
            f"read_verilog -lib {ram_models}",
            f"read_verilog {prefix}_stubs.v {prefix}_gold.v {prefix}_gate.v",
            "hierarchy -check",
            # Folding would merge inverter pairs of the inlined side only
            "proc -noopt",
            # The proof of a plain flop ignores its clock pin, so the clock becomes logic
            "clk2fflogic",
            # Cell pin wires lose their names, so that the netlist nets are matched
            "setattr -set gl_pin 1 *_ASAP7_75t_R/x:*",
            "flatten gold gate",
            "rename -hide gold/a:gl_pin",
            "opt_clean gold gate",
            "expose -evert gold/t:ptd_* gate/t:ptd_* gold/t:fake* gate/t:fake*",
            "equiv_make gold gate equiv",
            "hierarchy -top equiv",
            # Cut every matched net, so no proof reaches past one cell
            "select -set matched equiv/t:$equiv %co:+[Y] equiv/t:$equiv %d equiv/x:* %d",
            "expose -cut @matched",
            "equiv_simple",
            "equiv_induct",
            "equiv_status -assert",
        ]
        with open(prefix + ".ys", "w") as handle:
            handle.write("\n".join(script) + "\n")
        start = time.monotonic()
        with open(prefix + ".log", "w") as log:
            try:
                result = subprocess.run(
                    [os.environ.get("YOSYS", "yosys"), "-s", prefix + ".ys"],
                    stdout=log, stderr=log, timeout=limit)
                timed_out = False
            except subprocess.TimeoutExpired:
                timed_out = True
        seconds = time.monotonic() - start
        with open(prefix + ".log") as log:
            proven = "Equivalence successfully proven!" in log.read()
        passed = not timed_out and result.returncode == 0 and proven
        failures += not passed
        note = f"time-out after {limit} s" if timed_out else f"{seconds:.1f} s"
        print(f"{'PASS' if passed else 'FAIL'} gl_inline module {name} "
              f"({cells[name]} cells, {len(types[name])} functions, {note})", flush=True)

    if failures:
        print(f"FAIL gl_inline: {failures} of {len(chosen)} modules")
        sys.exit(1)
    print(f"PASS gl_inline: {len(chosen)} modules cover all {len(wanted)} cell functions")


if __name__ == "__main__":
    main()
