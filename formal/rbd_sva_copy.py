#!/usr/bin/env python3
# ============================================================================
# rbd_sva_copy.py : copy of rtl/ whose assertions Yosys can read
# ============================================================================
"""Usage: rbd_sva_copy.py SOURCE_RTL DEST_RTL UNREAD_LIST

Every concurrent assertion of the copy is either kept as it stands, turned
from a one-clock implication A |-> B into the expression !(A) || (B), which
is the same property, or blanked and listed in UNREAD_LIST. Line numbers
are kept.
"""

import pathlib
import re
import shutil
import sys

# Yosys reads none of these inside a property
TEMPORAL = re.compile(r"\|=>|##|\$(past|stable|rose|fell|changed|isunknown)\b|"
                      r"\b(s_eventually|throughout|within)\b")


def closing(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    raise ValueError("unbalanced assertion")


def split_top(body, token):
    depth = 0
    for index in range(len(body) - len(token) + 1):
        char = body[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif depth == 0 and body.startswith(token, index):
            return body[:index], body[index + len(token):]
    return None


def onehot(body):
    """$onehot0(x) as ((x) & ((x) - 1)) == 0, which Yosys can read."""
    while True:
        match = re.search(r"\$onehot0\s*\(", body)
        if not match:
            return body
        end = closing(body, match.end() - 1)
        argument = body[match.end():end]
        body = (body[:match.start()] + f"((({argument}) & (({argument}) - 1'b1)) == '0)" +
                body[end + 1:])


def rewrite(text, rel, unread):
    out = []
    position = 0
    for match in re.finditer(r"\bassert\s+property\s*\(", text):
        if match.start() < position:
            continue
        open_paren = match.end() - 1
        close_paren = closing(text, open_paren)
        statement_end = text.index(";", close_paren) + 1
        inner = text[open_paren + 1:close_paren]
        clock = re.match(r"\s*@\s*\(([^()]*)\)\s*", inner)
        head = inner[:clock.end()] if clock else ""
        rest = inner[clock.end():] if clock else inner
        disable = re.match(r"disable\s+iff\s*\(", rest)
        if disable:
            end = closing(rest, disable.end() - 1)
            head += rest[:end + 1] + " "
            rest = rest[end + 1:]
        # A blanked assertion takes its label with it
        start = match.start()
        label = re.search(r"\b\w+\s*:\s*$", text[position:start])
        if label and TEMPORAL.search(rest):
            start = position + label.start()
        original = text[start:statement_end]
        line = text.count("\n", 0, match.start()) + 1
        newlines = "\n" * original.count("\n")
        if TEMPORAL.search(rest):
            unread.append(f"{rel}:{line}\t{' '.join(rest.split())}")
            replacement = newlines
        else:
            parts = split_top(rest, "|->")
            body = f"!({parts[0].strip()}) || ({parts[1].strip()})" if parts else rest.strip()
            body = onehot(body)
            replacement = f"assert property ({head}{body});" + newlines
        out.append(text[position:start])
        out.append(replacement)
        position = statement_end
    out.append(text[position:])
    return "".join(out)


def main():
    source, dest, unread_path = map(pathlib.Path, sys.argv[1:4])
    if dest.exists():
        shutil.rmtree(dest)
    unread = []
    for path in sorted(source.rglob("*")):
        target = dest / path.relative_to(source)
        if path.is_dir():
            continue
        target.parent.mkdir(parents=True, exist_ok=True)
        if path.suffix == ".sv":
            rel = f"rtl/{path.relative_to(source)}"
            target.write_text(rewrite(path.read_text(), rel, unread))
        else:
            shutil.copy(path, target)
    unread_path.write_text("".join(f"{entry}\n" for entry in unread))


if __name__ == "__main__":
    main()
