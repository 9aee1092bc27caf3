#!/usr/bin/env python3
"""Single-upset campaign on mt_conc: force and release one flop copy at a time in pass B of a top-level test."""

import argparse
import bisect
import concurrent.futures
import random
import re
import shlex
import subprocess
import sys
import threading
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
sys.path.insert(0, str(REPO / "dv"))
sys.path.insert(0, str(HERE))
sys.dont_write_bytecode = True
import events  # noqa: E402
import run_top_test  # noqa: E402
import stream  # noqa: E402

TB_LIST = REPO / "dv" / "tb" / "upset" / "mt_upset_tb.f"
RTL_LIST = REPO / "rtl" / "mt_conc.f"
TOP = "mt_upset_tb"


def define(name):
    text = (REPO / "rtl" / "include" / "mt_defs.vh").read_text()
    return int(re.search(rf"^`define {name}\s+(\d+)", text, re.MULTILINE).group(1))


SLOT = define("MT_SLOT_CYCLES")
LATENCY = define("MT_L")

# Crossings from one injection to the next in a shared simulation, crossings at
# the start of each such slot that the injection cycle is drawn from, and
# crossings of wrong words allowed before the output must be right again
SPACING = 12
DRAW = 2
RECOVERY = 2
# Units that build threshold-sum records and carry them into the buffer
RECORD_UNITS = ("u_threshold_sel", "u_payload_buffer")
# Crossings simulated after the frame of an event run's injected crossing
EVENT_TAIL = 12
# An injection is judged again in a later simulation when the previous one
# left events this close to the end of its window
TAINT = 3
# The events that mean a wrong, missing or unexpected output
OUTPUT_EVENTS = ("bad", "hold", "missing", "extra", "xstrobe", "read")
# Kind of the output register's flops in the unprotected sample, whose wrong
# frames the frame CRC must catch
OUTPUT_KIND = "output"
# Outcomes of an upset that got out of its allowed frames, and may still be
# in the block's state when the window ends
ESCAPED = ("finding", "propagated", "hang")
# Scoreboard lines of a wrong I2C read, and of frames, which the monitor sees
# itself. The threshold-sum stream check parses the records of wrong frames,
# so its complaints follow from them.
READ_MISMATCH = re.compile(r"^MISMATCH .*: I2C read of [0-9a-f]+ at cycle (\d+): expected")
FRAME_MISMATCH = re.compile(r"^MISMATCH .*: (frame at cycle|no frame at cycle|unexpected frame at cycle) |"
                            r"^MISMATCH .*: block stream: ")
# Lines of the testbench's back-end CRC monitor, by the cycle of the frame's
# strobe. They are accepted only where the monitor saw that frame go wrong.
CRC_MISMATCH = re.compile(r"^MISMATCH .*: (?:frame CRC at cycle (\d+) |"
                          r"m_link_data changes \d+ times inside the slot of the frame at cycle (\d+) )")
UPSET_CONFIG_COUNT = 0x1D
# The scoreboard lists its first 30 mismatches, and at most 3 wrong links of a frame
SCOREBOARD_LINES = 30
LINKS_LISTED = 3

# Report regions of the hardened cells, by cell kind and top-level instance
PROTECTED_KINDS = ("mt_dice_bit", "mt_tmr_reg", "mt_reset_sync")
REGION_NAMES = ("configuration", "time base", "link aligner", "control")
REGION_OF_UNIT = {"u_time_base": 1, "u_reset_sync": 1, "u_link_aligner": 2, "u_pattern_gen": 2,
                  "u_payload_buffer": 3, "u_packer": 3, "u_snapshot": 3, "u_cfg_rad": 3}
# A data frame with strobe S takes the mismatches of cycles up to S - 7
REPORT_LEAD = 7
# Cycles after reset in which the synchronizer's chains are not judged
SYNC_SETTLE = 2
# Shortest window whose counter pulses are judged on their own: a mismatch
# reaches the counters through two registered stages
COUNT_WINDOW = 8
# Protected outcomes: the report exactly as specified and the flip counted
# (or, in a frame with the report field off, every frame right and the flip
# counted), anything else the flip changed, or no verdict
PROTECTED_GOOD = "reported"
PROTECTED_QUIET = "field_off"
PROTECTED_BAD = "finding"


class Failure(Exception):
    pass


def read_targets(path):
    return read_targets_text(Path(path).read_text().splitlines())


def read_targets_text(lines):
    rows = []
    for line in lines:
        if line.startswith("#") or not line.strip():
            continue
        unit, kind, instance, register, bit, width, *mismatch = line.split()
        rows.append({"unit": unit, "kind": kind, "instance": instance, "register": register,
                     "bit": int(bit), "width": int(width),
                     "mismatch": [int(offset) for offset in mismatch[0].split(",")] if mismatch else [0]})
    return rows


def region_of(target):
    """Report bit of a hardened flop: every mt_dice_bit is configuration, the rest go by their unit."""
    if target["kind"] not in PROTECTED_KINDS:
        return None
    if target["kind"] == "mt_dice_bit":
        return 0
    unit = target["instance"].split(".")[0]
    if unit == "u_cfg_rad" and target["kind"] != "mt_tmr_reg":
        return None
    return REGION_OF_UNIT.get(unit)


def check_regions(targets):
    """Stop before any simulation when a hardened cell's unit has no report region."""
    units = sorted({t["instance"].split(".")[0] for t in targets
                    if t["kind"] in PROTECTED_KINDS and region_of(t) is None})
    if units:
        raise Failure("hardened cells in units without a report region: " + ", ".join(units))


