#!/usr/bin/env python3
"""List every copy flop of the hardened cells in the elaborated mt_conc."""

import argparse
import json
import sys

HARDENED = ("mt_dice_bit", "mt_tmr_reg")
# The reset synchronizer's chains and settle flops are voted too, and report
# like the hardened cells
RESET_SYNC = "mt_reset_sync"
COPIES = ("copy_a_reg", "copy_b_reg", "copy_c_reg")
# Wrappers whose flops are a RAM macro or a synchronizer after synthesis, not datapath
WRAPPERS = ("mt_ram_1r1w", "mt_ram_macro", "mt_ram_1rw", "mt_ram_1rw_macro", "mt_sync", "mt_reset_sync")
FLOP_CELLS = ("$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff", "$aldffe")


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


def register_bits(module):
    """Register name, bit and width of every net bit that a net ending in _reg carries."""
    owner = {}
    for net, info in module["netnames"].items():
        if info.get("hide_name") or not net.endswith("_reg"):
            continue
        for bit, signal in enumerate(info["bits"]):
            if isinstance(signal, int):
                owner.setdefault(signal, []).append((net, bit, len(info["bits"])))
    return owner


def reset_sync(modules, top):
    """Rows for the flops of every reset synchronizer, outside its hardened cells.

    The last column gives the cycles, after the one whose edge sees the flip,
    in which the synchronizer shows a mismatch. A flop that loads a constant
    is the first of its chain and is not compared itself, so its flip shows
    only one cycle later, in the next flop. Another flop that feeds a flop
    directly shows its flip in both cycles (a first settle flop). Every other
    flop shows it in its own cycle only.
    """
    rows = []
    for path, name in instances(modules, top):
        if base_module(name) != RESET_SYNC:
            continue
        module = modules[name]
        owner = register_bits(module)
        flops = [cell for cell in module["cells"].values() if cell["type"] in FLOP_CELLS]
        loaded = {signal for cell in flops for signal in cell["connections"]["D"] if isinstance(signal, int)}
        for cell in flops:
            data = cell["connections"]["D"]
            for index, signal in enumerate(cell["connections"]["Q"]):
                names = owner.get(signal, [])
                if len(names) != 1:
                    fail(f"{path}: flop output {signal} drives {len(names)} registers")
                register, bit, width = names[0]
                if isinstance(data[index], str):
                    cycles = "1"
                elif signal in loaded:
                    cycles = "0,1"
                else:
                    cycles = "0"
                rows.append((path.split(".")[0], RESET_SYNC, path, register, bit, width, cycles))
    return sorted(rows, key=lambda row: (row[2], row[3], row[4]))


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


def unprotected(modules, top):
    """Rows for every flop bit outside the hardened cells and the wrappers.

    A flop bit is named by the register (a net ending in _reg) that its
    output drives, so that the testbench can force it.
    """
    rows = []
    skipped = 0
    for path, name in instances(modules, top):
        kind = base_module(name)
        if kind in HARDENED or not path:
            continue
        module = modules[name]
        owner = register_bits(module)
        for cell in module["cells"].values():
            if cell["type"] not in FLOP_CELLS:
                continue
            if kind in WRAPPERS:
                skipped += len(cell["connections"]["Q"])
                continue
            for signal in cell["connections"]["Q"]:
                names = owner.get(signal, [])
                if len(names) != 1:
                    fail(f"{path}: flop output {signal} drives {len(names)} registers")
                register, bit, width = names[0]
                rows.append((path.split(".")[0], "datapath", path, register, bit, width))
    return sorted(rows, key=lambda row: (row[2], row[3], row[4])), skipped


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--elab", required=True, help="JSON of the elaborated design, hierarchy kept")
    parser.add_argument("--top", default="mt_conc")
    parser.add_argument("--out", required=True, help="list of protected copies")
    parser.add_argument("--datapath", help="cases file of unprotected registers (instance register bit)")
    parser.add_argument("--datapath-out", help="list of the unprotected registers")
    parser.add_argument("--unprotected-out", help="list of every flop bit outside the hardened cells and wrappers "
                        "(the elaborated JSON must keep its flop cells)")
    args = parser.parse_args()

    with open(args.elab) as handle:
        modules = json.load(handle)["modules"]
    if args.top not in modules:
        fail(f"top module {args.top} missing from {args.elab}")

    rows = protected(modules, args.top)
    if not rows:
        fail("no mt_dice_bit or mt_tmr_reg instance in the elaborated design")
    synchronizer = reset_sync(modules, args.top)
    if not synchronizer:
        fail(f"no flop of an {RESET_SYNC} instance in the elaborated design")
    rows += synchronizer
    header = "# unit kind instance register bit width\n"
    with open(args.out, "w") as out:
        out.write(header)
        for row in rows:
            out.write(" ".join(str(word) for word in row) + "\n")
    cells = {kind: len({row[2] for row in rows if row[1] == kind}) for kind in HARDENED}
    print(f"{len(rows)} protected flops: {cells['mt_dice_bit']} mt_dice_bit and "
          f"{cells['mt_tmr_reg']} mt_tmr_reg instances, {len(synchronizer)} flops of the reset synchronizer "
          f"({sum(row[6] == '1' for row in synchronizer)} first of their chains, "
          f"{sum(row[6] == '0,1' for row in synchronizer)} feeding another flop)")

    if args.datapath:
        with open(args.datapath) as handle:
            extra = datapath(modules, args.top, handle.read().splitlines())
        with open(args.datapath_out, "w") as out:
            out.write(header)
            for row in extra:
                out.write(" ".join(str(word) for word in row) + "\n")
        print(f"{len(extra)} unprotected datapath flops")

    if args.unprotected_out:
        rows, skipped = unprotected(modules, args.top)
        if not rows:
            fail("no flop cell outside the hardened cells: was the JSON written with its flops?")
        with open(args.unprotected_out, "w") as out:
            out.write(header)
            for row in rows:
                out.write(" ".join(str(word) for word in row) + "\n")
        print(f"{len(rows)} unprotected flops, {skipped} more in RAM and synchronizer wrappers left out")


if __name__ == "__main__":
    main()
