#!/usr/bin/env python3
"""Check on the elaborated block that every copy flop of a voted cell is read only by that cell's voter,
and that every mismatch output reaches the upset counters' flag registers and nothing else."""

import argparse
import itertools
import json
import sys
from collections import defaultdict

# Cell, its voted output, and the copies the vote reads, each with the flops that feed it
CELLS = {
    "mt_dice_bit": ("q", {"copy_a_reg": [], "copy_b_reg": [], "copy_c_reg": []}),
    "mt_tmr_reg": ("q", {"copy_a_reg": [], "copy_b_reg": [], "copy_c_reg": []}),
    "mt_reset_sync": ("rst_n_sync", {
        "chain_a_sync_reg": ["chain_a_meta_reg"],
        "chain_b_sync_reg": ["chain_b_meta_reg"],
        "chain_c_sync_reg": ["chain_c_meta_reg"],
    }),
}
# Flag registers of the upset counters in the configuration unit: the only logic a mismatch may reach
UPSET_FLAGS = ("u_cfg_rad.u_control_upset", "u_cfg_rad.u_config_block")
UPSET_FLAG_PORT = "d"
# Gates that collect mismatches on their way to the flag registers
COLLECTORS = {"$or", "$reduce_or", "$logic_or", "$reduce_bool"}
FLOPS = {"$dff", "$adff", "$sdff", "$dffe", "$adffe", "$sdffe", "$sdffce", "$aldff", "$aldffe", "$dffsr",
         "$dffsre"}
GATES = {
    "$and": lambda a, b: a & b,
    "$or": lambda a, b: a | b,
    "$xor": lambda a, b: a ^ b,
    "$xnor": lambda a, b: 1 - (a ^ b),
}


def base_name(module):
    return module.lstrip("\\").split("$", 1)[0]


class Cell:
    def __init__(self, name, module):
        self.name = name
        self.module = module
        self.drivers = {}
        self.readers = defaultdict(list)
        for cell_name, cell in module["cells"].items():
            directions = cell.get("port_directions", {})
            for port, bits in cell["connections"].items():
                for index, bit in enumerate(bits):
                    if isinstance(bit, str):
                        continue
                    if directions.get(port, "input" if port not in ("Y", "Q") else "output") == "output":
                        self.drivers[bit] = (cell_name, port, index)
                    else:
                        self.readers[bit].append(cell_name)

    def bits(self, netname):
        return self.module["netnames"][netname]["bits"]

    def port_bits(self, port):
        return self.module["ports"][port]["bits"]

    def cone(self, bits, stop):
        """Cells of the combinational cone behind bits, up to the bits in stop."""
        found, stack = set(), list(bits)
        while stack:
            bit = stack.pop()
            if bit in stop or bit not in self.drivers:
                continue
            cell_name = self.drivers[bit][0]
            cell = self.module["cells"][cell_name]
            if cell["type"] in FLOPS or cell_name in found:
                continue
            found.add(cell_name)
            for port, port_bits in cell["connections"].items():
                if port != "Y":
                    stack.extend(b for b in port_bits if not isinstance(b, str))
        return found

    def value(self, bit, assignment):
        """Value of one bit with the copy bits set, or None where it reads anything else."""
        if isinstance(bit, str):
            return int(bit) if bit in "01" else None
        if bit in assignment:
            return assignment[bit]
        if bit not in self.drivers:
            return None
        cell_name, _, index = self.drivers[bit]
        cell = self.module["cells"][cell_name]
        kind, connections = cell["type"], cell["connections"]
        if kind in GATES:
            a = self.value(connections["A"][index], assignment)
            b = self.value(connections["B"][index], assignment)
            return None if a is None or b is None else GATES[kind](a, b)
        if kind == "$not":
            a = self.value(connections["A"][index], assignment)
            return None if a is None else 1 - a
        if kind in ("$reduce_or", "$reduce_and") and index == 0:
            values = [self.value(b, assignment) for b in connections["A"]]
            if None in values:
                return None
            return int(any(values)) if kind == "$reduce_or" else int(all(values))
        return None


