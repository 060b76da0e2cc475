"""Table of cells, area and setup slack per unit instance from a per-unit synthesis run."""
import json
import re
import sys
import time
from pathlib import Path


def fail(message):
    sys.exit(f"report: {message}")


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text().splitlines()


def statistics(lines, unit, units):
    """Own cells, flops, area and macros of one unit, child units left out."""
    total = area = None
    cells = flops = 0
    macros = {}
    counted = 0
    for line in lines:
        # The area column is left out when no cell of the module has an area.
        if match := re.fullmatch(r"\s+(\d+)\s+(?:\S+\s+)?cells", line):
            total = int(match.group(1))
        elif match := re.fullmatch(r"\s+(\d+)\s+(?:\S+\s+)?(\S+)", line):
            count, cell = int(match.group(1)), match.group(2)
            if cell in units:
                counted += count
                continue
            if not (cell.endswith("_ASAP7_75t_R") or cell.startswith("fake")):
                continue
            counted += count
            cells += count
            if cell.startswith("DFF"):
                flops += count
            if cell.startswith("fake"):
                macros[cell] = macros.get(cell, 0) + count
        elif match := re.fullmatch(rf"\s+Chip area for (top )?module '\\{re.escape(unit)}': ([\d.]+)", line):
            area = float(match.group(2))
    if area is None and cells == 0:
        area = 0.0
    if total is None or area is None:
        fail(f"cell count or area of {unit} not found in its stat.txt")
    if counted != total:
        fail(f"cell types of {unit} add up to {counted}, not {total}")
    return cells, flops, area, macros


def job(lines, unit):
    """Wall time in seconds and peak memory in MB of one unit's Yosys job."""
    for line in reversed(lines):
        if match := re.search(r"time: ([\d.]+)s, user: ([\d.]+)s.*MEM: ([\d.]+) MB peak", line):
            return float(match.group(1)), float(match.group(3))
    fail(f"end of script not found in the Yosys log of {unit}")


def instance_of(pin, instances):
    """Unit instance of a cell pin named by OpenSTA (instance/.../cell/pin)."""
    parts = pin.replace("\\", "").split("/")
    if len(parts) < 2:
        fail(f"pin name without a cell: {pin}")
    # Generate blocks put dots into instance names, so the paths join levels with dots.
    path = ".".join(parts[:-2])
    if path not in instances:
        fail(f"instance {path} of {pin} is not a unit instance")
    return path


def endpoints(lines, instances):
    """Worst slack, endpoint count, failing count and worst path per unit instance."""
    slack = {}
    pattern = re.compile(r"(\S+) \((\S+)\)\s+(\S+) \((\S+)\)\s+(-?[\d.]+)")
    for line in lines:
        text = " ".join(line.split())
        if not text or text == "Startpoint Endpoint Slack" or set(text) == {"-"}:
            continue
        match = pattern.fullmatch(line.strip())
        if not match:
            fail(f"unparsed endpoint line: {line}")
        start, pin, cell_type, value = match.group(1), match.group(3), match.group(4), float(match.group(5))
        unit = "" if cell_type == "output" else instance_of(pin, instances)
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
    split = json.loads("\n".join(read(work / "units.json")))
    top, instances = split["top"], split["instances"]
    units = {entry["unit"] for entry in instances.values()}
    stats = {}
    jobs = {}
    for unit in sorted(units):
        stats[unit] = statistics(read(work / "units" / unit / "stat.txt"), unit, units)
        jobs[unit] = job(read(work / "units" / unit / "yosys.log"), unit)
    slack = endpoints(read(work / "endpoints.txt"), instances)
    wns, tns = summary(read(work / "summary.txt"))
    setup = [line for line in read(work / "check_setup.txt") if line.strip()]
    if setup:
        fail("check_setup found problems:\n" + "\n".join(setup))
    start = int(read(work / "start.txt")[0])
    minutes = (time.time() - start) / 60

    # TOTALS
    worst = min(entry[0] for entry in slack.values())
    total = sum(entry[1] for entry in slack.values())
    failing = sum(entry[2] for entry in slack.values())
    if abs(min(worst, 0.0) - wns) > 0.01:
        fail(f"worst endpoint slack {worst} disagrees with WNS {wns}")
    cells = sum(stats[entry["unit"]][0] for entry in instances.values())
    flops = sum(stats[entry["unit"]][1] for entry in instances.values())
    area = sum(stats[entry["unit"]][2] for entry in instances.values())
    macros = {}
    for entry in instances.values():
        for name, count in stats[entry["unit"]][3].items():
            macros[name] = macros.get(name, 0) + count
    longest = max(jobs, key=lambda unit: jobs[unit][0])
    largest = max(jobs, key=lambda unit: jobs[unit][1])

    out = [
        f"Synthesis and static timing of {top} (make synth)",
        "ASAP7 RVT, slow corner (SS), 3125 ps clock, cell and pin loads only (no wires)",
        "",
        f"Setup: {'met' if worst >= 0 else 'NOT met'}, worst slack {worst:.0f} ps, "
        f"{failing} of {total} endpoints failing",
        f"WNS: {wns:.0f} ps, TNS: {tns:.0f} ps",
        f"Cells: {cells}, flops: {flops}, area: {area:.0f} um2",
        f"Macros: {sum(macros.values())} ("
        + ", ".join(f"{count} {name}" for name, count in sorted(macros.items())) + ")",
        f"Units: {len(units)} distinct units mapped for {len(instances)} unit instances, "
        f"{sum((work / 'units' / unit / 'cached').is_file() for unit in units)} of them taken from the cache",
        f"Run: {minutes:.0f} min from split to report, longest unit job {longest} {jobs[longest][0] / 60:.1f} min, "
        f"largest unit job {largest} {jobs[largest][1] / 1024:.2f} GB peak",
        "",
        "Cells, flops and area of an instance are its own, child units left out.",
        "",
        f"{'Instance':<44} {'Unit':<22} {'Cells':>8} {'Flops':>7} {'Area um2':>9} {'Macros':>6} "
        f"{'Slack ps':>8}  Worst start point -> end point",
    ]
    for path in sorted(instances, key=lambda path: (slack.get(path, (1e9,))[0], path)):
        unit = instances[path]["unit"]
        own_cells, own_flops, own_area, own_macros = stats[unit]
        if path in slack:
            value, _, _, (start_point, end_point) = slack[path]
            timing = f"{value:8.0f}  {start_point} -> {end_point}"
        else:
            timing = f"{'-':>8}  no endpoint"
        out.append(
            f"{path or top:<44} {unit:<22} {own_cells:8d} {own_flops:7d} {own_area:9.0f} "
            f"{sum(own_macros.values()):6d} {timing}"
        )
    out.append(
        f"{'Total':<44} {'':<22} {cells:8d} {flops:7d} {area:9.0f} {sum(macros.values()):6d} {worst:8.0f}"
    )
    (work / "report.txt").write_text("\n".join(out) + "\n")
    print("\n".join(out[:10]))


if __name__ == "__main__":
    main()
