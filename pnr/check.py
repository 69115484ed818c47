#!/usr/bin/env python3
import re
import sys
from pathlib import Path

unit, folder = sys.argv[1], Path(sys.argv[2])
reports = folder / "flow" / "reports" / "asap7" / unit / "base"
results = folder / "flow" / "results" / "asap7" / unit / "base"
problems = []
figures = {}

# the clock of the requirements, in ps as the libraries
PERIOD = 1739.0


def read_lines(path):
    if not path.is_file():
        problems.append(f"{path.name} missing")
        return []
    return path.read_text().splitlines()


# run status, written by the layout script
status = {}
for line in read_lines(folder / "status.txt"):
    match = re.fullmatch(r"(\w+) (\S+)", line)
    if not match:
        problems.append(f"status line not read: {line!r}")
        continue
    status[match.group(1)] = match.group(2)
for key in ("layout_exit", "layout_seconds", "layout_peak_kb", "equivalence"):
    if key not in status:
        problems.append(f"status has no {key}")
if "synthesis" in status:
    problems.append(f"synthesis {status['synthesis']}")
if status.get("layout_exit", "0") != "0":
    problems.append(f"layout exit {status['layout_exit']}")
if status.get("equivalence", "equal") != "equal":
    problems.append(f"equivalence {status['equivalence']}")

# slack per corner, nets without wires, instances
slack = {}
resets = set()
for line in read_lines(reports / "6_unit_checks.rpt"):
    if match := re.fullmatch(r"slack (\w+) (setup|hold) (-?[0-9.]+)", line):
        slack[(match.group(1), match.group(2))] = float(match.group(3))
    elif match := re.fullmatch(r"reset (\w+) (recovery|removal) (-?[0-9.]+|none)", line):
        resets.add((match.group(1), match.group(2)))
        if match.group(3) != "none":
            slack[(match.group(1), match.group(2))] = float(match.group(3))
    elif match := re.fullmatch(r"(open_nets|instances) (\d+)", line):
        figures[match.group(1)] = int(match.group(2))
    else:
        problems.append(f"unit report line not read: {line!r}")
for corner in ("WC", "BC"):
    for check in ("setup", "hold"):
        value = slack.get((corner, check))
        if value is None:
            problems.append(f"no {corner} {check} slack")
        elif value < 0:
            problems.append(f"{corner} {check} slack {value:+.1f} ps")
for corner in ("WC", "BC"):
    for check in ("recovery", "removal"):
        value = slack.get((corner, check))
        if (corner, check) not in resets:
            problems.append(f"no {corner} {check} line")
        elif value is not None and value < 0:
            problems.append(f"{corner} {check} slack {value:+.1f} ps")
for key in ("open_nets", "instances"):
    if key not in figures:
        problems.append(f"unit report has no {key}")
if figures.get("open_nets", 0):
    problems.append(f"{figures['open_nets']} nets not routed")

# router violations, one block per violation in the report
drc_lines = read_lines(reports / "5_route_drc.rpt")
drc = sum(1 for line in drc_lines if line.startswith("violation type:"))
for line in drc_lines:
    if line and not re.match(r"violation type:|\s+(srcs|bbox|comment|layer|type)\b", line):
        problems.append(f"router report line not read: {line!r}")
        break
if drc:
    problems.append(f"{drc} router violations")

# macros in the routed netlist
netlist = results / "6_final.v"
text = "\n".join(read_lines(netlist))
macros = len(re.findall(r"^\s*fakeram\w+\s", text, re.M))
cells = len(re.findall(r"^\s*\w+_ASAP7_75t_R\s", text, re.M))

# clocks and port delays of the routed design
# Every port but the clock needs a minimum and a maximum delay of its own direction, or its paths
# would go untimed, and any other command, a timing exception among them, fails the unit.
ports = {}
for line in re.findall(r"^\s*(?:input|output|inout)\b.*", text, re.M):
    match = re.fullmatch(r"\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;", line)
    if not match:
        problems.append(f"netlist port not read: {line.strip()!r}")
        continue
    direction, high, low, name = match.groups()
    if high is None:
        ports[name] = direction
    else:
        for index in range(min(int(high), int(low)), max(int(high), int(low)) + 1):
            ports[f"{name}[{index}]"] = direction
if not ports:
    problems.append("no ports in the routed netlist")
clocks = {}
delays = set()
unread = []
for line in read_lines(results / "6_final.sdc"):
    if not line or line.startswith("#") or line == f"current_design {unit}":
        continue
    if match := re.fullmatch(r"create_clock -name (\w+) -period ([0-9.]+) ?(?:\[get_ports \{(\w+)\}\])?", line):
        clocks[match.group(1)] = (float(match.group(2)), match.group(3))
    elif re.fullmatch(r"set_propagated_clock \[get_clocks \{clk\}\]", line):
        pass
    elif re.fullmatch(r"set_clock_latency -source -(early|late) [0-9.]+ \[get_clocks \{clk_io\}\]", line):
        pass
    elif match := re.fullmatch(r"set_(input|output)_delay -?[0-9.]+ -clock \[get_clocks \{(?:clk|clk_io)\}\] "
                               r"(?:-(min|max) )?-add_delay (?:-reference_pin \[get_pins \{[^{}]+\}\] )?"
                               r"\[get_ports \{([^{}]+)\}\]", line):
        for port in match.group(3).split():
            for bound in [match.group(2)] if match.group(2) else ["min", "max"]:
                delays.add((match.group(1), bound, port))
    else:
        unread.append(line)
if unread:
    problems.append(f"{len(unread)} constraint lines not read, first {unread[0][:100]!r}")
for name in ("clk", "clk_io"):
    if name not in clocks:
        problems.append(f"no clock {name}")
    elif clocks[name][0] != PERIOD:
        problems.append(f"clock {name} at {clocks[name][0]:.1f} ps")
if "clk" in ports and clocks.get("clk", (0, None))[1] != "clk":
    problems.append("clock clk is not on the port clk")
unconstrained = [f"{port} {bound}" for port, direction in sorted(ports.items()) if port != "clk"
                 for bound in ("min", "max") if (direction, bound, port) not in delays]
if unconstrained:
    problems.append(f"{len(unconstrained)} port delays missing, first {unconstrained[0]}")

timing = " ".join(f"{corner} {check} {slack[(corner, check)]:+.1f}"
                  for corner in ("WC", "BC") for check in ("setup", "hold", "recovery", "removal")
                  if (corner, check) in slack)
peak = max(int(status.get(key, "0")) for key in ("layout_peak_kb", "synth_peak_kb")) / 1e6
verdict = "fail" if problems else "pass"
print(f"{unit}: {verdict}, {cells} cells, {macros} macros, {drc} violations, slack {timing} ps, "
      f"equivalence {status.get('equivalence', 'none')} in {status.get('equivalence_seconds', '?')} s, "
      f"synthesis and layout {status.get('layout_seconds', '?')} s, "
      f"peak {peak:.1f} GB" + ("" if not problems else " (" + "; ".join(problems) + ")"))
sys.exit(1 if problems else 0)
