#!/usr/bin/env python3
"""Sums the model's cover lines over top-level test logs and checks the test plan's points."""

import argparse
import re
import sys
from collections import defaultdict


def read_plan(path):
    plan = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or parts[0] not in ("counted", "passed"):
                raise ValueError(f"{path}:{number}: expected 'counted|passed TEST POINT'")
            plan.append(tuple(parts))
    return plan


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--plan", required=True)
    parser.add_argument("--results", required=True, help="one line per run: status test log")
    args = parser.parse_args()

    plan = read_plan(args.plan)
    counts = defaultdict(int)
    passed_tests = set()
    known_tests = set()
    run_tests = set()
    missing_cover_line = []
    with open(args.results, encoding="utf-8") as handle:
        for text in handle:
            parts = text.split()
            if len(parts) < 3:
                continue
            status, test, log = parts[0], parts[1], parts[2]
            run_tests.add(test)
            if status == "PASS":
                passed_tests.add(test)
            elif status == "KNOWN":
                known_tests.add(test)
            found = False
            with open(log, encoding="utf-8", errors="replace") as log_handle:
                for line in log_handle:
                    if line.startswith("cover:"):
                        found = True
                        # Verilator pads some names where the simulator does not
                        for name, count in re.findall(r"\[([^\]]*)\] (\d+)", line):
                            counts[name.strip()] += int(count)
            if not found and status in ("PASS", "KNOWN"):
                missing_cover_line.append(log)

    broken = False
    for log in missing_cover_line:
        print(f"cover points: no cover line in {log}")
        broken = True
    missed = False
    hit = 0
    for kind, test, point in plan:
        if kind == "counted":
            ok = counts.get(point, 0) > 0
            detail = f"{counts.get(point, 0)} hits"
        else:
            # A run that failed only on listed known issues ran its scenario
            # with every other check passing
            ok = test in passed_tests or test in known_tests
            if test in passed_tests:
                detail = "test passed"
            elif ok:
                detail = "test failed only on listed known issues"
            else:
                detail = "test failed" if test in run_tests else "test not run"
        hit += ok
        if not ok:
            missed = True
        print(f"{'HIT ' if ok else 'MISS'} {kind:7} {test:20} {point} ({detail})")
    print(f"cover points of the test plan: {hit} of {len(plan)} met")

    planned = {point for kind, _test, point in plan if kind == "counted"}
    others = sorted(name for name in counts if name not in planned)
    if others:
        print("other model cover points: " + ", ".join(f"[{name}] {counts[name]}" for name in others))
    # 2 for a log without its cover line, 1 for missed points alone
    return 2 if broken else (1 if missed else 0)


if __name__ == "__main__":
    sys.exit(main())