_references = {}
_references_lock = threading.Lock()


def reference_data(folder):
    """Expected frames by cycle and the data frames of the reference run, read once per folder."""
    with _references_lock:
        if folder not in _references:
            _references[folder] = (expected_contents(folder / "expected.txt"),
                                   events.data_frames(folder / "stim.txt"))
        return _references[folder]


def report_frame(mismatch, stretches):
    """Strobe cycle of the data frame that reports a mismatch cycle, or None where a reset clears it first."""
    for start, end, strobes in stretches:
        if mismatch < start or (end is not None and mismatch >= end):
            continue
        index = bisect.bisect_left(strobes, mismatch + REPORT_LEAD)
        return strobes[index] if index < len(strobes) else None
    return None


def settling(cycle, stretches):
    """The cycle falls in a reset or in the first two cycles after it, where the synchronizer is not judged."""
    return not any(start + SYNC_SETTLE <= cycle and (end is None or cycle < end) for start, end, _ in stretches)


def describe(layout, want, got):
    """The fields in which two frames differ, for a note."""
    names = [stream.FIELD_NAMES[kind] for kind in range(len(stream.FIELD_WIDTHS))
             if layout.enable[kind] and layout.value(want, kind) != layout.value(got, kind)]
    if (want ^ got) & layout.outside():
        names.append("idle bits")
    return ", ".join(names) or "nothing"


def table_at(tables, cycle):
    """Packing table of the frame at a cycle, from the testbench's own timeline of (first cycle, table words)."""
    chosen = None
    for start, words in tables:
        if start <= cycle:
            chosen = words
    if chosen is None:
        return None
    try:
        return stream.Layout(chosen)
    except ValueError:
        return None


def timeline(entries):
    """Tables in the order the testbench gave them, where a later one drops those that start at or after it."""
    kept = []
    for start, words in entries:
        while kept and kept[-1][0] >= start:
            kept.pop()
        kept.append((start, words))
    return kept


def frame_layouts(events, tables, cycle):
    """The tables a frame may have been formed under.

    With the testbench's timeline that is one table. Without it, the monitor's
    own log follows a commit's table only after its first frame, so the next
    logged table counts as well.
    """
    if tables:
        return [table_at(tables, cycle)]
    layouts = [layout_at(events, cycle), layout_at(events, cycle + 2 * SLOT)]
    return [x for n, x in enumerate(layouts) if x is not None and x not in layouts[:n]]


def check_reports(targets, cycles, finish_at, events, contents, stretches, tables=None):
    """Judge the report bits of a run's protected flips.

    Returns the output events that the reports do not explain, and per
    injection (outcome, note), where outcome is reported or field_off when the
    report is right, and else says why not. A wrong frame is explained when
    it equals its expected frame with the report field set to the bits that
    the run's flips name for it and the CRC made again, so several flips may
    share a frame. A frame whose report field is off must not change at all.
    """
    required = {}
    plans = []
    for target, cycle in zip(targets, cycles):
        region = region_of(target)
        mismatches = [cycle + offset for offset in target["mismatch"]]
        frames = sorted({report_frame(mismatch, stretches) for mismatch in mismatches}, key=lambda f: (f is None, f))
        plans.append((region, frames, any(settling(mismatch, stretches) for mismatch in mismatches)
                      and target["kind"] == "mt_reset_sync"))
        if region is None:
            continue
        for frame in frames:
            if frame is not None:
                required[frame] = required.get(frame, 0) | (1 << region)

    seen = {}
    unexplained = {}
    left = []
    for event in events:
        if event[0] != "bad" or len(event) < 5:
            left.append(event)
            continue
        strobe = event[1]
        got = int(event[4], 16)
        want = contents.get(strobe)
        reason = "no expected frame"
        for layout in frame_layouts(events, tables, strobe):
            if layout is None or want is None:
                break
            if not layout.enable[stream.REPORT]:
                reason = "report field not enabled"
                continue
            if layout.value(want, stream.REPORT):
                reason = "expected frame already carries a report"
                continue
            bits = layout.value(got, stream.REPORT)
            need = required.get(strobe, 0)
            if bits != need:
                reason = f"report {bits:x}, flips give {need:x}"
                continue
            if got != layout.with_report(want, bits):
                reason = "differs in " + describe(layout, layout.with_report(want, bits), got)
                continue
            seen[strobe] = bits
            break
        else:
            unexplained[strobe] = reason
            left.append(event)

    verdicts = []
    for region, frames, early in plans:
        if region is None:
            verdicts.append(("error", "flop belongs to no report region"))
            continue
        if early:
            verdicts.append(("error", "synchronizer flip in reset or the two cycles after it"))
            continue
        where = f"region {region} ({REGION_NAMES[region]})"
        if None in frames:
            verdicts.append(("error", "a reset clears the report before a data frame takes it"))
            continue
        if frames[-1] >= finish_at:
            verdicts.append(("error", f"report frame {frames[-1]} after the end of the run"))
            continue
        problems = []
        quiet = []
        for frame in frames:
            if frame in unexplained:
                problems.append(f"frame {frame}: {unexplained[frame]}")
            elif frame not in seen:
                layouts = [x for x in frame_layouts(events, tables, frame) if x is not None]
                if not layouts:
                    problems.append(f"no packing table logged by frame {frame}")
                elif any(not layout.enable[stream.REPORT] for layout in layouts):
                    quiet.append(frame)
                else:
                    problems.append(f"not reported in frame {frame}")
        listed = " and ".join(str(frame) for frame in frames)
        if problems:
            verdicts.append((PROTECTED_BAD, f"{where}: " + "; ".join(problems)))
        elif quiet:
            verdicts.append((PROTECTED_QUIET, f"{where}, report field off in frame {listed}"))
        else:
            verdicts.append((PROTECTED_GOOD, f"{where} in frame {listed}"))
    return left, verdicts


