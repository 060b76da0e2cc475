"""Split the elaborated design into synthesis units, one RTLIL file per distinct unit."""
import hashlib
import json
import re
import sys
from pathlib import Path

# Wrappers that are mapped inside the unit that instantiates them
SHARED_MODULES = {"tdy_fifo", "tdy_fifo_ram", "tdy_ram_1p", "tdy_ram_1r1w"}

AUTO_NAME = re.compile(r"\$\d+")
NOISE = re.compile(r"\s*attribute \\(src|hdlname) ")


def fail(message):
    sys.exit(f"units: {message}")


def read_modules(path):
    """Module name to (attribute lines, body lines) from an RTLIL file written by Yosys."""
    modules = {}
    attributes = []
    body = None
    name = None
    for line in path.read_text().splitlines():
        if body is not None:
            if line == "end":
                modules[name] = (attributes, body)
                attributes, body = [], None
            else:
                body.append(line)
        elif line.startswith("attribute "):
            attributes.append(line)
        elif line.startswith("module "):
            name = line.split()[1][1:]
            body = []
        elif not line.startswith(("autoidx", "#")) and line.strip():
            fail(f"unexpected line outside a module: {line}")
    if body is not None:
        fail(f"module {name} not closed")
    return modules


def children(body, modules):
    found = []
    for line in body:
        match = re.match(r"  cell \\(\S+) ", line)
        if match and match.group(1) in modules:
            found.append(match.group(1))
    return found


def main():
    work = Path(sys.argv[1])
    top = sys.argv[2]
    modules = read_modules(work / "design.il")
    if top not in modules:
        fail(f"top module {top} not in design.il")
    cells = {name for name, (attributes, _) in modules.items() if "attribute \\blackbox 1" in attributes}

    # CLASSES
    # Modules are hashed bottom-up with their own auto-numbered names renumbered
    # and their submodules replaced by class, so identical instances share a class.
    digest = {}
    order = []

    def visit(name):
        if name in digest:
            return
        _, body = modules[name]
        for child in children(body, modules):
            if child not in cells:
                visit(child)
        numbers = {}
        text = []
        for line in body:
            if NOISE.match(line):
                continue
            match = re.match(r"  cell \\(\S+) ", line)
            if match and match.group(1) in digest:
                line = line.replace(match.group(1), digest[match.group(1)], 1)
            text.append(AUTO_NAME.sub(lambda m: numbers.setdefault(m.group(0), f"${len(numbers)}"), line))
        digest[name] = hashlib.sha1("\n".join(text).encode()).hexdigest()
        order.append(name)

    visit(top)

    def base(name):
        return name.split("$")[0]

    def path(name):
        return "" if name == top else name.split("$", 1)[1].removeprefix(top + ".")

    # Classes are named after their module, with the start of their hash where
    # a module has several, so the name of a class does not depend on the others.
    per_module = {}
    for name in order:
        per_module.setdefault(base(name), set()).add(digest[name])
    class_of_digest = {}
    for module, keys in per_module.items():
        for key in keys:
            class_of_digest[key] = module if len(keys) == 1 else f"{module}_{key[:6]}"
    class_of = {name: class_of_digest[digest[name]] for name in order}
    if class_of[top] != top:
        fail(f"top class {class_of[top]} is not named {top}")

    # Source locations are left out and auto-numbered names renumbered, so a
    # unit's file is the same in every run and build where its logic is.
    def text(name, blackbox=False):
        attributes, body = modules[name]
        out = [line for line in attributes if not re.match(r"attribute \\(keep_hierarchy|top|src) ", line)]
        if blackbox:
            out.append("attribute \\blackbox 1")
        out.append(f"module \\{class_of[name]}")
        numbers = {}
        for line in body:
            if blackbox and not re.match(r"  wire .*\b(input|output|inout) \d+ ", line):
                continue
            if NOISE.match(line):
                continue
            match = re.match(r"  cell \\(\S+) ", line)
            if match and match.group(1) in class_of:
                line = line.replace(match.group(1), class_of[match.group(1)], 1)
            out.append(AUTO_NAME.sub(lambda m: numbers.setdefault(m.group(0), f"${len(numbers) + 1}"), line))
        out.append("end")
        return out

    # UNIT FILES
    # A unit file holds its module, the wrappers below it and its child units
    # as black boxes. Shared wrappers of the top level count for the top.
    units_dir = work / "units"
    units_dir.mkdir(exist_ok=True)
    written = {}
    for name in order:
        if base(name) in SHARED_MODULES and name != top:
            continue
        unit = class_of[name]
        if unit in written:
            continue
        lines = []
        done = set()
        stack = [name]
        while stack:
            current = stack.pop()
            for child in children(modules[current][1], modules):
                if child in cells or class_of[child] in done:
                    continue
                done.add(class_of[child])
                if base(child) in SHARED_MODULES:
                    lines += text(child)
                    stack.append(child)
                else:
                    lines += text(child, blackbox=True)
        lines += text(name)
        (units_dir / f"{unit}.il").write_text("\n".join(lines) + "\n")
        written[unit] = len(lines)

    # INSTANCES
    # Unit instances by path, as the timing report names them, with their class
    instances = {}
    for name in order:
        if base(name) not in SHARED_MODULES or name == top:
            instances[path(name)] = {"module": base(name), "unit": class_of[name]}
    by_size = sorted(written, key=lambda unit: -written[unit])
    (work / "units.json").write_text(json.dumps({"top": top, "instances": instances}, indent=1) + "\n")
    (work / "units.mk").write_text("UNITS := " + " ".join(by_size) + "\n")
    print(f"units: {len(instances)} unit instances, {len(written)} distinct units")


if __name__ == "__main__":
    main()
