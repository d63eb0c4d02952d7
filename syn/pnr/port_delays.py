#!/usr/bin/env python3
"""Port delays of the laid-out units where one hands another a value through logic.

Reads the port report of every unit (direction, port bit, driver, ps) from a
folder and follows the port connections of the RTL down from the top through
the modules that are not laid out. Where an output bit that logic drives
reaches an input of another unit (an output bit that arrives later than the
port delay of the constraints), the input takes its arrival as input delay
and the output takes the path behind the input as output delay. Bits pair one
to one where both ends are tied to a whole net of the same width; elsewhere
each bit takes the latest of the bus. Where the two paths together pass the
clock period, the period is shared between them in proportion to their
lengths. One SDC addition is written per unit.

A unit that sits inside another laid-out unit is never reached from the top,
so its ports get no delay here. Its paths through those ports are timed whole
by the layout of the unit that holds it, and the list of such units ends the
report.
"""
import re
import sys
from collections import defaultdict
from pathlib import Path

TOP = "alb_ptr"
PERIOD_PS = 2560
# Modules that hold units but are not laid out themselves
GLUE = {"alb_ptr", "alb_lookup", "alb_risk", "alb_hold_editor", "alb_host"}
# The port delay of the constraints, which holds for an output that arrives
# within it
IO_PS = 200
# Delays are rounded up to this step, so that bits share SDC lines
STEP_PS = 10


def units_of(makefile):
    tops = {}
    for line in Path(makefile).read_text().splitlines():
        match = re.match(r"PNR_TOP_(\w+)\s*:=\s*(\w+)", line)
        if match:
            # A module laid out at two parameter sets keeps its first unit
            tops.setdefault(match.group(2), match.group(1))
    return tops


def source_of(module):
    hits = sorted(Path("rtl").rglob(module + ".sv"))
    if not hits:
        sys.exit(f"port_delays.py: no source for {module}")
    text = hits[0].read_text()
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


