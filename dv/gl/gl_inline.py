#!/usr/bin/env python3
# =============================================================================
# gl_inline.py : netlist with cell instances written as assignments
# =============================================================================
"""Usage: gl_inline.py MODELS NETLIST OUTPUT

Each cell output becomes an assignment and each flop an always block, with
the functions of the gen_gl_cells.py models, so that the Verilator build
keeps no cell instances. A cell without a model stops the script.
"""

import re
import sys

MODEL = re.compile(r"^module (\w+) \(\n(.*?)^endmodule", re.M | re.S)
INSTANCE = re.compile(r"^  (\w+_ASAP7_75t_R) (\S+ ?)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
NAME = re.compile(r"\b[A-Za-z_]\w*\b")


def read_models(path):
    models = {}
    with open(path) as handle:
        text = handle.read()
    for match in MODEL.finditer(text):
        body = match.group(2)
        flop = re.search(r"always @\(posedge (\w+)\) (\w+) <= (.*);", body)
        models[match.group(1)] = {
            "outputs": re.findall(r"^\s+output (\w+);", body, re.M),
            "assigns": dict(re.findall(r"^\s+assign (\w+) = (.*);", body, re.M)),
            "flop": flop.groups() if flop else None,
        }
    return models


def substitute(expression, pins, state=None):
    """Put the connected nets, or the flop state, in place of the pin names."""

    def net(match):
        word = match.group(0)
        if state and word == state[0]:
            return state[1]
        if word in pins:
            return "(" + pins[word].strip() + " )"
        return word

    return NAME.sub(net, expression)


def write_cell(out, model, instance, pins):
    flop = model["flop"]
    state = None
    if flop:
        # The state is named after the instance, as in a flattened netlist
        clock, state_name, next_state = flop
        state = (state_name, "\\" + instance.lstrip("\\").strip() + "." + state_name + " ")
        out.write(f"  reg {state[1]};\n")
        out.write(
            f"  always @(posedge {pins[clock].strip()} ) {state[1]} <= "
            f"{substitute(next_state, pins)};\n"
        )
    for pin in model["outputs"]:
        net = pins.get(pin, "").strip()
        if net:
            out.write(f"  assign {net} = {substitute(model['assigns'][pin], pins, state)};\n")


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: gl_inline.py MODELS NETLIST OUTPUT")
    models = read_models(sys.argv[1])
    count = 0
    with open(sys.argv[2]) as source, open(sys.argv[3], "w") as out:
        lines = iter(source)
        for line in lines:
            match = INSTANCE.match(line)
            if not match:
                out.write(line)
                continue
            cell = match.group(1)
            if cell not in models:
                sys.exit(f"no model for cell {cell}")
            pins = {}
            for pin_line in lines:
                if pin_line.strip() == ");":
                    break
                pin = PIN.match(pin_line)
                if not pin:
                    sys.exit(f"unparsed pin line of {cell}: {pin_line.rstrip()}")
                pins[pin.group(1)] = pin.group(2)
            write_cell(out, models[cell], match.group(2), pins)
            count += 1
    print(f"{count} cell instances written as assignments")


if __name__ == "__main__":
    main()
