import re
import sys
from collections import defaultdict

FLOPS = {
    "dff", "dffe", "adff", "adffe", "sdff", "sdffe", "sdffce", "aldff", "aldffe", "dffsr",
    "dffsre", "ff"
}
MACROS = re.compile(r"fake(ram|regfile)\w*$")
FIFO_BITS = 4096

HEADER = re.compile(r"=== (.+) ===$")
COUNT = re.compile(r"(\d+) (wires|wire bits|public wires|public wire bits|ports|port bits|"
                   r"memories|memory bits|processes|cells|submodules)$")
CELL = re.compile(r"(\d+)\s+\$(\w+)_(\d+)$")
CELL_NO_WIDTH = re.compile(r"(\d+)\s+\$(\w+)$")
SUBMODULE = re.compile(r"(\d+)\s+([A-Za-z_][\w$.\[\]]*)$")
MAPPED = re.compile(r"Mapping memory \\(\S+) in module \\(\S+):$")
CREATED = re.compile(r"created (\d+) \$dff cells and (\d+) static cells of width (\d+)\.$")


def fail(message):
    sys.exit(f"flops: {message}")


def split_name(module):
    if "$" in module:
        kind, path = module.split("$", 1)
        return kind, path
    return module, module


def read_stat(path):
    own = {}
    children = defaultdict(list)
    module = None
    in_cells = False
    for number, raw in enumerate(open(path), 1):
        line = raw.strip()
        where = f"{path}:{number}"
        if not line or line.startswith("+---") or line == "|":
            continue
        header = HEADER.match(line)
        if header:
            if header.group(1) == "design hierarchy":
                break
            module = header.group(1)
            if module in own:
                fail(f"{where}: module {module} twice")
            own[module] = 0
            in_cells = False
            continue
        if module is None:
            if line.startswith("Printing statistics") or re.match(r"\d+(\.\d+)*\. ", line):
                continue
            fail(f"{where}: unparsed line before the first module: {line}")
        count = COUNT.match(line)
        if count:
            if count.group(2) == "memories" and count.group(1) != "0":
                fail(f"{where}: {module} keeps a memory that was not mapped")
            if count.group(2) == "processes" and count.group(1) != "0":
                fail(f"{where}: {module} keeps a process")
            in_cells = count.group(2) in ("cells", "submodules")
            continue
        if not in_cells:
            fail(f"{where}: unparsed line: {line}")
        cell = CELL.match(line)
        if cell:
            kind = cell.group(2)
            if kind.startswith("mem"):
                fail(f"{where}: {module} keeps a memory cell ${kind}")
            if kind in ("dlatch", "adlatch", "dlatchsr", "sr"):
                fail(f"{where}: {module} has a latch")
            if kind in FLOPS:
                own[module] += int(cell.group(1)) * int(cell.group(3))
            continue
        if CELL_NO_WIDTH.match(line):
            kind = CELL_NO_WIDTH.match(line).group(2)
            if kind in FLOPS or kind.startswith("mem"):
                fail(f"{where}: {module} has ${kind} without a width")
            continue
        sub = SUBMODULE.match(line)
        if sub:
            children[module].extend([sub.group(2)] * int(sub.group(1)))
            continue
        fail(f"{where}: unparsed line: {line}")
    return own, children


def read_memories(path):
    memories = []
    pending = None
    for raw in open(path):
        line = raw.strip()
        mapped = MAPPED.match(line)
        if mapped:
            pending = (mapped.group(1), mapped.group(2))
            continue
        created = CREATED.match(line)
        if created:
            if pending is None:
                fail(f"{path}: memory size without a memory: {line}")
            depth = int(created.group(1)) + int(created.group(2))
            memories.append((pending[1], pending[0], int(created.group(3)), depth))
            pending = None
    return memories


def main():
    if len(sys.argv) != 3:
        fail("usage: flops.py STAT LOG")
    own, children = read_stat(sys.argv[1])
    memories = read_memories(sys.argv[2])
    if "tdy_rc" not in own:
        fail("no statistics of tdy_rc")

    total = {}
    macros = defaultdict(int)

    def walk(name):
        if MACROS.match(split_name(name)[0]):
            macros[split_name(name)[0]] += 1
            return 0
        if name not in own:
            fail(f"no statistics of module {name}")
        if name not in total:
            total[name] = own[name] + sum(walk(child) for child in children[name])
        return total[name]

    walk("tdy_rc")
    unreached = sorted(name for name in own if name not in total and not MACROS.match(name))
    if unreached:
        fail(f"modules outside the hierarchy: {unreached[:5]}")

    by_kind = defaultdict(lambda: [0, 0])
    for name in total:
        kind, _ = split_name(name)
        by_kind[kind][0] += own[name]
        by_kind[kind][1] += 1

    print("FLOP BITS PER MODULE TYPE")
    print(f"{'own bits':>9} {'instances':>9}  module")
    for kind, (bits, count) in sorted(by_kind.items(), key=lambda item: (-item[1][0], item[0])):
        print(f"{bits:>9} {count:>9}  {kind}")

    print()
    print("FLOP BITS PER INSTANCE")
    print(f"{'total':>9} {'own':>9}  instance")
    for name in sorted(total, key=lambda name: (-total[name], name)):
        if total[name] > 0:
            kind, path = split_name(name)
            print(f"{total[name]:>9} {own[name]:>9}  {path} ({kind})")

    print()
    print(f"MEMORIES IN FLOPS (tdy_fifo over {FIFO_BITS} bits marked *)")
    print(f"{'bits':>9} {'width':>6} {'depth':>6}  instance")
    for module, memory, width, depth in sorted(memories,
                                               key=lambda item: (-item[2] * item[3], item[0])):
        kind, path = split_name(module)
        mark = "*" if kind == "tdy_fifo" and width * depth > FIFO_BITS else " "
        print(f"{width * depth:>9} {width:>6} {depth:>6} {mark}{path}.{memory} ({kind})")

    print()
    for kind, count in sorted(macros.items()):
        print(f"RAM macro {kind}: {count}")
    print(f"total flop bits: {total['tdy_rc']}")


if __name__ == "__main__":
    main()
