#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : summary of one place and route run
# =============================================================================
"""Prints the routed figures of one run and checks them against sign-off.

Exit 0 when every figure meets sign-off, 1 when a report or figure is
missing, 2 when a figure misses sign-off.
"""
import pathlib
import re
import sys

FIGURES = (
    ("cells", "Cells", "{:.0f}"),
    ("macros", "Macros", "{:.0f}"),
    ("core_area_um2", "Core area (um2)", "{:.1f}"),
    ("utilization_pct", "Utilization (%)", "{:.1f}"),
    ("setup_ws_WC", "Worst setup slack at WC (ps)", "{:.1f}"),
    ("setup_tns_WC", "Setup TNS at WC (ps)", "{:.1f}"),
    ("hold_ws_BC", "Worst hold slack at BC (ps)", "{:.1f}"),
    ("setup_ws_BC", "Worst setup slack at BC (ps)", "{:.1f}"),
    ("hold_ws_WC", "Worst hold slack at WC (ps)", "{:.1f}"),
    ("routed", "Every net routed", "{:.0f}"),
)


def read_signoff(path):
    values = {}
    for line in path.read_text().splitlines():
        match = re.fullmatch(r"(\w+)\s+(-?[0-9.]+(?:e[-+]?\d+)?)", line.strip())
        if not match:
            raise ValueError(f"{path}: unparsed line: {line!r}")
        values[match.group(1)] = float(match.group(2))
    return values


# Detailed route writes one block per marker, each opening with its type
def count_drc(path):
    return sum(1 for line in path.read_text().splitlines()
               if line.startswith("violation type:"))


def main():
    if len(sys.argv) != 2:
        print("usage: pnr_report.py REPORTS_DIR", file=sys.stderr)
        return 1
    reports = pathlib.Path(sys.argv[1])
    signoff = reports / "6_signoff.rpt"
    drc = reports / "5_route_drc.rpt"

    for path in (signoff, drc):
        if not path.is_file():
            print(f"FAIL: missing report {path}")
            return 1
    try:
        values = read_signoff(signoff)
    except ValueError as error:
        print(f"FAIL: {error}")
        return 1
    missing = [key for key, _, _ in FIGURES if key not in values]
    if missing:
        print(f"FAIL: {signoff} lacks {', '.join(missing)}")
        return 1
    values["drc"] = count_drc(drc)

    for key, label, form in FIGURES + (("drc", "DRC violations after route", "{:.0f}"),):
        print(f"{label:<32} {form.format(values[key])}")

    misses = []
    for corner in ("WC", "BC"):
        if values[f"setup_ws_{corner}"] < 0:
            misses.append(f"setup slack at {corner}")
        if values[f"hold_ws_{corner}"] < 0:
            misses.append(f"hold slack at {corner}")
    if values["routed"] != 1:
        misses.append("unrouted nets")
    if values["drc"] != 0:
        misses.append("DRC violations")
    if misses:
        print(f"MISSED: {', '.join(misses)}")
        return 2
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
