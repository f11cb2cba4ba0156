#!/usr/bin/env python3
# ============================================================================
# top_wrapper.py : rbd_top wrapper around its netlist for the environment
# ============================================================================
"""usage: top_wrapper.py <rbd_top.sv> <netlist> <netlist top> <wrapper out> [scope ...]

The top-level environment reads rbd_top's internal streams by name
(dut.est.freq, dut.u_job_queue.job.tag), which a netlist has only as bits.
The wrapper takes rbd_top's name, parameter and ports from the RTL, holds
the netlist (its top renamed) and declares each internal signal of the RTL
with its type, driven from the port of a unit that it connects to in the
RTL. Each scope named (u_job_queue) is a block of that name with every port
of the unit, typed as in the unit's RTL. Exits with status 1 when a port or
module cannot be found.
"""
import re
import sys
from pathlib import Path

HEADER = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(?:\[[^\]]*\]\s*)?(\\\S+|\w+)\s*;")
DECL = re.compile(r"^  ((?:\w+::)?\w+)\s*((?:\[[^\]]*\]\s*)*)(\w+)\s*(\[[^\]]*\])?\s*;")
LOCALPARAM = re.compile(r"^  localparam\b.*;")
INSTANCE_NAME = re.compile(r"^\s*(?:(rbd_\w+)\s+)?(?:\)\s*)?(u_\w+)\s*\(")
CONNECTION = re.compile(r"\.(\w+)\s*\(\s*(\w+)\s*(?:\[\s*(\w+)\s*\])?\s*\)")
RTL_PORT = re.compile(r"^\s*(input|output)\s+(.*?)\s*\b(\w+)\s*,?\s*(//.*)?$")
TYPE_PARAM = re.compile(r"parameter\s+type\s+(\w+)\s*=\s*([\w:]+)")


def fail(message):
    print(f"FAIL: {message}", file=sys.stderr)
    sys.exit(1)


def plain(name):
    return name[1:] if name.startswith("\\") else name


def netlist_ports(path):
    """Port directions of every netlist module, by plain module name."""
    ports = {}
    name = None
    with open(path, errors="replace") as netlist:
        for line in netlist:
            if name is None:
                m = HEADER.match(line)
                if m:
                    name = plain(m.group(1))
                    ports[name] = {}
                continue
            if line.startswith("endmodule"):
                name = None
                continue
            m = PORT_DECL.match(line)
            if m:
                ports[name][plain(m.group(2))] = m.group(1)
    return ports


def rtl_top(path):
    """Header text, port names, localparams, declarations and unit connections."""
    lines = Path(path).read_text().splitlines()
    end = next(i for i, line in enumerate(lines) if line.startswith(");"))
    header = lines[:end + 1]
    port_names = [m.group(3) for m in map(RTL_PORT.match, header[1:end]) if m]

    localparams = [line for line in lines[end + 1:] if LOCALPARAM.match(line)]
    declarations = {}
    for line in lines[end + 1:]:
        m = DECL.match(line)
        if m and m.group(1) not in ("assign", "localparam", "return"):
            declarations[m.group(3)] = line.strip()

    # Unit instances and their connections by name
    instances = {}
    current = None
    module = None
    for line in lines[end + 1:]:
        m = re.match(r"^  (rbd_\w+)\b", line)
        if m:
            module = m.group(1)
        m = INSTANCE_NAME.match(line)
        if m and module:
            current = m.group(2)
            instances[current] = (module, [])
            continue
        if current:
            if re.match(r"^  \);", line):
                current = None
                module = None
                continue
            for c in CONNECTION.finditer(line):
                instances[current][1].append((c.group(1), c.group(2), c.group(3)))
    return header, port_names, localparams, declarations, instances


def unit_ports(rtl_root, module):
    """Typed port declarations of a unit from its RTL, type parameters resolved."""
    files = [f for f in Path(rtl_root).rglob("*.sv")
             if re.search(rf"^module\s+{module}\b", f.read_text(), re.M)]
    if len(files) != 1:
        fail(f"no single RTL file for {module}")
    text = files[0].read_text()
    types = dict(TYPE_PARAM.findall(text))
    head = text[text.index(f"module {module}"):]
    ports_text = head[head.index(") (") + 3:head.index(");")]
    ports = []
    for line in ports_text.splitlines():
        m = RTL_PORT.match(line)
        if m:
            kind = m.group(2)
            first = kind.split()[0]
            if first in types:
                kind = kind.replace(first, types[first], 1)
            ports.append((m.group(3), kind))
    return ports


def main(rtl_path, netlist, netlist_top, out, scopes):
    ports = netlist_ports(netlist)
    if netlist_top not in ports:
        fail(f"no module {netlist_top} in {netlist}")
    header, port_names, localparams, declarations, instances = rtl_top(rtl_path)
    missing = [name for name in port_names if name not in ports[netlist_top]]
    if missing:
        fail(f"ports {missing} of the RTL are not in {netlist_top}")

    def unit_module(instance):
        module = instances[instance][0]
        name = f"{module}$rbd_top.{instance}"
        if name not in ports:
            fail(f"no module {name} in {netlist}")
        return name

    # One driver for each signal, or for each element, from a unit port:
    # whole connections first, outputs before inputs
    drivers = {}
    for instance, (module, connections) in instances.items():
        netlist_module = unit_module(instance)
        for port, signal, index in connections:
            if signal not in declarations or signal in port_names:
                continue
            direction = ports[netlist_module].get(port)
            if direction is None:
                continue
            rank = (0 if index is None else 1, 0 if direction == "output" else 1)
            key = (signal, index)
            if key not in drivers or rank < drivers[key][0]:
                drivers[key] = (rank, f"u_netlist.{instance}.{port}")

    whole = {signal for (signal, index) in drivers if index is None}
    assigns = []
    for (signal, index), (rank, source) in sorted(drivers.items(), key=lambda d: (d[0][0], d[0][1] or "")):
        if index is not None and signal in whole:
            continue
        target = signal if index is None else f"{signal}[{index}]"
        assigns.append(f"  assign {target} = {source};")
    signals = sorted({signal for (signal, index) in drivers})

    lines = ["// Generated by dv/gate/top_wrapper.py", ""]
    lines += header
    lines += ["", *localparams, ""]
    lines += [f"  {declarations[signal]}" for signal in signals]
    lines += ["", f"  {netlist_top} u_netlist ("]
    lines.append(",\n".join(f"      .{name}({name})" for name in port_names))
    lines += ["  );", ""]
    lines += assigns

    rtl_root = Path(rtl_path).resolve().parents[1]
    for scope in scopes:
        if scope not in instances:
            fail(f"no instance {scope} in {rtl_path}")
        netlist_module = unit_module(scope)
        lines += ["", f"  if (1) begin : {scope}"]
        for port, kind in unit_ports(rtl_root, instances[scope][0]):
            if port not in ports[netlist_module]:
                continue
            lines.append(f"    {kind} {port};")
            lines.append(f"    assign {port} = u_netlist.{scope}.{port};")
        lines.append("  end")
    lines += ["", "endmodule", ""]
    Path(out).write_text("\n".join(lines))
    print(f"{len(signals)} internal signals, {len(assigns)} drivers, scopes {' '.join(scopes)}")
    return 0


if __name__ == "__main__":
    if len(sys.argv) < 5:
        print(__doc__.strip(), file=sys.stderr)
        sys.exit(2)
    sys.exit(main(*sys.argv[1:5], sys.argv[5:]))
