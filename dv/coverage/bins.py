#!/usr/bin/env python3
"""usage: bins.py LIST LOGS [TABLE] [--waivers FILE]"""
import re
import sys
from pathlib import Path

# rows whose testbench samples the covergroups of dv/tb/bf_tb_cover.sv
SAMPLING_TOPS = {"tb_top", "tb_build_tree"}

BIN_LINE = re.compile(r"^BIN (\S+) (\d+)$")
CLOSING_LINE = re.compile(r"^BINS (\d+) defined, (\d+) hit$")


def read_rows(path):
    rows = []
    for line in Path(path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        fields = line.split()
        if len(fields) < 5:
            raise ValueError(f"{path}: row with too few fields: {line}")
        rows.append((fields[0], fields[2]))
    return rows


def read_bins(log):
    """Bin counts of one log, or an error message."""
    counts = {}
    closing = None
    for number, line in enumerate(log.read_text(errors="replace").splitlines(), 1):
        if not line.startswith("BIN"):
            continue
        match = BIN_LINE.match(line)
        if match:
            if closing is not None:
                return None, f"{log}:{number}: bin after the closing line"
            if match.group(1) in counts:
                return None, f"{log}:{number}: bin {match.group(1)} given twice"
            counts[match.group(1)] = int(match.group(2))
            continue
        match = CLOSING_LINE.match(line)
        if match:
            if closing is not None:
                return None, f"{log}:{number}: second closing line"
            closing = (int(match.group(1)), int(match.group(2)))
            continue
        return None, f"{log}:{number}: unreadable line: {line}"
    if closing is None:
        return None, f"{log}: no closing BINS line, the run did not reach its report"
    hit = sum(1 for c in counts.values() if c > 0)
    if closing != (len(counts), hit):
        return None, f"{log}: closing line gives {closing[0]} bins and {closing[1]} hit, the log holds {len(counts)} and {hit}"
    return counts, None


# bins that may stay unhit, each with its reason: "bin NAME REASON"
def read_waivers(path):
    waivers = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3 or fields[0] not in ("file", "bin"):
            raise ValueError(f"{path}:{number}: a waiver needs a kind (file or bin), a name and a reason")
        if fields[0] == "bin":
            waivers[fields[1]] = fields[2].strip()
    return waivers


def main(argv):
    waivers = {}
    if "--waivers" in argv:
        at = argv.index("--waivers")
        if at + 1 >= len(argv):
            print(__doc__.strip(), file=sys.stderr)
            return 2
        waivers = read_waivers(argv[at + 1])
        argv = argv[:at] + argv[at + 2:]
    if len(argv) not in (3, 4):
        print(__doc__.strip(), file=sys.stderr)
        return 2
    rows = read_rows(argv[1])
    logs = Path(argv[2])
    table_path = Path(argv[3]) if len(argv) == 4 else logs / "bins.txt"

    problems = []
    hits = {}
    totals = {}
    names = None
    sampled = 0
    for name, top in rows:
        log = logs / f"{name}.log"
        if not log.is_file():
            problems.append(f"{log}: missing")
            continue
        if top not in SAMPLING_TOPS:
            continue
        counts, error = read_bins(log)
        if error:
            problems.append(error)
            continue
        if names is None:
            names = list(counts)
        elif set(counts) != set(names):
            problems.append(f"{log}: its bins differ from those of the other logs")
            continue
        sampled += 1
        for bin_name, count in counts.items():
            totals[bin_name] = totals.get(bin_name, 0) + count
            if count > 0:
                hits.setdefault(bin_name, []).append(name)

    if names is None:
        problems.append("no log of the list holds bins")
        names = []

    width = max([len(n) for n in names] + [3])
    lines = [f"{'Bin':<{width}}  {'Count':>10}  Tests"]
    for bin_name in names:
        tests = hits.get(bin_name, [])
        lines.append(f"{bin_name:<{width}}  {totals.get(bin_name, 0):>10}  {' '.join(tests) if tests else '-'}")
    missed = [n for n in names if n not in hits]
    lines.append("")
    lines.append(f"{len(names)} bins, {len(names) - len(missed)} hit, {len(missed)} not hit, from {sampled} logs")
    table_path.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    print(f"table in {table_path}")

    # a waiver of a bin that was hit is reported, so it can be dropped
    for problem in problems:
        print(f"error: {problem}")
    for bin_name in missed:
        if bin_name in waivers:
            print(f"not hit, waived: {bin_name}: {waivers[bin_name]}")
        else:
            print(f"not hit: {bin_name}")
    for bin_name in [n for n in waivers if n in names and n not in missed]:
        print(f"note: waiver for bin {bin_name}, which was hit")
    stale = [n for n in waivers if n not in names]
    for bin_name in stale:
        print(f"error: waiver for bin {bin_name}, which does not exist")
    unwaived = [n for n in missed if n not in waivers]
    return 1 if problems or unwaived or stale else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
