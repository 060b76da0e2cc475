#!/usr/bin/env python3
"""Per-unit line and branch coverage and the cover points of a merged Verilator database, checked against the exclusions."""

import argparse
import os
import re
import sys

TARGET = 90.0
RECORD = re.compile(r"^C '(.*)' (\d+)$")
INSTANCE = re.compile(r"^\s*(tdy_\w+)\s+(?:#|\w+\s*\()")
SPAN = re.compile(r"^(\d+)(?:-(\d+))?$")
# Verilator writes an if chain it turns into a priority list as line points
BRANCH_ARMS = ("if", "elsif", "else", "case")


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


def parse_span(text, where):
    """Line numbers of a span such as 73,77-78."""
    found = set()
    for item in text.split(","):
        match = SPAN.match(item.strip())
        if not match:
            fail(f"{where}: unparsed line span {text!r}")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        if last < first:
            fail(f"{where}: reversed line span {text!r}")
        found.update(range(first, last + 1))
    return found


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


def unit_of(owner, path):
    if path.startswith("rtl/macros/"):
        return "macro models"
    return owner.get(path, path)


# MERGED DATABASE
# A point is one counter of the source, whatever instance, parameter set or
# path spelling it comes with: the instances of a module, the two builds and
# the unit runs add up.
def points(path):
    merged = {}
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
        if not fields["l"].isdigit():
            fail(f"{path}:{number}: unparsed line number {fields['l']!r}")
        if fields["t"] == "user":
            name = re.sub(r"^(TOP)?\.", "", fields.get("h", "")) or fields.get("o", "?")
            key = ("user", name)
        else:
            key = (fields["t"], rtl_name(fields["f"]) or fields["f"], fields["l"], fields.get("n", ""),
                   fields.get("o", ""), fields.get("S", ""))
        if key not in merged:
            merged[key] = [fields, 0, f"{path}:{number}"]
        merged[key][1] += int(match.group(2))
    return list(merged.values())


