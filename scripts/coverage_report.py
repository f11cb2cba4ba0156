#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : per-module figures from a merged coverage file
# ============================================================================
import collections
import pathlib
import re
import sys

merged, filelist, uncovered_path = sys.argv[1], sys.argv[2], sys.argv[3]
top_tests = int(sys.argv[4]) if len(sys.argv) > 4 else 0
root = pathlib.Path(filelist).resolve().parent.parent

LINE_GOAL = 90.0

# ============================================================================
# Modules of rbd_top
# ============================================================================

def sources(path):
    for entry in pathlib.Path(path).read_text().split():
        if entry == "-f":
            continue
        if entry.endswith(".f"):
            yield from sources(root / entry)
        elif entry.endswith(".sv"):
            yield root / entry


# A module without line points must also be without procedural blocks
modules = []
procedural = {}
for source in sources(filelist):
    text = source.read_text()
    for match in re.finditer(r"^module\s+(\w+)(.*?)^endmodule", text, re.MULTILINE | re.DOTALL):
        if match.group(1) not in modules:
            modules.append(match.group(1))
            procedural[match.group(1)] = re.search(r"^\s*always", match.group(2), re.MULTILINE)

# A specialized module is named after its module with a suffix (rbd_fifo__W40,
# rbd_timing_loop_), so a page goes to the longest module name it extends
by_length = sorted(modules, key=len, reverse=True)


def owner(name):
    if name in modules:
        return name
    for module in by_length:
        if name.startswith(module + "_"):
            return module
    return name


# ============================================================================
# Coverage points
# ============================================================================

# One point per source location, summed over every instance and test
points = collections.defaultdict(int)
bins = collections.defaultdict(int)
failed = False
pattern = re.compile(r"^C '(.*)' (\d+)$")
for number, text in enumerate(open(merged, encoding="latin-1"), start=1):
    text = text.rstrip("\n")
    if not text or text.startswith("#"):
        continue
    match = pattern.match(text)
    if not match:
        print(f"FAIL coverage: line {number} of {merged} not parsed")
        failed = True
        continue
    try:
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
    except ValueError:
        print(f"FAIL coverage: line {number} of {merged} has a field without a value")
        failed = True
        continue
    count = int(match.group(2))
    kind = fields.get("t")
    page = fields.get("page", "")
    if kind == "covergroup":
        bins[page.split("/", 1)[-1], fields.get("h", "")] += count
    elif kind in ("line", "branch", "toggle"):
        module = owner(page.split("/", 1)[-1])
        key = (kind, module, fields.get("f", ""), fields.get("l", ""), fields.get("n", ""),
               fields.get("o", ""))
        points[key] += count
    else:
        print(f"FAIL coverage: line {number} of {merged} has unknown type {kind}")
        failed = True

figures = collections.defaultdict(lambda: [0, 0])
missed = collections.defaultdict(set)
for (kind, module, source, line, column, detail), count in points.items():
    figures[module, kind][1] += 1
    if count:
        figures[module, kind][0] += 1
    elif kind != "toggle" and line.isdigit():
        missed[module, pathlib.Path(source).name, kind].add(int(line))


def percent(pair):
    covered, total = pair
    return f"{covered:>6}/{total:<6} {100.0 * covered / total:5.1f}%" if total else None


def ranges(numbers):
    numbers = sorted(numbers)
    groups = []
    for number in numbers:
        if groups and number <= groups[-1][1] + 1:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in groups)


# ============================================================================
# Figures per module
# ============================================================================

print(f"{'module':<28} {'line':>20} {'branch':>20} {'toggle':>22}")
below = []
for module in modules:
    line = percent(figures[module, "line"])
    branch = percent(figures[module, "branch"])
    toggle = percent(figures[module, "toggle"])
    if line is None and branch is None and toggle is None:
        print(f"FAIL {module}: no coverage point in any test run")
        failed = True
        continue
    if line is None and procedural[module]:
        print(f"FAIL {module}: always blocks but no line points")
        failed = True
        continue
    mark = ""
    covered, total = figures[module, "line"]
    if total and 100.0 * covered < LINE_GOAL * total:
        mark = f"  below {LINE_GOAL:.0f}%"
        below.append(module)
    print(f"{module:<28} {line or 'no line points':>20} {branch or 'no branches':>20} "
          f"{toggle or 'no toggles':>22}{mark}")
print(f"modules below {LINE_GOAL:.0f}% line coverage: {len(below)}"
      + (f" ({', '.join(below)})" if below else ""))

# Uncovered line and branch points, one row per source line group
with open(uncovered_path, "w") as report:
    for (module, source, kind), lines in sorted(missed.items()):
        if module in modules:
            report.write(f"{module}\t{source}:{ranges(lines)}\t{kind}\n")

# ============================================================================
# Covergroups
# ============================================================================

groups = collections.defaultdict(lambda: [0, 0, []])
for (group, name), count in sorted(bins.items()):
    parts = name.split(".", 2)
    point = parts[1] if len(parts) > 1 else name
    entry = groups[group, point]
    entry[1] += 1
    if count:
        entry[0] += 1
    else:
        entry[2].append(parts[-1])
if not groups:
    if top_tests:
        print(f"FAIL coverage: {top_tests} top-level tests ran but no covergroup bin is in the file")
        failed = True
    else:
        print("no top-level test in this run, so no covergroup was sampled")
for (group, point), (hit, total, never) in sorted(groups.items()):
    print(f"covergroup {group}.{point}: {hit} of {total} bins hit")
    for name in never:
        print(f"  never hit: {name}")

sys.exit(1 if failed else 0)
