#!/usr/bin/env python3
import argparse
import collections
import fnmatch
import re
import sys


# A point is kept per source place, summed over every instance and parameter set of its module,
# so it counts as hit when any instance hit it. A line that is neither the header nor a point
# stops the report, because a point it failed to read could have been a missed one.
POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    points = collections.defaultdict(int)
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            found = POINT.match(line)
            if not found:
                raise ValueError(f"{path}:{number}: unreadable line: {line[:80]!r}")
            fields = dict(item.split("\x02", 1) for item in found.group(1).split("\x01") if "\x02" in item)
            kind = fields.get("t", "")
            if kind not in ("line", "branch"):
                continue
            if "f" not in fields or "l" not in fields:
                raise ValueError(f"{path}:{number}: point without a file or line: {line[:80]!r}")
            where = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""),
                     fields.get("S", fields["l"]))
            points[where] += int(found.group(2))
    return points


# Line exclusions of the control file are applied here as well as in the build, so that data
# from a build made before an exclusion was added reads the same. Every group of exclusions must
# follow a comment that gives its reason.
def read_exclusions(path):
    ranges = []
    reason = False
    with open(path, encoding="utf-8") as control:
        for number, line in enumerate(control, 1):
            if line.strip().startswith("//"):
                reason = True
                continue
            if not line.strip():
                reason = False
                continue
            if line.strip().startswith("coverage_off") and not reason:
                raise ValueError(f"{path}:{number}: exclusion without a reason above it")
            found = re.match(r'\s*coverage_off\s+-file\s+"([^"]+)"\s+-lines\s+(\d+)(?:-(\d+))?', line)
            if found:
                first = int(found.group(2))
                ranges.append((found.group(1), first, int(found.group(3) or first)))
    return ranges


# whole files that the control file takes out of coverage
def read_excluded_files(path):
    patterns = []
    with open(path, encoding="utf-8") as control:
        for line in control:
            found = re.match(r'\s*coverage_off\s+-file\s+"([^"]+)"\s*$', line)
            if found:
                patterns.append(found.group(1))
    return patterns


# files that may stay under the target, each with its reason: "file PATH REASON"
def read_waivers(path):
    waivers = {}
    with open(path, encoding="utf-8") as listing:
        for number, line in enumerate(listing, 1):
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split(None, 2)
            if len(fields) < 3 or fields[0] not in ("file", "bin"):
                raise ValueError(f"{path}:{number}: a waiver needs a kind (file or bin), a name and a reason")
            if fields[0] == "file":
                waivers[fields[1]] = fields[2].strip()
    return waivers


def read_sources(path, seen=None):
    seen = seen if seen is not None else []
    with open(path, encoding="utf-8") as listing:
        for line in listing:
            word = line.strip()
            if word.startswith("-f "):
                read_sources(word[3:].strip(), seen)
            elif word.endswith(".sv") and word not in seen:
                seen.append(word)
    return seen


# Units of the block as the architecture lists them. A file belongs to the longest unit name that
# its module name starts with, and the files of no unit are the shared pieces.
UNITS = ["bf_key", "bf_tree", "bf_mem", "bf_acl", "bf_host", "bf_nh", "bf_build", "bf_sort", "bf_build_acl",
         "bf_build_tree", "bf_tpc", "bf_csr", "bf_csr_frame", "bf_top"]


def unit_of(source):
    module = source.rsplit("/", 1)[-1].removesuffix(".sv")
    found = [unit for unit in UNITS if module == unit or module.startswith(unit + "_")]
    return max(found, key=len) if found else "shared"


