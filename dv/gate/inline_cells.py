#!/usr/bin/env python3
# ============================================================================
# inline_cells.py : netlist with the PDK cell models written inline
# ============================================================================
"""usage: inline_cells.py <sg13g2_stdcell.v> <netlist> <out>

Icarus builds a module scope for every cell instance, which takes about 9 kB
a cell, so rbd_top's netlist does not fit the shared machine. Each standard
cell instance is replaced by the gate and UDP primitives of its PDK model,
with the model's internal nets renamed after the instance. The specify
blocks are dropped (Icarus ignores them without -gspecify) and every delayed
pin is the pin itself. Each module gets one notifier register, never
written, for the UDPs. The flip-flop and latch outputs of a cell are
delayed by 10 ps, as in dv/gate/verilator_cells.py, so that no reader can
see a load in the clock edge that makes it. The output is valid Verilog for
both Icarus and Verilator. Other instances (units, SRAM
macros) are left as they are. Exits with status 1 on a cell whose model
cannot be written inline.
"""
import re
import sys

CLOCK_TO_Q = "0.01"
NOTIFIER = "rbd_cell_notifier"

MODULE = re.compile(r"^module\s+(\w+)\s*\(([^)]*)\)\s*;(.*?)^endmodule", re.M | re.S)
DECLARATION = re.compile(r"^\s*(input|output|inout|wire|reg)\s+([^;]*);", re.M)
PRIMITIVE = re.compile(r"^\s*(\w+)\s*\(([^()]*)\)\s*;", re.M)
SEQUENTIAL = re.compile(r"^ihp_(dff|latch)")

NETLIST_MODULE = re.compile(r"^module\s")
CELL_START = re.compile(r"^\s+(sg13g2_\w+)\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\(")
CONNECTION = re.compile(r"\.(\w+)\s*\(\s*((?:\\\S+\s*(?:\[\d+\])?)|[^()]*?)\s*\)")


INVERTED = {"and": "nand", "or": "nor", "xor": "xnor"}


class Cell:
    """Ports and primitive statements of one cell model, simplified.

    The statements are those of the model with three exact rewrites: a gate
    followed by an inverter of its own internal net becomes the inverting
    gate, an output buffer of an internal net is merged into the net's
    driver, and a constant buffer becomes the constant.
    """

    def __init__(self, name, ports, body):
        self.name = name
        self.ports = [port.strip() for port in ports.split(",")]
        self.problem = None
        function = body.split("specify", 1)[0]
        if "`" in function or "initial" in function or "assign" in function:
            self.problem = "preprocessor, initial or assign in its model"
        wires = []
        regs = []
        self.outputs = []
        for kind, names in DECLARATION.findall(function):
            names = [name.strip() for name in names.split(",")]
            if kind == "wire":
                wires += names
            elif kind == "reg":
                regs += names
            elif kind == "output":
                self.outputs += names

        # Delayed pins are the pins, and a register is the shared notifier
        rename = {reg: NOTIFIER for reg in regs}
        for wire in wires:
            if wire.startswith("delayed_") and wire[len("delayed_"):] in self.ports:
                rename[wire] = wire[len("delayed_"):]
        self.statements = [[primitive, [rename.get(arg.strip(), arg.strip()) for arg in args.split(",")]]
                           for primitive, args in PRIMITIVE.findall(function)]
        self.internal = [wire for wire in wires if wire not in rename]
        if not self.statements:
            self.problem = self.problem or "no primitives in its model"
            return
        self.simplify()

    def readers(self, net):
        return [s for s in self.statements if net in s[1][1:]]

    def driver(self, net):
        drivers = [s for s in self.statements if s[1][0] == net]
        return drivers[0] if len(drivers) == 1 else None

    def replace(self, old, new):
        for statement in self.statements:
            statement[1] = [new if arg == old else arg for arg in statement[1]]

    def simplify(self):
        changed = True
        while changed:
            changed = False
            for statement in list(self.statements):
                primitive, args = statement
                net = args[-1] if len(args) == 2 else None

                # Constant buffer
                if primitive == "buf" and net in ("0", "1", "1'b0", "1'b1") and args[0] in self.internal:
                    self.statements.remove(statement)
                    self.replace(args[0], "1'b1" if net in ("1", "1'b1") else "1'b0")
                    changed = True
                    break

                if net not in self.internal:
                    continue
                source = self.driver(net)
                if source is None or len(self.readers(net)) != 1:
                    if primitive == "buf" and args[0] in self.outputs and source is not None:
                        # Output buffer merged into the driver
                        self.statements.remove(statement)
                        source[1][0] = args[0]
                        self.replace(net, args[0])
                        changed = True
                        break
                    continue

                # Gate and inverter
                if primitive == "not" and source[0] in INVERTED:
                    self.statements.remove(statement)
                    source[0] = INVERTED[source[0]]
                    source[1][0] = args[0]
                    changed = True
                    break

                # Output buffer merged into the driver
                if primitive == "buf" and args[0] in self.outputs:
                    self.statements.remove(statement)
                    source[1][0] = args[0]
                    changed = True
                    break
        used = {arg for _, args in self.statements for arg in args}
        self.internal = [wire for wire in self.internal if wire in used]


