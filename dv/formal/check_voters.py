#!/usr/bin/env python3
"""Check on the elaborated block that every copy flop of a voted cell is read only by that cell's voter,
and that every mismatch output reaches, through OR gates alone, the upset counters' flag registers and
the upset report stage of its own region, and nothing else. The report's stage 2 must reach only the
packer's accumulator."""

import argparse
import itertools
import json
import sys
from collections import defaultdict

# Cell, its voted output, and the copies the vote reads, each with the flops that feed it. The reset
# synchronizer also has settle flops, second stage with its first stage, which only gate its mismatch.
CELLS = {
    "mt_dice_bit": ("q", {"copy_a_reg": [], "copy_b_reg": [], "copy_c_reg": []}),
    "mt_tmr_reg": ("q", {"copy_a_reg": [], "copy_b_reg": [], "copy_c_reg": []}),
    "mt_reset_sync": ("rst_n_sync", {
        "chain_a_sync_reg": ["chain_a_meta_reg"],
        "chain_b_sync_reg": ["chain_b_meta_reg"],
        "chain_c_sync_reg": ["chain_c_meta_reg"],
    }),
}
SETTLE = {
    "mt_reset_sync": {
        "settle_a_second_reg": "settle_a_first_reg",
        "settle_b_second_reg": "settle_b_first_reg",
        "settle_c_second_reg": "settle_c_first_reg",
    },
}

# Registers in the configuration unit that a mismatch may reach, all at their d input: the two upset
# counters' flag registers, and stage 1 of the upset report (region 0 shares the configuration flag)
CONFIG_FLAG = "u_cfg_rad.u_config_block"
CONTROL_FLAG = "u_cfg_rad.u_control_upset"
REGION_STAGE = "u_cfg_rad.u_region_upset"
REPORT_STAGE = "u_cfg_rad.u_report_upset"
UPSET_FLAGS = (CONFIG_FLAG, CONTROL_FLAG, REGION_STAGE, REPORT_STAGE)
UPSET_FLAG_PORT = "d"
REPORT_REGIONS = 4
# The only register that reads the report's stage 2
REPORT_ACCUMULATOR = "u_packer.report_acc_reg"

# Report region of each voted cell by its place in the block. Every mt_dice_bit is region 0.
CONFIG_REGION = 0
REGION_PLACES = (
    ("u_reset_sync", 1),
    ("u_time_base.", 1),
    ("u_link_aligner.", 2),
    ("u_pattern_gen.", 2),
    ("u_payload_buffer.", 3),
    ("u_packer.", 3),
    ("u_snapshot.", 3),
    ("u_cfg_rad.", 3),
)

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


def netlist_key(name, module):
    """The parts of a cell's module that check_cell reads. Cell names only tell cells apart, and
    elaboration numbers them across the whole block, so they are left out."""
    cells = sorted(json.dumps([cell["type"], cell["connections"], cell.get("port_directions", {})],
                              sort_keys=True) for cell in module["cells"].values())
    netnames = {netname: net["bits"] for netname, net in module["netnames"].items()}
    return json.dumps([base_name(name), module["ports"], cells, netnames], sort_keys=True)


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
    settle = SETTLE.get(kind, {})
    settle_bits = {flop: cell.bits(flop) for pair in settle.items() for flop in pair}
    flop_bits = set()
    for cell_name, info in module["cells"].items():
        if info["type"] in FLOPS:
            flop_bits.update(b for b in info["connections"]["Q"] if not isinstance(b, str))
    held_bits = set(itertools.chain(*copy_bits.values(), *feeder_bits.values(), *settle_bits.values()))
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

    # Settle flops: the first stage loads the voted output and feeds only its own second stage and
    # the mismatch gates, the second stage feeds only the mismatch gates
    for second, first in settle.items():
        loads = {info_name: info for info_name, info in module["cells"].items()
                 if info["type"] in FLOPS and set(info["connections"]["Q"]) & set(settle_bits[second])}
        own = set(loads)
        for info in loads.values():
            own |= cell.cone(info["connections"]["D"], flop_bits)
        for info_name, info in module["cells"].items():
            if info["type"] in FLOPS and set(info["connections"]["Q"]) & set(settle_bits[first]):
                if info["connections"]["D"] != voted:
                    errors.append(f"{name}: {first} does not load {voted_port}")
        for bit in settle_bits[first]:
            outside = set(cell.readers[bit]) - own - checker
            if outside:
                errors.append(f"{name}: {first} read by {sorted(outside)}")
        for bit in settle_bits[second]:
            outside = set(cell.readers[bit]) - checker
            if outside:
                errors.append(f"{name}: {second} read by {sorted(outside)}")

    # The voted output is the bitwise majority of the three copies, and the mismatch is high exactly
    # when the copies of a bit are not all equal
    names = list(copies)
    mismatch = cell.port_bits("mismatch")[0]
    for index, bit in enumerate(voted):
        for a, b, c in itertools.product((0, 1), repeat=3):
            assignment = {copy_bits[names[0]][index]: a, copy_bits[names[1]][index]: b,
                          copy_bits[names[2]][index]: c}
            if cell.value(bit, assignment) != int(a + b + c >= 2):
                errors.append(f"{name}: {voted_port}[{index}] is not the majority of the copies")
                return
            if settle:
                continue
            for other in range(len(voted)):
                if other != index:
                    assignment.update({copy_bits[copy][other]: 0 for copy in names})
            if cell.value(mismatch, assignment) != int(not a == b == c):
                errors.append(f"{name}: mismatch is not the disagreement of the copies of bit {index}")
                return

    # With settle flops, the copies' disagreement counts only once the second stages vote high, and
    # any disagreement among the settle flops counts at once
    if settle:
        seconds = list(settle)
        firsts = [settle[second] for second in seconds]
        flops = [copy_bits[copy][0] for copy in names] + [settle_bits[flop][0] for flop in seconds + firsts]
        for values in itertools.product((0, 1), repeat=len(flops)):
            chains, second_values, first_values = values[0:3], values[3:6], values[6:9]
            settled = sum(second_values) >= 2
            expected = (len(set(chains)) > 1 and settled) or len(set(second_values)) > 1 or \
                len(set(first_values)) > 1
            if cell.value(mismatch, dict(zip(flops, values))) != int(expected):
                errors.append(f"{name}: mismatch is not the settled disagreement of the chains and settle flops")
                return
    return kind, len(voted)


