#!/usr/bin/env python3
import re
import sys
from pathlib import Path

unit, folder = sys.argv[1], Path(sys.argv[2])
reports = folder / "flow" / "reports" / "asap7" / unit / "base"
results = folder / "flow" / "results" / "asap7" / unit / "base"
problems = []
figures = {}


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
if status.get("layout_exit", "0") != "0":
    problems.append(f"layout exit {status['layout_exit']}")
if status.get("equivalence", "equal") != "equal":
    problems.append(f"equivalence {status['equivalence']}")

# slack per corner, nets without wires, instances
slack = {}
for line in read_lines(reports / "6_unit_checks.rpt"):
    if match := re.fullmatch(r"slack (\w+) (setup|hold) (-?[0-9.]+)", line):
        slack[(match.group(1), match.group(2))] = float(match.group(3))
    elif match := re.fullmatch(r"reset (\w+) (recovery|removal) (-?[0-9.]+|none)", line):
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
for (corner, check), value in slack.items():
    if check in ("recovery", "removal") and value < 0:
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
text = netlist.read_text() if netlist.is_file() else ""
macros = len(re.findall(r"^\s*fakeram\w+\s", text, re.M))
cells = len(re.findall(r"^\s*\w+_ASAP7_75t_R\s", text, re.M))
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