def counter_pulses(events, start, stop):
    """Cycles with the configuration and the control upset pulse in [start, stop)."""
    config = control = 0
    for event in events:
        if event[0] == "upset" and start <= event[1] < stop:
            config += event[2] == "1"
            control += event[3] == "1"
    return config, control


def expected_pulses(target):
    """UPSET_CONFIG_COUNT counts region 0 and UPSET_CONTROL_COUNT the others, once per mismatch cycle."""
    cycles = len(target["mismatch"])
    return (cycles, 0) if region_of(target) == 0 else (0, cycles)


def counter_problem(targets, cycles, finish_at, events, index, stop):
    """Why the counts of one protected injection are wrong, or None.

    Each flip must reach the counter of its region, once per mismatch cycle,
    and never the other counter. A window shorter than the pulse delay leaves
    its pulses to the next one, so there only the run's totals are compared.
    """
    got = counter_pulses(events, cycles[index], stop)
    want = expected_pulses(targets[index])
    if stop - cycles[index] >= COUNT_WINDOW:
        if got != want:
            return f"counted {got[0]} in UPSET_CONFIG_COUNT and {got[1]} in UPSET_CONTROL_COUNT, not {want[0]} and {want[1]}"
        return None
    got = counter_pulses(events, cycles[0], finish_at)
    want = tuple(map(sum, zip(*(expected_pulses(target) for target in targets))))
    if got != want:
        return (f"run counted {got[0]} in UPSET_CONFIG_COUNT and {got[1]} in UPSET_CONTROL_COUNT, "
                f"its flips give {want[0]} and {want[1]}")
    return None


def check_crc():
    """The runner's own frame CRC against the worked examples of the specification."""
    for what, got, want in stream.crc_examples():
        raise Failure(f"frame CRC of the {what} is {got:04x}, the specification gives {want:04x}")


def protected_outcome(report, outcome, note):
    """One protected run's class, from its report and the rest of its window."""
    result, where = report
    if result not in (PROTECTED_GOOD, PROTECTED_QUIET):
        return result, where + (f"; {note}" if note else "")
    if outcome == "detected_counted":
        return result, where
    if outcome == "masked":
        return PROTECTED_BAD, where + "; no upset pulse"
    return PROTECTED_BAD, f"{outcome}: {note}; {where}"


def quiet_region(stim):
    """First and last injection cycle, in the longest stretch without register access or reset."""
    busy = []
    end = None
    for line in stim.read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if words[0] in ("i2c_write", "i2c_read"):
            busy.append(int(words[1]))
        elif words[0] == "reset":
            busy.extend((int(words[1]), int(words[2])))
        elif words[0] == "end":
            end = int(words[1])
    if end is None or not busy:
        raise Failure("stimulus has no register access or no end")
    marks = sorted(busy) + [end]
    start, stop = max(zip(marks, marks[1:]), key=lambda pair: pair[1] - pair[0])
    # Leave the commit that precedes the quiet time, and the frames of the last
    # register access, well behind
    return start + LATENCY + 20 * SLOT, stop - 2 * LATENCY


def live_region(stim, expected):
    """From the first expected frame to the read of the upset counters at the end.

    The reference model does not count upsets, so the run stops before the
    testbench reads UPSET_CONFIG_COUNT.
    """
    first = None
    for line in expected.read_text().splitlines():
        words = line.split()
        if words and words[0] == "frame":
            first = int(words[1])
            break
    stop = None
    for line in stim.read_text().splitlines():
        words = line.split()
        if stop is None and words and (words[0] == "end" or
                                       (words[0] == "i2c_read" and int(words[2]) == UPSET_CONFIG_COUNT)):
            stop = int(words[1])
    if first is None or stop is None or stop - first < 4 * LATENCY:
        raise Failure("no stretch of frames to inject in")
    return first, stop


def hier(target):
    return f"u_tb.g_dut.u_dut.{target['instance']}.{target['register']}"


def list_text(targets, cycles, check_from, finish_at):
    lines = [f"localparam int UPSETS = {len(targets)};",
             f"longint check_from = {check_from};",
             f"longint finish_at = {finish_at};",
             "longint upset_at [UPSETS] = '{" + ", ".join(str(c) for c in cycles) + "};",
             "", "task automatic flip(int index);", "  case (index)"]
    for index, target in enumerate(targets):
        width = target["width"]
        lines.append(f"    {index}: begin")
        lines.append(f"      held = 1024'({hier(target)}) ^ (1024'd1 << {target['bit']});")
        lines.append(f"      force {hier(target)} = held[{width - 1}:0];")
        lines.append("    end")
    lines += ["    default: $fatal(1, \"no injection %0d\", index);", "  endcase", "endtask", "",
              "task automatic unflip(int index);", "  case (index)"]
    for index, target in enumerate(targets):
        lines.append(f"    {index}: release {hier(target)};")
    lines += ["    default: $fatal(1, \"no injection %0d\", index);", "  endcase", "endtask", ""]
    return "\n".join(lines)