def read_cells(path):
    text = open(path, errors="replace").read()
    return {m.group(1): Cell(m.group(1), m.group(2), m.group(3)) for m in MODULE.finditer(text)}


def inline(cell, instance, connections, out):
    """Primitive statements of one cell instance."""
    base = instance.strip()
    if base.startswith("\\"):
        base = base[1:]

    def local(net):
        return f"\\{base}.{net} "

    # Statements that drive only open outputs are left out
    statements = cell.statements
    open_nets = {port for port in cell.outputs if not connections.get(port, "")}
    while True:
        read = {arg for _, args in statements for arg in args[1:]}
        dead = [s for s in statements if s[1][0] in open_nets or
                (s[1][0] in cell.internal and s[1][0] not in read)]
        if not dead:
            break
        statements = [s for s in statements if s not in dead]

    mapping = {port: connections[port] for port in cell.ports if connections.get(port, "")}
    declared = []
    for net in {arg for _, args in statements for arg in args}:
        if net in cell.internal or (net in cell.ports and net not in mapping):
            mapping[net] = local(net)
            declared.append(local(net))

    for net in sorted(declared):
        out.write(f"  wire {net};\n")
    for primitive, args in statements:
        mapped = [mapping.get(arg, arg) for arg in args]
        if SEQUENTIAL.match(primitive) and args[0] in cell.outputs:
            # Verilator takes no delay on a UDP instance, so the delay is an assignment
            loaded = local(f"{args[0]}_next")
            out.write(f"  wire {loaded};\n")
            out.write(f"  {primitive} ({', '.join([loaded] + mapped[1:])});\n")
            out.write(f"  assign #{CLOCK_TO_Q} {mapped[0]} = {loaded};\n")
        else:
            out.write(f"  {primitive} ({', '.join(mapped)});\n")


def main(models, netlist, out_path):
    cells = read_cells(models)
    counts = {}
    in_header = False

    with open(netlist, errors="replace") as source, open(out_path, "w") as out:
        out.write("// Generated by dv/gate/inline_cells.py\n`timescale 1ns / 10ps\n")
        pending = None
        for line in source:
            # Module header, then the notifier of its UDPs
            if NETLIST_MODULE.match(line):
                in_header = True
            if in_header:
                out.write(line)
                if line.rstrip().endswith(");"):
                    out.write(f"  reg {NOTIFIER};\n")
                    in_header = False
                continue

            # Cell instance, possibly over several lines
            if pending is None and not CELL_START.match(line):
                out.write(line)
                continue
            pending = line if pending is None else pending + line
            if not re.search(r"\)\s*;\s*$", line):
                continue
            text, pending = pending, None
            m = CELL_START.match(text)
            name = m.group(1)
            cell = cells.get(name)
            if cell is None or cell.problem:
                reason = cell.problem if cell else "no model"
                print(f"FAIL: cell {name} cannot be written inline: {reason}", file=sys.stderr)
                return 1
            connections = {c.group(1): c.group(2) for c in CONNECTION.finditer(text[m.end():])}
            unknown = set(connections) - set(cell.ports)
            if unknown:
                print(f"FAIL: {name} {m.group(2).strip()} has unknown pins {sorted(unknown)}",
                      file=sys.stderr)
                return 1
            inline(cell, m.group(2), connections, out)
            counts[name] = counts.get(name, 0) + 1

        if pending is not None:
            print("FAIL: the netlist ends inside a cell instance", file=sys.stderr)
            return 1

    total = sum(counts.values())
    print(f"{total} cells of {len(counts)} kinds written inline")
    return 0 if total else 1


if __name__ == "__main__":
    if len(sys.argv) != 4:
        print(__doc__.strip(), file=sys.stderr)
        sys.exit(2)
    sys.exit(main(*sys.argv[1:]))
