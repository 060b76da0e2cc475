"""Write an Icarus testbench that compares every cell type of a netlist between the platform's cell model and its Liberty function."""
import re
import sys
from pathlib import Path

CELL = re.compile(r"\s+(\w+_ASAP7_75t_R) ")
SEQUENTIAL_STEPS = 256


def fail(message):
    sys.exit(f"cellcheck: {message}")


def ports(functions):
    """Inputs and outputs of every module that Yosys wrote from the Liberty files."""
    found = {}
    module = None
    for line in functions.read_text().splitlines():
        if match := re.match(r"module (\w+)\(", line):
            module = found.setdefault(match.group(1), ([], []))
        elif line.startswith("endmodule"):
            module = None
        elif module is not None and (match := re.fullmatch(r"\s+(input|output) (\w+);", line)):
            module[0 if match.group(1) == "input" else 1].append(match.group(2))
    return found


def main():
    netlist, functions, out = Path(sys.argv[1]), Path(sys.argv[2]), Path(sys.argv[3])
    used = set()
    with netlist.open() as handle:
        for line in handle:
            if match := CELL.match(line):
                used.add(match.group(1))
    if not used:
        fail(f"no ASAP7 cells in {netlist}")
    library = ports(functions)
    missing = sorted(cell for cell in used if cell + "_lib" not in library)
    if missing:
        fail(f"no Liberty function for {' '.join(missing)}")

    # TESTBENCH
    lines = ["module tdy_gate_cells;", "  integer step;", "  integer failures;"]
    stimulus = []
    for index, cell in enumerate(sorted(used)):
        inputs, outputs = library[cell + "_lib"]
        if any(re.search(r"\[", name) for name in inputs + outputs):
            fail(f"{cell} has a bus port")
        name = f"c{index}"
        width = max(len(inputs), 1)
        lines.append(f"  reg [{width - 1}:0] {name}_in;")
        lines.append(f"  wire [{len(outputs) - 1}:0] {name}_model, {name}_function;")
        for suffix, kind in (("", "model"), ("_lib", "function")):
            connections = [f".{port}({name}_in[{bit}])" for bit, port in enumerate(inputs)]
            connections += [f".{port}({name}_{kind}[{bit}])" for bit, port in enumerate(outputs)]
            lines.append(f"  {cell}{suffix} {name}_{kind}_cell ({', '.join(connections)});")
        compare = (f'if ({name}_model !== {name}_function) begin failures = failures + 1; '
                   f'$display("FAIL {cell} inputs {" ".join(inputs)} %b outputs {" ".join(outputs)} '
                   f'model %b function %b", {name}_in, {name}_model, {name}_function); end')
        if "CLK" in inputs:
            clock = inputs.index("CLK")
            data = [bit for bit in range(len(inputs)) if bit != clock]
            randomize = " ".join(f"{name}_in[{bit}] = $random;" for bit in data)
            stimulus += [
                f"    {name}_in = 0;",
                f"    for (step = 0; step < {SEQUENTIAL_STEPS}; step = step + 1) begin",
                f"      {randomize} #1 {compare}",
                f"      {name}_in[{clock}] = 1'b1; #1 {compare}",
                f"      {randomize} #1 {compare}",
                f"      {name}_in[{clock}] = 1'b0; #1 {compare}",
                "    end",
            ]
        else:
            stimulus += [
                f"    for (step = 0; step < {2 ** len(inputs)}; step = step + 1) begin",
                f"      {name}_in = step; #1 {compare}",
                "    end",
            ]
    lines += ["  initial begin", "    failures = 0;"] + stimulus
    lines += [
        "    if (failures == 0)",
        f'      $display("PASS {len(used)} cell types match their Liberty functions: {" ".join(sorted(used))}");',
        "    else",
        '      $display("FAIL %0d mismatches between cell models and Liberty functions", failures);',
        "    $finish;",
        "  end",
        "endmodule",
    ]
    out.write_text("\n".join(lines) + "\n")
    print(f"cellcheck: {len(used)} cell types")


if __name__ == "__main__":
    main()
