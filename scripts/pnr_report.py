#!/usr/bin/env python3
# =============================================================================
# pnr_report.py : routed figures of the layout units
# =============================================================================
"""Prints one row per layout unit and checks it against sign-off.

  pnr_report.py FLOW_DIR EQ_DIR UNIT...

Exit 0 when every unit meets sign-off, 1 when a report, figure or
equivalence result is missing, 2 when a figure misses sign-off.
"""
import json
import pathlib
import re
import sys

NICKNAME = "pbr_layout"
PLATFORM = "asap7"

# Key in the sign-off report, column title, format
COLUMNS = (
    ("cells", "Cells", "{:.0f}"),
    ("macros", "Macros", "{:.0f}"),
    ("core_area_um2", "Core um2", "{:.0f}"),
    ("utilization_pct", "Util %", "{:.1f}"),
    ("setup_ws_WC", "WNS WC", "{:.1f}"),
    ("setup_tns_WC", "TNS WC", "{:.1f}"),
    ("hold_ws_BC", "Hold BC", "{:.1f}"),
    ("drc", "DRC", "{:.0f}"),
    ("all_routed", "Routed", "{}"),
    ("equal", "Equal", "{}"),
    ("timed_ps", "Port lat", "{:.1f}"),
    ("mean_ps", "Insertion", "{:.1f}"),
)
REQUIRED = ("routed", "setup_ws_BC", "hold_ws_WC", "reset_setup_ws")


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


def read_equal(path):
    text = path.read_text().strip()
    if text not in ("pass", "fail"):
        raise ValueError(f"{path}: unparsed result {text!r}")
    return text


def read_unit(flow, equal_dir, unit):
    reports = flow / "reports" / PLATFORM / NICKNAME / unit
    logs = flow / "logs" / PLATFORM / NICKNAME / unit
    signoff = reports / "6_signoff.rpt"
    insertion = reports / "4_cts_insertion.rpt"
    drc = reports / "5_route_drc.rpt"
    route_metrics = logs / "5_2_route.json"
    equal = equal_dir / unit / "status"
    for path in (signoff, insertion, drc, route_metrics, equal):
        if not path.is_file():
            raise ValueError(f"missing report {path}")
    values = read_signoff(signoff)
    values.update(read_signoff(insertion))
    values["drc"] = count_drc(drc, route_metrics)
    values["equal"] = read_equal(equal)
    if "routed" in values:
        values["all_routed"] = "yes" if values["routed"] == 1 else "no"
    missing = [key for key in REQUIRED if key not in values]
    missing += [key for key, _, _ in COLUMNS if key not in values and key != "all_routed"]
    if missing:
        raise ValueError(f"{signoff} lacks {', '.join(missing)}")
    return values


def misses(values):
    found = []
    for corner in ("WC", "BC"):
        if values[f"setup_ws_{corner}"] < 0:
            found.append(f"setup at {corner}")
        if values[f"hold_ws_{corner}"] < 0:
            found.append(f"hold at {corner}")
    if values["routed"] != 1:
        found.append("unrouted nets")
    if values["drc"] != 0:
        found.append("DRC violations")
    if values["equal"] != "pass":
        found.append("not proved equal")
    return found


def main():
    if len(sys.argv) < 4:
        print(__doc__.strip(), file=sys.stderr)
        return 1
    flow = pathlib.Path(sys.argv[1])
    equal_dir = pathlib.Path(sys.argv[2])
    units = sys.argv[3:]

    width = max(len(unit) for unit in units + ["Unit"])
    print(f"{'Unit':<{width}} " + " ".join(f"{title:>9}" for _, title, _ in COLUMNS))
    missing = False
    missed = False
    for unit in units:
        try:
            values = read_unit(flow, equal_dir, unit)
        except ValueError as error:
            print(f"{unit:<{width}} FAIL: {error}")
            missing = True
            continue
        cells = " ".join(f"{form.format(values[key]):>9}" for key, _, form in COLUMNS)
        print(f"{unit:<{width}} {cells}")
        found = misses(values)
        if found:
            print(f"{'':<{width}} MISSED: {', '.join(found)}")
            missed = True
    if missing or missed:
        print("FAIL")
        return 1 if missing else 2
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
