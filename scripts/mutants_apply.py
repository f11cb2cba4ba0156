#!/usr/bin/env python3
# ============================================================================
# mutants_apply.py : apply one mutant row to a copied file
# ============================================================================
import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if number > len(lines) or old not in lines[number - 1]:
    sys.exit(1)
lines[number - 1] = lines[number - 1].replace(old, new, 1)
open(path, "w").write("\n".join(lines))