def classify(events, start, stop, target=None):
    """Outcome of one injection from the monitor's events in [start, stop)."""
    inside = [e for e in events if start <= e[1] < stop]
    output = [e for e in inside if e[0] in OUTPUT_EVENTS]
    counted = any(e[0] == "upset" for e in inside)
    note = ""
    if output:
        first, last = output[0][1], output[-1][1]
        unflagged = [e for e in output if e[0] == "read" or (e[0] in ("bad", "hold") and e[2] == "0")]
        lost = [e for e in output if e[0] in ("missing", "extra", "xstrobe")]
        note = f"{len(output)} events, cycles {first} to {last}"
        if unflagged:
            return "propagated", note
        if lost or last - first >= RECOVERY * SLOT:
            return "hang", note
        return "detected_flagged", note
    return ("detected_counted" if counted else "masked"), note


def frame_of(frames, event):
    """Index in frames (expected frame cycles, ascending) of the frame an output event belongs to."""
    if event[0] == "bad":
        return bisect.bisect_left(frames, event[1])
    return bisect.bisect_right(frames, event[1]) - 1


def record_verdict(events, start, stop, frames, contents, flying):
    """None when the threshold-sum record rule holds for one of the crossings in flight, else why not."""
    layouts = [e for e in events if e[0] == "layout" and e[1] < stop]
    if not layouts or layouts[0][1] >= start:
        return "no packing table logged before the injection"
    before = [e for e in layouts if e[1] < start][-1]
    if any(e[2:] != before[2:] for e in layouts if e[1] >= start):
        return "packing table changed in the window"
    try:
        layout = stream.Layout(before[2:])
    except ValueError as error:
        return str(error)

    # Sync on the last frame ahead of the injection that starts a record
    sync = None
    for index in range(flying[0] - 1, max(-1, flying[0] - 40), -1):
        if frames[index] < start and layout.value(contents[frames[index]], stream.POINTER) < layout.cap:
            sync = index
            break
    if sync is None:
        return "no frame with a record pointer ahead of the injection"
    last = bisect.bisect_left(frames, stop) - 1
    expected = [contents[frames[index]] for index in range(sync, last + 1)]
    block = list(expected)
    for event in events:
        if not start <= event[1] < stop:
            continue
        if event[0] not in ("bad", "hold"):
            continue
        index = frame_of(frames, event)
        if not sync <= index <= last:
            return f"{event[0]} at cycle {event[1]} outside the frames read"
        if event[0] == "bad":
            if len(event) < 5:
                return f"no frame contents logged at cycle {event[1]}"
            block[index - sync] = int(event[4], 16)

    spoil = stream.Spoil(expected, block, layout, frames[sync:last + 1])
    holds = {frame_of(frames, e) - sync for e in events if e[0] == "hold" and start <= e[1] < stop}
    for crossing in flying:
        allowed = {crossing - sync, crossing + 1 - sync}
        if holds <= allowed and not spoil.beyond(allowed):
            return None

    # Name what changed, so that the run can be traced
    if spoil.error:
        return spoil.error
    found = [f"record of crossing {crossing} changed ({where})" for crossing, where in sorted(spoil.records.items())]
    found += [text for index in sorted(spoil.frames) for text in spoil.frames[index]]
    found += [f"words changed after the strobe of frame {frames[index + sync]}" for index in sorted(holds)]
    return ", ".join(found[:6]) + (f" and {len(found) - 6} more" if len(found) > 6 else "")


def layout_at(events, cycle):
    """Packing table of the frames at a cycle, from the last layout line logged at or before it."""
    logged = [e for e in events if e[0] == "layout" and e[1] <= cycle]
    if not logged:
        return None
    try:
        return stream.Layout(logged[-1][2:])
    except ValueError:
        return None


def crc_verdict(output, frames, contents, events, target):
    """Whether the frame CRC catches every wrong frame, and why a run fails it.

    A wrong frame counts as caught when its expected frame is a data frame
    whose enabled CRC holds, and the CRC of the frame as the block sent it
    fails. A flip of the output register that leaves a word of an enabled
    link wrong in such a frame, with the CRC still holding, is a finding.
    """
    caught = True
    for event in output:
        index = frame_of(frames, event)
        if not 0 <= index < len(frames) or len(event) < 5:
            return False, f"no frame contents logged at cycle {event[1]}"
        layout = layout_at(events, event[1])
        want = contents[frames[index]]
        if layout is None or not layout.crc_holds(want):
            caught = False
            continue
        got = int(event[4], 16)
        if not layout.crc_holds(got):
            continue
        caught = False
        links = (1 << (32 * layout.links)) - 1
        if target is not None and target["kind"] == OUTPUT_KIND and (want ^ got) & links:
            return False, f"frame at {frames[index]} wrong in an enabled link, but its CRC holds"
    return caught, None


