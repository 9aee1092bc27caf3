#!/usr/bin/env python3
"""Draw mutant rows for units that have none yet and append them to the table."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

SEED = "mountaintop-conc-mutants-1"
TABLE = "dv/mutants/table.tsv"
COLUMNS = ["id", "unit", "file", "kind", "operator", "test", "old", "new"]

# Units of the block: files, share of the 30 rows, control rows among them, and the
# fastest test that should catch a fault in them, either one name or a list of
# (pattern on the line, test) tried in order. Files follow the instance tree, and
# blocks shared by several units (mt_energy_code) belong to none.
UNITS = {
    "time_base": (["rtl/mt_time_base.v"], 3, 2, "tb_mt_time_base"),
    "link_aligner": (["rtl/mt_link_aligner.v", "rtl/mt_link_lock.v"], 3, 2, "tb_mt_link_aligner"),
    "unpack_calib": (["rtl/mt_unpack_calib.v"], 2, 1, "tb_mt_unpack_calib"),
    "normalizer": (["rtl/mt_normalizer.v", "rtl/mt_reciprocal.v"], 2, 1, "tb_mt_normalizer"),
    "conv_engine": (
        ["rtl/mt_conv_engine.v", "rtl/mt_digit_sum.v", "rtl/mt_booth_recode.v", "rtl/mt_csa_tree.v"], 2, 0,
        "tb_mt_conv_engine"),
    "dense_quant": (["rtl/mt_dense_quant.v"], 2, 1, "tb_mt_dense_quant"),
    "threshold_sel": (["rtl/mt_threshold_sel.v"], 3, 1, "tb_mt_threshold_sel"),
    "best_choice": (["rtl/mt_best_choice.v"], 3, 1, "tb_mt_best_choice"),
    "stc_repeater": (["rtl/mt_stc_repeater.v"], 2, 1, [(r"raw|repeat", "top_repeater"),
                                                       (r"", "top_stc_long")]),
    "payload_buffer": (
        ["rtl/mt_payload_buffer.v", "rtl/mt_record_bounds.v", "rtl/mt_record_cut.v",
         "rtl/mt_population_count.v", "rtl/mt_record_check.v"], 2, 2, "tb_mt_payload_buffer"),
    "packer": (
        ["rtl/mt_packer.v", "rtl/mt_field_place.v", "rtl/mt_field_cover.v", "rtl/mt_crc_tree.v"], 3, 1,
        "tb_mt_packer"),
    "cfg_rad": ([
        "rtl/mt_cfg_rad.v", "rtl/mt_cfg_regs.v", "rtl/mt_cfg_array.v", "rtl/mt_cfg_copy.v",
        "rtl/mt_cfg_active.v", "rtl/mt_cfg_check.v", "rtl/mt_commit_ctrl.v", "rtl/mt_i2c_target.v",
        "rtl/mt_event_counters.v", "rtl/mt_cfg_pattern.v", "rtl/mt_cfg_windows.v", "rtl/mt_cfg_test_regs.v"
    ], 3, 2, "tb_mt_cfg_rad"),
    "pattern_gen": (["rtl/mt_pattern_gen.v"], 0, 0, "tb_mt_pattern_gen"),
    "snapshot": (["rtl/mt_snapshot.v"], 0, 0, "tb_mt_snapshot"),
    # The reset synchronizer of the top level, caught by its block testbench
    "reset_sync": (["rtl/mt_reset_sync.v"], 3, 1, "tb_mt_reset_sync"),
}

# Control logic: a line that names a signal on the d, q or en pin of an mt_tmr_reg
# in its file, a token line bit (tok_*), the reset (a rst* name, or a signal that a
# rst* name is assigned from as it is), or a signal whose name speaks of state, lock,
# commit, count, phase, valid, armed or window. Everything else is datapath.
CONTROL_NAME = re.compile(r"^tok_|^rst|state|lock|commit|count|phase|valid|armed|window")

OPERATORS = [
    "negate_condition", "swap_equality", "swap_relation", "swap_add_sub", "swap_and_or",
    "swap_logical", "constant_off_by_one", "index_off_by_one", "signal_to_zero", "swap_mux_arms",
    "drop_inversion"
]

KEYWORDS = {
    "assign", "always", "begin", "end", "if", "else", "case", "endcase", "default", "for",
    "posedge", "negedge", "or", "and", "not", "generate", "endgenerate", "integer", "genvar"
}
DECLARATIONS = re.compile(r"^(`|(input|output|inout|wire|reg|integer|genvar|localparam|parameter|"
                          r"module|endmodule|function|endfunction)\b)")
BLOCKS = re.compile(r"^((end\s+else\s+begin|else\s+begin|begin|end|else|always|generate|"
                    r"endgenerate|endcase)\b|for\s*\(|case\s*\(|\)\s*;)")
INSTANCE = re.compile(r"^[a-z_]\w*\s*(#\s*\(|\w+\s*\()\s*$")
IDENT = re.compile(r"[A-Za-z_]\w*")
SIZED = re.compile(r"(\d+)'([bdh])([0-9a-fA-F_]+)")


def stream(label, size=1 << 16):
    """A fixed byte stream for shuf --random-source, from the seed and a label."""
    out = bytearray()
    block = 0
    while len(out) < size:
        out += hashlib.sha256(f"{SEED}:{label}:{block}".encode()).digest()
        block += 1
    handle = tempfile.NamedTemporaryFile(delete=False)
    handle.write(bytes(out))
    handle.close()
    return handle.name


def shuffle(items, label):
    source = stream(label)
    try:
        result = subprocess.run(["shuf", f"--random-source={source}"],
                                input="".join(f"{item}\n" for item in items),
                                capture_output=True, text=True, check=True)
    finally:
        os.unlink(source)
    return result.stdout.splitlines()


def code_of(line):
    return line.split("//", 1)[0].rstrip()


def depths(text):
    """Bracket, brace and paren depth before each character of text."""
    square = brace = paren = 0
    out = []
    for char in text:
        if char in "]})":
            square -= char == "]"
            brace -= char == "}"
            paren -= char == ")"
        out.append((square, brace, paren))
        if char in "[{(":
            square += char == "["
            brace += char == "{"
            paren += char == "("
    return out


def assignment_end(code, start):
    """Index just after the assignment operator at depth 0 from start, or None."""
    level = depths(code)
    index = start
    while index < len(code):
        if level[index] == (0, 0, 0):
            if code.startswith("<=", index):
                return index + 2
            if code[index] == "=" and code[index + 1:index + 2] != "=" and \
                    code[index - 1] not in "=!<>":
                return index + 1
        index += 1
    return None


def eligible_lines(path):
    """(line number, text, region start, region kind) of every logic line in a file."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    out = []
    carry = None
    loop_open = 0
    open_braces = 0
    in_function = False
    in_instance = False
    case_depth = 0
    for number, line in enumerate(lines, 1):
        code = code_of(line)
        body = code.strip()
        if not body or body.startswith("/*"):
            continue
        indent = len(code) - len(code.lstrip())
        if in_function:
            in_function = not body.startswith("endfunction")
            continue
        if in_instance:
            in_instance = body != ");"
            continue
        if carry == "loop":
            loop_open += body.count("(") - body.count(")")
            carry = "loop" if loop_open > 0 else None
            continue
        if carry is not None:
            if carry == "assign" and open_braces > 0:
                out.append((number, line, indent, "concatenation"))
            elif carry in ("assign", "condition"):
                out.append((number, line, indent, carry))
            open_braces += body.count("{") - body.count("}")
            if body.endswith(";") or body.endswith("begin") or carry == "condition" and \
                    body.endswith(")"):
                carry = None
            continue
        if re.match(r"function\b", body):
            in_function = True
            continue
        if re.match(r"case\s*\(", body):
            case_depth += 1
            continue
        if re.match(r"endcase\b", body):
            case_depth -= 1
            continue
        if DECLARATIONS.match(body):
            if not body.endswith(";") and not body.startswith(("module", "`", "input", "output")):
                carry = "declaration"
            continue
        if INSTANCE.match(body) and body.split()[0] not in KEYWORDS:
            in_instance = True
            continue
        condition = re.match(r"^(end\s+)?(else\s+)?if\s*\(", body)
        if condition and re.search(r"begin\s*:", body):
            continue
        if condition:
            start = indent + condition.end()
            out.append((number, line, start, "condition_head"))
            if body.count("(") != body.count(")"):
                carry = "condition"
            continue
        if re.match(r"for\s*\(", body):
            loop_open = body.count("(") - body.count(")")
            carry = "loop" if loop_open > 0 else None
            continue
        if BLOCKS.match(body) or body.startswith("."):
            continue
        if case_depth and re.match(r"^[`\w'\s,]+:(?!:)", body):
            label_end = indent + body.index(":") + 1
            after = assignment_end(code, label_end)
            if after is not None:
                out.append((number, line, after, "assign_head"))
            continue
        if body.startswith("assign "):
            after = assignment_end(code, indent + len("assign "))
        else:
            after = assignment_end(code, indent)
        if after is not None:
            out.append((number, line, after, "assign_head"))
            if not body.endswith(";"):
                carry = "assign"
                open_braces = code[after:].count("{") - code[after:].count("}")
    return out