def region_of(cell_name, kind):
    if kind == "mt_dice_bit":
        return CONFIG_REGION
    for place, region in REGION_PLACES:
        if cell_name == place or cell_name.startswith(place):
            return region
    return None


def report_stage_regions(top, drivers, errors):
    """Bit of the report's stage 1 that feeds each report bit, from the d input of stage 2.

    Bit 0 must be an OR of every bit of the configuration flag register, and bit r of 1 to 3 one bit of
    stage 1 as it is. Both stages and the two flag registers must load every cycle.
    """
    for name in UPSET_FLAGS:
        if name in top["cells"] and top["cells"][name]["connections"].get("en") != ["1"]:
            errors.append(f"{name}: does not load every cycle")
    report_d = top["cells"][REPORT_STAGE]["connections"][UPSET_FLAG_PORT]
    region_q = top["cells"][REGION_STAGE]["connections"]["q"]
    config_q = top["cells"][CONFIG_FLAG]["connections"]["q"]
    if len(report_d) != REPORT_REGIONS:
        errors.append(f"{REPORT_STAGE}: {len(report_d)} bits, not {REPORT_REGIONS}")
        return {}

    # Bit 0: an OR tree over the configuration flags alone
    leaves, stack = set(), [report_d[CONFIG_REGION]]
    while stack:
        bit = stack.pop()
        if bit in config_q:
            leaves.add(bit)
            continue
        driver = drivers.get(bit)
        cell = top["cells"][driver[0]] if driver else None
        if cell is None or cell["type"] not in COLLECTORS:
            errors.append(f"{REPORT_STAGE}: report bit {CONFIG_REGION} is not an OR of {CONFIG_FLAG}")
            break
        stack.extend(b for port, bits in cell["connections"].items() if port != "Y" for b in bits)
    if leaves != set(config_q):
        errors.append(f"{REPORT_STAGE}: report bit {CONFIG_REGION} does not read every bit of {CONFIG_FLAG}")

    stage_bit = {}
    for region in range(REPORT_REGIONS):
        if region != CONFIG_REGION:
            if report_d[region] in region_q:
                stage_bit[region] = region_q.index(report_d[region])
            else:
                errors.append(f"{REPORT_STAGE}: report bit {region} is not a bit of {REGION_STAGE}")
    return stage_bit


def check_report_readers(top, readers, errors):
    """The report's stage 1 feeds only stage 2, and stage 2 through any logic only the packer's accumulator."""
    for bit in top["cells"][REGION_STAGE]["connections"]["q"]:
        outside = [name for name, port in readers[bit] if (name, port) != (REPORT_STAGE, UPSET_FLAG_PORT)]
        if outside:
            errors.append(f"{REGION_STAGE}: q read by {sorted(outside)}")
    accumulator = set(top["netnames"].get(REPORT_ACCUMULATOR, {}).get("bits", []))
    if not accumulator:
        errors.append(f"no register {REPORT_ACCUMULATOR}")
    reached, seen, found = False, set(), set()
    stack = list(top["cells"][REPORT_STAGE]["connections"]["q"])
    while stack:
        bit = stack.pop()
        if bit in seen or isinstance(bit, str):
            continue
        seen.add(bit)
        for name, port in readers[bit]:
            cell = top["cells"][name]
            if cell["type"] in FLOPS:
                if set(cell["connections"]["Q"]) <= accumulator:
                    reached = True
                else:
                    found.add(f"{REPORT_STAGE}: q reaches the register {name}")
            elif base_name(cell["type"]) in CELLS:
                found.add(f"{REPORT_STAGE}: q reaches the voted cell {name}")
            else:
                directions = cell["port_directions"]
                stack.extend(b for out, bits in cell["connections"].items()
                             if directions.get(out) == "output" for b in bits)
    errors.extend(sorted(found))
    if not reached:
        errors.append(f"{REPORT_STAGE}: q does not reach {REPORT_ACCUMULATOR}")


