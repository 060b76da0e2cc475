"""Write the reset X check of one unit instance of a per-unit synthesis run: its netlists and an Icarus testbench."""
import json
import re
import sys
from pathlib import Path

# Valid, ready, interrupt and link-control outputs
CONTROL = re.compile(r"o_\w*(valid|ready|irq|intx|retrain|hot_reset|disable|fence|contained|dl_up|tag_free)\w*")
RESET_CYCLES = 64
CHECK_CYCLES = 512


def fail(message):
    sys.exit(f"xcheck: {message}")


def ports(netlist, module):
    """Direction, width and name of every port of a module in a Yosys netlist."""
    found = []
    inside = False
    for line in netlist.read_text().splitlines():
        if line.startswith(f"module {module}("):
            inside = True
        elif inside and line.startswith("endmodule"):
            break
        elif inside and (match := re.fullmatch(r"\s+(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+);", line)):
            found.append((match.group(1), int(match.group(2) or 0) + 1, match.group(3)))
    if not found:
        fail(f"no ports of {module} in {netlist}")
    return found


def main():
    work, instance, out = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3])
    split = json.loads((work / "units.json").read_text())
    instances = split["instances"]
    if instance not in instances:
        fail(f"{instance or 'top'} is not a unit instance of {work}")
    prefix = instance + "." if instance else ""
    units = sorted({entry["unit"] for path, entry in instances.items() if path == instance or path.startswith(prefix)})
    top = instances[instance]["unit"]
    netlists = [work / "units" / unit / "netlist.v" for unit in units]
    for netlist in netlists:
        if not netlist.is_file():
            fail(f"{netlist} is missing")

    # TESTBENCH
    declared = ports(work / "units" / top / "netlist.v", top)
    names = [name for _, _, name in declared]
    for needed in ("i_clk", "i_rst_n"):
        if needed not in names:
            fail(f"{top} has no port {needed}")
    control = [name for direction, _, name in declared if direction == "output" and CONTROL.fullmatch(name)]
    if not control:
        fail(f"{top} has no control outputs")
    lines = ["module tdy_gate_x;"]
    for direction, width, name in declared:
        kind = "reg" if direction == "input" else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    lines.append(f"  wire [{sum(width for _, width, name in declared if name in control) - 1}:0] control = {{")
    lines.append(",\n".join(f"    {name}" for name in control))
    lines.append("  };")
    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(f"    .{name}({name})" for name in names))
    lines.append("  );")
    lines += [
        "  integer cycle;",
        "  integer failures;",
        "  initial begin",
        "    i_clk = 1'b0;",
        "    forever #5 i_clk = !i_clk;",
        "  end",
        "  initial begin",
    ]
    lines += [f"    {name} = 0;" for direction, _, name in declared if direction == "input" and name != "i_clk"]
    lines += [
        f"    repeat ({RESET_CYCLES}) @(posedge i_clk);",
        "    #1 i_rst_n = 1'b1;",
        "    failures = 0;",
        f"    for (cycle = 0; cycle < {CHECK_CYCLES}; cycle = cycle + 1) begin",
        "      @(negedge i_clk);",
        "      if (^control === 1'bx) begin",
        "        if (failures < 8) begin",
        '          $display("FAIL cycle %0d after reset", cycle);',
    ]
    lines += [f'          if (^{name} === 1\'bx) $display("  {name} %b", {name});' for name in control]
    lines += [
        "        end",
        "        failures = failures + 1;",
        "      end",
        "    end",
        "    if (failures == 0)",
        f'      $display("PASS {len(control)} control outputs of {instance or "the top"} ({top}) known for '
        f'{CHECK_CYCLES} cycles after reset: {" ".join(control)}");',
        "    else",
        f'      $display("FAIL control outputs unknown in %0d of {CHECK_CYCLES} cycles after reset", failures);',
        "    $finish;",
        "  end",
        "endmodule",
    ]
    out.mkdir(parents=True, exist_ok=True)
    (out / "tdy_gate_x.v").write_text("\n".join(lines) + "\n")
    (out / "netlists.f").write_text("\n".join(str(netlist) for netlist in netlists) + "\n")
    print(f"xcheck: {top} with {len(units)} unit netlists, {len(control)} control outputs")


if __name__ == "__main__":
    main()
