#!/usr/bin/env python3
"""Line, branch and cover-point figures of the RTL from a merged Verilator coverage file."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent.parent
RTL_LIST = REPO / "rtl" / "mt_conc.f"
COVER_FILE = "mt_conc_cover.sv"
TARGET = 90.0

# Cover properties of topology B in the unit checkers, by checker file and label.
# Every build with --coverage-user that binds the checker adds to them: the
# top-level build and the conv and dense unit testbenches. The nine digit
# points of each checker come from the macro MT_BOOTH_DIGIT_COVERS of the shared
# include mt_booth_digit.svh; Verilator files a point of a macro under the file
# and line where the macro is used, so they are keyed by the checker's file.
# The two clamp points are each checker's own.
DIGIT_POINTS = ["c_low_minus_two", "c_low_minus_one", "c_low_zero", "c_low_plus_one",
                "c_high_minus_two", "c_high_minus_one", "c_high_zero", "c_high_plus_one",
                "c_high_plus_two"]
CLAMP_POINTS = ["c_clamp_below", "c_clamp_above"]
CHECKER_POINTS = {
    "mt_conv_engine_checker.sv": DIGIT_POINTS + CLAMP_POINTS,
    "mt_dense_quant_checker.sv": DIGIT_POINTS + CLAMP_POINTS,
}
# A point filed under the shared include could belong to either checker, so it
# fails as a stray rather than being dropped
SHARED_CHECKER_FILES = {"mt_booth_digit.svh"}

# Cover points of the test plan in the top-level testbench, as group.point.bin.
# Verilator names the bins of a bin array by their index from 0, not by value.
# The coverage build of the top level has the default MAX_LINKS.
TOP_MAX_LINKS = 13
MODE_BINS = ["encoder", "threshold_sum", "best_choice", "super_cell", "repeater", "encoder_b", "auto", "auto_b"]
TOP_POINTS = (
    [f"cg_frame_mode.mode.{mode}" for mode in MODE_BINS]
    + [f"cg_mode_change.mode_change.{a}_to_{b}" for a in MODE_BINS for b in MODE_BINS if a != b]
    + [f"cg_field.{point}.kind[{k}]" for point in ("enabled", "at_top_edge") for k in range(9)]
    + [f"cg_crc.{half}.links[{index}]" for half in ("low_half", "high_half") for index in range(TOP_MAX_LINKS)]
    + ["cg_crc.field.disabled"]
    + ["cg_table.out_links.one", "cg_table.out_links.max_links"]
    + [f"cg_table.latent_width.width[{index}]" for index in range(7)]
    + ["cg_table.bc_n.one", "cg_table.bc_n.sixteen"]
    + [f"cg_strobe.strobe.{event}" for event in ("missing", "off_phase", "doubled", "relock_late", "relock_early")]
    + [f"cg_fast_command.fast_command.{command}" for command in
       ("idle", "crossing_reset", "orbit_reset", "input_link_reset", "output_link_reset", "invalid")]
    + [f"cg_link.{point}.link[{link}]" for point in ("lock", "loss") for link in range(12)]
    + [f"cg_buffer.buffer.{event}" for event in
       ("record_cut", "full", "discard_leave_mode", "discard_table_change", "discard_output_link_reset")]
    + [f"cg_config.config_event.{event}" for event in
       ("commit_accepted", "commit_rejected_target", "commit_rejected_check", "commit_cancelled",
        "write_held_in_window", "i2c_write", "i2c_read", "i2c_refused", "upset_config_counted",
        "upset_control_counted")]
    + [f"cg_auto_frame.{point}.{mode}" for point in ("record_frame", "latents_frame") for mode in ("auto", "auto_b")]
    + [f"cg_auto_limit.occupancy.{bin}" for bin in ("limit_minus_one", "limit", "limit_plus_one")]
    + [f"cg_auto_upset.record_upset.{bin}" for bin in ("count_and_length_disagree", "longer_than_p")]
    + [f"cg_frame_count.counted.{bin}" for bin in
       ("link_error", "zero_sum", "truncation", "strobe_error", "self_check_hit")]
    + [f"cg_report.report.{bin}" for bin in
       ("configuration", "time_base", "link_aligner", "control", "two_regions", "across_training")]
    + [f"cg_pattern.length.code[{code}]" for code in range(5)]
    + [f"cg_pattern.slip.{bin}" for bin in ("zero", "one", "middle", "top")]
    + ["cg_pattern.header.as_stored", "cg_pattern.header.replaced"]
    + ["cg_pattern.links.mixed", "cg_pattern.links.all_twelve"]
    + [f"cg_snapshot_trigger.input_words.{kind}" for kind in ("crossing", "link", "manual")]
    + [f"cg_snapshot_trigger.output_frames.{kind}" for kind in
       ("crossing", "link_error", "zero_sum", "truncation", "strobe_error", "self_check", "manual")]
    + [f"cg_snapshot.snapshot.{bin}" for bin in
       ("post_zero", "post_fifteen", "software_stop", "full_ring_cut", "arm_refused", "window_read_refused")]
    + [f"cg_generator.generator.{bin}" for bin in
       ("window_read_refused", "window_write_refused", "parity_failure", "crossing_reset_off_wrap",
        "missing_strobe")]
)


class Failure(Exception):
    pass


def parse_point(key):
    """Fields of one point key: \\x01 separates them, \\x02 splits name from value."""
    fields = {}
    for item in key.split("\x01"):
        if not item:
            continue
        if "\x02" not in item:
            raise Failure(f"coverage point field not understood: {item!r}")
        name, value = item.split("\x02", 1)
        fields[name] = value
    return fields


def read_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = pattern.match(line)
        if not match:
            raise Failure(f"{path.name} line {number} not understood")
        points.append((parse_point(match.group(1)), int(match.group(2))))
    if not points:
        raise Failure(f"{path} holds no coverage points")
    return points


def expand_lines(spec, first):
    lines = set()
    for part in (spec or "").split(","):
        if not part:
            continue
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(part))
    return lines or {first}


def rtl_files():
    files = []
    for line in RTL_LIST.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.endswith(".v"):
            files.append(Path(line).name)
    return files


def read_exclusions(path):
    """FILE LINE[-LAST] KIND "TEXT" REASON, where TEXT must appear on the first source line."""
    rules = []
    pattern = re.compile(r'^(\S+)\s+(\d+)(?:-(\d+))?\s+(line|if|else|branch)\s+"([^"]+)"\s+(.+)$')
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = pattern.match(line)
        if not match:
            raise Failure(f"{path.name} line {number} not understood: {raw}")
        name, at, last, kind, text, reason = match.groups()
        source = REPO / "rtl" / name
        if not source.exists():
            raise Failure(f"{path.name} line {number}: no rtl/{name}")
        lines = source.read_text().splitlines()
        at = int(at)
        if at > len(lines) or text not in lines[at - 1]:
            raise Failure(f"{path.name} line {number}: rtl/{name} line {at} no longer reads \"{text}\"")
        last = int(last) if last else at
        if last < at or last > len(lines):
            raise Failure(f"{path.name} line {number}: bad line range {at}-{last}")
        rules.append((name, at, last, kind, reason))
    return rules


def excluded(rules, name, line, kind, branch_side):
    for rule_name, first, last, rule_kind, _ in rules:
        if rule_name != name or not first <= line <= last:
            continue
        if rule_kind == kind or (kind == "branch" and rule_kind == branch_side):
            return True
    return False


def procedural(name):
    text = (REPO / "rtl" / name).read_text()
    return re.search(r"^\s*(always|initial|function|task)\b", text, re.MULTILINE) is not None


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", type=Path, help="merged coverage file of verilator_coverage --write")
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--table", type=Path, help="also write the table to this file")
    parser.add_argument("--misses", type=Path, help="write every missed line and branch to this file")
    parser.add_argument("--known-miss", default="",
                        help="files of rtl/ and cover point names below the target today, listed as known issues")
    options = parser.parse_args()
    known = set(options.known_miss.split())

    try:
        points = read_points(options.data)
        rules = read_exclusions(options.exclusions)
        files = rtl_files()
    except Failure as failure:
        print(f"coverage report: {failure}")
        return 1

    # Points of the same source position add up over instances, builds and runs
    line_points = defaultdict(int)
    branch_points = defaultdict(int)
    user_bins = defaultdict(int)
    checker_bins = {(checker, label): None for checker, labels in CHECKER_POINTS.items() for label in labels}
    stray_points = set()
    for fields, count in points:
        name = Path(fields.get("f", "")).name
        kind = fields.get("t")
        if kind == "covergroup" and name == COVER_FILE:
            user_bins[(int(fields["l"]), fields["h"])] += count
            continue
        if kind == "user" and name in SHARED_CHECKER_FILES:
            stray_points.add((name, fields.get("o", "")))
            continue
        if kind == "user" and name in CHECKER_POINTS:
            key = (name, fields.get("o", ""))
            if key not in checker_bins:
                stray_points.add(key)
                continue
            checker_bins[key] = (checker_bins[key] or 0) + count
            continue
        if name not in files or "/rtl/" not in "/" + fields.get("f", ""):
            continue
        position = (name, int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
        if kind == "line":
            line_points[position + (tuple(sorted(expand_lines(fields.get("S"), int(fields["l"])))),)] += count
        elif kind == "branch":
            branch_points[position] += count

    # A line counts once, and as covered only when every block that holds it ran
    line_state = defaultdict(dict)
    used_lines = set()
    for (name, first, _, _, lines), count in line_points.items():
        for line in lines:
            if excluded(rules, name, line, "line", ""):
                used_lines.add((name, line))
                continue
            line_state[name][line] = line_state[name].get(line, True) and count > 0
    branch_state = defaultdict(dict)
    for (name, line, column, side), count in branch_points.items():
        if excluded(rules, name, line, "branch", side):
            used_lines.add((name, line))
            continue
        branch_state[name][(line, column, side)] = count > 0

    failures = []
    known_misses = []

    def miss(key, text):
        if key in known:
            known_misses.append(f"known miss: {text}")
        else:
            failures.append(text)

    for rule_name, first, last, rule_kind, _ in rules:
        if not any(u[0] == rule_name and first <= u[1] <= last for u in used_lines):
            failures.append(f"exclusion of rtl/{rule_name} line {first} matches no coverage point")

    rows = []
    totals = [0, 0, 0, 0]
    for name in files:
        lines = line_state.get(name, {})
        branches = branch_state.get(name, {})
        # A file of instances and continuous assignments alone has no line point
        if not lines and procedural(name):
            failures.append(f"no line coverage data for rtl/{name}")
        line_hit = sum(lines.values())
        branch_hit = sum(branches.values())
        totals[0] += line_hit
        totals[1] += len(lines)
        totals[2] += branch_hit
        totals[3] += len(branches)
        rows.append((name, line_hit, len(lines), branch_hit, len(branches)))
        if lines and percent(line_hit, len(lines)) < TARGET:
            miss(name, f"rtl/{name}: line coverage {percent(line_hit, len(lines)):.1f}% is below {TARGET:.0f}%")
        if branches and percent(branch_hit, len(branches)) < TARGET:
            miss(name, f"rtl/{name}: branch coverage {percent(branch_hit, len(branches)):.1f}% is below {TARGET:.0f}%")

    out = []
    out.append(f"{'File':<24} {'Lines':>15} {'%':>6}   {'Branches':>15} {'%':>6}")
    for name, line_hit, line_total, branch_hit, branch_total in rows:
        if not line_total and not branch_total:
            out.append(f"{name:<24} {'no procedural code':>15}")
            continue
        branch_text = f"{branch_hit:>6} / {branch_total:<6} {percent(branch_hit, branch_total):6.1f}" \
            if branch_total else f"{'-':>15} {'-':>6}"
        out.append(f"{name:<24} {line_hit:>6} / {line_total:<6} {percent(line_hit, line_total):6.1f}   "
                   f"{branch_text}")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    out.append(f"{'block':<24} {totals[0]:>6} / {totals[1]:<6} {line_percent:6.1f}   "
               f"{totals[2]:>6} / {totals[3]:<6} {branch_percent:6.1f}")
    out.append(f"exclusions: {len(rules)} (see {options.exclusions})")

    if totals[1] == 0 or totals[3] == 0:
        failures.append("no line or branch points of the RTL in the data")
    if line_percent < TARGET:
        failures.append(f"line coverage {line_percent:.1f}% is below {TARGET:.0f}%")
    if branch_percent < TARGET:
        failures.append(f"branch coverage {branch_percent:.1f}% is below {TARGET:.0f}%")

    # Cover points of the top-level testbench. A point of the test plan
    # missing from the data counts as never hit, and a point in the data that
    # the list lacks fails.
    out.append("")
    if not user_bins:
        failures.append(f"no cover points of {COVER_FILE} in the data (build without --coverage-user?)")
    missed_bins = [key for key, count in user_bins.items() if count == 0]
    out.append(f"cover points: {len(user_bins) - len(missed_bins)} of {len(user_bins)} hit")
    for (line, name), count in sorted(user_bins.items()):
        if count == 0:
            out.append(f"  never hit: {name} ({COVER_FILE} line {line})")
            miss(name, f"cover point {name} ({COVER_FILE} line {line}) never hit")
    seen_bins = {name for _, name in user_bins}
    if user_bins:
        for name in TOP_POINTS:
            if name not in seen_bins:
                out.append(f"  not in the data: {name}")
                miss(name, f"cover point {name} ({COVER_FILE}) not in the data")
        for name in sorted(seen_bins - set(TOP_POINTS)):
            failures.append(f"cover point {name} of {COVER_FILE} is not in the report's list")

    # Cover points of the unit checkers, each printed with its count. A point
    # missing from the data counts as never hit.
    def checker_name(key):
        return f"{Path(key[0]).stem}.{key[1]}"

    hit = sum(1 for count in checker_bins.values() if count)
    out.append(f"checker cover points: {hit} of {len(checker_bins)} hit")
    for key, count in checker_bins.items():
        name = checker_name(key)
        if count is None:
            out.append(f"  {name:<48} not in the data")
            miss(name, f"cover point {name} ({key[0]}) not in the data")
        else:
            out.append(f"  {name:<48} {count:>10}")
            if count == 0:
                miss(name, f"cover point {name} ({key[0]}) never hit")
    for key in sorted(stray_points):
        failures.append(f"cover point {checker_name(key)} of {key[0]} is not in the report's list")

    # A known miss that is met now should leave the list
    names = {name for _, name in user_bins} | set(TOP_POINTS) | {checker_name(key) for key in checker_bins} | set(files)
    for key in sorted(known):
        if key not in names:
            failures.append(f"known miss {key} is neither a file of rtl/ nor a cover point")
        elif not any(text.startswith("known miss: ") and (f"rtl/{key}:" in text or f"point {key} (" in text)
                     for text in known_misses):
            known_misses.append(f"known miss {key} is met now and can leave the list")

    text = "\n".join(out)
    print(text)
    if options.table:
        options.table.write_text(text + "\n")
    if options.misses:
        with open(options.misses, "w") as misses:
            for name in files:
                for line, hit in sorted(line_state.get(name, {}).items()):
                    if not hit:
                        misses.write(f"{name}:{line} line\n")
                for (line, column, side), hit in sorted(branch_state.get(name, {}).items()):
                    if not hit:
                        misses.write(f"{name}:{line} branch {side} (column {column})\n")
    for text in known_misses:
        print(text)
    for failure in failures:
        print(f"FAIL {failure}")
    if not failures:
        print("PASS coverage targets met" + (f", {len(known)} known misses aside" if known else ""))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
