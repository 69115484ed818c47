#!/usr/bin/env python3
"""Macros that one register bit reaches in a flat gate netlist, per unit.

usage: fanout.py NETLIST MACRO_DIR FAILING [LIMIT]

A register bit reaches a macro where its output net, or a net that buffers and inverters
drive from it, ends on an input pin of that macro other than its clock. Other logic ends the
walk, so the net of a gate that reaches the most macros is listed apart, under the unit of
those macros. The macro list is the set of module names in MACRO_DIR, and every other cell
must be a cell of the platform's library, so a unit without RAM macros is told from a netlist
that was not understood. The unit is the
first instance name along the path that begins with u_, else the top. FAILING lists the
endpoints of negative netlist slack, which give each unit's worst slack and the start of
that path.
"""
import os
import re
import sys

CLOCK_PINS = {"clk", "CLK"}
OUTPUT_PINS = {"Y", "Q", "QN", "CON", "SN", "H", "L", "rd_out"}
FOLLOWED = re.compile(r"^(INV|BUF|HB)\w*_ASAP7_")
LIBRARY_CELL = re.compile(r"^\w+_ASAP7_\w+$")
REGISTER = re.compile(r"^(DFF|SDF|ASYNC_DFF)\w*")
CONSTANT = re.compile(r"^TIE(HI|LO)\w*_ASAP7_")

