"""Die and core area of one unit's layout from its netlist and cell area."""
import math
import re
import sys

MARGIN = 2.0  # um between die and core edge
PINS_PER_UM = 6.0  # pin slots on M4 and M5 at the flow's spacing, with room to spare


def main():
    netlist, stat = sys.argv[1], sys.argv[2]
    utilization = float(sys.argv[3]) if len(sys.argv) > 3 else 0.40  # cells and macros over core area
    layers = int(sys.argv[4]) if len(sys.argv) > 4 else 1  # pin layers on each edge
    with open(stat) as handle:
        match = re.search(r"Chip area for (?:top )?module '\S+': ([0-9.]+)", handle.read())
    if not match:
        sys.exit(f"{stat}: no chip area line")
    area = float(match.group(1))
    pins = 0
    with open(netlist) as handle:
        text = handle.read()
    top = text.split("endmodule")[0]
    for width, names in re.findall(r"^\s*(?:input|output|inout)\s+(\[\d+:\d+\])?\s*([^;]+);", top, re.M):
        bits = 1
        if width:
            high, low = (int(x) for x in width[1:-1].split(":"))
            bits = abs(high - low) + 1
        pins += bits * len(names.split(","))
    if pins == 0:
        sys.exit(f"{netlist}: no ports found")
    side = max(math.sqrt(area / utilization), pins / (PINS_PER_UM * layers) / 4)
    side = math.ceil(side + 2 * MARGIN)
    print(f"DIE_AREA=0 0 {side} {side}")
    print(f"CORE_AREA={MARGIN} {MARGIN} {side - MARGIN} {side - MARGIN}")


if __name__ == "__main__":
    main()