def datapath_classifier(frames, carry, contents, records=False):
    """Outcome of a flip of an unprotected flop.

    The wrong words must lie in the frames of one crossing in flight at the
    injection and of the crossing after it. A crossing is in flight from the
    slot in which its link words arrive to the end of the slot in which its
    frame is held. Such a run is detected when the frame CRC catches every
    wrong frame (crc_verdict). With carry > 0, a flop of the record path may
    spoil one further frame up to carry crossings after that crossing, the one
    that takes the flipped record bit from the queue. With records, a
    threshold-sum run that breaks these rules is judged by its records instead
    (record_verdict), which replaces the carry rule.
    """
    def judge(events, start, stop, target=None):
        # Output register flips only count in frames with the CRC field on
        if target is not None and target["kind"] == OUTPUT_KIND:
            layout = layout_at(events, start)
            if layout is None or not layout.enable[stream.CRC]:
                return "error", "frame CRC field not enabled at the injection"
        output = [e for e in events if start <= e[1] < stop and e[0] in OUTPUT_EVENTS]
        if not output:
            return "masked", ""
        flying = [n for n, cycle in enumerate(frames) if cycle - LATENCY - SLOT <= start < cycle + SLOT]
        wrong = sorted({frame_of(frames, e) for e in output if e[0] in ("bad", "hold")})
        note = "wrong frames " + ",".join(str(frames[n]) for n in wrong if 0 <= n < len(frames))
        if flying:
            note += f"; in flight {frames[flying[0]]} to {frames[flying[-1]]}"
        lost = [e for e in output if e[0] not in ("bad", "hold")]
        if lost:
            return "finding", f"{lost[0][0]} at cycle {lost[0][1]}; " + note
        caught, reason = crc_verdict(output, frames, contents, events, target)
        if reason is not None:
            return "finding", reason + "; " + note
        for crossing in flying:
            if all(n in (crossing, crossing + 1) for n in wrong):
                if caught:
                    return "detected", note + "; frame CRC fails in every wrong frame"
                return "confined", note
        if records:
            if not flying:
                return "finding", "no crossing in flight; " + note
            reason = record_verdict(events, start, stop, frames, contents, flying)
            if reason is None:
                return "records", note
            return "finding", reason + "; " + note
        if carry and target is not None and target["unit"] in RECORD_UNITS:
            for crossing in flying:
                rest = [n for n in wrong if n not in (crossing, crossing + 1)]
                if len(rest) == 1 and crossing + 1 < rest[0] <= crossing + carry:
                    return "carried", note
        return "finding", note
    return judge


def expected_frames(path):
    frames = []
    for line in Path(path).read_text().splitlines():
        words = line.split(maxsplit=2)
        if words and words[0] == "frame":
            frames.append(int(words[1]))
    return frames


def expected_contents(path):
    """Expected frames by cycle, as one integer with link k in bits 32k up."""
    contents = {}
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if words and words[0] == "frame":
            contents[int(words[1])] = sum(int(word, 16) << (32 * k) for k, word in enumerate(words[2:]))
    return contents


