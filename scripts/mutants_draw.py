#!/usr/bin/env python3
# ============================================================================
# mutants_draw.py : draw mutant lines with shuf and pick faults
# ============================================================================
"""Adds rows to dv/mutants/mutants.tsv. Existing rows are never changed."""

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


def shuf(lines, count):
    proc = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source=<(yes '{SEED}')"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in proc.stdout.splitlines() if line]


def main():
    count = int(sys.argv[1]) if len(sys.argv) > 1 else 30
    existing = TABLE.read_text().splitlines() if TABLE.exists() else []
    header = [NOTE, "id\tfile\tline\tkind\ttest\told\tnew"]
    body = [row for row in existing if row.startswith("M")]
    taken = {(row.split("\t")[1], row.split("\t")[2]) for row in body}
    pool = [row for row in candidates() if (row[0], str(row[1])) not in taken]
    keyed = {f"{rel}:{number}": (rel, number, old, new, kind)
             for rel, number, old, new, kind in pool}
    drawn = []
    for kind in ("control", "data"):
        keys = sorted(k for k, v in keyed.items() if v[4] == kind)
        drawn += shuf(keys, count // 2)
    next_id = max((int(row.split("\t")[0][1:]) for row in body), default=0) + 1
    for key in drawn:
        rel, number, old, new, kind = keyed[key]
        body.append(f"M{next_id:02d}\t{rel}\t{number}\t{kind}\t{test_for(rel)}\t{old}\t{new}")
        next_id += 1
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    TABLE.write_text("\n".join(header + body) + "\n")
    print(f"{len(drawn)} rows added, {len(body)} in the table")


if __name__ == "__main__":
    main()
