#!/usr/bin/env python3
# ============================================================================
# mutants_draw.py : draw mutant lines with shuf and pick faults
# ============================================================================
"""Adds rows to dv/mutants/mutants.tsv. Existing rows are never changed.

  mutants_draw.py [COUNT]
      COUNT rows across every unit, half control and half data.
  mutants_draw.py --seed NAME --unit TEST=FILE[,FILE] --kinds KIND[,KIND]
      One row of each KIND (control, data, error) from the unit's files,
      killed by TEST. Error rows lie on an ECC, kill, watchdog or overflow
      path. Repeat --unit for more units.
"""

import argparse
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SEED = "roanne-bdm-mutants"
NOTE = ("# Deliberate test bugs: each row is a one-line fault that scripts/mutants_run.sh "
        "applies to a copy of the design, never to the product")

# Fixed operator list, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"\+ 1\b", "+ 2"),
    (r"- 1\b", "- 2"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&|])&(?![&])", "|"),
    (r"(?<![&|])\|(?![|])", "&"),
    (r"\+(?!\+)", "-"),
    (r"\bif \(", "if (!"),
]

ERROR_WORDS = re.compile(
    r"(ecc|secded|syndrome|correct|kill|watchdog|overflow|overrun|lost|error|scrub|mem_event|"
    r"bad|poison)", re.IGNORECASE)

CONTROL_WORDS = re.compile(
    r"\b(if|case|state|valid|ready|enable|grant|kill|claim|busy|full|empty|pending|"
    r"done|start|last|first|owner|free|commit)\w*", re.IGNORECASE)


def candidate_files():
    skip = {"rbd_pkg.sv", "rbd_ldpc_table.sv"}
    files = sorted(p for p in (ROOT / "rtl").rglob("rbd_*.sv") if p.name not in skip)
    return files


def mutate(text):
    for pattern, replacement in OPERATORS:
        if pattern == r"\bif \(":
            match = re.search(r"\bif \((.*)\)\s*(begin)?\s*$", text)
            if match:
                new = text[:match.start(1)] + "!(" + match.group(1) + ")" + text[match.end(1):]
                return new
            continue
        stripped = re.sub(r"<=", "\0\0", text)
        match = re.search(pattern, stripped)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def candidates():
    rows = []
    for path in candidate_files():
        in_assertions = False
        for number, line in enumerate(path.read_text().splitlines(), start=1):
            code = line.split("//")[0].rstrip()
            if "`ifndef SYNTHESIS" in code:
                in_assertions = True
            if "`endif" in code:
                in_assertions = False
                continue
            if in_assertions or not code.strip() or code.strip().startswith(("`", "import")):
                continue
            if re.match(r"\s*(module|parameter|localparam|input|output|logic|typedef)\b", code):
                continue
            new = mutate(code)
            if new is None or new == code:
                continue
            kind = "control" if CONTROL_WORDS.search(code) else "data"
            rel = path.relative_to(ROOT)
            rows.append((str(rel), number, code.strip(), new.strip(), kind))
    return rows


def test_for(rel):
    stem = pathlib.Path(rel).stem.removeprefix("rbd_")
    tests = sorted(p.name for p in (ROOT / "dv" / "unit").iterdir() if p.is_dir())
    if stem in tests:
        return stem
    for name in tests:
        if name in stem or stem in name:
            return name
    lists = [str(f.relative_to(ROOT)) for f in (ROOT / "rtl").glob("*.f")
             if rel in f.read_text().split()]
    for name in tests:
        files = ROOT / "dv" / "unit" / name / "files.f"
        if files.exists():
            text = files.read_text()
            if rel in text or any(entry in text for entry in lists):
                return name
    return "none"


def shuf(lines, count, seed=SEED):
    proc = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes '{seed}')"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in proc.stdout.splitlines() if line]


def read_table():
    existing = TABLE.read_text().splitlines() if TABLE.exists() else []
    notes = [row for row in existing if row.startswith("#")] or [NOTE]
    header = notes + ["id\tfile\tline\tkind\ttest\told\tnew"]
    body = [row for row in existing if row.startswith("M")]
    return header, body


def write_table(header, body):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    TABLE.write_text("\n".join(header + body) + "\n")


def draw_units(seed, units, kinds):
    header, body = read_table()
    taken = {(row.split("\t")[1], row.split("\t")[2]) for row in body}
    next_id = max((int(row.split("\t")[0][1:]) for row in body), default=0) + 1
    added = 0
    for unit in units:
        test, files = unit.split("=", 1)
        files = set(files.split(","))
        pool = {}
        for rel, number, old, new, kind in candidates():
            if rel not in files or (rel, str(number)) in taken:
                continue
            if ERROR_WORDS.search(old):
                kind = "error"
            pool.setdefault(kind, {})[f"{rel}:{number}"] = (rel, number, old, new, kind)
        for kind in kinds:
            keys = sorted(pool.get(kind, {}))
            if not keys:
                sys.exit(f"no {kind} line left in {test}")
            rel, number, old, new, kind = pool[kind][shuf(keys, 1, seed)[0]]
            body.append(f"M{next_id:02d}\t{rel}\t{number}\t{kind}\t{test}\t{old}\t{new}")
            taken.add((rel, str(number)))
            next_id += 1
            added += 1
    write_table(header, body)
    print(f"{added} rows added, {len(body)} in the table")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("count", nargs="?", type=int, default=30)
    parser.add_argument("--seed", default=SEED)
    parser.add_argument("--unit", action="append", default=[])
    parser.add_argument("--kinds", default="control,data,error")
    args = parser.parse_args()
    if args.unit:
        draw_units(args.seed, args.unit, args.kinds.split(","))
        return

    count = args.count
    header, body = read_table()
    taken = {(row.split("\t")[1], row.split("\t")[2]) for row in body}
    pool = [row for row in candidates() if (row[0], str(row[1])) not in taken]
    keyed = {f"{rel}:{number}": (rel, number, old, new, kind)
             for rel, number, old, new, kind in pool}
    drawn = []
    for kind in ("control", "data"):
        keys = sorted(k for k, v in keyed.items() if v[4] == kind)
        drawn += shuf(keys, count // 2, args.seed)
    next_id = max((int(row.split("\t")[0][1:]) for row in body), default=0) + 1
    for key in drawn:
        rel, number, old, new, kind = keyed[key]
        body.append(f"M{next_id:02d}\t{rel}\t{number}\t{kind}\t{test_for(rel)}\t{old}\t{new}")
        next_id += 1
    write_table(header, body)
    print(f"{len(drawn)} rows added, {len(body)} in the table")


if __name__ == "__main__":
    main()
