"""List the unit outputs of the layout build that are not driven straight from a flip-flop."""
import json
import re
import sys
from collections import defaultdict
from pathlib import Path

# Black boxes whose outputs are registered read data
REGISTERED = ("tdy_ram_1p$", "tdy_ram_1r1w$", "fake")
SEQUENTIAL = re.compile(r"\$_(\w*DFF|DLATCH|SR_|FF_)")

FLOP = "flops"


def fail(message):
    sys.exit(f"bound: {message}")


def instance_path(module):
    """Path below tdy_rc of a module named after its instance, "" for the top."""
    if module == "tdy_rc":
        return ""
    match = re.match(r"[^$]+\$tdy_rc\.(.+)$", module)
    if not match:
        fail(f"module {module} is not named after an instance")
    return match.group(1)


def bit_ranges(indices):
    """Compact [a:b] ranges of bit indices."""
    indices = sorted(indices)
    ranges = []
    start = previous = indices[0]
    for index in indices[1:] + [None]:
        if index is not None and index == previous + 1:
            previous = index
            continue
        ranges.append(f"{previous}:{start}" if previous != start else f"{start}")
        if index is not None:
            start = previous = index
    return ",".join(reversed(ranges))


def add_sources(row, found):
    """Adds what a cone reaches (flops, unit inputs, child outputs) to a row."""
    for item in found:
        if item == FLOP:
            row["flops"] = True
        elif item[0] == "in":
            row["inputs"].add(item[1])
        else:
            row["children"].add(f"{item[1]}.{item[2]}")
            row["child_bits"].add(item[3])


class Module:
    """Boundary summary of one unit, from its gate-level JSON."""

    def __init__(self, name, body):
        self.name = name
        self.path = instance_path(name)
        self.ports = {}
        for port, info in body["ports"].items():
            self.ports[port] = (info["direction"], info["bits"])
        self.children = {}
        self.child_in = defaultdict(list)
        self.out_bits = defaultdict(list)
        self.own_sinks = set()
        self.rows = {}

        driver = {}
        comb_inputs = {}
        for port, (direction, bits) in self.ports.items():
            for index, bit in enumerate(bits):
                if direction == "input":
                    driver[bit] = ("in", port)
                elif direction == "output":
                    self.out_bits[bit].append((port, index))
                else:
                    fail(f"{name}: inout port {port}")

        for cell_name, cell in body["cells"].items():
            kind = cell["type"]
            directions = cell.get("port_directions")
            if directions is None:
                fail(f"{name}: cell {cell_name} of {kind} has no port directions")
            connections = cell["connections"]
            if kind.startswith("$_"):
                sequential = SEQUENTIAL.match(kind) is not None
                inputs = []
                for port, bits in connections.items():
                    if directions[port] == "input":
                        inputs.extend(bit for bit in bits if isinstance(bit, int))
                    else:
                        for bit in bits:
                            driver[bit] = (FLOP,) if sequential else ("gate", cell_name)
                self.own_sinks.update(inputs)
                if not sequential:
                    comb_inputs[cell_name] = inputs
            elif kind.startswith("$"):
                fail(f"{name}: cell {cell_name} of {kind} left at word level")
            elif kind.startswith(REGISTERED):
                for port, bits in connections.items():
                    if directions[port] == "input":
                        self.own_sinks.update(bit for bit in bits if isinstance(bit, int))
                    else:
                        for bit in bits:
                            driver[bit] = (FLOP,)
            else:
                self.children[cell_name] = (instance_path(kind), connections)
                for port, bits in connections.items():
                    for index, bit in enumerate(bits):
                        if not isinstance(bit, int):
                            continue
                        if directions[port] == "input":
                            self.child_in[bit].append((cell_name, port, index))
                        else:
                            driver[bit] = ("child", cell_name, port)

        # Sources of every bit of the output cones, through gates only
        sources = {}

        def cone(start):
            stack = [start]
            while stack:
                bit = stack[-1]
                if bit in sources:
                    stack.pop()
                    continue
                source = driver.get(bit)
                if source is None:
                    sources[bit] = frozenset()
                    stack.pop()
                elif source[0] == "child":
                    sources[bit] = frozenset([source + (bit,)])
                    stack.pop()
                elif source[0] != "gate":
                    sources[bit] = frozenset([source if source[0] != FLOP else FLOP])
                    stack.pop()
                else:
                    pending = [b for b in comb_inputs[source[1]] if b not in sources]
                    if pending:
                        stack.extend(pending)
                    else:
                        merged = set()
                        for b in comb_inputs[source[1]]:
                            merged |= sources[b]
                        sources[bit] = frozenset(merged)
                        stack.pop()
            return sources[start]

        # OUTPUTS
        # A bit is registered when a flip-flop drives it. A child's output or a
        # wire from an input of a unit with children is the route of its
        # parent and belongs to the units at its ends.
        for port, (direction, bits) in self.ports.items():
            if direction != "output":
                continue
            row = {"bits": [], "inputs": set(), "flops": False, "children": set(), "child_bits": set(),
                   "width": len(bits)}
            for index, bit in enumerate(bits):
                if not isinstance(bit, int):
                    continue
                source = driver.get(bit)
                if source is None or source[0] in (FLOP, "child"):
                    continue
                if source[0] == "in":
                    if self.children:
                        continue
                    found = frozenset([source])
                else:
                    found = cone(bit)
                if not found:
                    continue
                row["bits"].append(index)
                add_sources(row, found)
            if row["bits"]:
                self.rows[port] = row

        # Own logic of a parent into the inputs of its children, by the
        # parent's name of the net
        net_name = {}
        for wire, info in body["netnames"].items():
            if info.get("hide_name") or "." in wire:
                continue
            for index, bit in enumerate(info["bits"]):
                if isinstance(bit, int) and (bit not in net_name or len(info["bits"]) > net_name[bit][2]):
                    net_name[bit] = (wire, index, len(info["bits"]))
        for cell_name, (child, connections) in self.children.items():
            for port, bits in connections.items():
                for index, bit in enumerate(bits):
                    if not isinstance(bit, int) or (cell_name, port, index) not in self.child_in.get(bit, []):
                        continue
                    source = driver.get(bit)
                    if source is None or source[0] != "gate":
                        continue
                    found = cone(bit)
                    if not found:
                        continue
                    wire, wire_index, wire_width = net_name.get(bit, (f"{cell_name}.{port}", index, len(bits)))
                    if wire in self.ports:
                        wire = f"{wire} (inside)"
                    row = self.rows.setdefault(wire, {"bits": [], "inputs": set(), "flops": False,
                                                      "children": set(), "child_bits": set(), "nets": [],
                                                      "width": wire_width})
                    if bit in row["nets"]:
                        continue
                    row["bits"].append(wire_index)
                    row["nets"].append(bit)
                    add_sources(row, found)