def control_names(path):
    """Names on the d, q and en pins of the mt_tmr_reg instances of a file."""
    with open(path) as handle:
        text = handle.read()
    names = set()
    for instance in re.finditer(r"mt_tmr_reg\s*#\s*\(.*?\)\s*;", text, re.S):
        for pin in re.finditer(r"\.(d|q|en)\s*\((.*?)\)\s*,?\s*$", instance.group(0), re.M):
            names.update(IDENT.findall(pin.group(2)))
    # A reset that leaves the file under a rst* name carries the reset under its own name too
    for alias in re.finditer(r"^\s*assign\s+rst\w*\s*=\s*([A-Za-z_]\w*)\s*;", text, re.M):
        names.add(alias.group(1))
    return names


def is_control(code, names):
    for name in IDENT.findall(code):
        if name in names or CONTROL_NAME.search(name):
            return True
    return False


# Operators. Each takes the code and the start of its region and gives the new code or None.
def binary_at(code, index):
    before = code[:index].rstrip()
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


def negate_condition(code, start, kind):
    if kind != "condition_head":
        return None
    level = depths(code)
    base = level[start - 1][2]
    for index in range(start, len(code)):
        if code[index] == ")" and level[index][2] == base:
            return code[:start] + "!(" + code[start:index] + ")" + code[index:]
    return None