def closing(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
    raise ValueError("unbalanced parentheses")


def instances(text, modules):
    """(module, instance, {port: (net, whole)}) for each instance of the given modules."""
    found = []
    for match in re.finditer(r"\b(\w+)\s*(#\s*\()?", text):
        if match.group(1) not in modules:
            continue
        position = closing(text, match.end() - 1) if match.group(2) else match.end()
        name = re.match(r"\s*(\w+)\s*\(", text[position:])
        if not name:
            continue
        start = position + name.end() - 1
        body = text[start + 1 : closing(text, start) - 1]
        ports = {}
        for port in re.finditer(r"\.(\w+)\s*\(", body):
            expression = body[port.end() : closing(body, port.end() - 1) - 1].strip()
            base = re.match(r"[A-Za-z_]\w*", expression)
            if base:
                ports[port.group(1)] = (base.group(0), base.group(0) == expression)
        found.append((match.group(1), name.group(1), ports))
    return found


def read_report(path):
    bits = {}
    for line in Path(path).read_text().splitlines()[1:]:
        direction, name, driver, ps = line.split()
        bus = re.sub(r"\[\d+\]$", "", name)
        index = re.search(r"\[(\d+)\]$", name)
        bits.setdefault(bus, {})[int(index.group(1)) if index else 0] = (direction, driver, int(ps), name)
    return bits


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: port_delays.py UNITS_MK REPORT_DIR OUT_DIR")
    units = units_of(sys.argv[1])
    reports = {unit: read_report(Path(sys.argv[2]) / f"{unit}.rpt") for unit in units.values()}

    # Nets by instance path: unit ports on them, and links into and out of glue
    ends = defaultdict(set)
    links = defaultdict(set)
    texts = {}

    def walk(module, path):
        texts.setdefault(module, source_of(module))
        for child, instance, ports in instances(texts[module], set(units) | GLUE):
            inner = f"{path}/{instance}"
            for port, (net, whole) in ports.items():
                if child in units:
                    ends[(path, net)].add((units[child], port, whole))
                else:
                    links[(path, net)].add(((inner, port), whole))
                    links[(inner, port)].add(((path, net), whole))
            if child not in units:
                walk(child, inner)

    walk(TOP, "")

    # Units held by another laid-out unit, through any modules in between
    reached = {unit for members in ends.values() for unit, _, _ in members}
    modules = {path.stem for path in Path("rtl").rglob("*.sv")}
    holders = {}

    def hold(module, holder):
        for child, _, _ in instances(source_of(module), modules):
            if child in units:
                holders.setdefault(units[child], holder)
            hold(child, holder)

    for module, unit in units.items():
        hold(module, unit)

    def reach(node):
        seen, todo, found = set(), [(node, True)], set()
        while todo:
            (here, whole) = todo.pop()
            if here in seen:
                continue
            seen.add(here)
            for unit, port, tied_whole in ends.get(here, ()):
                found.add((unit, port, whole and tied_whole))
            for other, tied_whole in links.get(here, ()):
                todo.append((other, whole and tied_whole))
        return found

    input_delay = defaultdict(dict)
    output_delay = defaultdict(dict)
    handed = {}
    for node in list(ends):
        group = reach(node)
        for unit, port, whole in group:
            bits = reports[unit].get(port)
            if not bits or next(iter(bits.values()))[0] != "output":
                continue
            readers = [(u, p, w) for u, p, w in group
                       if reports[u].get(p) and next(iter(reports[u][p].values()))[0] == "input"]
            for index, (_, _, arrival, name) in bits.items():
                for reader, reader_port, reader_whole in readers:
                    reader_bits = reports[reader][reader_port]
                    paired = whole and reader_whole and len(reader_bits) == len(bits)
                    targets = [reader_bits[index]] if paired else list(reader_bits.values())
                    behind = max(t[2] for t in targets)
                    if arrival <= IO_PS:
                        continue
                    given = arrival if paired else max(b[2] for b in bits.values())
                    kept_behind, kept_given = behind, given
                    if given + behind > PERIOD_PS:
                        kept_behind = PERIOD_PS * behind // (given + behind)
                        kept_given = PERIOD_PS - kept_behind
                    output_delay[unit][name] = max(kept_behind, output_delay[unit].get(name, 0))
                    for target in targets:
                        input_delay[reader][target[3]] = max(kept_given, input_delay[reader].get(target[3], 0))
                    key = (unit, port, reader, reader_port)
                    worst = handed.get(key, (0, 0))
                    handed[key] = (max(worst[0], arrival), max(worst[1], arrival + behind))

    def step(ps):
        return -(-ps // STEP_PS) * STEP_PS

    out = Path(sys.argv[3])
    out.mkdir(parents=True, exist_ok=True)
    for unit in sorted(reports):
        lines = []
        for command, delays in (("set_input_delay", input_delay[unit]), ("set_output_delay", output_delay[unit])):
            by_value = defaultdict(list)
            for name, ps in delays.items():
                by_value[step(ps)].append(name)
            for ps in sorted(by_value):
                names = " ".join(sorted(by_value[ps]))
                lines.append(f"{command} -clock clk -max {ps} [get_ports {{{names}}}]")
        path = out / f"{unit}.sdc"
        if lines:
            path.write_text("# Written by make pnr-ports. Ports handed over through logic, with the delay\n"
                            "# of the neighbour's path (ps)\n"
                            + "\n".join(lines) + "\n")
        elif path.exists():
            path.unlink()
    print(f"{'output':<36} {'input':<36} {'arrival':>8} {'path':>6}")
    for (unit, port, reader, reader_port), (arrival, total) in sorted(handed.items()):
        print(f"{unit + '.' + port:<36} {reader + '.' + reader_port:<36} {arrival:>8} {total:>6}")
    print()
    print(f"{'unit':<36} timed whole inside")
    for unit in sorted(set(units.values()) - reached):
        if unit not in holders:
            sys.exit(f"port_delays.py: unit {unit} is neither reached from {TOP} nor held by a laid-out unit")
        print(f"{unit:<36} {holders[unit]}")


if __name__ == "__main__":
    main()
