#!/usr/bin/env python3
# ============================================================================
# mutants_apply.py : apply one mutant row to a copied file
# ============================================================================
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")

# A row whose text moved when lines were added above it follows the text to
# its nearest occurrence, and says so
if number <= len(lines) and old in lines[number - 1]:
    index = number - 1
else:
    found = [n for n, line in enumerate(lines) if old in line]
    if not found:
        sys.exit(1)
    index = min(found, key=lambda n: abs(n + 1 - number))
    print(f"{path}: row text moved from line {number} to line {index + 1}", file=sys.stderr)
lines[index] = lines[index].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