def check_cell(name, module, errors):
    kind = base_name(name)
    voted_port, copies = CELLS[kind]
    cell = Cell(name, module)
    outputs = sorted(port for port, info in module["ports"].items() if info["direction"] == "output")
    if outputs != sorted([voted_port, "mismatch"]):
        errors.append(f"{name}: outputs {outputs}")
        return
    port_bits = set()
    for port in module["ports"]:
        port_bits.update(b for b in cell.port_bits(port) if not isinstance(b, str))

    copy_bits = {copy: cell.bits(copy) for copy in copies}
    feeder_bits = {feeder: cell.bits(feeder) for feeders in copies.values() for feeder in feeders}
    flop_bits = set()
    for cell_name, info in module["cells"].items():
        if info["type"] in FLOPS:
            flop_bits.update(b for b in info["connections"]["Q"] if not isinstance(b, str))
    held_bits = set(itertools.chain(*copy_bits.values(), *feeder_bits.values()))
    if flop_bits != held_bits:
        errors.append(f"{name}: flops other than the copies")
        return
    if held_bits & port_bits:
        errors.append(f"{name}: a copy flop is a port")
        return

    # Readers of each voted copy: the voter and the mismatch gates only
    voted = cell.port_bits(voted_port)
    voter = cell.cone(voted, flop_bits)
    checker = cell.cone(cell.port_bits("mismatch"), flop_bits)
    for copy, bits in copy_bits.items():
        for bit in bits:
            outside = set(cell.readers[bit]) - voter - checker
            if outside:
                errors.append(f"{name}: {copy} read by {sorted(outside)}")
    # A feeder flop is read only by the next state of its own copy
    for copy, feeders in copies.items():
        own = set()
        for info_name, info in module["cells"].items():
            if info["type"] in FLOPS and set(info["connections"]["Q"]) & set(copy_bits[copy]):
                own.add(info_name)
                own |= cell.cone(info["connections"]["D"], flop_bits)
        for feeder in feeders:
            for bit in feeder_bits[feeder]:
                outside = set(cell.readers[bit]) - own
                if outside:
                    errors.append(f"{name}: {feeder} read by {sorted(outside)}")

    # The voted output is the bitwise majority of the three copies
    names = list(copies)
    for index, bit in enumerate(voted):
        for a, b, c in itertools.product((0, 1), repeat=3):
            assignment = {copy_bits[names[0]][index]: a, copy_bits[names[1]][index]: b,
                          copy_bits[names[2]][index]: c}
            if cell.value(bit, assignment) != int(a + b + c >= 2):
                errors.append(f"{name}: {voted_port}[{index}] is not the majority of the copies")
                return
    return kind, len(voted)


def check_mismatch_readers(modules, top_name, errors):
    """Follow every mismatch output forward through the flattened top.

    A bit on the way may be read by a collecting OR gate, whose output is followed in turn, or by the d
    input of an upset flag register, where the way ends. Any other reader (a multiplexer, a compare, a
    flop, another voted cell, a port of the block) is an error, and so is a mismatch that never reaches
    a flag register.
    """
    top = modules.get(top_name)
    if top is None:
        errors.append(f"no top module {top_name}")
        return 0
    readers = defaultdict(list)
    for cell_name, cell in top["cells"].items():
        directions = cell.get("port_directions")
        if directions is None:
            errors.append(f"{top_name}: cell {cell_name} ({cell['type']}) without port directions")
            continue
        for port, bits in cell["connections"].items():
            if directions.get(port) != "output":
                for bit in bits:
                    if not isinstance(bit, str):
                        readers[bit].append((cell_name, port))
    port_bits = {}
    for port, info in top["ports"].items():
        if info["direction"] != "input":
            for bit in info["bits"]:
                port_bits[bit] = port

    flags = set(UPSET_FLAGS)
    found_flags = {name for name in top["cells"] if name in flags}
    for name in sorted(flags - found_flags):
        errors.append(f"{top_name}: no upset flag register {name}")

    sources = [(name, cell) for name, cell in top["cells"].items() if base_name(cell["type"]) in CELLS]
    for source_name, source in sources:
        reached = False
        seen = set()
        stack = [b for b in source["connections"]["mismatch"] if not isinstance(b, str)]
        if len(stack) != len(source["connections"]["mismatch"]):
            errors.append(f"{source_name}: mismatch tied to a constant")
        while stack:
            bit = stack.pop()
            if bit in seen:
                continue
            seen.add(bit)
            if bit in port_bits:
                errors.append(f"{source_name}: mismatch reaches the port {port_bits[bit]}")
            for cell_name, port in readers[bit]:
                cell = top["cells"][cell_name]
                if cell_name in flags and port == UPSET_FLAG_PORT:
                    reached = True
                elif cell["type"] in COLLECTORS:
                    stack.extend(b for b in cell["connections"]["Y"] if not isinstance(b, str))
                else:
                    errors.append(f"{source_name}: mismatch read by {cell_name} ({cell['type']}, port {port})")
        if not reached:
            errors.append(f"{source_name}: mismatch reaches no upset flag register")
    return len(sources)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("elab", help="JSON of the elaborated block, flattened but for the voted cells")
    parser.add_argument("--top", default="mt_conc")
    options = parser.parse_args()
    try:
        with open(options.elab) as handle:
            modules = json.load(handle)["modules"]
    except (OSError, ValueError, KeyError) as error:
        print(f"error: cannot read the netlist {options.elab}: {error}")
        return 1

    errors = []
    counts = defaultdict(lambda: [0, 0])
    for name, module in modules.items():
        if base_name(name) in CELLS:
            result = check_cell(name, module, errors)
            if result:
                counts[result[0]][0] += 1
                counts[result[0]][1] += result[1]
    for kind in CELLS:
        if counts[kind][0] == 0:
            errors.append(f"no {kind} found")
    sources = check_mismatch_readers(modules, options.top, errors)
    if sources == 0:
        errors.append(f"no voted cell in {options.top}")
    for error in errors[:20]:
        print(f"error: {error}")
    if errors:
        print(f"{len(errors)} errors")
        return 1
    summary = ", ".join(f"{kind} {count} ({bits} voted bits)" for kind, (count, bits) in counts.items())
    print(f"every copy flop is read only by its own voter and mismatch gates: {summary}; "
          f"the mismatch of each of the {sources} cells reaches only {' and '.join(UPSET_FLAGS)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
