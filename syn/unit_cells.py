#!/usr/bin/env python3
"""Cells, registers and macros of a flat netlist, by top-level instance."""
import re
import sys
from collections import defaultdict

CELL = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "endmodule", "reg"}
MACRO = re.compile(r"^fake(ram|regfile)")
REGISTER = re.compile(r"^(DFF|DHL|DLL|SDF|ASYNC_DFF)")


def unit_of(instance):
    parts = re.split(r"[./]", instance.lstrip("\\"))
    if len(parts) == 1:
        return "(top)"
    # Units under a generate block (g_dir[1].u_decoder) count one by one
    if parts[0].startswith("g_") and len(parts) > 2:
        return parts[0] + "." + parts[1]
    return parts[0]


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: unit_cells.py NETLIST")
    cells = defaultdict(int)
    registers = defaultdict(int)
    macros = defaultdict(int)
    seen = 0
    with open(sys.argv[1]) as netlist:
        for line in netlist:
            match = CELL.match(line)
            if not match or match.group(1) in KEYWORDS:
                continue
            kind, instance = match.groups()
            unit = unit_of(instance)
            seen += 1
            if MACRO.match(kind):
                macros[unit] += 1
            else:
                cells[unit] += 1
                if REGISTER.match(kind):
                    registers[unit] += 1
    if seen == 0:
        sys.exit("unit_cells.py: no cell instances found in " + sys.argv[1])
    units = sorted(set(cells) | set(macros), key=lambda u: -cells[u])
    print(f"{'unit':<28} {'cells':>9} {'registers':>10} {'macros':>7}")
    for unit in units:
        print(f"{unit:<28} {cells[unit]:>9} {registers[unit]:>10} {macros[unit]:>7}")
    print(f"{'total':<28} {sum(cells.values()):>9} {sum(registers.values()):>10} "
          f"{sum(macros.values()):>7}")


if __name__ == "__main__":
    main()
