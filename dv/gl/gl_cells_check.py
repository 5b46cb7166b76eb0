#!/usr/bin/env python3
# =============================================================================
# gl_cells_check.py : Liberty cell functions against the vendor models
# =============================================================================
"""Usage: gl_cells_check.py MODELS OUTDIR VENDOR...

The vendor modules get a suffix so that both sets compile together.
Combinational cells are driven through every input value, flops through a
random D sequence.
"""

import re
import sys

SUFFIX = "_vendor"


def cell_ports(text):
    """Return {cell: (outputs, inputs, is_flop)} of a model file."""
    cells = {}
    for match in re.finditer(r"^module (\w+) \((.*?)^endmodule", text, re.M | re.S):
        body = match.group(2)
        cells[match.group(1)] = (
            re.findall(r"^\s+output (\w+);", body, re.M),
            re.findall(r"^\s+input (\w+);", body, re.M),
            "always @(posedge" in body,
        )
    return cells


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: gl_cells_check.py MODELS OUTDIR VENDOR...")
    models, outdir, vendors = sys.argv[1], sys.argv[2], sys.argv[3:]
    with open(models) as handle:
        cells = cell_ports(handle.read())

    vendor_text = ""
    vendor_cells = set()
    for path in vendors:
        with open(path) as handle:
            text = handle.read()
        vendor_cells.update(re.findall(r"^module (\w+)", text, re.M))
        vendor_text += re.sub(r"^module (\w+)", r"module \1" + SUFFIX, text, flags=re.M)
    with open(f"{outdir}/vendor_cells.v", "w") as handle:
        handle.write(vendor_text)

    checked = sorted(name for name in cells if name in vendor_cells)
    lines = ["`timescale 1ns/1ps", "module gl_cells_check_tb;", "  int errors = 0;"]
    tasks = []
    for index, name in enumerate(checked):
        outputs, inputs, is_flop = cells[name]
        width = len(inputs)
        lines.append(f"  logic [{width - 1}:0] in_{index};")
        for pin in outputs:
            lines.append(f"  wire ours_{index}_{pin}, theirs_{index}_{pin};")
        connect = [f".{pin}(in_{index}[{bit}])" for bit, pin in enumerate(inputs)]
        for side, suffix in (("ours", ""), ("theirs", SUFFIX)):
            pins = connect + [f".{pin}({side}_{index}_{pin})" for pin in outputs]
            lines.append(f"  {name}{suffix} u_{side}_{index} ({', '.join(pins)});")
        compare = " || ".join(f"ours_{index}_{pin} !== theirs_{index}_{pin}" for pin in outputs)
        report = (
            f'begin errors++; $display("FAIL gl_cells: {name} inputs %b", in_{index}); end'
        )
        if is_flop:
            clock = inputs.index("CLK")
            tasks.append(
                f"    in_{index} = '0;\n"
                f"    repeat (64) begin\n"
                f"      in_{index} = $urandom; in_{index}[{clock}] = 1'b0; #1;\n"
                f"      in_{index}[{clock}] = 1'b1; #1;\n"
                f"      if ({compare}) {report}\n"
                f"    end"
            )
        else:
            tasks.append(
                f"    for (int value = 0; value < {1 << width}; value++) begin\n"
                f"      in_{index} = value; #1;\n"
                f"      if ({compare}) {report}\n"
                f"    end"
            )
    lines.append("  initial begin")
    lines.extend(tasks)
    lines.append(
        f'    if (errors == 0) $display("PASS gl_cells: {len(checked)} cells");'
    )
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    with open(f"{outdir}/gl_cells_check_tb.sv", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"{len(checked)} of {len(cells)} cells compared, {len(cells) - len(checked)} without a vendor model")


if __name__ == "__main__":
    main()