def swap_equality(code, start, kind):
    match = re.compile(r"(?<![=!])(==|!=)(?!=)").search(code, start)
    if not match:
        return None
    new = "!=" if match.group(1) == "==" else "=="
    return code[:match.start()] + new + code[match.end():]


def swap_relation(code, start, kind):
    match = re.compile(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])").search(code, start)
    if not match:
        return None
    new = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
    return code[:match.start()] + new + code[match.end():]


def swap_add_sub(code, start, kind):
    if kind == "concatenation":
        return None
    level = depths(code)
    for index in range(start, len(code)):
        char = code[index]
        if char in "+-" and level[index][:2] == (0, 0) and code[index + 1:index + 2] != ":" and \
                binary_at(code, index):
            return code[:index] + ("-" if char == "+" else "+") + code[index + 1:]
    return None


def swap_and_or(code, start, kind):
    level = depths(code)
    for index in range(start, len(code)):
        char = code[index]
        if char in "&|" and level[index][0] == 0 and code[index + 1:index + 2] not in "&|" and \
                code[index - 1] not in "&|" and binary_at(code, index):
            return code[:index] + ("|" if char == "&" else "&") + code[index + 1:]
    return None


def swap_logical(code, start, kind):
    match = re.compile(r"&&|\|\|").search(code, start)
    if not match:
        return None
    return code[:match.start()] + ("||" if match.group(0) == "&&" else "&&") + code[match.end():]


def constant_off_by_one(code, start, kind):
    if kind == "concatenation":
        return None
    level = depths(code)
    for match in SIZED.finditer(code, start):
        if level[match.start()][:2] != (0, 0):
            continue
        width = int(match.group(1))
        base = {"b": 2, "d": 10, "h": 16}[match.group(2)]
        value = int(match.group(3).replace("_", ""), base)
        value = value + 1 if value + 1 < (1 << width) else value - 1
        digits = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[match.group(2)]
        return code[:match.start()] + f"{width}'{match.group(2)}{digits}" + code[match.end():]
    return None


def index_off_by_one(code, start, kind):
    level = depths(code)
    for match in re.compile(r"([A-Za-z_]\w*)\s*\[([^\[\]:]+)\]").finditer(code, start):
        if level[match.start()][0] != 0:
            continue
        index = match.group(2).strip()
        if re.fullmatch(r"\d+", index):
            value = int(index)
            new = str(value - 1 if value > 0 else value + 1)
        else:
            new = f"{index} - 1"
        return code[:match.start(2)] + new + code[match.end(2):]
    return None