def check_mismatch_readers(modules, top_name, errors):
    """Follow every mismatch output forward through the flattened top.

    A bit on the way may be read by a collecting OR gate, whose output is followed in turn, or by the d
    input of an upset flag register or a report stage, where the way ends. Any other reader (a
    multiplexer, a compare, a flop, another voted cell, a port of the block) is an error. A mismatch of
    region 0 must reach the configuration flags and nothing else; one of regions 1 to 3 the control
    flag and exactly its own bit of the report's stage 1.
    """
    top = modules.get(top_name)
    if top is None:
        errors.append(f"no top module {top_name}")
        return 0, {}
    readers = defaultdict(list)
    drivers = {}
    for cell_name, cell in top["cells"].items():
        directions = cell.get("port_directions")
        if directions is None:
            errors.append(f"{top_name}: cell {cell_name} ({cell['type']}) without port directions")
            continue
        for port, bits in cell["connections"].items():
            for index, bit in enumerate(bits):
                if isinstance(bit, str):
                    continue
                if directions.get(port) == "output":
                    drivers[bit] = (cell_name, port, index)
                else:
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
    if found_flags != flags:
        return 0, {}
    stage_bit = report_stage_regions(top, drivers, errors)
    check_report_readers(top, readers, errors)

    sources = [(name, cell) for name, cell in top["cells"].items() if base_name(cell["type"]) in CELLS]
    per_region = defaultdict(int)
    for source_name, source in sources:
        region = region_of(source_name, base_name(source["type"]))
        if region is None:
            errors.append(f"{source_name}: in no report region")
            continue
        per_region[region] += 1
        reached = defaultdict(set)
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
                    reached[cell_name].add(cell["connections"][port].index(bit))
                elif cell["type"] in COLLECTORS:
                    stack.extend(b for b in cell["connections"]["Y"] if not isinstance(b, str))
                else:
                    errors.append(f"{source_name}: mismatch read by {cell_name} ({cell['type']}, port {port})")

        # Stage 2 of the report takes stage 1 and the configuration flags, never a mismatch, because a
        # mismatch there would reach the packer a cycle early
        if region == CONFIG_REGION:
            expected = {CONFIG_FLAG}
        else:
            expected = {CONTROL_FLAG, REGION_STAGE}
            if region in stage_bit and reached.get(REGION_STAGE, set()) - {stage_bit[region]}:
                errors.append(f"{source_name}: mismatch of region {region} reaches the report bits of "
                              f"other regions")
            if region in stage_bit and stage_bit[region] not in reached.get(REGION_STAGE, set()):
                errors.append(f"{source_name}: mismatch misses its report bit {region}")
        if set(reached) != expected:
            errors.append(f"{source_name}: mismatch of region {region} reaches {sorted(reached) or 'nothing'}, "
                          f"not {sorted(expected)}")
    return len(sources), dict(per_region)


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

    # The elaboration gives every instance a module of its own, mostly the same netlist thousands of
    # times, so a clean result is kept per netlist. A cell with errors is always checked by name.
    errors = []
    counts = defaultdict(lambda: [0, 0])
    clean = {}
    for name, module in modules.items():
        if base_name(name) in CELLS:
            key = netlist_key(name, module)
            result = clean.get(key)
            if result is None:
                found = len(errors)
                result = check_cell(name, module, errors)
                if result and len(errors) == found:
                    clean[key] = result
            if result:
                counts[result[0]][0] += 1
                counts[result[0]][1] += result[1]
    for kind in CELLS:
        if counts[kind][0] == 0:
            errors.append(f"no {kind} found")
    sources, per_region = check_mismatch_readers(modules, options.top, errors)
    for region in range(REPORT_REGIONS):
        if sources and not per_region.get(region):
            errors.append(f"no voted cell in report region {region}")
    if sources == 0:
        errors.append(f"no voted cell in {options.top}")
    for error in errors[:20]:
        print(f"error: {error}")
    if errors:
        print(f"{len(errors)} errors")
        return 1
    summary = ", ".join(f"{kind} {count} ({bits} voted bits)" for kind, (count, bits) in counts.items())
    regions = ", ".join(f"{per_region[region]} in region {region}" for region in sorted(per_region))
    print(f"every copy flop is read only by its own voter and mismatch gates: {summary}; "
          f"the mismatch of each of the {sources} cells ({regions}) reaches through OR gates only "
          f"{CONFIG_FLAG} in region 0, and {CONTROL_FLAG} and its own bit of {REGION_STAGE} in regions "
          f"1 to 3; the report's stage 2 reaches only {REPORT_ACCUMULATOR}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