class Simulation:
    def __init__(self, options, number, targets, cycles, check_from, finish_at, reference, classifier=None):
        self.options = options
        self.classifier = classifier or classify
        self.folder = Path(options.build).resolve() / "runs" / f"sim_{number:04d}"
        self.targets = targets
        self.cycles = cycles
        self.check_from = check_from
        self.finish_at = finish_at
        self.reference = reference
        self.scoreboard = 0

    def run(self):
        self.folder.mkdir(parents=True, exist_ok=True)
        listing = self.folder / "mt_upset_list.svh"
        text = list_text(self.targets, self.cycles, self.check_from, self.finish_at)
        log = self.folder / "upsets.log"
        # A finished simulation of the same injections is judged again from its log
        if (self.options.reuse and listing.exists() and listing.read_text() == text and log.exists()
                and any(line.startswith("done ") for line in log.read_text().splitlines())):
            self.seconds = 0
            return self.judge(log)
        listing.write_text(text)
        planted = getattr(self.options, "rtl_root", None)
        root = Path(planted).resolve() if planted else REPO
        entries = run_top_test.read_file_list(root / RTL_LIST.relative_to(REPO), root=root)
        entries += run_top_test.read_file_list(TB_LIST)
        entries.append(f"+incdir+{self.folder}")
        args = self.folder / "args.f"
        args.write_text("\n".join(entries) + "\n")
        log.unlink(missing_ok=True)
        plusargs = [f"+test={self.options.test}", f"+seed={self.options.seed}",
                    f"+stim={self.reference / 'stim.txt'}", f"+expected={self.reference / 'expected.txt'}",
                    f"+upset_log={log}"]
        dut = self.options.sim_dut_opts.format(seed=self.options.seed)
        command = shlex.split(self.options.sim_cmd.format(args=args, top=TOP, seed=self.options.seed,
                                                          plusargs=" ".join(plusargs), dut_opts=dut))
        started = time.time()
        with open(self.folder / "sim.log", "w") as out:
            try:
                subprocess.run(command, cwd=self.folder, stdout=out, stderr=subprocess.STDOUT,
                               timeout=self.options.timeout)
            except subprocess.TimeoutExpired:
                pass
        self.seconds = time.time() - started
        return self.judge(log)

    def judge(self, log):
        """One result per injection; None where this run cannot judge it."""
        if not log.exists():
            return [("error", "simulation left no event log")] * len(self.targets), False
        events = []
        injected = {}
        tables = []
        counted = None
        done = False
        for line in log.read_text().splitlines():
            words = line.split()
            if not words:
                continue
            if words[0] == "table":
                tables.append((int(words[1]), words[2:]))
            elif words[0] == "errors":
                counted = int(words[2])
            elif words[0] == "inject":
                injected[int(words[1])] = int(words[2])
            elif words[0] == "done":
                done = True
            elif words[0] in OUTPUT_EVENTS + ("upset", "layout"):
                events.append((words[0], int(words[1])) + tuple(words[2:]))
        results = []
        before = [e for e in events if e[0] in OUTPUT_EVENTS and e[1] < self.cycles[0]]
        before += [e for e in events if e[0] == "upset" and e[1] < self.cycles[0]]
        if before:
            note = f"{before[0][0]} at cycle {before[0][1]}, before the first injection"
            return [("error", note)] * len(self.targets), done
        if not done:
            return [("error", "simulation did not reach its end")] * len(self.targets), False
        # The testbench's own scoreboard must agree that something went wrong
        sim_log = (self.folder / "sim.log").read_text(errors="replace").splitlines()
        mismatches = [line for line in sim_log if line.startswith("MISMATCH")]
        self.scoreboard = len(mismatches)
        frames = [line for line in mismatches if FRAME_MISMATCH.match(line)]
        if frames and not any(e[0] in OUTPUT_EVENTS for e in events):
            note = f"{len(frames)} scoreboard mismatches of frames, no event in the monitor"
            return [("error", note)] * len(self.targets), done
        # Register reads fall inside the windows of single runs only
        for line in mismatches:
            match = READ_MISMATCH.match(line)
            crc = CRC_MISMATCH.match(line)
            if match and self.options.single:
                events.append(("read", int(match.group(1)), "0"))
            elif crc:
                strobe = int(crc.group(1) or crc.group(2))
                if not any(e[0] in ("bad", "hold") and strobe <= e[1] < strobe + SLOT for e in events):
                    return [("error", "scoreboard: " + line[:120])] * len(self.targets), done
            elif not FRAME_MISMATCH.match(line):
                return [("error", "scoreboard: " + line[:120])] * len(self.targets), done
        # Past its listed lines the scoreboard's count must be that of the
        # wrong frames alone, or a wrong read may have gone unlisted
        if self.options.single and len(mismatches) >= SCOREBOARD_LINES:
            frames = sum(min(LINKS_LISTED, bin(int(e[3], 16)).count("1")) for e in events if e[0] == "bad")
            if counted != frames:
                note = f"scoreboard stopped listing mismatches at {counted}, {frames} of them in frames"
                return [("error", note)] * len(self.targets), done
        events.sort(key=lambda event: event[1])
        protected = self.classifier is classify and all(region_of(t) is not None for t in self.targets)
        if self.classifier is classify and not protected and any(region_of(t) is not None for t in self.targets):
            return [("error", "protected and unprotected flops in one run")] * len(self.targets), done
        reports = None
        if protected:
            contents, stretches = reference_data(self.reference)
            events, reports = check_reports(self.targets, self.cycles, self.finish_at, events, contents, stretches,
                                            timeline(tables))
        tainted = False
        for index in range(len(self.targets)):
            if injected.get(index) != self.cycles[index]:
                results.append(("error", "injection not made at its cycle"))
                continue
            stop = self.cycles[index + 1] if index + 1 < len(self.cycles) else self.finish_at
            # Once a window ends with output events, or its upset got out of
            # its allowed frames, no later window of this simulation can be
            # told apart from it
            if tainted:
                results.append(None)
                continue
            outcome, note = self.classifier(events, self.cycles[index], stop, self.targets[index])
            if reports is not None:
                outcome, note = protected_outcome(reports[index], outcome, note)
                problem = counter_problem(self.targets, self.cycles, self.finish_at, events, index, stop)
                if problem is not None and outcome in (PROTECTED_GOOD, PROTECTED_QUIET):
                    outcome, note = PROTECTED_BAD, f"{problem}; {note}"
            results.append((outcome, note))
            tainted = outcome in ESCAPED or any(e[1] >= stop - TAINT * SLOT for e in events
                                                if self.cycles[index] <= e[1] < stop and e[0] in OUTPUT_EVENTS)
        return results, done


def reference(options):
    folder = Path(options.build).resolve() / "reference"
    command = [sys.executable, str(REPO / "dv" / "run_top_test.py"), "--test", options.test,
               "--seed", str(options.seed), "--build", str(folder), "--until", "model",
               "--sim-cmd", options.sim_cmd, "--timeout", str(options.timeout)]
    done = subprocess.run(command, capture_output=True, text=True)
    if done.returncode != 0:
        raise Failure("stimulus or reference model failed: " + (done.stdout + done.stderr).strip())
    return folder / f"{options.test}_{options.seed}"


def plan(targets, region, seed, spacing=SPACING, alone=False):
    """Split the targets over simulations and draw each one's injection cycle.

    With alone, every injection keeps the cycle that a shared simulation would
    give it, in a simulation of its own that ends a latency and a slot after
    the start of the next injection's slot, as a shared one ends after its last.
    """
    rng = random.Random(seed)
    first, last = region
    per_run = (last - first) // (spacing * SLOT) - 1
    if per_run < 1:
        raise Failure(f"quiet time of {last - first} cycles holds no injection")
    runs = []
    for offset in range(0, len(targets), per_run):
        chunk = targets[offset:offset + per_run]
        cycles = [first + i * spacing * SLOT + rng.randrange(DRAW * SLOT) for i in range(len(chunk))]
        if alone:
            runs += [([target], [cycle], first - 20 * SLOT, first + (i + 1) * spacing * SLOT + LATENCY + SLOT)
                     for i, (target, cycle) in enumerate(zip(chunk, cycles))]
            continue
        finish = first + len(chunk) * spacing * SLOT + LATENCY + SLOT
        runs.append((chunk, cycles, first - 20 * SLOT, finish))
    return runs


