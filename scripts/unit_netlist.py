#!/usr/bin/env python3
# =============================================================================
# unit_netlist.py : cut layout units from the synthesized netlist
# =============================================================================
"""Writes one layout unit, with every module below it, from the netlist.

  unit_netlist.py NETLIST UNIT OUT
  unit_netlist.py NETLIST --list UNITS
  unit_netlist.py NETLIST --context UNIT ROUTED OUT UNITS

--list prints the layout units that NETLIST holds. A unit built in several
variants (one per parameter set) is listed once per variant, under the
module name that synthesis gave it. --context writes the whole design with
the routed netlist of UNIT in place of its synthesized modules and the
unrelated units left out, and prints the units left out, which the
equivalence check takes as black boxes.
"""
import re
import sys

MODULE = re.compile(r"^\s*module\s+(\\\S+|[\w$]+)")
INSTANCE = re.compile(r"^\s*(\\\S+|[\w$]+)\s+(?:#\s*\(.*\)\s*)?(\\\S+|[\w$.\[\]]+)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule", "supply0",
            "supply1", "tri", "parameter", "localparam"}


def read_modules(path):
    modules = {}
    order = []
    name = None
    body = []
    with open(path) as netlist:
        for line in netlist:
            if name is None:
                match = MODULE.match(line)
                if match:
                    name = match.group(1)
                    body = [line]
                continue
            body.append(line)
            if line.strip().startswith("endmodule"):
                modules[name] = "".join(body)
                order.append(name)
                name = None
    if name is not None:
        raise ValueError(f"{path}: module {name} has no endmodule")
    return modules, order


def children(text, modules):
    found = set()
    for line in text.splitlines()[1:]:
        match = INSTANCE.match(line)
        if match and match.group(1) not in KEYWORDS and match.group(1) in modules:
            found.add(match.group(1))
    return found


def closure(unit, modules):
    seen = set()
    stack = [unit]
    while stack:
        name = stack.pop()
        if name in seen:
            continue
        seen.add(name)
        stack.extend(children(modules[name], modules))
    return seen


# Variants are named m$1, m$v1 or m__hash
def variants(unit, order):
    pattern = re.compile(re.escape(unit) + r"(?:\$v?\d+|__\w+)?")
    return [name for name in order if pattern.fullmatch(name)]


def write_modules(path, names, modules, order):
    with open(path, "w") as out:
        for name in order:
            if name in names:
                out.write(modules[name])
                out.write("\n")


def list_units(units, order):
    names = []
    for unit in units.split():
        found = variants(unit, order)
        if not found:
            raise ValueError(f"no module {unit}")
        names.extend(found)
    return names


# Variants are never boxed, because the reference names its boxes by
# parameter values and synthesis by its own hash. They stay in as
# synthesized, which is small next to any unit built once.
def context(netlist, unit, routed, out, units):
    modules, order = read_modules(netlist)
    routed_modules, _ = read_modules(routed)
    if unit not in routed_modules:
        raise ValueError(f"no module {unit} in {routed}")
    below = closure(unit, modules)
    above = {name for name in modules if unit in closure(name, modules)}
    boxes = []
    for base in units.split():
        found = variants(base, order)
        if len(found) == 1 and found[0] not in below | above:
            boxes.append(found[0])

    keep = set()
    reached = set()
    stack = ["pbr_top"]
    while stack:
        name = stack.pop()
        if name in boxes:
            reached.add(name)
            continue
        if name in keep:
            continue
        keep.add(name)
        if name != unit:
            stack.extend(children(modules[name], modules))
    modules[unit] = routed_modules[unit]
    write_modules(out, keep, modules, order)
    return [name for name in boxes if name in reached]


def main():
    if len(sys.argv) not in (4, 7):
        print(__doc__.strip(), file=sys.stderr)
        return 1
    if sys.argv[2] == "--context":
        try:
            boxes = context(sys.argv[1], *sys.argv[3:])
        except ValueError as error:
            print(f"FAIL: {error}", file=sys.stderr)
            return 1
        print(" ".join(boxes))
        return 0
    modules, order = read_modules(sys.argv[1])

    if sys.argv[2] == "--list":
        try:
            print(" ".join(list_units(sys.argv[3], order)))
        except ValueError as error:
            print(f"FAIL: {error} in {sys.argv[1]}", file=sys.stderr)
            return 1
        return 0

    unit = sys.argv[2]
    if unit not in modules:
        print(f"FAIL: no module {unit} in {sys.argv[1]}", file=sys.stderr)
        return 1
    write_modules(sys.argv[3], closure(unit, modules), modules, order)
    return 0


if __name__ == "__main__":
    sys.exit(main())
