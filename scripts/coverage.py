#!/usr/bin/env python3
"""Per-unit line and branch coverage and the functional cover points of a merged Verilator run."""

import argparse
import os
import re
import sys

LINE_TARGET = 90.0
BRANCH_ARMS = ("if", "else", "elsif", "case")
RECORD = re.compile(r"^C '(.*)' (\d+)$")
INSTANCE = re.compile(r"^\s*(tdy_\w+)\s+(?:#|\w+\s*\()")


def fail(message):
    print(f"coverage.py: {message}", file=sys.stderr)
    sys.exit(1)


def read_lines(path):
    if not os.path.isfile(path):
        fail(f"missing file {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read().splitlines()


def rtl_name(path):
    """The path from rtl/ on, or None for a file outside the RTL."""
    match = re.search(r"(?:^|/)(rtl/.*)$", path)
    return match.group(1) if match else None


def unit_of(owner, path):
    if path.startswith("rtl/macros/"):
        return "macro models"
    return owner.get(path, path)


# UNITS
# A file belongs to the shortest name prefix that is a module above it in the
# hierarchy (tdy_axi_out_rd under tdy_axi_out), a package to the unit of its
# stem, and any other file is a unit of its own.
def units(rtl_dir):
    stems = sorted(name[:-3] for name in os.listdir(rtl_dir) if name.endswith(".sv"))
    children = {}
    for stem in stems:
        found = set()
        for text in read_lines(os.path.join(rtl_dir, stem + ".sv")):
            match = INSTANCE.match(text)
            if match and match.group(1) in stems and match.group(1) != stem:
                found.add(match.group(1))
        children[stem] = found

    def below(parent, child, seen=()):
        if child in children[parent]:
            return True
        return any(below(middle, child, seen + (parent,)) for middle in children[parent] if middle not in seen)

    def owner(stem):
        if stem.endswith("_pkg") and stem[:-4] in stems:
            return owner(stem[:-4])
        parts = stem.split("_")
        for size in range(2, len(parts)):
            prefix = "_".join(parts[:size])
            if prefix in stems and below(prefix, stem):
                return prefix
        return stem

    return {f"rtl/{stem}.sv": owner(stem) for stem in stems}


# MERGED DATABASE
def points(path):
    found = []
    for number, text in enumerate(read_lines(path), 1):
        if number == 1 and text.startswith("# SystemC::Coverage"):
            continue
        match = RECORD.match(text)
        if not match:
            fail(f"{path}:{number}: unparsed line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            if "\x02" not in item:
                fail(f"{path}:{number}: unparsed field {item!r}")
            key, value = item.split("\x02", 1)
            fields[key] = value
        for key in ("t", "f", "l"):
            if key not in fields:
                fail(f"{path}:{number}: no {key} field")
        found.append((fields, int(match.group(2))))
    return found


# LCOV LINES
def info_lines(path):
    lines = {}
    current = None
    for number, text in enumerate(read_lines(path), 1):
        if text.startswith("SF:"):
            current = rtl_name(text[3:])
        elif text.startswith("DA:"):
            parts = text[3:].split(",")
            if len(parts) < 2 or not parts[0].isdigit() or not parts[1].lstrip("-").isdigit():
                fail(f"{path}:{number}: unparsed line")
            if current:
                key = (current, int(parts[0]))
                lines[key] = max(lines.get(key, 0), int(parts[1]))
        elif text == "end_of_record":
            current = None
        elif re.match(r"^(TN|FN|FNDA|FNF|FNH|BRDA|BRF|BRH|LF|LH):", text) or not text:
            continue
        else:
            fail(f"{path}:{number}: unparsed line")
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--files", required=True)
    parser.add_argument("--missing", required=True)
    args = parser.parse_args()

    data_files = [name for name in read_lines(args.files) if name]
    missing = [name for name in read_lines(args.missing) if name]
    for name in data_files:
        if not os.path.isfile(name):
            fail(f"missing file {name}")
    owner = units(args.rtl)
    lines = info_lines(os.path.join(args.dir, "line.info"))
    for kind in ("toggle", "user"):
        read_lines(os.path.join(args.dir, f"{kind}.info"))
    merged = points(os.path.join(args.dir, "merged.dat"))

    # per unit
    table = {unit: [0, 0, 0, 0] for unit in owner.values()}
    for (path, _), count in lines.items():
        unit = unit_of(owner, path)
        table.setdefault(unit, [0, 0, 0, 0])
        table[unit][0] += 1
        table[unit][1] += count > 0
    # Verilator counts each arm of an if or case as a line point of its own
    for fields, count in merged:
        path = rtl_name(fields["f"])
        if fields["t"] == "line" and fields.get("o") in BRANCH_ARMS and path:
            unit = unit_of(owner, path)
            table.setdefault(unit, [0, 0, 0, 0])
            table[unit][2] += 1
            table[unit][3] += count > 0

    tests = sum(1 for name in data_files if "/tb/" in name)
    print(f"Line and branch coverage by unit, {len(data_files)} data files merged "
          f"({tests} top-level tests, {len(data_files) - tests} unit runs)")
    for name in missing:
        print(f"no data from the finished test {name}")
    print()
    print(f"{'unit':<18} {'lines':>6} {'hit':>6} {'line %':>7} {'branches':>9} {'hit':>6} {'branch %':>9}")
    low = []
    totals = [0, 0, 0, 0]
    for unit in sorted(table):
        found, hit, branches, taken = table[unit]
        totals = [a + b for a, b in zip(totals, table[unit])]
        if not found and not branches:
            print(f"{unit:<18} {'-':>6} {'-':>6} {'-':>7} {'-':>9} {'-':>6} {'-':>9}  no coverage points")
            continue
        line_pct = percent(hit, found)
        flag = ""
        if found and line_pct < LINE_TARGET:
            flag = "  below 90 % of lines"
            low.append(unit)
        branch_text = f"{percent(taken, branches):8.1f}%" if branches else f"{'-':>9}"
        print(f"{unit:<18} {found:>6} {hit:>6} {line_pct:6.1f}% {branches:>9} {taken:>6} {branch_text}{flag}")
    print(f"{'all':<18} {totals[0]:>6} {totals[1]:>6} {percent(totals[1], totals[0]):6.1f}% "
          f"{totals[2]:>9} {totals[3]:>6} {percent(totals[3], totals[2]):8.1f}%")
    print()
    print(f"units below 90 % of lines: {', '.join(low) if low else 'none'}")

    # functional points, summed over the two builds
    cover = {}
    for fields, count in merged:
        if fields["t"] == "user" and "dv/cover/" in fields["f"]:
            name = fields.get("h", fields.get("o", "?"))
            name = re.sub(r"^(TOP)?\.", "", name)
            cover[name] = cover.get(name, 0) + count
    if not cover:
        fail("no functional cover points in merged.dat")
    unhit = sorted(name for name, count in cover.items() if count == 0)
    print()
    print(f"Functional cover points: {len(cover)}, {len(cover) - len(unhit)} hit, {len(unhit)} not hit")
    print()
    for name in sorted(cover):
        print(f"{cover[name]:>10}  {name}{'  NOT HIT' if cover[name] == 0 else ''}")


if __name__ == "__main__":
    main()