def plan_single(targets, region, seed):
    """One simulation per target, injected at a random cycle of the whole run."""
    rng = random.Random(seed)
    first, last = region
    runs = []
    for target in targets:
        cycle = rng.randrange(first, last - LATENCY - 4 * SLOT)
        runs.append(([target], [cycle], first, last))
    return runs


def plan_at(targets, region, cycle, spacing=SPACING):
    """One simulation per target, each injected at the given cycle and judged to spacing crossings after it."""
    first, last = region
    if not first <= cycle < last:
        raise Failure(f"cycle {cycle} lies outside the injection region {first} to {last}")
    finish = min(last, cycle + spacing * SLOT) + LATENCY + SLOT
    return [([target], [cycle], first - 20 * SLOT, finish) for target in targets]


def pick_flop(targets, name):
    """The targets named INSTANCE.REGISTER[BIT], as the result tables print them."""
    match = re.fullmatch(r"(.+)\.([^.\[]+)\[(\d+)\]", name)
    if not match:
        raise Failure(f"flop {name} is not written as INSTANCE.REGISTER[BIT]")
    instance, register, bit = match.group(1), match.group(2), int(match.group(3))
    chosen = [t for t in targets if (t["instance"], t["register"], t["bit"]) == (instance, register, bit)]
    if not chosen:
        raise Failure(f"flop {name} is not in the list")
    return chosen


def plan_events(options, targets):
    """One simulation per run: a flop of the unit that handles an event, at a cycle inside that event."""
    groups = {name: [t for t in targets if re.search(pattern, t["instance"])]
              for name, pattern in events.FLOP_GROUPS.items()}
    for name, members in groups.items():
        if not members:
            raise Failure(f"no protected flop matches the {name} group")
    rng = random.Random(options.sample_seed)
    runs = []
    for word in options.event_tests.split():
        test, seed = word.split(":")
        if test not in events.EVENT_TESTS:
            raise Failure(f"no events listed for test {test}")
        local = argparse.Namespace(**vars(options))
        local.test, local.seed, local.single = test, int(seed), True
        folder = reference(local)
        first, stop = live_region(folder / "stim.txt", folder / "expected.txt")
        spans = events.usable_spans(events.event_spans(folder / "stim.txt"), first, stop - LATENCY - 4 * SLOT)
        pairs = [(kind, group) for kind, group in events.EVENT_TESTS[test] if spans[kind]]
        missing = [kind for kind, _ in events.EVENT_TESTS[test] if not spans[kind]]
        if missing:
            raise Failure(f"{test}: the model sees no {', '.join(missing)} event")
        kinds = dict.fromkeys(kind for kind, _ in pairs)
        print(f"{test} seed {seed}: " + ", ".join(f"{len(spans[kind])} {kind}" for kind in kinds), flush=True)
        for _ in range(options.event_runs):
            kind, group = rng.choice(pairs)
            low, high = rng.choice(spans[kind])
            cycle = rng.randrange(low, high)
            finish = min(stop, cycle + LATENCY + EVENT_TAIL * SLOT)
            runs.append((local, f"{test} {kind} {group}", rng.choice(groups[group]), cycle, first, finish, folder))
    return runs