class Design:
    def __init__(self, directory):
        self.modules = {}
        for path in sorted(directory.glob("*.json")):
            body = json.loads(path.read_text())
            for name, module in body["modules"].items():
                if module.get("attributes", {}).get("blackbox"):
                    continue
                summary = Module(name, module)
                self.modules[summary.path] = summary
        if "" not in self.modules:
            fail("no top module")
        self.parent = {}
        for path, module in self.modules.items():
            for cell_name, (child, _) in module.children.items():
                if child not in self.modules:
                    fail(f"{path}: child {child} has no netlist")
                self.parent[child] = (path, cell_name)

    def outer_bit(self, path, port, index):
        """The bit of the parent that a port bit of a unit connects to, None when open."""
        parent, cell_name = self.parent[path]
        bits = self.modules[parent].children[cell_name][1].get(port, [])
        if index < len(bits) and isinstance(bits[index], int):
            return parent, bits[index]
        return parent, None

    def name(self, path):
        return path if path else "tdy_rc"

    def sinks(self, path, bit, entry, found, seen):
        """Own logic reached from a bit of a module, through wires across the hierarchy."""
        if (path, bit) in seen:
            return
        seen.add((path, bit))
        module = self.modules[path]
        if bit in module.own_sinks:
            found.add((path, entry if entry else bit))
        for cell_name, port, index in module.child_in.get(bit, []):
            child, _ = module.children[cell_name]
            child_bit = self.modules[child].ports[port][1][index]
            if isinstance(child_bit, int):
                self.sinks(child, child_bit, port, found, seen)
        for port, index in module.out_bits.get(bit, []):
            if path == "":
                found.add(("output", port))
                continue
            parent, parent_bit = self.outer_bit(path, port, index)
            if parent_bit is not None:
                self.sinks(parent, parent_bit, None, found, seen)

    def block_inputs(self, path, port):
        """Ports of tdy_rc that reach an input of a unit through wires alone."""
        found = set()
        work = [(path, bit) for bit in self.modules[path].ports[port][1] if isinstance(bit, int)]
        while work:
            path, bit = work.pop()
            module = self.modules[path]
            for name, (direction, bits) in module.ports.items():
                if direction == "input" and bit in bits:
                    if path == "":
                        found.add(name)
                    else:
                        parent, parent_bit = self.outer_bit(path, name, bits.index(bit))
                        if parent_bit is not None:
                            work.append((parent, parent_bit))
        return found

    def rows(self):
        self.unused = []
        table = []
        for path in sorted(self.modules, key=lambda p: (p.count("."), p)):
            module = self.modules[path]
            for port, row in module.rows.items():
                found = set()
                seen = set()
                for bit in row.get("nets", []):
                    self.sinks(path, bit, None, found, seen)
                for index in row["bits"] if "nets" not in row else []:
                    if path == "":
                        found.add(("output", port))
                        continue
                    parent, parent_bit = self.outer_bit(path, port, index)
                    if parent_bit is not None:
                        self.sinks(parent, parent_bit, None, found, seen)
                found = {(sink, entry) for sink, entry in found if sink != path}
                if not found:
                    self.unused.append((path, port))
                    continue
                from_block = set()
                for name in row["inputs"]:
                    if path == "":
                        from_block.add(name)
                    elif self.block_inputs(path, name):
                        from_block.add(name)
                table.append((path, port, row, row["width"], found, from_block))
        return table


