"""Summarise the synthesis statistics and the setup slack per unit instance."""
import re
import sys
from pathlib import Path

# Endpoints in these modules count for the unit that instantiates them
SHARED_MODULES = {"tdy_fifo", "tdy_fifo_ram", "tdy_ram_1p", "tdy_ram_1r1w"}


def fail(message):
    sys.exit(f"report: {message}")


def read(work, name):
    path = work / name
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text().splitlines()


def instances(lines, top):
    """Instance path (as in the netlist) to module name, from the Yosys module list."""
    found = {}
    has_top = False
    for line in lines:
        match = re.fullmatch(rf"\s+(\w+)\${top}\.(\S+)", line)
        if match:
            found[match.group(2)] = match.group(1)
        elif line.strip() == top:
            has_top = True
    if not has_top:
        fail(f"module {top} not in modules.txt")
    if top == "tdy_rc" and not found:
        fail("no unit instances in modules.txt")
    return found


def unit_of(pin, units, top):
    """Unit instance of a cell pin named by OpenSTA (instance/.../cell/pin)."""
    parts = pin.replace("\\", "").split("/")
    if len(parts) < 2:
        fail(f"pin name without a cell: {pin}")
    if len(parts) == 2:
        return top
    # Generate blocks put dots into instance names, so the Yosys path joins
    # the hierarchy levels with dots.
    path = ".".join(parts[:-2])
    if path not in units:
        fail(f"instance {path} of {pin} not in modules.txt")
    while units[path] in SHARED_MODULES:
        parents = [other for other in units if path.startswith(other + ".")]
        if not parents:
            return top
        path = max(parents, key=len)
    return path


def statistics(lines, top):
    cells = area = None
    macros = {}
    # With submodules, only the totals of the design hierarchy section count
    if "=== design hierarchy ===" in lines:
        lines = lines[lines.index("=== design hierarchy ===") :]
    for line in lines:
        if match := re.fullmatch(r"\s+(\d+)\s+\S+\s+cells", line):
            cells = int(match.group(1))
        elif match := re.fullmatch(r"\s+(\d+)\s+\S+\s+(fake\w+)", line):
            macros[match.group(2)] = int(match.group(1))
        elif match := re.fullmatch(rf"\s+Chip area for (top )?module '\\{top}': ([\d.]+)", line):
            area = float(match.group(2))
    if cells is None or area is None:
        fail("cell count or area not found in stat.txt")
    return cells, area, macros


def endpoints(lines, units, top):
    """Worst slack, endpoint count, failing count and worst path per unit instance."""
    slack = {}
    pattern = re.compile(r"(\S+) \((\S+)\)\s+(\S+) \((\S+)\)\s+(-?[\d.]+)")
    header = {"Startpoint Endpoint Slack"}
    for line in lines:
        text = " ".join(line.split())
        if not text or text in header or set(text) == {"-"}:
            continue
        match = pattern.fullmatch(line.strip())
        if not match:
            fail(f"unparsed endpoint line: {line}")
        start, pin, cell_type, value = match.group(1), match.group(3), match.group(4), float(match.group(5))
        unit = top if cell_type == "output" else unit_of(pin, units, top)
        worst, count, failing, path = slack.get(unit, (value, 0, 0, (start, pin)))
        if value <= worst:
            worst, path = value, (start, pin)
        slack[unit] = (worst, count + 1, failing + (value < 0), path)
    if not slack:
        fail("no endpoints in endpoints.txt")
    return slack


def summary(lines):
    """WNS and TNS as OpenSTA gives them, in picoseconds."""
    found = {}
    for line in lines:
        match = re.fullmatch(r"(wns|tns) max (-?[\d.]+)", line.strip())
        if not match:
            fail(f"unparsed summary line: {line}")
        found[match.group(1)] = float(match.group(2))
    if set(found) != {"wns", "tns"}:
        fail("WNS or TNS missing from summary.txt")
    return found["wns"], found["tns"]


def main():
    work = Path(sys.argv[1])
    top = sys.argv[2] if len(sys.argv) > 2 else "tdy_rc"
    units = instances(read(work, "modules.txt"), top)
    cells, area, macros = statistics(read(work, "stat.txt"), top)
    slack = endpoints(read(work, "endpoints.txt"), units, top)
    wns, tns = summary(read(work, "summary.txt"))
    setup = [line for line in read(work, "check_setup.txt") if line.strip()]
    if setup:
        fail("check_setup found problems:\n" + "\n".join(setup))

    worst = min(entry[0] for entry in slack.values())
    total = sum(entry[1] for entry in slack.values())
    failing = sum(entry[2] for entry in slack.values())
    if abs(min(worst, 0.0) - wns) > 0.01:
        fail(f"worst endpoint slack {worst} disagrees with WNS {wns}")
    out = [
        f"Synthesis and static timing of {top} (make synth)",
        "ASAP7 RVT, slow corner (SS), 3125 ps clock, cell and pin loads only (no wires)",
        "",
        f"Setup: {'met' if worst >= 0 else 'NOT met'}, worst slack {worst:.0f} ps, "
        f"{failing} of {total} endpoints failing",
        f"WNS: {wns:.0f} ps, TNS: {tns:.0f} ps",
        f"Cells: {cells}",
        f"Area: {area:.0f} um2",
        f"Macros: {sum(macros.values())} ("
        + ", ".join(f"{count} {name}" for name, count in sorted(macros.items())) + ")",
        "",
        f"{'Worst slack (ps)':>16}  {'Failing':>7}  {'Endpoints':>9}  {'Module':<20} Instance: worst startpoint -> endpoint",
    ]
    for unit, (value, count, bad, (start, pin)) in sorted(slack.items(), key=lambda item: item[1][0]):
        module = units.get(unit, top)
        out.append(f"{value:16.0f}  {bad:7d}  {count:9d}  {module:<20} {unit}: {start} -> {pin}")
    (work / "report.txt").write_text("\n".join(out) + "\n")
    print("\n".join(out[:9]))


if __name__ == "__main__":
    main()