def excluded(ranges, source, number):
    return any(fnmatch.fnmatch(source, pattern) and first <= number <= last for pattern, first, last in ranges)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--exclude", default="dv/coverage/exclude.vlt")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--missed", help="file for the points that were never hit")
    parser.add_argument("--waivers", help="files allowed under the target, with their reasons")
    parser.add_argument("--sources", nargs="*", default=[], help="file lists whose every source needs a figure")
    args = parser.parse_args()

    try:
        ranges = read_exclusions(args.exclude)
        waivers = read_waivers(args.waivers) if args.waivers else {}
        merged = read_points(args.merged)
    except (OSError, ValueError) as error:
        print(f"coverage: {error}")
        return 1
    whole_files = read_excluded_files(args.exclude)
    points = {where: count for where, count in merged.items()
              if not excluded(ranges, where[0], where[1])
              and not any(fnmatch.fnmatch(where[0], pattern) for pattern in whole_files)}
    if not points:
        print(f"coverage: no line or branch point in {args.merged}")
        return 1
    totals = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for (source, _, _, kind, _, _), count in points.items():
        totals[source][kind][1] += 1
        if count > 0:
            totals[source][kind][0] += 1

    # A source with an always block that no row reached has no figure, which fails like a missed
    # target. Verilator puts no line point on continuous assignments or package functions, so a
    # source without an always block has none of its own.
    unreached = []
    for listing in args.sources:
        for source in read_sources(listing):
            if any(fnmatch.fnmatch(source, pattern) for pattern in whole_files):
                continue
            with open(source, encoding="utf-8") as text:
                procedural = re.search(r"\balways(_ff|_comb|_latch)?\b", text.read())
            if procedural and not any(reached.endswith(source) for reached in totals) and source not in unreached:
                unreached.append(source)

    # a waived file that meets the target is reported, so its waiver can be dropped
    failed = []
    rows = []
    whole = {"line": [0, 0], "branch": [0, 0]}
    waived = {}
    for source in sorted(totals):
        figures = totals[source]
        for kind in whole:
            whole[kind][0] += figures[kind][0]
            whole[kind][1] += figures[kind][1]
        line = percent(*figures["line"])
        branch = percent(*figures["branch"])
        verdict = "met" if line >= args.target and branch >= args.target else "MISSED"
        waiver = next((name for name in waivers if source.endswith(name)), None)
        if waiver:
            waived[waiver] = source
            verdict = "waived" if verdict == "MISSED" else "met, waiver not needed"
        if verdict == "MISSED":
            failed.append(source)
        rows.append((source, figures["line"], line, figures["branch"], branch, verdict))
    line = percent(*whole["line"])
    branch = percent(*whole["branch"])
    verdict = "met" if line >= args.target and branch >= args.target else "MISSED"
    if verdict != "met":
        failed.append("whole RTL")
    rows.append(("whole RTL", whole["line"], line, whole["branch"], branch, verdict))

    print(f"{'file':34} {'lines':>15} {'':>7} {'branches':>15} {'':>7}  target {args.target:.0f} %")
    for source, lines, line, branches, branch, verdict in rows:
        print(f"{source:34} {lines[0]:>7}/{lines[1]:<7} {line:6.1f}% {branches[0]:>7}/{branches[1]:<7} {branch:6.1f}%  {verdict}")

    # the same points summed per unit
    units = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    for source, figures in totals.items():
        for kind in whole:
            units[unit_of(source)][kind][0] += figures[kind][0]
            units[unit_of(source)][kind][1] += figures[kind][1]
    print()
    for unit in sorted(units):
        lines, branches = units[unit]["line"], units[unit]["branch"]
        line, branch = percent(*lines), percent(*branches)
        verdict = "met" if line >= args.target and branch >= args.target else "MISSED"
        print(f"{unit:34} {lines[0]:>7}/{lines[1]:<7} {line:6.1f}% {branches[0]:>7}/{branches[1]:<7} {branch:6.1f}%  {verdict}")

    for source in unreached:
        print(f"{source:34} {'no figure':>41}  MISSED")
        failed.append(source)
    for name in waivers:
        if name not in waived:
            print(f"coverage: waiver for {name}, which has no figure")
            failed.append(name)
    for name, source in waived.items():
        print(f"waived: {source}: {waivers[name]}")

    if args.missed:
        with open(args.missed, "w", encoding="utf-8") as missed:
            for (source, number, column, kind, name, span), count in sorted(points.items()):
                if count == 0:
                    missed.write(f"{source}:{span}:{column} {kind} {name}\n")

    if failed:
        print(f"coverage: target of {args.target:.0f} % missed by {len(failed)} of {len(rows) + len(unreached)} entries: {', '.join(failed)}")
        return 1
    print(f"coverage: every file but the waived ones, and the whole RTL, at or above {args.target:.0f} % (the unit sums above are for reading only)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
