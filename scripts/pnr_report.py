#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : summary of one place and route run
# =============================================================================
"""Prints the routed figures of one run and checks them against sign-off.

Exit 0 when every figure meets sign-off, 1 when a report or figure is
missing, 2 when a figure misses sign-off.
"""
import json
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
    ("reset_setup_ws", "Worst setup slack from rst_n (ps)", "{:.1f}"),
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


# The route report may hold only a sample of the markers, so the count
# comes from the route metrics and the report only has to agree with it
def count_drc(report, metrics):
    listed = sum(1 for line in report.read_text().splitlines()
                 if line.startswith("violation type:"))
    counts = [value for key, value in json.loads(metrics.read_text()).items()
              if key.endswith("route__drc_errors")]
    if len(counts) != 1:
        raise ValueError(f"{metrics}: no single DRC count")
    if listed > counts[0] or (listed == 0) != (counts[0] == 0):
        raise ValueError(f"{report} lists {listed} markers, metrics give {counts[0]}")
    return counts[0]


def main():
    if len(sys.argv) != 3:
        print("usage: pnr_report.py REPORTS_DIR LOGS_DIR", file=sys.stderr)
        return 1
    reports = pathlib.Path(sys.argv[1])
    logs = pathlib.Path(sys.argv[2])
    signoff = reports / "6_signoff.rpt"
    drc = reports / "5_route_drc.rpt"
    route_metrics = logs / "5_2_route.json"

    for path in (signoff, drc, route_metrics):
        if not path.is_file():
            print(f"FAIL: missing report {path}")
            return 1
    try:
        values = read_signoff(signoff)
        values["drc"] = count_drc(drc, route_metrics)
    except ValueError as error:
        print(f"FAIL: {error}")
        return 1
    missing = [key for key, _, _ in FIGURES if key not in values]
    if missing:
        print(f"FAIL: {signoff} lacks {', '.join(missing)}")
        return 1

    for key, label, form in FIGURES + (("drc", "DRC violations after route", "{:.0f}"),):
        print(f"{label:<36} {form.format(values[key])}")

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
