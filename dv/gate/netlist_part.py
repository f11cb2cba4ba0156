#!/usr/bin/env python3
# ============================================================================
# netlist_part.py : one module of a netlist under a new name
# ============================================================================
"""usage: netlist_part.py <netlist> <module> <new name> <out>

Writes the module and every module of the netlist below it, with the module
itself renamed. A module of a unit of rbd_top is named as slang names each
instance (rbd_crc_framer$rbd_top.u_crc_framer). Exits with status 1 when the
module is not in the netlist.
"""
import re
import sys

HEADER = re.compile(r"^module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
INSTANCE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")


def plain(name):
    return name[1:] if name.startswith("\\") else name


def read_modules(path):
    """Text and instanced module types of every module, by plain name."""
    modules = {}
    name = None
    with open(path, errors="replace") as netlist:
        for line in netlist:
            if name is None:
                m = HEADER.match(line)
                if m:
                    name = plain(m.group(1))
                    modules[name] = ([line], set())
                continue
            modules[name][0].append(line)
            if line.startswith("endmodule"):
                name = None
                continue
            m = INSTANCE.match(line)
            if m:
                modules[name][1].add(plain(m.group(1)))
    return modules


def main(path, module, new_name, out):
    modules = read_modules(path)
    if module not in modules:
        print(f"FAIL: no module {module} in {path}", file=sys.stderr)
        return 1

    # The module first, then every module below it
    order = [module]
    for name in order:
        for child in sorted(modules[name][1]):
            if child in modules and child not in order:
                order.append(child)

    with open(out, "w") as part:
        part.write(f"// Module {module} of {path}, as {new_name}\n")
        for name in order:
            lines = modules[name][0]
            if name == module:
                lines = [HEADER.sub(f"module {new_name}(", lines[0], count=1)] + lines[1:]
            part.writelines(lines)
            part.write("\n")
    print(f"{len(order)} modules written, {module} as {new_name}")
    return 0


if __name__ == "__main__":
    if len(sys.argv) != 5:
        print(__doc__.strip(), file=sys.stderr)
        sys.exit(2)
    sys.exit(main(*sys.argv[1:]))
