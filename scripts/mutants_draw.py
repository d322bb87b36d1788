#!/usr/bin/env python3
# =============================================================================
# mutants_draw.py : draws and relocates one-line RTL faults
# =============================================================================
import argparse
import os
import re
import random
import subprocess
import sys
import tempfile

# Fixed operator list, in order of preference
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("lt_to_le", r"(?<![<=!])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![>=-])>(?![>=])", ">="),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("plus_to_minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus_to_plus", r"(?<![-])-(?![-:>])", "+"),
    ("drop_not", r"!(?=[A-Za-z_(])", ""),
    ("bitand_to_or", r"(?<![&])&(?![&])", "|"),
]

CONTROL = re.compile(
    r"valid|ready|state|busy|grant|commit|hold|credit|enable|full|empty|hit|"
    r"pending|kill|sweep|last|fire|head|tail|count|select|pick|match|live|free")

# Test list that must catch a fault, by the file's unit
UNIT_LISTS = [
    ("pbr_order_book", "order_book"), ("pbr_lifecycle", "order_book"),
    ("pbr_book_", "order_book"), ("pbr_exposure", "commit_group"),
    ("pbr_throttle", "commit_group"), ("pbr_commit_group", "commit_group"),
    ("pbr_verdict", "commit_group"), ("pbr_pair_", "commit_group"), ("pbr_stp_", "commit_group"),
    ("pbr_hierarchy", "commit_group"),
    ("pbr_symbol_", "symbol_resolver"), ("pbr_cuckoo_", "symbol_resolver"),
    ("pbr_static_check", "static_check"), ("pbr_reference", "static_check"),
    ("pbr_divisibility", "static_check"), ("pbr_mult_pipe", "static_check"),
    ("pbr_csa_", "order_book"), ("pbr_prefix_adder", "order_book"),
    ("pbr_ingress", "io"), ("pbr_egress", "io"), ("pbr_sequencer", "sequencer"),
    ("pbr_report_ingest", "sequencer"), ("pbr_response", "sequencer"),
    ("pbr_audit", "sequencer"), ("pbr_control", "control"), ("pbr_counter_bank", "control"),
    ("pbr_eb2", "primitives"), ("pbr_fifo", "primitives"), ("pbr_ram_1r1w", "primitives"),
    ("pbr_sync", "control"), ("pbr_mass_cancel", "walker"),
    ("pbr_side_link", "side_link"), ("pbr_async_fifo", "side_link"), ("pbr_link_pkg", "side_link"),
]


def unit_list(path):
    name = os.path.basename(path)
    for prefix, listname in UNIT_LISTS:
        if name.startswith(prefix):
            return f"list:{listname}"
    return "list:top"


SHARED = {"pbr_pkg.sv", "pbr_hash_pkg.sv", "pbr_chan_if.sv", "pbr_cfg_if.sv",
          "pbr_top.sv"}


def candidates(rtl):
    rows = []
    for name in sorted(os.listdir(rtl)):
        if not name.startswith("pbr_") or not name.endswith(".sv") or name in SHARED:
            continue
        with open(os.path.join(rtl, name)) as source:
            for number, text in enumerate(source, 1):
                code = text.split("//")[0]
                stripped = code.strip()
                if "rst_n" in code:
                    continue
                if not stripped or stripped.startswith(("input", "output", "logic", "parameter",
                                                        "localparam", "typedef", "import",
                                                        "module", "`")):
                    continue
                if "=" not in code and "if" not in code and "?" not in code:
                    continue
                # Bit and part selects are masked, so a fault never lands in an index
                masked = re.sub(r"\[[^\]]*\]", lambda m: "#" * len(m.group(0)), code)
                for op, pattern, replacement in OPERATORS:
                    # Skip the nonblocking assignment when looking for <
                    probe = masked.replace("<=", "\0\0") if op == "lt_to_le" else masked
                    match = re.search(pattern, probe)
                    if match:
                        new_code = code[:match.start()] + replacement + code[match.end():]
                        kind = "control" if CONTROL.search(code) else "data"
                        rows.append((f"rtl/{name}", number, kind, op, text.rstrip("\n"),
                                     (new_code + text[len(code):]).rstrip("\n")))
                        break
    return rows


# Lines of the RTL that the working tree adds over a revision, by file
def added_lines(rtl, revision):
    diff = subprocess.run(["git", "diff", "--unified=0", "--no-color", "--no-renames", revision,
                           "--", rtl], capture_output=True, text=True, check=True).stdout
    untracked = subprocess.run(["git", "ls-files", "--others", "--exclude-standard", "--", rtl],
                               capture_output=True, text=True, check=True).stdout.split()
    if untracked:
        sys.exit(f"untracked RTL files would be left out of the draw: {' '.join(untracked)}")
    added = set()
    path = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            if not hunk:
                sys.exit(f"unparsed diff line: {line}")
            first, length = int(hunk.group(1)), int(hunk.group(2) or "1")
            added.update((path, number) for number in range(first, first + length))
    return added


