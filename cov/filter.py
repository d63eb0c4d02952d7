#!/usr/bin/env python3
"""Keeps the RTL's points of a coverage file, less the exclusions, for verilator_coverage to count."""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict

FIELD = re.compile("\x01([^\x02]*)\x02([^\x01']*)")


class Exclusion:
    def __init__(self, number, path, selector, reason):
        self.number = number
        self.path = path
        self.selector = selector
        self.reason = reason
        self.matched = 0
        self.regex = None
        self.function = None
        self.lines = None
        if selector.startswith("re:"):
            self.regex = re.compile(selector[3:])
        elif selector.startswith("function:"):
            self.function = selector[len("function:"):]
        elif selector != "*":
            match = re.match(r"^(\d+)(?:-(\d+))?$", selector)
            if not match:
                raise ValueError(f"exclusion on line {number}: bad selector {selector}")
            self.lines = (int(match.group(1)), int(match.group(2) or match.group(1)))

    def covers(self, path, line, source):
        if not fnmatch.fnmatch(path, self.path):
            return False
        if self.regex is not None:
            return bool(self.regex.search(source.text(path, line)))
        if self.function is not None:
            return any(first <= line <= last for first, last in source.functions(path, self.function))
        if self.lines is not None:
            return self.lines[0] <= line <= self.lines[1]
        return True


class Source:
    def __init__(self):
        self.files = {}
        self.spans = {}

    def text(self, path, line):
        if path not in self.files:
            with open(path, encoding="utf-8", errors="replace") as handle:
                self.files[path] = handle.read().split("\n")
        lines = self.files[path]
        return lines[line - 1] if 0 < line <= len(lines) else ""

    def functions(self, path, name):
        # From the header of each function NAME to its endfunction
        if (path, name) not in self.spans:
            self.text(path, 1)
            header = re.compile(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(")
            spans = []
            lines = self.files[path]
            number = 0
            while number < len(lines):
                if header.search(lines[number]):
                    last = number
                    while last < len(lines) and not re.search(r"\bendfunction\b", lines[last]):
                        last += 1
                    spans.append((number + 1, last + 1))
                    number = last
                number += 1
            self.spans[(path, name)] = spans
        return self.spans[(path, name)]


def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or not parts[2].strip():
                raise ValueError(f"{path}:{number}: every exclusion needs a path, a selector and a reason")
            exclusions.append(Exclusion(number, parts[0], parts[1], parts[2]))
    return exclusions


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage", help="merged coverage file")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--out", required=True, help="folder for rtl.dat and one file per unit")
    args = parser.parse_args()

    try:
        exclusions = read_exclusions(args.exclusions)
    except ValueError as error:
        print(f"coverage: {error}")
        return 1
    source = Source()
    kept = defaultdict(list)
    excluded = []
    with open(args.coverage, encoding="latin-1") as handle:
        for text in handle:
            if not text.startswith("C '"):
                continue
            fields = dict(FIELD.findall(text))
            path = fields.get("f", "")
            if not path.startswith(args.prefix):
                continue
            line = int(fields.get("l", "0"))
            try:
                rule = next((e for e in exclusions if e.covers(path, line, source)), None)
            except OSError:
                print(f"coverage: cannot read {path}")
                return 1
            if rule is not None:
                rule.matched += 1
                excluded.append(f"{path}:{line} {fields.get('t', '')} {fields.get('o', '')}: {rule.reason}")
                continue
            # Without the hierarchy, the points of every instance of one source
            # position merge into one
            text = re.sub("\x01h\x02[^\x01']*", "", text)
            parts = path.split("/")
            kept[parts[1] if len(parts) > 2 else "top"].append(text)

    with open(f"{args.out}/rtl.dat", "w", encoding="latin-1") as whole:
        whole.write("# SystemC::Coverage-3\n")
        for unit, points in sorted(kept.items()):
            whole.writelines(points)
            with open(f"{args.out}/unit.{unit}.dat", "w", encoding="latin-1") as part:
                part.write("# SystemC::Coverage-3\n")
                part.writelines(points)
    with open(f"{args.out}/excluded.txt", "w", encoding="utf-8") as handle:
        handle.write("\n".join(excluded) + "\n")

    stale = [e for e in exclusions if e.matched == 0]
    for rule in stale:
        print(f"coverage: exclusion on line {rule.number} ({rule.path} {rule.selector}) matches no point")
    print(f"coverage: {sum(len(p) for p in kept.values())} points of {args.prefix} kept, "
          f"{len(excluded)} excluded by {len(exclusions)} exclusions")
    return 1 if stale or not kept else 0


if __name__ == "__main__":
    sys.exit(main())
