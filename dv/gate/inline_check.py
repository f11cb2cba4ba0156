#!/usr/bin/env python3
# ============================================================================
# inline_check.py : every cell inline against its PDK model in Icarus
# ============================================================================
"""usage: inline_check.py <sg13g2_stdcell.v> <out dir>

Writes <out dir>/cells.v, one instance of every standard cell that
dv/gate/inline_cells.py can write inline, <out dir>/cells_inline.v, the same
module through inline_cells.py under another name, and <out dir>/tb.v,
which drives every input with random 0, 1 and X values and compares each
output of the two modules with === after every change. The inline flip-flops
load 10 ps later, so the values are compared 1 ns after each change.
"""
import os
import random
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import inline_cells  # noqa: E402

STEPS = 4000
SEED = 1


def main(models, out):
    os.makedirs(out, exist_ok=True)
    cells = inline_cells.read_cells(models)
    kinds = sorted(name for name, cell in cells.items() if not cell.problem)
    inputs = []
    outputs = []
    lines = ["module rbd_cells_model (inputs, outputs);"]
    body = []
    for index, name in enumerate(kinds):
        cell = cells[name]
        pins = []
        for port in cell.ports:
            if port in cell.outputs:
                net = f"outputs[{len(outputs)}]"
                outputs.append(f"{name}.{port}")
            else:
                net = f"inputs[{len(inputs)}]"
                inputs.append(f"{name}.{port}")
            pins.append(f".{port}({net})")
        body.append(f"  {name} cell{index} ({', '.join(pins)});")
    lines += [f"  input [{len(inputs) - 1}:0] inputs;", f"  output [{len(outputs) - 1}:0] outputs;"]
    lines += body + ["endmodule", ""]
    with open(os.path.join(out, "cells.v"), "w") as netlist:
        netlist.write("\n".join(lines))

    inlined = os.path.join(out, "cells_inline.v")
    result = subprocess.run([sys.executable, inline_cells.__file__, models,
                             os.path.join(out, "cells.v"), inlined], capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stderr.strip(), file=sys.stderr)
        return 1
    text = open(inlined).read()
    text = re.sub(r"^module rbd_cells_model\b", "module rbd_cells_inline", text, flags=re.M)
    open(inlined, "w").write(text)

    rng = random.Random(SEED)
    tb = ["`timescale 1ns / 1ps", "module tb_inline;",
          f"  reg [{len(inputs) - 1}:0] inputs;",
          f"  wire [{len(outputs) - 1}:0] model_out;",
          f"  wire [{len(outputs) - 1}:0] inline_out;",
          "  integer errors = 0;",
          "  integer bit_index;",
          "  rbd_cells_model u_model (.inputs(inputs), .outputs(model_out));",
          "  rbd_cells_inline u_inline (.inputs(inputs), .outputs(inline_out));",
          "  initial begin"]
    for step in range(STEPS):
        value = "".join(rng.choice("01x") if rng.random() < 0.1 or step == 0 else "?"
                        for _ in inputs)
        # Unchanged bits keep their value, so that clocks see single edges
        for bit, char in enumerate(reversed(value)):
            if char != "?":
                tb.append(f"    inputs[{bit}] = 1'b{char};")
        tb.append("    #1 if (model_out !== inline_out) begin")
        tb.append("      errors = errors + 1;")
        tb.append(f"      if (errors <= 10) $display(\"step {step}: model %b inline %b\", "
                  "model_out, inline_out);")
        tb.append("    end")
    tb += ["    $display(\"checked %0d outputs of %0d cell kinds over %0d steps\", "
           f"{len(outputs)}, {len(kinds)}, {STEPS});",
           "    if (errors == 0) $display(\"TEST PASSED\");",
           "    else $display(\"TEST FAILED: %0d steps differ\", errors);",
           "    $finish;", "  end", "endmodule", ""]
    with open(os.path.join(out, "tb.v"), "w") as bench:
        bench.write("\n".join(tb))
    names = os.path.join(out, "outputs.txt")
    with open(names, "w") as listing:
        listing.write("\n".join(f"{bit} {name}" for bit, name in enumerate(outputs)) + "\n")
    print(f"{len(kinds)} cell kinds, {len(inputs)} inputs, {len(outputs)} outputs")
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        print(__doc__.strip(), file=sys.stderr)
        sys.exit(2)
    sys.exit(main(*sys.argv[1:]))
