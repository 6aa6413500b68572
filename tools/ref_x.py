#!/usr/bin/env python3
# =============================================================================
# ref_x.py : unknown values in a gatesyn equivalence reference
# =============================================================================
"""List every unknown value of a reference and fail if there is one.

Usage: ref_x.py FINDINGS JSON, the files of `gatesyn ref --findings --json`.
Exit 0 when the reference holds no unknown value, 1 when it holds one, 2 when
a file is missing or unreadable.
"""

import json
import re
import sys
from pathlib import Path

X_KINDS = ("x", "z", "undriven", "full_case", "parallel_case")
ANONYMOUS = re.compile(r"^(\$|_\d+_$)")
MAX_NAMES = 6


def fail(message):
    print(f"ref_x.py: {message}", file=sys.stderr)
    sys.exit(2)


def read_findings(path):
    if not path.is_file():
        fail(f"missing findings {path}")
    found = []
    for line in path.read_text().splitlines():
        words = line.split(maxsplit=1)
        if words and words[0] in X_KINDS:
            found.append(line)
    return found


def read_module(path):
    if not path.is_file():
        fail(f"missing reference {path}")
    try:
        modules = json.loads(path.read_text())["modules"]
    except (ValueError, KeyError) as error:
        fail(f"cannot read {path}: {error}")
    if len(modules) != 1:
        fail(f"{path} holds {len(modules)} modules, not one flat module")
    return next(iter(modules.values()))


def named_nets(module):
    owner = {}
    for name, net in module["netnames"].items():
        if ANONYMOUS.match(name) or net.get("hide_name"):
            continue
        for bit in net["bits"]:
            if isinstance(bit, int):
                owner.setdefault(bit, set()).add(name)
    return owner


def readers(module):
    reader = {}
    for cell in module["cells"].values():
        directions = cell.get("port_directions", {})
        outputs = [bit for pin, bits in cell["connections"].items()
                   if directions.get(pin) == "output" for bit in bits if isinstance(bit, int)]
        for pin, bits in cell["connections"].items():
            if directions.get(pin) != "input":
                continue
            for bit in bits:
                if isinstance(bit, int):
                    reader.setdefault(bit, []).extend(outputs)
    return reader


def reached(start, owner, reader):
    # Walk forward through anonymous nets to the first named ones.
    names, seen, front = set(), set(start), list(start)
    while front and len(names) < MAX_NAMES:
        bit = front.pop()
        if bit in owner:
            names |= owner[bit]
            continue
        for following in reader.get(bit, []):
            if following not in seen:
                seen.add(following)
                front.append(following)
    return sorted(names)[:MAX_NAMES]


def sources(module):
    owner = named_nets(module)
    reader = readers(module)
    found = []

    # Unknown bits on cell inputs
    for name, cell in sorted(module["cells"].items()):
        directions = cell.get("port_directions", {})
        unknown = {pin: bits.count("x") + bits.count("z")
                   for pin, bits in cell["connections"].items()
                   if directions.get(pin) == "input"}
        unknown = {pin: count for pin, count in unknown.items() if count}
        if not unknown:
            continue
        outputs = [bit for pin, bits in cell["connections"].items()
                   if directions.get(pin) == "output" for bit in bits if isinstance(bit, int)]
        pins = ", ".join(f"{pin} ({count} bits)" for pin, count in unknown.items())
        names = reached(outputs, owner, reader)
        found.append(f"{cell['type']} {name} input {pins} reaches {' '.join(names) or 'no named net'}")

    # Unknown bits on output ports
    for name, port in sorted(module["ports"].items()):
        count = sum(1 for bit in port["bits"] if bit in ("x", "z"))
        if port.get("direction") == "output" and count:
            found.append(f"output port {name} ({count} bits)")
    return found


def main():
    if len(sys.argv) != 3:
        fail(__doc__.strip())
    findings = read_findings(Path(sys.argv[1]))
    module = read_module(Path(sys.argv[2]))
    found = sources(module)
    for line in findings:
        print(f"finding: {line}")
    for line in found:
        print(f"x source: {line}")
    sys.exit(1 if findings or found else 0)


if __name__ == "__main__":
    main()
