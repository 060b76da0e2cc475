"""Fails when a unit listed for port 0 takes other parameters on port 1 and port 1's instance is not listed."""
import json
import sys

# Parameters set by the port's index alone give constants and the port's own
# number, so they do not call for a layout of their own.
INDEX_PARAMETERS = {"PORT"}


# AST
def read_documents(path):
    """slang writes one JSON document per scope, separated by commas."""
    text = open(path).read()
    decoder = json.JSONDecoder()
    documents = []
    index = 0
    while True:
        while index < len(text) and (text[index].isspace() or text[index] == ","):
            index += 1
        if index == len(text):
            return documents
        document, index = decoder.raw_decode(text, index)
        documents.append(document)


def collect(node, path, bodies, instances):
    """Instance path to the parameters it is given, in bodies by body address."""
    if isinstance(node, list):
        for item in node:
            collect(item, path, bodies, instances)
        return
    if not isinstance(node, dict):
        return
    kind = node.get("kind")
    if kind == "Instance":
        path = path + [node["name"]]
        body = node.get("body")
        # A body that slang has written before appears as "address name"
        if isinstance(body, str):
            instances[".".join(path)] = bodies.get(body.split()[0])
            return
        if not isinstance(body, dict):
            sys.exit(f"{'.'.join(path)}: instance without a body in the AST")
        given = {}
        for member in body.get("members", []):
            if member.get("kind") == "Parameter" and not member.get("isLocal"):
                given[member["name"]] = member.get("value")
        record = (body.get("name"), given)
        bodies[str(body.get("addr"))] = record
        instances[".".join(path)] = record
        collect(body.get("members", []), path, bodies, instances)
        return
    if kind == "GenerateBlockArray":
        for number, block in enumerate(node.get("members", [])):
            collect(block.get("members", []), path + [f"{node['name']}[{number}]"], bodies, instances)
        return
    if kind == "GenerateBlock":
        if node.get("isUninstantiated"):
            return
        name = node.get("name", "")
        collect(node.get("members", []), path + ([name] if name else []), bodies, instances)
        return
    for value in node.values():
        if isinstance(value, (dict, list)):
            collect(value, path, bodies, instances)


# LIST
def listed_units(path):
    units = set()
    for line in open(path):
        line = line.split("#", 1)[0].strip()
        if line:
            units.add(line.split()[0])
    return units


def main():
    ast_path, list_path = sys.argv[1:3]
    documents = read_documents(ast_path)
    if len(documents) != 2:
        sys.exit(f"{ast_path}: {len(documents)} scopes, expected g_port[0] and g_port[1]")
    bodies = {}
    instances = {}
    for number, document in enumerate(documents):
        collect(document, [f"g_port[{number}]"], bodies, instances)
    listed = listed_units(list_path)

    checked = 0
    missing = []
    for path in sorted(instances):
        if not path.startswith("g_port[0].") or path not in listed:
            continue
        mirror = "g_port[1]." + path[len("g_port[0]."):]
        # The even port's MAC adapters have no odd counterpart
        if mirror not in instances:
            continue
        if instances[path] is None or instances[mirror] is None:
            sys.exit(f"{path}: no parameters found for it or for {mirror}")
        checked += 1
        own = {k: v for k, v in instances[path][1].items() if k not in INDEX_PARAMETERS}
        other = {k: v for k, v in instances[mirror][1].items() if k not in INDEX_PARAMETERS}
        differing = sorted(name for name in own.keys() | other.keys() if own.get(name) != other.get(name))
        if differing and mirror not in listed:
            missing.append(f"{mirror}: {', '.join(differing)}")
    if checked == 0:
        sys.exit(f"{list_path}: no unit of port 0 found in the AST")
    for line in missing:
        print(f"not listed, parameters differ from port 0: {line}")
    print(f"{checked} units of port 0 compared with port 1, {len(missing)} missing from the list")
    sys.exit(1 if missing else 0)


if __name__ == "__main__":
    main()