# EXCLUSIONS
# FILE LINES REASON excludes source lines and the branch arms that start on
# them. point NAME REASON lists a cover point that cannot be hit. A point
# the tests miss is not listed, so it fails the step.
def exclusions(path):
    ranges = []
    cover = {}
    for number, text in enumerate(read_lines(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        where = f"{path}:{number}"
        if len(parts) < 3 or len(parts[2]) < 20:
            fail(f"{where}: an exclusion needs its file or point, its lines and a reason")
        if parts[0] == "point":
            cover[parts[1]] = [parts[2], where, False]
            continue
        if not parts[0].startswith("rtl/") or not os.path.isfile(parts[0]):
            fail(f"{where}: no RTL file {parts[0]}")
        lines = parse_span(parts[1], where)
        source = read_lines(parts[0])
        if max(lines) > len(source):
            fail(f"{where}: {parts[0]} has {len(source)} lines")
        ranges.append([parts[0], lines, parts[2], where, 0])
    return ranges, cover


def excluded(ranges, path, line_set):
    for entry in ranges:
        if entry[0] == path and line_set & entry[1]:
            return entry
    return None


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--merged", required=True)
    parser.add_argument("--files", required=True)
    parser.add_argument("--exclusions", required=True)
    args = parser.parse_args()

    data_files = [name for name in read_lines(args.files) if name]
    for name in data_files:
        if not os.path.isfile(name):
            fail(f"missing data file {name}")
    owner = units(args.rtl)
    merged = points(args.merged)
    ranges, cover_excluded = exclusions(args.exclusions)
    errors = []

    # LINES AND BRANCHES
    # A line is a source line inside the statement span of a line or branch
    # point; a branch is an if or else arm, a conditional operator arm or a
    # case item. An excluded line counts for neither.
    line_hits = {}
    branches = []
    toggles = {}
    for fields, count, where in merged:
        kind = fields["t"]
        path = rtl_name(fields["f"])
        if kind == "user" or not path:
            continue
        line = int(fields["l"])
        if kind == "toggle":
            unit = unit_of(owner, path)
            total = toggles.setdefault(unit, [0, 0])
            total[0] += 1
            total[1] += count > 0
            continue
        if kind not in ("line", "branch"):
            fail(f"{where}: unknown point type {kind}")
        span = parse_span(fields["S"], where) if fields.get("S") else set()
        span.add(line)
        for number in span:
            key = (path, number)
            line_hits[key] = max(line_hits.get(key, 0), count)
        if kind == "branch" or fields.get("o") in BRANCH_ARMS:
            branches.append((path, line, fields.get("o", ""), count))

    table = {unit: [0, 0, 0, 0] for unit in set(owner.values())}
    for (path, number), count in line_hits.items():
        entry = excluded(ranges, path, {number})
        if entry:
            entry[4] += 1
            if count:
                errors.append(f"{entry[3]}: excluded line {path}:{number} was hit {count} times")
            continue
        row = table.setdefault(unit_of(owner, path), [0, 0, 0, 0])
        row[0] += 1
        row[1] += count > 0
    for path, line, arm, count in branches:
        entry = excluded(ranges, path, {line})
        if entry:
            if count:
                errors.append(f"{entry[3]}: excluded {arm} arm at {path}:{line} was hit {count} times")
            continue
        row = table.setdefault(unit_of(owner, path), [0, 0, 0, 0])
        row[2] += 1
        row[3] += count > 0
    for entry in ranges:
        if not entry[4]:
            errors.append(f"{entry[3]}: no coverage point on the excluded lines of {entry[0]}")

    tests = sum(1 for name in data_files if "/tb/" in name)
    print(f"Coverage by unit, {len(data_files)} data files merged "
          f"({tests} top-level tests, {len(data_files) - tests} unit runs)")
    print()
    header = f"{'unit':<18} {'lines':>6} {'hit':>6} {'line %':>7} {'branches':>9} {'hit':>6} {'branch %':>9}"
    if toggles:
        header += f" {'toggle %':>9}"
    print(header)
    totals = [0, 0, 0, 0]
    for unit in sorted(table):
        found, hit, arms, taken = table[unit]
        totals = [a + b for a, b in zip(totals, table[unit])]
        if not found and not arms:
            print(f"{unit:<18} {'-':>6} {'-':>6} {'-':>7} {'-':>9} {'-':>6} {'-':>9}  no coverage points")
            continue
        flags = []
        if percent(hit, found) < TARGET:
            flags.append("lines")
        if percent(taken, arms) < TARGET:
            flags.append("branches")
        if flags:
            errors.append(f"{unit}: below {TARGET:.0f} % of its {' and '.join(flags)}")
        branch_text = f"{percent(taken, arms):8.1f}%" if arms else f"{'-':>9}"
        row = f"{unit:<18} {found:>6} {hit:>6} {percent(hit, found):6.1f}% {arms:>9} {taken:>6} {branch_text}"
        if toggles:
            total = toggles.get(unit, [0, 0])
            row += f" {percent(total[1], total[0]):8.1f}%" if total[0] else f" {'-':>9}"
        if flags:
            row += "  below target"
        print(row)
    print(f"{'all':<18} {totals[0]:>6} {totals[1]:>6} {percent(totals[1], totals[0]):6.1f}% "
          f"{totals[2]:>9} {totals[3]:>6} {percent(totals[3], totals[2]):8.1f}%")

    print()
    print("Exclusions")
    for path, lines, reason, where, count in ranges:
        print(f"  {path} {min(lines)}-{max(lines)}: {count} lines, {reason}")

    # COVER POINTS
    cover = {}
    for fields, count, _ in merged:
        if fields["t"] == "user" and "dv/cover/" in fields["f"]:
            name = re.sub(r"^(TOP)?\.", "", fields.get("h", "")) or fields.get("o", "?")
            cover[name] = cover.get(name, 0) + count
    if not cover:
        errors.append("no cover points of dv/cover in the merged data")
    unhit = sorted(name for name, count in cover.items() if count == 0)
    print()
    # A * in an excluded name stands for any text, such as a port index
    patterns = []
    for pattern, entry in cover_excluded.items():
        regex = re.compile("^" + ".*".join(re.escape(part) for part in pattern.split("*")) + "$")
        patterns.append((regex, pattern, entry))
    lines_out = []
    unreachable = 0
    for name in sorted(cover):
        matches = [item for item in patterns if item[0].match(name)]
        for regex, pattern, entry in matches:
            entry[2] = True
            if cover[name]:
                errors.append(f"{entry[1]}: listed cover point {name} was hit {cover[name]} times")
        note = ""
        if cover[name] == 0:
            if matches:
                unreachable += 1
                note = f"  not hit, cannot be hit: {matches[0][2][0]}"
            else:
                note = "  NOT HIT"
                errors.append(f"cover point {name} not hit and not listed")
        lines_out.append(f"{cover[name]:>10}  {name}{note}")
    print(f"Cover points: {len(cover)}, {len(cover) - len(unhit)} hit, {unreachable} listed as "
          f"unreachable, {len(unhit) - unreachable} not hit and not listed")
    print()
    for text in lines_out:
        print(text)
    for _, pattern, (_, where, used) in patterns:
        if not used:
            errors.append(f"{where}: no cover point {pattern}")

    print()
    if errors:
        print(f"coverage: {len(errors)} failures")
        for error in errors:
            print(f"FAIL {error}")
        sys.exit(1)
    print("coverage: every unit at 90 % of its lines and branches, every cover point hit or listed")


if __name__ == "__main__":
    main()
