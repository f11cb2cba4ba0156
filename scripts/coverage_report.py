#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : per-module figures from a merged coverage file
# ============================================================================
import collections
import pathlib
import re
import sys

merged, filelist, uncovered_path = sys.argv[1], sys.argv[2], sys.argv[3]
root = pathlib.Path(filelist).resolve().parent.parent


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


modules = []
for source in sources(filelist):
    for match in re.finditer(r"^module\s+(\w+)", source.read_text(), re.MULTILINE):
        modules.append(match.group(1))

# ============================================================================
# Coverage points
# ============================================================================

# One point per source location, summed over every instance and test
points = collections.defaultdict(int)
bins = collections.defaultdict(int)
failed = False
pattern = re.compile(r"^C '(.*)' (\d+)$")
for number, line in enumerate(open(merged, encoding="latin-1"), start=1):
    line = line.rstrip("\n")
    if line.startswith("#") or not line:
        continue
    match = pattern.match(line)
    if not match:
        print(f"FAIL coverage: line {number} of {merged} not parsed")
        failed = True
        continue
    fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
    count = int(match.group(2))
    kind = fields.get("t")
    page = fields.get("page", "")
    if kind == "covergroup":
        bins[page.split("/", 1)[1], fields["h"]] += count
    elif kind in ("line", "branch", "toggle"):
        # Specialized modules are named module__suffix, counted as the module
        module = page.split("/", 1)[1].split("__")[0] if "/" in page else ""
        key = (kind, module, fields.get("f", ""), fields.get("l", ""), fields.get("n", ""),
               fields.get("o", ""))
        points[key] += count
    else:
        print(f"FAIL coverage: line {number} of {merged} has unknown type {kind}")
        failed = True

figures = collections.defaultdict(lambda: [0, 0])
missed = collections.defaultdict(list)
for (kind, module, source, line, column, detail), count in points.items():
    figures[module, kind][1] += 1
    if count:
        figures[module, kind][0] += 1
    elif kind != "toggle":
        missed[module].append((source, int(line) if line.isdigit() else 0, kind, detail))


def percent(pair):
    covered, total = pair
    return f"{covered:>6}/{total:<6} {100.0 * covered / total:6.1f}%" if total else None


# ============================================================================
# Report
# ============================================================================

print(f"{'module':<30} {'line':>20} {'branch':>20} {'toggle':>20}")
seen = set()
for module in modules:
    if module in seen:
        continue
    seen.add(module)
    line = percent(figures[module, "line"])
    branch = percent(figures[module, "branch"])
    toggle = percent(figures[module, "toggle"])
    if line is None:
        print(f"FAIL {module}: no line coverage points")
        failed = True
        continue
    print(f"{module:<30} {line:>20} {branch or 'no branches':>20} {toggle or 'none':>20}")

with open(uncovered_path, "w") as report:
    for module in sorted(missed):
        if module not in seen:
            continue
        for source, line, kind, detail in sorted(missed[module]):
            report.write(f"{module}\t{pathlib.Path(source).name}:{line}\t{kind}\t{detail}\n")

groups = collections.defaultdict(lambda: [0, 0, []])
for (group, name), count in sorted(bins.items()):
    point = name.split(".")[1] if "." in name else name
    entry = groups[group, point]
    entry[1] += 1
    if count:
        entry[0] += 1
    else:
        entry[2].append(name.split(".", 2)[-1])
if not groups:
    print("no covergroup bins in the merged file")
for (group, point), (hit, total, never) in sorted(groups.items()):
    print(f"covergroup {group}.{point}: {hit} of {total} bins hit")
    for name in never:
        print(f"  never hit: {name}")

sys.exit(1 if failed else 0)
