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
exclusions_path = sys.argv[5] if len(sys.argv) > 5 else None
root = pathlib.Path(filelist).resolve().parent.parent

# Share of line and of branch points that every module must reach
GOAL = 90.0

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
# Exclusions
# ============================================================================

# One line each: module, source file and line numbers, kind (line or branch)
# and the reason, or for a covergroup bin the word covergroup, the group,
# point and bin, the kind bin and the reason, for example
#   rbd_fifo    rbd_fifo.sv:40-42                 branch  <reason>
#   covergroup  outcome_cg.cp_outcome_reason:ring_ecc  bin  <reason>
failed = False
exclusions = []
bin_exclusions = []
if exclusions_path and not pathlib.Path(exclusions_path).is_file():
    print(f"FAIL coverage: no exclusion file {exclusions_path}")
    failed = True
elif exclusions_path:
    for number, text in enumerate(pathlib.Path(exclusions_path).read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 3)
        if len(fields) == 4 and fields[0] == "covergroup" and fields[2] == "bin":
            bin_exclusions.append({"bin": fields[1], "reason": fields[3], "used": 0, "number": number})
            continue
        place = fields[1].rsplit(":", 1) if len(fields) > 1 else []
        if len(fields) < 4 or len(place) != 2 or fields[2] not in ("line", "branch"):
            print(f"FAIL coverage: exclusion {number} of {exclusions_path} not parsed")
            failed = True
            continue
        lines = set()
        for span in place[1].split(","):
            first, _, last = span.partition("-")
            if not first.isdigit() or (last and not last.isdigit()):
                print(f"FAIL coverage: exclusion {number} of {exclusions_path} has a bad line range")
                failed = True
                break
            lines.update(range(int(first), int(last or first) + 1))
        exclusions.append({"module": fields[0], "source": place[0], "kind": fields[2], "lines": lines,
                           "reason": fields[3], "used": 0, "number": number})


def excluded(kind, module, source, line):
    for entry in exclusions:
        if (entry["kind"] == kind and entry["module"] == module and entry["source"] == source and
                line.isdigit() and int(line) in entry["lines"]):
            entry["used"] += 1
            return True
    return False


# ============================================================================
# Coverage points
# ============================================================================

# One point per source location, summed over every instance and test
points = collections.defaultdict(int)
bins = collections.defaultdict(int)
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
excluded_points = collections.defaultdict(int)
for (kind, module, source, line, column, detail), count in points.items():
    if kind != "toggle" and excluded(kind, module, pathlib.Path(source).name, line):
        excluded_points[module] += 1
        continue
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
    short = [kind for kind in ("line", "branch")
             if figures[module, kind][1] and 100.0 * figures[module, kind][0] < GOAL * figures[module, kind][1]]
    mark = f"  below {GOAL:.0f}% ({', '.join(short)})" if short else ""
    if excluded_points[module]:
        mark += f"  {excluded_points[module]} points excluded"
    if short:
        below.append(module)
    print(f"{module:<28} {line or 'no line points':>20} {branch or 'no branches':>20} "
          f"{toggle or 'no toggles':>22}{mark}")
print(f"modules below {GOAL:.0f}% of their line or branch points: {len(below)}"
      + (f" ({', '.join(below)})" if below else ""))
if below:
    failed = True

# An exclusion must still name a point
for entry in exclusions:
    if not entry["used"]:
        print(f"FAIL coverage: exclusion {entry['number']} ({entry['module']} {entry['source']}) "
              f"matches no point")
        failed = True

# Uncovered line and branch points, one row per source line group
with open(uncovered_path, "w") as report:
    for (module, source, kind), lines in sorted(missed.items()):
        if module in modules:
            report.write(f"{module}\t{source}:{ranges(lines)}\t{kind}\n")

# ============================================================================
# Covergroups
# ============================================================================

# Every bin must be hit unless it is excluded with its reason
groups = collections.defaultdict(lambda: [0, 0, [], 0])
for (group, name), count in sorted(bins.items()):
    parts = name.split(".", 2)
    point = parts[1] if len(parts) > 1 else name
    entry = groups[group, point]
    waived = [item for item in bin_exclusions if item["bin"] == f"{group}.{point}:{parts[-1]}"]
    for item in waived:
        item["used"] += 1
    if waived:
        entry[3] += 1
        continue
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
never_hit = 0
for (group, point), (hit, total, never, waived) in sorted(groups.items()):
    print(f"covergroup {group}.{point}: {hit} of {total} bins hit" +
          (f", {waived} excluded" if waived else ""))
    for name in never:
        print(f"  never hit: {name}")
    never_hit += len(never)
print(f"covergroup bins never hit: {never_hit}")
if never_hit:
    failed = True
for item in bin_exclusions:
    if not item["used"]:
        print(f"FAIL coverage: exclusion {item['number']} ({item['bin']}) matches no bin")
        failed = True

sys.exit(1 if failed else 0)