def shuffled(rows, seed):
    keys = "\n".join(f"{r[0]}:{r[1]}" for r in rows) + "\n"
    source = random.Random(seed)
    with tempfile.NamedTemporaryFile() as noise:
        noise.write(bytes(source.getrandbits(8) for _ in range(1 << 20)))
        noise.flush()
        out = subprocess.run(["shuf", f"--random-source={noise.name}"], input=keys,
                             capture_output=True, text=True, check=True).stdout.split()
    index = {f"{r[0]}:{r[1]}": r for r in rows}
    return [index[k] for k in out]


def read_table(path):
    with open(path) as table:
        return [line.rstrip("\n") for line in table]


def places(path, old):
    with open(path) as source:
        return [number for number, text in enumerate(source.read().split("\n"), 1) if text == old]


# A row whose old text still stands at its own line is kept. Otherwise the text
# is looked up in the row's own file first and then in the other RTL files, and
# only a single exact match moves the row. A row with no match or several is
# left for a person to settle, because any of the copies could be the drawn one.
def relocate(rtl, table_path):
    sources = sorted(os.path.join(rtl, name) for name in os.listdir(rtl) if name.endswith(".sv"))
    lines = read_table(table_path)
    unsettled = 0
    for position, line in enumerate(lines):
        if not line.strip() or line.startswith("#"):
            continue
        row = line.split("\t")
        row_id, path, number, old = row[0], row[1], row[2], row[5]
        found = [(path, n) for n in places(path, old)] if os.path.exists(path) else []
        if (path, int(number)) in found:
            continue
        if not found:
            found = [(other, n) for other in sources if other != path for n in places(other, old)]
        if len(found) != 1:
            unsettled += 1
            where = ", ".join(f"{f}:{n}" for f, n in found) or "nowhere"
            print(f"UNSETTLED {row_id} {path}:{number} old text found {where}")
            continue
        new_path, new_number = found[0]
        print(f"moved {row_id} {path}:{number} -> {new_path}:{new_number}")
        if unit_list(new_path) != row[7]:
            print(f"  note {row_id} now lies in a file of {unit_list(new_path)}, test kept as {row[7]}")
        row[1], row[2] = new_path, str(new_number)
        lines[position] = "\t".join(row)
    with open(table_path, "w") as table:
        table.write("\n".join(lines) + "\n")
    print(f"{unsettled} rows unsettled")
    return 1 if unsettled else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--seed", type=int, default=20261220)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--kind", choices=["control", "data"],
                        help="draw every row from this class, to replace rows of that class")
    parser.add_argument("--relocate", action="store_true",
                        help="update the file and line of rows whose line moved")
    parser.add_argument("--since", metavar="REV",
                        help="draw only from lines added since this git revision")
    args = parser.parse_args()
    if args.relocate:
        return relocate(args.rtl, args.table)

    # Lines are drawn once with shuf from a fixed source, half in control logic,
    # and each takes the first operator that applies. Existing rows are kept.
    # Rows that left the table (marked #-) still hold their line and number
    existing = []
    if os.path.exists(args.table):
        with open(args.table) as table:
            existing = [line.rstrip("\n").removeprefix("#-").split("\t") for line in table
                        if line.strip() and (not line.startswith("#") or line.startswith("#-"))]
    taken = {(row[1], row[2]) for row in existing}

    rows = candidates(args.rtl)
    if args.since:
        added = added_lines(args.rtl, args.since)
        rows = [r for r in rows if (r[0], r[1]) in added]
        if not rows:
            sys.exit(f"no candidate line added since {args.since}")
    pool = [r for r in shuffled(rows, args.seed) if (r[0], str(r[1])) not in taken]
    want = {"control": args.count // 2, "data": args.count - args.count // 2}
    if args.kind:
        want = {"control": 0, "data": 0, args.kind: args.count}
    drawn = []
    for row in pool:
        if want[row[2]] > 0:
            want[row[2]] -= 1
            drawn.append(row)

    first = max([int(row[0][1:]) for row in existing], default=0) + 1
    with open(args.table, "a") as table:
        if not existing:
            table.write("# Deliberate test bugs: each row is one fault applied to a copy of the RTL.\n")
            table.write("# id\tfile\tline\tclass\toperator\told\tnew\ttest\n")
        for offset, (path, number, kind, op, old, new) in enumerate(drawn):
            table.write(f"M{first + offset:02d}\t{path}\t{number}\t{kind}\t{op}\t{old}\t{new}"
                        f"\t{unit_list(path)}\n")
    print(f"drew {len(drawn)} rows into {args.table}")
    if len(drawn) < args.count:
        print(f"only {len(drawn)} of {args.count} rows could be drawn")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
