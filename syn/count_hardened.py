#!/usr/bin/env python3
"""Check that every hardened cell keeps its three copies in a synthesized or routed netlist."""

import argparse
import gzip
import json
import re
import sys

HARDENED = ("mt_dice_bit", "mt_tmr_reg")
COPIES = ("copy_a_reg", "copy_b_reg", "copy_c_reg")


def base_module(name):
    # Elaborated names carry the instance after '$'; netlist variants carry
    # '__hash' and '$N' suffixes
    name = name.lstrip("\\")
    name = name.split("$", 1)[0]
    return re.sub(r"__[0-9a-f]+$", "", name)


def fail(message):
    print(f"error: {message}")
    sys.exit(1)


def liberty_flops(lib_files):
    """Names of cells that hold an ff group."""
    flops = set()
    cell_re = re.compile(r"^\s*cell\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)")
    ff_re = re.compile(r"^\s*ff\s*\(")
    for path in lib_files:
        opener = gzip.open if path.endswith(".gz") else open
        current = None
        with opener(path, "rt") as handle:
            for line in handle:
                match = cell_re.match(line)
                if match:
                    current = match.group(1)
                elif current and ff_re.match(line):
                    flops.add(current)
    if not flops:
        fail("no flip-flop cells found in the Liberty files")
    return flops


def rtl_expected(elab_json, top):
    """Map instance path -> (module, expected flops) from the elaborated RTL."""
    with open(elab_json) as handle:
        modules = json.load(handle)["modules"]
    if top not in modules:
        fail(f"top module {top} missing from {elab_json}")

    expected = {}

    def walk(module_name, path):
        module = modules[module_name]
        kind = base_module(module_name)
        if kind in HARDENED:
            nets = module["netnames"]
            width = len(module["ports"]["d"]["bits"])
            for copy in COPIES:
                if copy not in nets or len(nets[copy]["bits"]) != width:
                    fail(f"{path}: {copy} is not {width} bits wide in the RTL")
            if kind == "mt_dice_bit" and width != 1:
                fail(f"{path}: mt_dice_bit with a {width}-bit input")
            expected[path] = (kind, 3 * width)
            return
        for cell_name, cell in module["cells"].items():
            if cell["type"] in modules:
                hdl = cell.get("attributes", {}).get("hdlname", cell_name)
                child = ".".join(hdl.split()) if hdl else cell_name
                walk(cell["type"], f"{path}.{child}" if path else child)

    walk(top, "")
    return expected


def netlist_counts(netlist, top, flops):
    """Map instance path -> (module, flops) for every kept hardened instance."""
    module_re = re.compile(r"^module\s+(\S+?)\s*\(")
    instance_re = re.compile(r"^\s+(\\?\S+)\s+(\\\S+|[A-Za-z_][\w$\[\]\.]*)\s*\($")
    cells = {}
    current = None
    with open(netlist) as handle:
        for line in handle:
            match = module_re.match(line)
            if match:
                current = match.group(1)
                cells[current] = []
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            if current is not None:
                match = instance_re.match(line)
                if match:
                    cells[current].append((match.group(1), match.group(2).lstrip("\\")))
    if top not in cells:
        fail(f"top module {top} missing from {netlist}")

    flop_total = {}

    def count(module_name):
        if module_name not in flop_total:
            total = 0
            for cell_type, _ in cells[module_name]:
                if cell_type in flops:
                    total += 1
                elif cell_type in cells:
                    total += count(cell_type)
            flop_total[module_name] = total
        return flop_total[module_name]

    found = {}

    def walk(module_name, path):
        for cell_type, name in cells[module_name]:
            if cell_type not in cells:
                continue
            child = f"{path}.{name}" if path else name
            kind = base_module(cell_type)
            if kind in HARDENED:
                found[child] = (kind, count(cell_type))
            else:
                walk(cell_type, child)

    walk(top, "")
    return found


def flat_counts(netlist, top, flops, expected):
    """The same map for a flat netlist, whose instance names carry the path up to a '/'."""
    module_re = re.compile(r"^module\s+(\S+?)\s*\(")
    instance_re = re.compile(r"^\s+(\S+)\s+(\\\S+|[A-Za-z_][\w$\[\]\.]*)\s*\(")
    modules = []
    found = {}
    current = None
    with open(netlist) as handle:
        for line in handle:
            match = module_re.match(line)
            if match:
                current = match.group(1)
                modules.append(current)
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            if current != top:
                continue
            match = instance_re.match(line)
            if not match or match.group(1) not in flops:
                continue
            name = match.group(2).lstrip("\\")
            parent = ".".join(name.split("/")[:-1])
            if parent in expected:
                kind, count = found.get(parent, (expected[parent][0], 0))
                found[parent] = (kind, count + 1)
            elif re.match(r"copy_[abc]_reg", name.split("/")[-1]):
                kind, count = found.get(parent, ("unknown", 0))
                found[parent] = (kind, count + 1)
    if top not in modules:
        fail(f"top module {top} missing from {netlist}")
    if len(modules) != 1:
        fail(f"{netlist} holds {len(modules)} modules, not one flat module")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--top", default="mt_conc")
    parser.add_argument("--elab", required=True, help="JSON hierarchy of the elaborated RTL")
    parser.add_argument("--netlist", required=True, help="gate netlist, hierarchical unless --flat")
    parser.add_argument("--lib", nargs="+", required=True, help="Liberty files of the netlist")
    parser.add_argument("--flat", action="store_true", help="the netlist is one flat module (routed)")
    args = parser.parse_args()

    expected = rtl_expected(args.elab, args.top)
    # A unit may hold no hardened cell, but the whole block must
    if not expected and args.top == "mt_conc":
        fail("no mt_dice_bit or mt_tmr_reg instance in the elaborated RTL")
    if args.flat:
        found = flat_counts(args.netlist, args.top, liberty_flops(args.lib), expected)
    else:
        found = netlist_counts(args.netlist, args.top, liberty_flops(args.lib))

    # Matched by path, so a dropped copy, a merged instance and a flattened one all show
    errors = []
    for path in sorted(set(expected) - set(found)):
        errors.append(f"{path}: in the RTL, not a kept instance of the netlist")
    for path in sorted(set(found) - set(expected)):
        errors.append(f"{path}: in the netlist, not in the RTL")
    for path in sorted(set(expected) & set(found)):
        if expected[path][0] != found[path][0]:
            errors.append(f"{path}: {expected[path][0]} in the RTL, {found[path][0]} in the netlist")
        elif expected[path][1] != found[path][1]:
            errors.append(f"{path}: {found[path][1]} flops, {expected[path][1]} expected")

    print(f"{'cell':<12} {'RTL instances':>14} {'RTL bits x3':>12} {'netlist instances':>18} {'netlist flops':>14}")
    for kind in HARDENED:
        rtl = [flops for k, flops in expected.values() if k == kind]
        net = [flops for k, flops in found.values() if k == kind]
        print(f"{kind:<12} {len(rtl):>14} {sum(rtl):>12} {len(net):>18} {sum(net):>14}")
    rtl_total = sum(flops for _, flops in expected.values())
    net_total = sum(flops for _, flops in found.values())
    print(f"{'total':<12} {len(expected):>14} {rtl_total:>12} {len(found):>18} {net_total:>14}")

    if errors:
        for line in errors[:40]:
            print(f"error: {line}")
        if len(errors) > 40:
            print(f"error: {len(errors) - 40} more")
        print(f"FAIL hardened copies: {len(errors)} instances differ")
        sys.exit(1)
    print("PASS hardened copies: three flops per RTL bit in every instance")


if __name__ == "__main__":
    main()
