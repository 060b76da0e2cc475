"""Summarise the synthesis statistics and the setup slack per unit instance."""
import re
import sys
from pathlib import Path

# Endpoints in these modules count for the unit that instantiates them
SHARED_MODULES = {"tdy_fifo", "tdy_ram_1p", "tdy_ram_1r1w"}


def fail(message):
    sys.exit(f"report: {message}")


def read(work, name):
    path = work / name
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text().splitlines()


def instances(lines):
    """Instance path (as in the netlist) to module name, from the Yosys module list."""
    found = {}
    for line in lines:
        match = re.fullmatch(r"\s+(\w+)\$tdy_rc\.(\S+)", line)
        if match:
            found[match.group(2)] = match.group(1)
    if not found:
        fail("no unit instances in modules.txt")
    return found


def unit_of(cell, units):
    best = None
    for path in units:
        if cell.startswith(path + ".") and (best is None or len(path) > len(best)):
            best = path
    if best is None:
        # Named cells of the top level itself, unnamed ones cannot be placed
        return None if cell.startswith("$") else "tdy_rc"
    while units[best] in SHARED_MODULES:
        parents = [path for path in units if best.startswith(path + ".")]
        if not parents:
            return "tdy_rc"
        best = max(parents, key=len)
    return best


def statistics(lines):
    cells = area = None
    macros = {}
    for line in lines:
        if match := re.fullmatch(r"\s+(\d+)\s+\S+\s+cells", line):
            cells = int(match.group(1))
        elif match := re.fullmatch(r"\s+(\d+)\s+\S+\s+(fake\w+)", line):
            macros[match.group(2)] = int(match.group(1))
        elif match := re.fullmatch(r"\s+Chip area for (top )?module '\\tdy_rc': ([\d.]+)", line):
            area = float(match.group(2))
    if cells is None or area is None:
        fail("cell count or area not found in stat.txt")
    return cells, area, macros


def endpoints(lines, units):
    slack = {}
    pattern = re.compile(r"(\S+) \((\S+)\)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+) \((MET|VIOLATED)\)")
    header = {"max_delay/setup group clk", "Required Actual", "Endpoint Delay Delay Slack"}
    for line in lines:
        text = " ".join(line.split())
        if not text or text in header or set(text) == {"-"}:
            continue
        match = pattern.fullmatch(line.strip())
        if not match:
            fail(f"unparsed endpoint line: {line}")
        pin, cell_type, value = match.group(1), match.group(2), float(match.group(5))
        if cell_type in ("output", "input"):
            unit = "tdy_rc"
        else:
            unit = unit_of(pin.rsplit("/", 1)[0], units)
            if unit is None:
                fail(f"endpoint {pin} lies in no known instance")
        worst, count, failing, worst_pin = slack.get(unit, (value, 0, 0, pin))
        if value <= worst:
            worst, worst_pin = value, pin
        slack[unit] = (worst, count + 1, failing + (value < 0), worst_pin)
    if not slack:
        fail("no endpoints in endpoints.txt")
    return slack


def main():
    work = Path(sys.argv[1])
    units = instances(read(work, "modules.txt"))
    cells, area, macros = statistics(read(work, "stat.txt"))
    slack = endpoints(read(work, "endpoints.txt"), units)
    setup = [line for line in read(work, "check_setup.txt") if line.strip()]
    if setup:
        fail("check_setup found problems:\n" + "\n".join(setup))

    worst = min(entry[0] for entry in slack.values())
    total = sum(entry[1] for entry in slack.values())
    failing = sum(entry[2] for entry in slack.values())
    out = [
        "Synthesis and static timing of tdy_rc (make synth)",
        "ASAP7 RVT, slow corner (SS), 3125 ps clock, cell and pin loads only (no wires)",
        "",
        f"Setup: {'met' if worst >= 0 else 'NOT met'}, worst slack {worst:.0f} ps, "
        f"{failing} of {total} endpoints failing",
        f"Cells: {cells}",
        f"Area: {area:.0f} um2",
        f"Macros: {sum(macros.values())} ("
        + ", ".join(f"{count} {name}" for name, count in sorted(macros.items())) + ")",
        "",
        f"{'Worst slack (ps)':>16}  {'Failing':>7}  {'Endpoints':>9}  {'Module':<20} Instance / worst endpoint",
    ]
    for unit, (value, count, bad, pin) in sorted(slack.items(), key=lambda item: item[1][0]):
        module = units.get(unit, "tdy_rc")
        out.append(f"{value:16.0f}  {bad:7d}  {count:9d}  {module:<20} {unit} / {pin}")
    (work / "report.txt").write_text("\n".join(out) + "\n")
    print("\n".join(out[:8]))


if __name__ == "__main__":
    main()
