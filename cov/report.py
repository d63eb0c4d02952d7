#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from a merged coverage file, per unit and overall."""

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

REQUIRED_PERCENT = 90.0
DECISION_ARMS = ("case", "if", "else", "elsif")


def parse_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            match = pattern.match(text.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    return points


def span(point):
    line = int(point["l"])
    text = point.get("S", "")
    match = re.match(r"^(\d+)(?:-(\d+))?$", text)
    if not match:
        return line, line
    first = int(match.group(1))
    last = int(match.group(2) or first)
    return first, last


class Exclusion:
    def __init__(self, number, path, selector, reason):
        self.number = number
        self.path = path
        self.selector = selector
        self.reason = reason
        self.matched = 0
        self.regex = None
        self.lines = None
        self.function = None
        self.spans = {}
        if selector.startswith("re:"):
            self.regex = re.compile(selector[3:])
        elif selector.startswith("function:"):
            self.function = selector[len("function:"):]
        elif selector != "*":
            match = re.match(r"^(\d+)(?:-(\d+))?$", selector)
            if not match:
                raise ValueError(f"exclusion {number}: bad selector {selector}")
            self.lines = (int(match.group(1)), int(match.group(2) or match.group(1)))

    def covers(self, path, line, source):
        if not fnmatch.fnmatch(path, self.path):
            return False
        if self.regex is not None:
            return bool(self.regex.search(source.get((path, line), "")))
        if self.function is not None:
            if path not in self.spans:
                self.spans[path] = function_spans(path, self.function, source)
            return any(first <= line <= last for first, last in self.spans[path])
        if self.lines is not None:
            return self.lines[0] <= line <= self.lines[1]
        return True


def function_spans(path, name, source):
    """Lines from the header of each function NAME in PATH to its endfunction."""
    spans = []
    header = re.compile(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(")
    number = 1
    while (path, number) in source:
        if header.search(source[(path, number)]):
            last = number
            while (path, last) in source and not re.search(r"\bendfunction\b", source[(path, last)]):
                last += 1
            spans.append((number, last))
            number = last
        number += 1
    return spans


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


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "(rtl)"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(lines, gap=2):
    result = []
    for line in sorted(lines):
        if result and line - result[-1][1] <= gap:
            result[-1][1] = line
        else:
            result.append([line, line])
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("coverage")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--uncovered", help="file for the full list of uncovered ranges")
    parser.add_argument("--since", help="file whose time is the start of the run")
    parser.add_argument("--top", type=int, default=5, help="uncovered ranges shown per unit")
    args = parser.parse_args()

    exclusions = read_exclusions(args.exclusions)
    points = [p for p in parse_points(args.coverage) if p.get("f", "").startswith(args.prefix)]
    if not points:
        print(f"coverage: no point under {args.prefix} in {args.coverage}")
        return 1

    # Source text for regex exclusions and for the uncovered list
    source = {}
    for path in sorted({p["f"] for p in points}):
        try:
            with open(path, encoding="utf-8", errors="replace") as handle:
                for number, text in enumerate(handle, 1):
                    source[(path, number)] = text.rstrip("\n")
        except OSError:
            print(f"coverage: cannot read {path}")
            return 1

    changed = sorted(path for path in {p["f"] for p in points}
                     if os.path.getmtime(path) > os.path.getmtime(args.since or args.coverage))
    if changed:
        print(f"coverage: {len(changed)} sources changed after the run, so the text shown may not match: "
              + " ".join(changed))

    # Union over instances and builds, by source position
    merged = {}
    for point in points:
        key = (point["f"], int(point["l"]), point.get("n", ""), point.get("t", ""), point.get("o", ""))
        entry = merged.setdefault(key, {"count": 0, "span": span(point) if "S" in point else None})
        entry["count"] += point["count"]

    excluded = []
    line_points = defaultdict(list)
    branches = defaultdict(lambda: [0, 0])
    user = [0, 0]
    uncovered = defaultdict(set)
    for (path, line, _column, kind, comment), entry in merged.items():
        rule = next((e for e in exclusions if e.covers(path, line, source)), None)
        if rule is not None:
            rule.matched += 1
            excluded.append((path, line, kind, comment, rule))
            continue
        hit = entry["count"] > 0

        # Lines are those spanned by a block or by the statements of a branch arm
        if kind in ("line", "branch") and entry["span"] is not None:
            first, last = entry["span"]
            for number in range(first, last + 1):
                line_points[(path, number)].append(hit)
        # Case arms and the arms of some if chains come as line points
        if kind == "branch" or (kind == "line" and comment in DECISION_ARMS):
            branches[path][1] += 1
            branches[path][0] += hit
            if not hit:
                uncovered[path].add(line)
        elif kind != "line":
            user[1] += 1
            user[0] += hit
            if not hit:
                uncovered[path].add(line)

    # A line counts as covered only when every point spanning it ran
    lines = defaultdict(lambda: [0, 0])
    for (path, number), hits in line_points.items():
        lines[path][1] += 1
        if all(hits):
            lines[path][0] += 1
        else:
            uncovered[path].add(number)

    stale = [e for e in exclusions if e.matched == 0]
    for rule in stale:
        print(f"coverage: exclusion on line {rule.number} ({rule.path} {rule.selector}) matches no point")

    units = sorted({unit_of(p) for p in set(lines) | set(branches)})
    print(f"{'unit':16} {'lines':>20} {'branches':>20}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    for unit in units:
        unit_lines = [0, 0]
        unit_branches = [0, 0]
        for path in lines:
            if unit_of(path) == unit:
                unit_lines = [a + b for a, b in zip(unit_lines, lines[path])]
        for path in branches:
            if unit_of(path) == unit:
                unit_branches = [a + b for a, b in zip(unit_branches, branches[path])]
        total_lines = [a + b for a, b in zip(total_lines, unit_lines)]
        total_branches = [a + b for a, b in zip(total_branches, unit_branches)]
        low = min(percent(*unit_lines), percent(*unit_branches)) < REQUIRED_PERCENT
        print(f"{unit:16} {percent(*unit_lines):6.1f}% {unit_lines[0]:5}/{unit_lines[1]:<5} "
              f"{percent(*unit_branches):6.1f}% {unit_branches[0]:5}/{unit_branches[1]:<5}"
              f"{'  below ' + str(int(REQUIRED_PERCENT)) + '%' if low else ''}")
    line_percent = percent(*total_lines)
    branch_percent = percent(*total_branches)
    print(f"{'overall':16} {line_percent:6.1f}% {total_lines[0]:5}/{total_lines[1]:<5} "
          f"{branch_percent:6.1f}% {total_branches[0]:5}/{total_branches[1]:<5}")
    if user[1]:
        print(f"cover statements in rtl: {user[0]}/{user[1]}")
    print(f"excluded points: {len(excluded)} by {len(exclusions)} exclusions")

    # Uncovered ranges, largest first
    areas = defaultdict(list)
    for path, numbers in uncovered.items():
        for first, last in ranges(numbers):
            areas[unit_of(path)].append((last - first + 1, path, first, last))
    listing = []
    for unit in units:
        for size, path, first, last in sorted(areas[unit], key=lambda a: (-a[0], a[1], a[2])):
            text = source.get((path, first), "").strip()
            listing.append((unit, size, f"{path}:{first}-{last}", text))
    if args.uncovered:
        with open(args.uncovered, "w", encoding="utf-8") as handle:
            for unit, size, where, text in listing:
                handle.write(f"{unit:14} {size:4} {where:48} {text}\n")
            for path, line, kind, comment, rule in sorted(excluded, key=lambda e: (e[0], e[1])):
                handle.write(f"excluded {path}:{line} {kind} {comment}: {rule.reason}\n")
    if args.top:
        print("largest uncovered ranges per unit:")
        shown = defaultdict(int)
        for unit, size, where, text in listing:
            if shown[unit] < args.top:
                shown[unit] += 1
                print(f"  {unit:14} {size:4} lines  {where:48} {text[:60]}")

    failed = False
    if stale:
        failed = True
    if line_percent < REQUIRED_PERCENT or branch_percent < REQUIRED_PERCENT:
        print(f"coverage: below {REQUIRED_PERCENT:.0f}% (lines {line_percent:.1f}%, branches {branch_percent:.1f}%)")
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
