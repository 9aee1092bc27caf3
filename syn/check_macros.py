#!/usr/bin/env python3
"""Check that every RAM array over the memory limit became one macro, and report its pin slack."""

import argparse
import json
import re
import sys

ENDPOINT_RE = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)(?:, from (\S+))?$")


def fail(message):
    print(f"error: {message}")
    sys.exit(1)


def parameter(cell, name):
    value = cell["parameters"].get(name)
    if value is None:
        fail(f"memory cell without {name}")
    if isinstance(value, int):
        return value
    if not re.fullmatch(r"[01]+", value):
        fail(f"memory parameter {name} is not a constant: {value}")
    return int(value, 2)


def rtl_arrays(path, min_bits):
    """Memories of the elaborated RTL over min_bits, as (module, memory, width, depth)."""
    with open(path) as handle:
        design = json.load(handle)
    arrays = []
    for module_name, module in design["modules"].items():
        for cell in module.get("cells", {}).values():
            if cell["type"] in ("$mem", "$mem_v2"):
                width = parameter(cell, "WIDTH")
                depth = parameter(cell, "SIZE")
                if width * depth > min_bits:
                    memory = cell["parameters"].get("MEMID", "?")
                    arrays.append((module_name, memory, width, depth))
    return arrays


def netlist_macros(path, macro_cells):
    """Instance names of the macro cells in the netlist."""
    names = "|".join(re.escape(cell) for cell in macro_cells)
    instance_re = re.compile(rf"^\s*({names})\s+\\?(\S+)\s*\(")
    found = []
    with open(path) as handle:
        for line in handle:
            match = instance_re.match(line)
            if match:
                found.append((match.group(1), match.group(2)))
    return found


def pin_slacks(path, instances):
    """Endpoints on the macros' pins, and endpoints whose worst path starts at a macro."""
    into = []
    out_of = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if line.startswith("#") or not line.strip():
                continue
            match = ENDPOINT_RE.match(line)
            if not match:
                fail(f"{path}:{number}: line not understood: {line[:100]}")
            endpoint, slack, start = match.group(1), float(match.group(2)), match.group(3) or ""
            for instance in instances:
                if endpoint.startswith(instance + "/"):
                    into.append((endpoint, slack))
                if start.startswith(instance + "/"):
                    out_of.append((endpoint, slack))
    return into, out_of


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--elab", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--endpoints", required=True)
    parser.add_argument("--macro-cells", required=True, nargs="+")
    parser.add_argument("--min-bits", type=int, default=4096)
    args = parser.parse_args()

    arrays = rtl_arrays(args.elab, args.min_bits)
    macros = netlist_macros(args.netlist, args.macro_cells)

    print(f"RTL arrays over {args.min_bits} bits")
    for module_name, memory, width, depth in arrays:
        print(f"  {module_name} {memory}: {depth} x {width} = {depth * width} bits")
    print("Macros in the netlist")
    for cell, instance in macros:
        print(f"  {cell} {instance}")

    into, out_of = pin_slacks(args.endpoints, [instance for _, instance in macros])
    if macros and not into:
        fail("no endpoint on a macro pin in the timing report")
    if into:
        endpoint, slack = min(into, key=lambda item: item[1])
        print(f"{len(into)} endpoints on macro pins, worst {slack:.1f} ps at {endpoint}")
    if out_of:
        endpoint, slack = min(out_of, key=lambda item: item[1])
        print(f"{len(out_of)} endpoints whose worst path starts at a macro, worst {slack:.1f} ps at {endpoint}")

    if len(macros) != len(arrays):
        print(f"FAIL macros: {len(arrays)} arrays over {args.min_bits} bits in the RTL, {len(macros)} macros")
        sys.exit(1)
    print(f"PASS macros: {len(macros)} of {len(arrays)}")


if __name__ == "__main__":
    main()