def signal_to_zero(code, start, kind):
    if kind == "concatenation":
        return None
    level = depths(code)
    for match in IDENT.finditer(code, start):
        name = match.group(0)
        if level[match.start()][:2] != (0, 0) or name in KEYWORDS or name.isupper() or \
                code[match.start() - 1:match.start()] in "`'$" or \
                code[match.start() - 1:match.start()].isalnum():
            continue
        end = match.end()
        if code[end:end + 1] == "(":
            continue
        while code[end:end + 1] == "[":
            inner = level[end][0]
            end += 1
            while end < len(code) and not (code[end] == "]" and level[end][0] == inner):
                end += 1
            end += 1
        return code[:match.start()] + "1'b0" + code[end:]
    return None


def swap_mux_arms(code, start, kind):
    level = depths(code)
    for index in range(start, len(code)):
        if code[index] != "?" or level[index][0] != 0:
            continue
        base = level[index]
        colon = next((i for i in range(index + 1, len(code))
                      if code[i] == ":" and level[i] == base), None)
        if colon is None:
            return None
        finish = colon + 1
        while finish < len(code) and code[finish] not in ";,?" and level[finish][2] >= base[2] and \
                not (code[finish] == ")" and level[finish][2] == base[2] - 1):
            finish += 1
        if finish < len(code) and code[finish] == "?":
            return None
        first = code[index + 1:colon].strip()
        second = code[colon + 1:finish].strip()
        if not first or not second or first == second:
            return None
        tail = code[colon + 1:finish]
        trail = tail[len(tail.rstrip()):]
        return f"{code[:index + 1]} {second} : {first}{trail}{code[finish:]}"
    return None


def drop_inversion(code, start, kind):
    level = depths(code)
    for index in range(start, len(code)):
        if code[index] in "~!" and level[index][0] == 0 and code[index + 1:index + 2] != "=":
            return code[:index] + code[index + 1:]
    return None


APPLY = {name: globals()[name] for name in OPERATORS}


def mutate(line, start, kind, label):
    """First operator, in a seeded order, that changes the line: (operator, new line)."""
    code = code_of(line)
    comment = line[len(code):]
    for operator in shuffle(OPERATORS, f"operators:{label}"):
        new = APPLY[operator](code, start, kind)
        if new is not None and new != code:
            return operator, new + comment
    return None, None


def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                fields = line.rstrip("\n").split("\t")
                if fields[0] == "id":
                    continue
                rows.append(dict(zip(COLUMNS, fields)))
    return rows


def test_for(unit, line):
    test = UNITS[unit][3]
    if isinstance(test, str):
        return test
    return next(name for pattern, name in test if re.search(pattern, line))


def draw_unit(unit, first_id, table):
    """New rows that fill the unit up to its share, skipping lines already in the table."""
    files, share, control_quota, _ = UNITS[unit]
    taken = {(row["file"], row["old"]) for row in table}
    existing = [row for row in table if row["unit"] == unit]
    candidates = []
    texts = {}
    for path in files:
        names = control_names(path)
        entries = eligible_lines(path)
        with open(path) as handle:
            counts = {}
            for line in handle.read().splitlines():
                counts[line.strip()] = counts.get(line.strip(), 0) + 1
        for number, line, start, kind in entries:
            if counts[line.strip()] != 1 or (path, line.strip()) in taken:
                continue
            key = f"{path}:{number}"
            texts[key] = (path, line, start, kind, is_control(code_of(line), names))
            candidates.append(key)
    quota = {True: control_quota, False: share - control_quota}
    for row in existing:
        control = row["kind"] == "control"
        if quota[control] > 0:
            quota[control] -= 1
        else:
            quota[not control] = max(quota[not control] - 1, 0)
    available = {kind: sum(1 for key in candidates if texts[key][4] == kind) for kind in quota}
    for kind in quota:
        if available[kind] < quota[kind]:
            print(f"{unit}: only {available[kind]} {'control' if kind else 'datapath'} lines",
                  file=sys.stderr)
            quota[not kind] += quota[kind] - available[kind]
            quota[kind] = available[kind]
    lines = [(unit,) + texts[key] for key in shuffle(candidates, f"lines:{unit}")]
    return pick_rows(lines, quota, first_id)


