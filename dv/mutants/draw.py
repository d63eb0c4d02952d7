#!/usr/bin/env python3
"""Draws RTL lines for mutants and picks a fault for each from a fixed list.

Usage: draw.py UNIT:COUNT [UNIT:COUNT ...]
Lines are drawn with shuf from a fixed random source; half of each unit's
share comes from control logic. New rows are appended to mutants.tsv, rows
already there are never redrawn.
"""
import os
import random
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")

# The test that each unit's mutants run against
UNIT_TEST = {"framer": "front", "field_decoder": "front", "decimal": "decimal", "lookup": "pipe",
             "risk": "pipe", "risk/arith": "arith", "hold_editor": "hold", "host": "host"}

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"),
    ("<=", "<"), (">=", ">"), (" < ", " <= "), (" > ", " >= "),
    (" + ", " - "), (" - ", " + "), ("1'b1", "1'b0"), ("1'b0", "1'b1"),
    ("!", ""), ("~", ""), (" & ", " | "), (" | ", " & "), (" ^ ", " | "),
]
CONTROL = re.compile(r"\b(if|case|valid|ready|state|_nxt|last|first|stop|kill|full|empty)\b|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|logic|localparam|parameter|typedef|"
                  r"assert|a_\w+\s*:|else \$error|end|begin|\)|\(|for |genvar|assign \w+ = '0;)")


def candidates(unit):
    rows = []
    unit_dir = os.path.join(ROOT, "rtl", unit)
    for dirpath, dirs, files in os.walk(unit_dir):
        # A unit's subfolders are units of their own (risk/arith)
        dirs[:] = []
        for name in sorted(files):
            if not name.endswith(".sv"):
                continue
            path = os.path.relpath(os.path.join(dirpath, name), ROOT)
            in_asserts = False
            with open(os.path.join(ROOT, path)) as fh:
                for number, text in enumerate(fh, 1):
                    if "`ifndef SYNTHESIS" in text:
                        in_asserts = True
                    if in_asserts:
                        if "`endif" in text:
                            in_asserts = False
                        continue
                    if SKIP.match(text) or not text.strip():
                        continue
                    code = text.split("//")[0]
                    if any(old in code for old, _ in OPERATORS):
                        kind = "control" if CONTROL.search(code) else "data"
                        rows.append((path, number, code.rstrip("\n"), kind))
    return rows


def shuffled(rows, seed_name):
    # shuf reads its randomness from a file, made here from a fixed seed per unit
    seed = random.Random("alb-mutants-" + seed_name)
    with tempfile.NamedTemporaryFile() as source:
        source.write(bytes(seed.getrandbits(8) for _ in range(1 << 16)))
        source.flush()
        text = "\n".join(str(i) for i in range(len(rows)))
        out = subprocess.run(["shuf", "--random-source=" + source.name], input=text,
                             capture_output=True, text=True, check=True).stdout.split()
    return [rows[int(i)] for i in out]


NONBLOCKING = re.compile(r"^\s*[\w.]+(\s*\[[^\]]*\])*\s*<=")


def mutate(code):
    # The <= of a nonblocking assignment is not an operator to mutate
    skip = NONBLOCKING.match(code).end() if NONBLOCKING.match(code) else 0
    for old, new in OPERATORS:
        at = code.find(old, skip)
        if at >= 0:
            return code[:at] + new + code[at + len(old):], old, new
    return None


def main():
    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as fh:
            existing = [line.rstrip("\n").split("\t") for line in fh if line.strip() and not line.startswith("#")]
    taken = {(row[2], row[3]) for row in existing}
    # Numbers of rows that left the table are not given out again
    next_id = max((int(row[0][1:]) for row in existing), default=0) + 1
    added = []
    for spec in sys.argv[1:]:
        unit, count = spec.split(":")
        count = int(count)
        pool = shuffled(candidates(unit), unit)
        want = {"control": count - count // 2, "data": count // 2}
        for path, number, code, kind in pool:
            if want[kind] == 0 or (path, str(number)) in taken:
                continue
            result = mutate(code)
            if result is None:
                continue
            new_code, _, _ = result
            test = "editor" if "alb_editor" in path else UNIT_TEST[unit]
            added.append([f"M{next_id:02d}", unit, path, str(number), kind,
                          code.strip(), new_code.strip(), test])
            taken.add((path, str(number)))
            want[kind] -= 1
            next_id += 1
        for kind, left in want.items():
            if left:
                sys.exit(f"{unit}: {left} {kind} lines short")
    with open(TABLE, "a") as fh:
        if not existing:
            fh.write("# Deliberate test bugs, each applied to a copy of the RTL and run against its test.\n")
            fh.write("# id\tunit\tfile\tline\tkind\told text\tnew text\ttest\n")
        for row in added:
            fh.write("\t".join(row) + "\n")
    print(f"{len(added)} rows added")


if __name__ == "__main__":
    main()
