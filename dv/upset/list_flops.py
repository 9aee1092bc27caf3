#!/usr/bin/env python3
"""List every copy flop of the hardened cells in the elaborated mt_conc."""

import argparse
import json
import sys

HARDENED = ("mt_dice_bit", "mt_tmr_reg")
COPIES = ("copy_a_reg", "copy_b_reg", "copy_c_reg")


def base_module(name):
    return name.lstrip("\\").split("$", 1)[0]


def fail(message):
    print(f"error: {message}", file=sys.stderr)
    sys.exit(1)


def instances(modules, top):
    """Yield (path, module name) of every instance below top, depth first."""
    stack = [("", top)]
    while stack:
        path, name = stack.pop()
        yield path, name
        if base_module(name) in HARDENED:
            continue
        children = []
        for cell_name, cell in modules[name]["cells"].items():
            if cell["type"] in modules:
                hdl = cell.get("attributes", {}).get("hdlname", cell_name)
                child = ".".join(hdl.split())
                children.append((f"{path}.{child}" if path else child, cell["type"]))
        stack.extend(reversed(sorted(children)))


def protected(modules, top):
    rows = []
    for path, name in instances(modules, top):
        kind = base_module(name)
        if kind not in HARDENED:
            continue
        nets = modules[name]["netnames"]
        width = len(modules[name]["ports"]["d"]["bits"])
        for copy in COPIES:
            if copy not in nets or len(nets[copy]["bits"]) != width:
                fail(f"{path}: {copy} is not {width} bits wide")
        if kind == "mt_dice_bit" and width != 1:
            fail(f"{path}: mt_dice_bit with a {width}-bit input")
        for copy in COPIES:
            for bit in range(width):
                rows.append((path.split(".")[0], kind, path, copy, bit, width))
    return rows


def datapath(modules, top, wanted):
    """Rows for the unprotected registers named in the cases file."""
    paths = {path: name for path, name in instances(modules, top)}
    rows = []
    for line in wanted:
        words = line.split("#")[0].split()
        if not words:
            continue
        instance, register, bit = words[0], words[1], int(words[2])
        if instance not in paths:
            fail(f"{instance}: no such instance in the elaborated design")
        nets = modules[paths[instance]]["netnames"]
        if register not in nets:
            fail(f"{instance}.{register}: no such register")
        width = len(nets[register]["bits"])
        if bit >= width:
            fail(f"{instance}.{register}: bit {bit} outside its {width} bits")
        rows.append((instance.split(".")[0], "datapath", instance, register, bit, width))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--elab", required=True, help="JSON of the elaborated design, hierarchy kept")
    parser.add_argument("--top", default="mt_conc")
    parser.add_argument("--out", required=True, help="list of protected copies")
    parser.add_argument("--datapath", help="cases file of unprotected registers (instance register bit)")
    parser.add_argument("--datapath-out", help="list of the unprotected registers")
    args = parser.parse_args()

    with open(args.elab) as handle:
        modules = json.load(handle)["modules"]
    if args.top not in modules:
        fail(f"top module {args.top} missing from {args.elab}")

    rows = protected(modules, args.top)
    if not rows:
        fail("no mt_dice_bit or mt_tmr_reg instance in the elaborated design")
    header = "# unit kind instance register bit width\n"
    with open(args.out, "w") as out:
        out.write(header)
        for row in rows:
            out.write(" ".join(str(word) for word in row) + "\n")
    cells = {kind: len({row[2] for row in rows if row[1] == kind}) for kind in HARDENED}
    print(f"{len(rows)} protected flops: {cells['mt_dice_bit']} mt_dice_bit and "
          f"{cells['mt_tmr_reg']} mt_tmr_reg instances")

    if args.datapath:
        with open(args.datapath) as handle:
            extra = datapath(modules, args.top, handle.read().splitlines())
        with open(args.datapath_out, "w") as out:
            out.write(header)
            for row in extra:
                out.write(" ".join(str(word) for word in row) + "\n")
        print(f"{len(extra)} unprotected datapath flops")


if __name__ == "__main__":
    main()
