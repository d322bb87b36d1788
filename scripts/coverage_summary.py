#!/usr/bin/env python3
"""Summarizes Verilator line and branch coverage of the RTL against a goal."""
import argparse
import re
import sys
from collections import defaultdict

POINT = re.compile(r"^C '(.*)' (\d+)$")


def fields(key):
    """Splits a Verilator coverage key into its one-letter fields."""
    parts = {}
    for match in re.finditer(r"\x01(\w+)\x02([^\x01]*)", key):
        parts[match.group(1)] = match.group(2)
    return parts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    excluded = {}
    with open(args.exclusions) as table:
        for line in table:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            location, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"exclusion without a reason: {location}")
            excluded[location] = reason.strip()

    hits = defaultdict(int)
    cover = defaultdict(int)
    for path in args.data:
        with open(path, encoding="latin-1") as data:
            for line in data:
                match = POINT.match(line.rstrip("\n"))
                if not match:
                    continue
                key = fields(match.group(1))
                source = key.get("f", "")
                if key.get("t", "") == "covergroup":
                    cover[key.get("h", "")] += int(match.group(2))
                    continue
                if not source.startswith("rtl/") or source.startswith("rtl/checkers/"):
                    continue
                kind = key.get("t", "")
                if kind not in ("line", "branch"):
                    continue
                point = (source, int(key.get("l", 0)), key.get("n", ""), kind, key.get("o", ""))
                hits[point] += int(match.group(2))

    totals = defaultdict(lambda: [0, 0])
    files = defaultdict(lambda: defaultdict(lambda: [0, 0]))
    missed = []
    used_exclusions = set()
    for (source, line, column, kind, detail), count in sorted(hits.items()):
        location = f"{source}:{line}"
        if location in excluded:
            used_exclusions.add(location)
            continue
        totals[kind][1] += 1
        files[source][kind][1] += 1
        if count > 0:
            totals[kind][0] += 1
            files[source][kind][0] += 1
        else:
            missed.append(f"{location} {kind} {detail}")

    lines = ["Coverage of the RTL by the top-level tests", ""]
    lines.append(f"{'file':48} {'lines':>15} {'branches':>15}")
    for source in sorted(files):
        row = files[source]
        cells = []
        for kind in ("line", "branch"):
            hit, total = row[kind]
            cells.append(f"{hit}/{total} {100.0 * hit / total if total else 100.0:5.1f}%")
        lines.append(f"{source:48} {cells[0]:>15} {cells[1]:>15}")
    ok = True
    lines.append("")
    for kind in ("line", "branch"):
        hit, total = totals[kind]
        percent = 100.0 * hit / total if total else 0.0
        ok = ok and total > 0 and percent >= args.goal
        lines.append(f"total {kind}: {hit}/{total} = {percent:.1f}% (goal {args.goal:.0f}%)")
    # A cover bin is excluded by a line "cover:NAME reason"
    for name in list(cover):
        location = f"cover:{name}"
        if location in excluded:
            used_exclusions.add(location)
            lines.append(f"cover point excluded: {name} ({excluded[location]})")
            del cover[name]
    stale = sorted(set(excluded) - used_exclusions)
    for location in stale:
        lines.append(f"exclusion matches no point: {location}")
    reached = sum(1 for count in cover.values() if count > 0)
    ok = ok and bool(cover) and reached == len(cover)
    lines.append(f"test plan cover points: {reached}/{len(cover)} bins reached (goal all)")
    if cover:
        lines.extend(f"  cover point never reached: {name}" for name, count in sorted(cover.items())
                     if count == 0)
    lines.append("")
    lines.append("Points never reached:")
    lines.extend(missed)
    with open(args.report, "w") as report:
        report.write("\n".join(lines) + "\n")
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