INDEXED = re.compile(r"(g_port|g_merge|g_conv|g_ans|g_in)\[(\d+)\]")


def describe(design, table):
    """Unit, output, combinational from and feeds of every row, as text."""
    rows = []
    for path, port, row, width, found, from_block in table:
        if len(row["bits"]) == width:
            name = port
        else:
            name = f"{port}[{bit_ranges(row['bits'])}] of {width}"
        origin = []
        if row["inputs"]:
            inputs = [f"{i} (block)" if i in from_block else i for i in sorted(row["inputs"])]
            origin += inputs
        if row["children"]:
            origin += sorted(row["children"])
        if row["flops"]:
            origin.append("flops")
        feeds = []
        for sink_path, entry in sorted(found, key=lambda item: (item[0], str(item[1]))):
            if sink_path == "output":
                feeds.append(f"block output {entry}")
            elif isinstance(entry, str):
                feeds.append(f"{design.name(sink_path)}.{entry}")
            else:
                feeds.append(f"{design.name(sink_path)} (own logic)")
        rows.append((design.name(path), name, ", ".join(origin), ", ".join(dict.fromkeys(feeds))))
    return rows


def merge_ports(rows):
    """Rows that differ only in the port they belong to, once with [p]."""
    groups = defaultdict(list)
    for row in rows:
        match = INDEXED.search(row[0])
        if match is None:
            groups[row].append(None)
            continue
        index = match.group(2)
        key = tuple(INDEXED.sub(lambda m: f"{m.group(1)}[p]" if m.group(2) == index else m.group(0), field)
                    for field in row)
        groups[key].append((index, row))
    merged = []
    for key, members in groups.items():
        if members[0] is None or len({index for index, _ in members}) > 1:
            merged.append(key)
        else:
            merged.extend(row for _, row in members)
    return merged


def joins(design, table):
    """Rows that feed a unit whose own rows are combinational from what they feed."""
    onward = defaultdict(list)
    for number, (path, port, row, width, found, from_block) in enumerate(table):
        for other, (other_path, other_port, other_row, *_rest) in enumerate(table):
            for sink_path, entry in found:
                if sink_path != other_path:
                    continue
                if (isinstance(entry, str) and entry in other_row["inputs"]) or \
                        (isinstance(entry, int) and entry in other_row["child_bits"]):
                    onward[number].append(other)
                    break
    lines = []
    for number, others in sorted(onward.items()):
        path, port = table[number][:2]
        targets = ", ".join(f"{design.name(table[other][0])} {table[other][1]}" for other in others)
        lines.append((design.name(path), port, targets))
    return lines


def main():
    directory = Path(sys.argv[1])
    design = Design(directory / "modules")
    table = design.rows()
    rows = merge_ports(describe(design, table))
    lines = [f"{len(design.modules) - 1} units, {len(table)} output groups not driven straight from a "
             f"flip-flop, {len(rows)} rows with the ports merged; {len(design.unused)} more feed nothing", ""]
    lines.append("unit | output | combinational from | feeds")
    lines += [" | ".join(row) for row in rows]
    lines += ["", "joined through a further unit: output | outputs of the unit it feeds that it reaches"]
    lines += [" | ".join(row) for row in merge_ports(joins(design, table))]
    lines += ["", "feed nothing"]
    lines += [f"{design.name(path)} | {port}" for path, port in design.unused]
    (directory / "report.txt").write_text("\n".join(lines) + "\n")

    table_lines = [".. Generated by make pnr-bound (syn/bound.tcl, syn/bound.py); not edited by hand.", "",
                   ".. list-table::", "   :header-rows: 1", "",
                   "   * - Unit", "     - Output", "     - Combinational from", "     - Feeds"]
    for row in rows:
        table_lines.append(f"   * - ``{row[0]}``")
        for field in row[1:]:
            table_lines.append(f"     - {field}")
    (directory / "table.rst").write_text("\n".join(table_lines) + "\n")
    print(lines[0])


if __name__ == "__main__":
    main()
