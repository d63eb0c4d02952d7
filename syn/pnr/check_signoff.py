#!/usr/bin/env python3
"""Fail unless a routed unit meets timing at both corners, has every net
routed, no router DRC violation and a proven equivalence."""
import os
import re
import sys

CORNERS = ("WC", "BC")


def fail(unit, message):
    print(f"pnr {unit}: FAIL, {message}")
    sys.exit(1)


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: check_signoff.py UNIT SIGNOFF_RPT DRC_RPT SUMMARY")
    unit, signoff, drc, summary = sys.argv[1:]

    figures = {}
    for path in (signoff, summary):
        if not os.path.isfile(path):
            fail(unit, f"missing report {path}")
        with open(path) as report:
            for line in report:
                words = line.split()
                if not words:
                    continue
                if words[0] in ("setup_slack", "hold_slack") and len(words) == 3:
                    figures[(words[0], words[1])] = float(words[2])
                elif words[0] in ("unrouted_nets", "equivalence_exit") and len(words) == 2:
                    figures[words[0]] = int(words[1])
                elif words[0] != "synthesis":
                    fail(unit, f"unparsed line in {path}: {line.strip()}")

    # Router DRC: the report lists one violation per marker and is empty when clean
    if not os.path.isfile(drc):
        fail(unit, f"missing router DRC report {drc}")
    with open(drc) as report:
        violations = sum(1 for line in report if re.match(r"\s*violation type", line))
    figures["drc_violations"] = violations

    results = []
    for check in ("setup_slack", "hold_slack"):
        for corner in CORNERS:
            if (check, corner) not in figures:
                fail(unit, f"no {check} at corner {corner}")
            results.append((f"{check} {corner}", figures[(check, corner)], figures[(check, corner)] >= 0))
    for name in ("unrouted_nets", "drc_violations", "equivalence_exit"):
        if name not in figures:
            fail(unit, f"no {name}")
        results.append((name, figures[name], figures[name] == 0))

    line = ", ".join(f"{name} {value:g}" for name, value, _ in results)
    bad = [name for name, _, ok in results if not ok]
    if bad:
        fail(unit, f"{', '.join(bad)} out of bounds ({line})")
    print(f"pnr {unit}: pass ({line})")


if __name__ == "__main__":
    main()