def pick_rows(lines, quota, first_id):
    """Rows from (unit, path, line, start, kind, control) in the order given, up to the quotas."""
    rows = []
    for unit, path, line, start, kind, control in lines:
        if quota[control] == 0:
            continue
        operator, new = mutate(line, start, kind, f"{path}:{line.strip()}")
        if operator is None:
            continue
        quota[control] -= 1
        rows.append({
            "id": f"M{first_id + len(rows):02d}",
            "unit": unit,
            "file": path,
            "kind": "control" if control else "datapath",
            "operator": operator,
            "test": test_for(unit, line),
            "old": line.strip(),
            "new": new.strip(),
        })
        if quota[True] == 0 and quota[False] == 0:
            break
    return rows


def changed_lines(path, since):
    """Numbers of the lines of path that are new or changed since the commit since."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], capture_output=True,
                          text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(first, first + count))
    return numbers


def draw_changed(units, since, count, control_count, first_id, table):
    """count new rows, control_count of them control, on lines of the units changed since."""
    taken = {(row["file"], row["old"]) for row in table}
    candidates = []
    texts = {}
    for unit in units:
        for path in UNITS[unit][0]:
            names = control_names(path)
            changed = changed_lines(path, since)
            with open(path) as handle:
                counts = {}
                for line in handle.read().splitlines():
                    counts[line.strip()] = counts.get(line.strip(), 0) + 1
            for number, line, start, kind in eligible_lines(path):
                if number not in changed or counts[line.strip()] != 1 or \
                        (path, line.strip()) in taken:
                    continue
                key = f"{path}:{number}"
                texts[key] = (unit, path, line, start, kind, is_control(code_of(line), names))
                candidates.append(key)
    quota = {True: control_count, False: count - control_count}
    lines = [texts[key] for key in shuffle(candidates, f"changed:{since}:{'+'.join(units)}")]
    rows = pick_rows(lines, quota, first_id)
    if len(rows) != count:
        sys.exit(f"only {len(rows)} rows of {count} on the changed lines")
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", help="units to fill up to their share of rows")
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--list", action="store_true", help="print eligible lines and stop")
    parser.add_argument("--changed-since", metavar="COMMIT",
                        help="draw --rows new rows on the units' lines changed since COMMIT")
    parser.add_argument("--rows", type=int, default=6)
    parser.add_argument("--control-rows", type=int, default=3)
    args = parser.parse_args()
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))

    if args.list:
        for unit in args.units:
            for path in UNITS[unit][0]:
                names = control_names(path)
                for number, line, start, kind in eligible_lines(path):
                    control = "control" if is_control(code_of(line), names) else "datapath"
                    print(f"{path}:{number}\t{control}\t{kind}\t{line.strip()}")
        return 0

    rows = read_table(args.table)
    added = []
    if args.changed_since:
        last = max([int(row["id"][1:]) for row in rows] + [0])
        added = draw_changed(args.units, args.changed_since, args.rows, args.control_rows,
                             last + 1, rows)
    for unit in args.units if not args.changed_since else []:
        if unit not in UNITS:
            sys.exit(f"unknown unit {unit}")
        have = sum(1 for row in rows + added if row["unit"] == unit)
        if have >= UNITS[unit][1]:
            print(f"{unit}: has its {have} rows, left as they are")
            continue
        missing = [path for path in UNITS[unit][0] if not os.path.exists(path)]
        if missing:
            sys.exit(f"{unit}: {', '.join(missing)} not built yet")
        last = max([int(row["id"][1:]) for row in rows + added] + [0])
        new_rows = draw_unit(unit, last + 1, rows + added)
        if have + len(new_rows) != UNITS[unit][1]:
            sys.exit(f"{unit}: only {have + len(new_rows)} rows of {UNITS[unit][1]}")
        added += new_rows

    new_file = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if new_file:
            handle.write(
                "# Deliberate test bugs. make mutants applies each row to a copy of rtl/ in the\n"
                "# build folder and runs its test there. They never go into the design itself.\n"
                "# Rows come from dv/mutants/draw.py and are only ever added.\n")
            handle.write("\t".join(COLUMNS) + "\n")
        for row in added:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    for row in added:
        print(f"{row['id']} {row['unit']} {row['kind']} {row['operator']}: {row['old']}  ->  "
              f"{row['new']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