header = re.compile(r"^\s*(\S+)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
pin = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
declaration = re.compile(r"^\s*(input|output|wire)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[A-Za-z_][\w$]*)\s*;$")
module_line = re.compile(r"^\s*module\s+(\w+)")


def fail(message):
    print(f"fanout: {message}")
    sys.exit(1)


def unit_of(name):
    for part in name.lstrip("\\").split("."):
        if part.startswith("u_"):
            return part
    return "(top)"


def main():
    if len(sys.argv) < 4:
        fail("usage: fanout.py NETLIST MACRO_DIR FAILING [LIMIT]")
    netlist, macro_dir, failing = sys.argv[1], sys.argv[2], sys.argv[3]
    limit = int(sys.argv[4]) if len(sys.argv) > 4 else 32
    if not os.path.isfile(failing):
        fail(f"no list of failing endpoints {failing}")
    slacks = {}
    least = None
    endpoint = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
    with open(failing) as handle:
        for number, line in enumerate(handle, 1):
            if not line.strip():
                continue
            found = endpoint.match(line.strip())
            if not found:
                fail(f"{failing}:{number}: line not understood: {line.strip()[:80]}")
            unit = unit_of(found.group(1))
            slack = float(found.group(2))
            least = slack if least is None else max(least, slack)
            if unit not in slacks or slack < slacks[unit][0]:
                slacks[unit] = (slack, found.group(3), found.group(1))
    if not os.path.isfile(netlist) or os.path.getsize(netlist) == 0:
        fail(f"no netlist {netlist}")
    macro_kinds = {os.path.splitext(f)[0] for f in os.listdir(macro_dir) if f.endswith(".sv")}
    if not macro_kinds:
        fail(f"no macro in {macro_dir}")

    net_ids = {}
    widths = {}
    ports = set()

    def net_id(name):
        found = net_ids.get(name)
        if found is None:
            found = len(net_ids)
            net_ids[name] = found
        return found

    def bits(expression):
        expression = expression.strip()
        if expression.startswith("{"):
            if not expression.endswith("}"):
                raise ValueError(expression)
            result = []
            for part in expression[1:-1].split(","):
                result.extend(bits(part))
            return result
        if not expression or re.match(r"^\d+'[bhd]", expression):
            return []
        if expression.startswith("\\"):
            return [expression.rstrip()]
        if re.match(r"^[A-Za-z_][\w$]*\[\d+\]$", expression):
            return [expression]
        if re.match(r"^[A-Za-z_][\w$]*$", expression):
            if expression in widths:
                high, low = widths[expression]
                step = -1 if high >= low else 1
                return [f"{expression}[{i}]" for i in range(high, low + step, step)]
            return [expression]
        raise ValueError(expression)

    # cells: kind, name, output nets, input nets
    followers = {}      # net -> output nets of buffers and inverters on it
    macro_loads = {}    # net -> macro cells on it
    drivers = []        # (name, kind, output net)
    macros = 0
    cells = 0
    registers = 0
    current = None
    clocks = set()
    module_count = 0
    with open(netlist) as handle:
        for number, line in enumerate(handle, 1):
            stripped = line.strip()
            if current is None:
                if not stripped or stripped.startswith("/*") or stripped.startswith("//"):
                    continue
                if module_line.match(line):
                    module_count += 1
                    if module_count > 1:
                        fail(f"{netlist}:{number}: more than one module, the netlist must be flat")
                    continue
                found = declaration.match(line)
                if found:
                    direction, high, low, name = found.groups()
                    name = name.rstrip()
                    if high is not None:
                        widths[name] = (int(high), int(low))
                    if direction == "input":
                        ports.add(name)
                    continue
                found = header.match(line)
                if found:
                    current = (found.group(1), found.group(2).rstrip(), [], [])
                    continue
                if stripped in ("endmodule", ");") or stripped.startswith("input ") or \
                        stripped.startswith("output ") or re.match(r"^[\w\s,\[\]:\\$.]*\)?;?$", stripped):
                    # the port list of the module header
                    continue
                fail(f"{netlist}:{number}: line not understood: {stripped[:80]}")
            else:
                if stripped == ");":
                    kind, name, outputs, inputs = current
                    cells += 1
                    if kind not in macro_kinds and not LIBRARY_CELL.match(kind):
                        fail(f"{netlist}:{number}: cell {kind} is neither a macro nor a library cell")
                    if kind in macro_kinds:
                        macros += 1
                        for net in set(inputs) - clocks:
                            macro_loads.setdefault(net, []).append(name)
                    elif CONSTANT.match(kind):
                        # tie cells hold unused pins, and a constant net is never timed
                        pass
                    elif FOLLOWED.match(kind):
                        for net in inputs:
                            followers.setdefault(net, []).extend(outputs)
                    else:
                        is_register = bool(REGISTER.match(kind))
                        registers += is_register
                        for net in outputs:
                            drivers.append((name, is_register, net))
                    current = None
                    continue
                found = pin.match(line)
                if not found:
                    fail(f"{netlist}:{number}: pin not understood: {stripped[:80]}")
                try:
                    nets = [net_id(n) for n in bits(found.group(2))]
                except ValueError as error:
                    fail(f"{netlist}:{number}: connection not understood: {error}")
                if found.group(1) in CLOCK_PINS:
                    clocks.update(nets)
                (current[2] if found.group(1) in OUTPUT_PINS else current[3]).extend(nets)
    if current is not None:
        fail("netlist ends inside a cell")
    if cells == 0:
        fail("no cell found")
    if registers == 0:
        fail("no register found")

    # macros behind each net, through buffers and inverters
    reach = {}

    def reached(net):
        if net in reach:
            return reach[net]
        reach[net] = frozenset()
        stack = [(net, False)]
        while stack:
            node, expanded = stack.pop()
            if expanded:
                result = set(macro_loads.get(node, ()))
                for follower in followers.get(node, ()):
                    result |= reach[follower]
                reach[node] = frozenset(result)
                continue
            stack.append((node, True))
            for follower in followers.get(node, ()):
                if follower not in reach:
                    reach[follower] = frozenset()
                    stack.append((follower, False))
        return reach[net]

    units = {}
    over = 0
    for name, is_register, net in drivers:
        macros_reached = reached(net)
        count = len(macros_reached)
        if is_register:
            entry = units.setdefault(unit_of(name), [0, "-", 0, "-"])
            if count > entry[0]:
                entry[0], entry[1] = count, name.lstrip("\\")
            over += count > limit
        elif count:
            # gates have no path in their names, so they count under the unit of their macros
            entry = units.setdefault(unit_of(min(macros_reached)), [0, "-", 0, "-"])
            if count > entry[2]:
                entry[2], entry[3] = count, net
    for port in sorted(ports):
        for bit in bits(port) if port in widths else [port]:
            if bit in net_ids:
                count = len(reached(net_ids[bit]))
                entry = units.setdefault("(ports)", [0, "-", 0, "-"])
                if count > entry[2]:
                    entry[2], entry[3] = count, bit

    wanted = {entry[3] for entry in units.values() if isinstance(entry[3], int)}
    net_names = {number: name for name, number in net_ids.items() if number in wanted}
    for entry in units.values():
        if isinstance(entry[3], int):
            entry[3] = "net " + net_names[entry[3]].lstrip("\\")

    if macros == 0:
        print("no RAM macro in the netlist")
    print(f"macros reached through buffers and inverters, of {macros}, limit {limit} a register bit")
    print(f"{'unit':24} {'register':>8}  {'register bit':60} {'gate':>6}  gate or port")
    for unit in sorted(units, key=lambda u: (-units[u][0], u)):
        most, register, gate_most, gate = units[unit]
        if most == 0 and gate_most == 0:
            continue
        print(f"{unit:24} {most:8}  {register[:60]:60} {gate_most:6}  {gate[:70]}")
    print(f"{over} register bits reach more than {limit} macros")
    print()
    print("worst netlist slack (ps) by the unit of the endpoint, ideal clocks and unbuffered nets")
    for unit in sorted(slacks, key=lambda u: slacks[u][0]):
        slack, start, end = slacks[unit]
        print(f"{unit:24} {slack:10.1f}  {start} -> {end}")
    if least is None:
        print("no endpoint has negative netlist slack")
    else:
        # synthesis stops the list at its own limit, worst first, so a unit may fail above it
        print(f"units not listed have no endpoint in the list, whose least negative slack is {least:.1f} ps")


if __name__ == "__main__":
    main()