def run_events(options):
    targets = read_targets(options.list)
    started = time.time()
    runs = plan_events(options, targets)
    simulations = [Simulation(local, number, [target], [cycle], first, finish, folder)
                   for number, (local, _, target, cycle, first, finish, folder) in enumerate(runs)]
    print(f"{len(simulations)} simulations, {options.jobs} at a time", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        outcomes = list(pool.map(lambda s: s.run(), simulations))
    with open(options.out, "w") as out:
        out.write("# unit kind instance register bit outcome simulation cycle note group\n")
        for (local, label, target, cycle, *_), simulation, (verdicts, done) in zip(runs, simulations, outcomes):
            outcome, note = verdicts[0] or ("error", "no verdict")
            print(f"  {simulation.folder.name}: {label}, {target['instance']}.{target['register']}"
                  f"[{target['bit']}] at {cycle}: {outcome} in {simulation.seconds:.0f} s", flush=True)
            out.write("\t".join([target["unit"], target["kind"], target["instance"], target["register"],
                                 str(target["bit"]), outcome, simulation.folder.name, str(cycle), note,
                                 label]) + "\n")
    print(f"{len(simulations)} injections judged in {time.time() - started:.0f} s, results in {options.out}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", required=True, help="flop list of list_flops.py")
    parser.add_argument("--sample", type=int, default=0, help="random sample of this size (0: every flop)")
    parser.add_argument("--sample-seed", type=int, default=1)
    parser.add_argument("--repeat", type=int, default=1, help="injections of each flop, at different crossings")
    parser.add_argument("--single", action="store_true",
                        help="one injection per simulation, anywhere from the first frame on, I2C reads checked")
    parser.add_argument("--per-sim", type=int, default=0, help="at most this many injections in one simulation")
    parser.add_argument("--alone", action="store_true",
                        help="one injection per simulation, each at the cycle a shared simulation would give it, "
                             "so that an upset that gets out leaves no later injection without a verdict")
    parser.add_argument("--test", default="encoder_long")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", required=True)
    parser.add_argument("--sim-cmd", required=True, help="simulator command template, as run_top_test.py takes")
    parser.add_argument("--sim-dut-opts", default="")
    parser.add_argument("--rtl-root", help="folder holding a copy of rtl/ to inject into, such as a planted bug's")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--rounds", type=int, default=3, help="simulations rounds for injections judged again")
    parser.add_argument("--out", required=True, help="result file, one line per injection")
    parser.add_argument("--event-tests", default="",
                        help="event runs: test:seed words, one injection per simulation inside the test's events")
    parser.add_argument("--event-runs", type=int, default=10, help="event runs per test")
    parser.add_argument("--datapath", action="store_true",
                        help="unprotected flops: wrong words allowed in the frames of the crossing in flight "
                             "and the next one")
    parser.add_argument("--spacing", type=int, default=SPACING, help="crossings between injections")
    parser.add_argument("--reuse", action="store_true",
                        help="judge again from the logs of finished simulations with the same injections")
    parser.add_argument("--records", action="store_true",
                        help="with --datapath, judge threshold-sum runs by their records where frames do not do")
    parser.add_argument("--instances", help="only the flops whose instance path matches this regular expression")
    parser.add_argument("--flop", action="append", default=[],
                        help="only this flop of the list, as INSTANCE.REGISTER[BIT]; may be given again")
    parser.add_argument("--at", type=int, default=None,
                        help="inject every flop at this cycle, each in its own simulation, judged up to "
                             "--spacing crossings later")
    parser.add_argument("--output-register", action="append", default=[],
                        help="with --datapath, every bit of this INSTANCE.REGISTER joins the sample, judged by "
                             "the frame CRC as well; may be given again")
    parser.add_argument("--carry", type=int, default=0,
                        help="with --datapath, crossings within which one frame of a queued record may be wrong")
    options = parser.parse_args()
    check_crc()
    everything = read_targets(options.list)
    check_regions(everything)
    if options.event_tests:
        return run_events(options)

    targets = everything
    if options.instances:
        targets = [t for t in everything if re.search(options.instances, t["instance"])]
        if not targets:
            raise Failure(f"no flop of the list lies under {options.instances}")
    if options.flop:
        targets = [t for name in options.flop for t in pick_flop(everything, name)]
    elif options.sample and options.sample < len(targets):
        targets = random.Random(options.sample_seed).sample(targets, options.sample)
    for name in options.output_register:
        bits = [dict(t, kind=OUTPUT_KIND) for t in everything if f"{t['instance']}.{t['register']}" == name]
        if not bits:
            raise Failure(f"register {name} is not in the list")
        targets = [t for t in targets if f"{t['instance']}.{t['register']}" != name] + bits
    targets = [target for target in targets for _ in range(options.repeat)]
    print(f"{len(targets)} injections from {options.list}, test {options.test} seed {options.seed}", flush=True)

    started = time.time()
    folder = reference(options)
    if options.single:
        region = live_region(folder / "stim.txt", folder / "expected.txt")
    else:
        region = quiet_region(folder / "stim.txt")
    if options.per_sim:
        region = (region[0], min(region[1], region[0] + (options.per_sim + 1) * options.spacing * SLOT))

    classifier = None
    if options.datapath:
        classifier = datapath_classifier(expected_frames(folder / "expected.txt"), options.carry,
                                         expected_contents(folder / "expected.txt"), options.records)

    results = {}
    pending = list(range(len(targets)))
    number = 0
    for round_number in range(options.rounds):
        if not pending:
            break
        if options.at is not None:
            runs = plan_at([targets[i] for i in pending], region, options.at, options.spacing)
        elif options.single:
            runs = plan_single([targets[i] for i in pending], region, options.seed * 1000 + round_number)
        else:
            runs = plan([targets[i] for i in pending], region, options.seed * 1000 + round_number, options.spacing,
                        options.alone)
        order = []
        simulations = []
        for chunk, cycles, check_from, finish in runs:
            simulations.append(Simulation(options, number, chunk, cycles, check_from, finish, folder, classifier))
            order.append(pending[:len(chunk)])
            pending = pending[len(chunk):]
            number += 1
        print(f"round {round_number + 1}: {len(simulations)} simulations, "
              f"{max(len(c) for c, *_ in runs)} injections each at most", flush=True)
        with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
            outcomes = list(pool.map(lambda s: s.run(), simulations))
        for simulation, indices, (verdicts, done) in zip(simulations, order, outcomes):
            print(f"  {simulation.folder.name}: {len(indices)} injections in {simulation.seconds:.0f} s"
                  f", {simulation.scoreboard} scoreboard mismatches{'' if done else ', did not finish'}", flush=True)
            for index, cycle, verdict in zip(indices, simulation.cycles, verdicts):
                if verdict is None:
                    pending.append(index)
                else:
                    results[index] = (simulation.folder.name, cycle) + verdict
    for index in pending:
        results[index] = ("-", -1, "error", f"not judged alone in {options.rounds} rounds")

    with open(options.out, "w") as out:
        out.write("# unit kind instance register bit outcome simulation cycle note\n")
        for index, target in enumerate(targets):
            run, cycle, outcome, note = results[index]
            out.write("\t".join([target["unit"], target["kind"], target["instance"], target["register"],
                                 str(target["bit"]), outcome, run, str(cycle), note]) + "\n")
    print(f"{len(targets)} injections judged in {time.time() - started:.0f} s, results in {options.out}")


if __name__ == "__main__":
    sys.exit(main())
