"""Top level: stimulus records in, expected frames and reads out."""

import bisect

import numpy as np

from . import constants as k
from .aligner import align, has_unknown
from .buffer import buffer_frames, threshold_record
from .control import READ_MARGIN, STATUS_SLACK, Control
from .datapath import calibrate, encode, energy_codes
from .packer import encoder_payload, frame_flags, pack_frame, training_frames
from .selection import best_choice_payload, repeater_payload, super_cell_payload
from .snapshot import Snapshot, input_entry, output_entry
from .stimulus import ModelError, parse


def _encode_segment(tokens, alignment, acc_w):
    count = len(tokens)
    latents = np.zeros((count, 16), dtype=np.int64)
    totals = np.zeros(count, dtype=np.int64)
    zero = np.zeros(count, dtype=bool)
    groups = {}
    for n, token in enumerate(tokens):
        groups.setdefault(id(token.config), []).append(n)
    for rows in groups.values():
        config = tokens[rows[0]].config
        rows = np.array(rows)
        latents[rows], totals[rows], zero[rows] = encode(
            alignment.codes[rows],
            config.gains,
            config.conv_weights,
            config.conv_shifts,
            config.dense_weights,
            config.dense_scales,
            config.dense_shifts,
            config.latent_width,
            acc_w,
        )
    return latents, totals, zero


# Stand-ins for generated bits that the specification leaves open; every one must give the same frames
OPEN_FILLS = (0xFFFFFFFF, 0x5A3C96E1, 0x80000000 | 0x12345678)


def _check_open_bits(tokens, alignment):
    """Crossings whose lock flags depend on open generated bits; frames that do are refused."""
    open_locks = set()
    for fill in OPEN_FILLS:
        other = align(tokens, fill)
        open_locks |= {n for n in range(len(tokens)) if other.locked[n] != alignment.locked[n]}
        same = (np.array_equal(other.codes, alignment.codes) and np.array_equal(other.link_error, alignment.link_error)
                and other.delivering == alignment.delivering
                and np.array_equal(other.tag_mismatch, alignment.tag_mismatch))
        if not same:
            first = next(n for n in range(len(tokens))
                         if other.delivering[n] != alignment.delivering[n]
                         or other.link_error[n] != alignment.link_error[n]
                         or other.tag_mismatch[n] != alignment.tag_mismatch[n]
                         or not np.array_equal(other.codes[n], alignment.codes[n]))
            raise ModelError(None, f"the frame of crossing {tokens[first].crossing} (token at cycle "
                                   f"{tokens[first].cycle}) depends on a generated word that no slot has staged since "
                                   "reset, or on a memory word never written, which the specification leaves open")
    return open_locks


def _segment_frames(control, segment, inputs, outputs):
    tokens = segment.tokens
    if not tokens:
        return []
    alignment = align(tokens)
    open_locks = _check_open_bits(tokens, alignment) if has_unknown(tokens) else set()
    for token, delivering in zip(tokens, alignment.delivering):
        inputs.append(input_entry(token, delivering))
    _generator_notes(control, tokens, alignment)

    locked_before = None
    for n, (token, flags, mismatch) in enumerate(zip(tokens, alignment.locked, alignment.tag_mismatch)):
        last = min(token.cycle + STATUS_SLACK, segment.end - 1)
        if n in open_locks:
            # LINK_LOCKED depends on generated bits the specification leaves open
            control.timelines[k.REG_LINK_LOCKED_LO].set(token.cycle, last, None)
            control.timelines[k.REG_LINK_LOCKED_HI].set(token.cycle, last, None)
            locked_before = None
        elif flags != locked_before:
            control.timelines[k.REG_LINK_LOCKED_LO].set(token.cycle, last, flags & 0xFF)
            control.timelines[k.REG_LINK_LOCKED_HI].set(token.cycle, last, flags >> 8)
            locked_before = flags
        if mismatch:
            control.counters[3].event(token.cycle, last)

    latents, totals, zero = _encode_segment(tokens, alignment, control.stimulus.parameters["ACC_W"])
    sum_codes = energy_codes(totals, exponent_bits=5)
    training = training_frames(tokens)
    gains = np.array([token.config.gains for token in tokens], dtype=np.int64)
    energies = calibrate(alignment.codes, gains)
    depth = control.stimulus.parameters["BUF_DEPTH"]
    stimulus = control.stimulus
    buffered = buffer_frames(tokens, energies, alignment.link_error, training, depth, stimulus.map_flips,
                             stimulus.map_flips_taken)
    occupancy = _occupancy(tokens, energies)
    reports, windows = upset_reports(tokens, training, segment.upsets, segment.start)
    frames = []
    reported = 0
    stretches = {}
    choices = {}
    for n, token in enumerate(tokens):
        if token.frame_cycle >= segment.end or token.frame_cycle > control.end:
            continue
        if buffered[n].record is not None or buffered[n].started:
            stretches.setdefault(token.config.generation, []).append((token, buffered[n]))
        mode_code, pointer = token.config.mode, buffered[n].pointer
        if token.config.mode in k.AUTO_MODES:
            record = None
            if occupancy[n] <= token.config.auto_max_cells:
                record = threshold_record(
                    token.crossing,
                    energies[n],
                    token.config.thresholds,
                    alignment.link_error[n],
                    token.strobe_error,
                    token.config.payload_cap,
                )
            if not training[n]:
                choices.setdefault(token.config.generation, []).append((token, record))
            payload, mode_code, pointer = _auto_payload(token.config, latents[n], record)
        else:
            payload = _payload(token.config, latents[n], energies[n], alignment.codes[n], buffered[n])
        words = pack_frame(
            token,
            control.max_links,
            int(alignment.link_error[n]),
            int(zero[n]),
            int(sum_codes[n]),
            payload,
            training[n],
            truncation=buffered[n].truncation,
            pointer=pointer,
            mode_code=mode_code,
            report=reports[n],
        )
        if windows[n] is not None and windows[n][2]:
            control.notes.append(report_note(token, reports[n], windows[n]))
            reported += windows[n][2]
        text = " ".join(f"{word:08x}" for word in words)
        frames.append((token.frame_cycle, f"frame {token.frame_cycle} {text}"))
        flags = frame_flags(token, alignment.link_error[n], zero[n], buffered[n].truncation)
        outputs.append(output_entry(token, words, training[n], flags))
        if not training[n]:
            _count_frame(control, segment, token.frame_cycle, flags)
    if reported < len(segment.upsets):
        first = segment.upsets[reported][0]
        control.notes.append(f"upsets from cycle {first} on are reported in no frame of the run")
    for stretch in stretches.values():
        control.notes.append(stream_note(stretch))
    for stretch in choices.values():
        control.notes.append(choice_note(stretch))
    return frames


def _generator_notes(control, tokens, alignment):
    """One line per stretch of crossings with links on the generator."""
    stretch = []
    for n, token in enumerate(tokens + [None]):
        generated = token.generated if token is not None else None
        if generated is not None:
            stretch.append((token, alignment.delivering[n], generated))
            continue
        if stretch:
            first, last = stretch[0][0], stretch[-1][0]
            source = first.config.pattern_source
            flagged = sum(1 for _, _, capture in stretch if capture.fail_high | capture.fail_low)
            parity = sum(1 for _, _, capture in stretch if capture.parity_fail)
            control.notes.append(
                f"pattern generator crossings {first.crossing} to {last.crossing} (cycles {first.cycle} to "
                f"{last.cycle}): {len(stretch)} captures, {flagged} with a flagged word ({parity} parity), "
                f"{sum(1 for _, deliver, _ in stretch if deliver)} with a delivering link")
            stretch = []


def upset_reports(tokens, training, upsets, start):
    """Per token, the report bits of its frame and the first and last cycle and the upset
    count of its window; upsets are (cycle, region bits) in cycle order from start on."""
    cycles = [cycle for cycle, _ in upsets]
    reports = [0] * len(tokens)
    windows = [None] * len(tokens)
    taken = 0
    first = start
    for n, token in enumerate(tokens):
        if training[n]:
            continue
        # taken at position 60, three cycles after the last mismatch it can hold
        last = token.cycle + k.REPORT_TAKE - k.REPORT_DELAY
        end = bisect.bisect_right(cycles, last)
        for _, regions in upsets[taken:end]:
            reports[n] |= regions
        windows[n] = (first, last, end - taken)
        taken = end
        first = last + 1
    return reports, windows


def report_note(token, report, window):
    first, last, count = window
    enabled = token.config.fields[k.FIELD_REPORT][1]
    return (f"upset report {report:04b} in the frame at {token.frame_cycle}, upsets in {count} of the "
            f"cycles {first} to {last}" + ("" if enabled else ", field disabled"))


def _count_frame(control, segment, frame_cycle, flags):
    cycle = frame_cycle + k.FRAME_COUNT_DELAY
    if cycle >= segment.end:
        return
    for bit, index in k.FLAG_COUNTERS.items():
        if flags >> bit & 1:
            control.frame_counters[index].count(cycle)


def _occupancy(tokens, energies):
    """Per token, the number of cells at or above their thresholds; -1 outside the automatic modes."""
    occupancy = np.full(len(tokens), -1, dtype=np.int64)
    rows = [n for n, token in enumerate(tokens) if token.config.mode in k.AUTO_MODES]
    if rows:
        thresholds = np.array([tokens[n].config.thresholds for n in rows], dtype=np.int64)
        occupancy[rows] = (energies[rows] >= thresholds).sum(axis=-1)
    return occupancy


def _auto_payload(config, latents, record):
    """Payload, mode field and record pointer of a frame in mode 6 or 7."""
    if record is not None:
        return record.bits, k.FRAME_MODE_RECORD, 0
    mode_code = k.MODE_ENCODER_B if config.mode == k.MODE_AUTO_B else k.MODE_ENCODER
    return encoder_payload(latents, config.latent_width), mode_code, k.POINTER_NONE


def choice_note(stretch):
    """One line on the record and latents frames of a stretch in mode 6 or 7 under one commit."""
    first, last = stretch[0][0], stretch[-1][0]
    records = [record for _, record in stretch if record is not None]
    longest = max((record.length for record in records), default=0)
    return (f"automatic mode {first.config.mode} crossings {first.crossing} to {last.crossing} "
            f"(cycles {first.cycle} to {last.cycle}), AUTO_MAX_CELLS {first.config.auto_max_cells}, "
            f"P {first.config.payload_cap}: {len(records)} record frames (longest {longest} bits), "
            f"{len(stretch) - len(records)} latents frames")


def stream_note(stretch):
    """One line on the records of a stretch of threshold-sum frames under one table."""
    first, last = stretch[0][0], stretch[-1][0]
    records = [frame.record for _, frame in stretch if frame.record is not None]
    cut = sum(record.truncated for record in records)
    flagged = sum(frame.truncation for _, frame in stretch)
    waits = [(token.crossing - origin) % k.CROSSINGS for token, frame in stretch for origin in frame.started]
    bits = sum(record.length for record in records)
    text = (f"threshold-sum crossings {first.crossing} to {last.crossing} (cycles {first.cycle} to {last.cycle}), "
            f"P {first.config.payload_cap}: {len(records)} records, mean {bits / max(len(records), 1):.1f} bits, "
            f"{cut} truncated (share {cut / max(len(records), 1):.6f}), {flagged} frames with the truncation flag")
    if waits:
        text += f", wait {min(waits)} to {max(waits)} crossings (mean {sum(waits) / len(waits):.2f})"
    return text


def _payload(config, latents, energies, codes, buffered):
    mode = config.mode
    if mode in k.ENCODER_MODES:
        return encoder_payload(latents, config.latent_width)
    if mode == k.MODE_THRESHOLD:
        return buffered.payload
    if mode == k.MODE_BEST_CHOICE:
        return best_choice_payload(energies, config.bc_n)
    if mode == k.MODE_SUPER_CELL:
        return super_cell_payload(energies)
    if mode == k.MODE_REPEATER:
        return repeater_payload(codes)
    raise AssertionError(f"mode {mode} in an active table")


def read_register(control, address, cycle, record, before=None):
    stimulus = control.stimulus
    fixed = {
        k.REG_ID: k.ID_VALUE,
        k.REG_REVISION: k.REVISION_VALUE,
        k.REG_MAX_LINKS: stimulus.parameters["MAX_LINKS"],
        k.REG_BUF_DEPTH: stimulus.parameters["BUF_DEPTH"],
        k.REG_ACC_W: stimulus.parameters["ACC_W"],
    }
    if address in fixed:
        return fixed[address]
    if address in k.COUNTER_ADDRESSES:
        return control.counters[k.COUNTER_ADDRESSES[address]].value_at(cycle, READ_MARGIN, record)
    index = address - k.FRAME_COUNTER_BASE
    if 0 <= index < 2 * len(control.frame_counters):
        # Reads must come here in cycle order, because a low byte latches its high byte.
        counter = control.frame_counters[index // 2]
        if index % 2:
            return counter.read_high(cycle, record)
        return counter.read_low(cycle, record)
    if k.PATTERN_WINDOW <= address <= k.PATTERN_WINDOW_END:
        return control.window_values[id(record)]
    if k.SNAPSHOT_WINDOW <= address <= k.SNAPSHOT_WINDOW_END:
        return control.snapshot.values[id(record)]
    if address in control.timelines:
        value = control.timelines[address].value_at(cycle, READ_MARGIN, record, before)
        if value is None:
            raise ModelError(record, f"register 0x{address:04X} is left open by the specification here")
        return value
    return 0


def _reads(control):
    lines = []
    for record in control.stimulus.reads:
        address, address_text = record.values
        cycle = record.cycle + k.I2C_DELAY
        if cycle > control.end:
            control.notes.append(f"read of cycle {record.cycle} ends after the run, not modelled")
            continue
        states = control.active[record.cycle:cycle + READ_MARGIN + 1]
        if None in states:
            raise ModelError(record, "I2C read before the first reset")
        if not all(states[:k.I2C_DELAY + 1]):
            # The reset idles the target before it takes the byte, so no bit is driven.
            control.notes.append(f"read of cycle {record.cycle} meets a reset before cycle {cycle}, reads 0xff")
            value = 0xFF
        else:
            # A reset just after the byte is taken does not change it.
            reset_from = None
            if not all(states):
                reset_from = cycle + 1 + states[k.I2C_DELAY + 1:].index(False)
            value = read_register(control, address, cycle, record, reset_from)
        lines.append((record.cycle, f"read {record.cycle} {address_text} {value:02x}"))
    return lines


def run(stimulus):
    control = Control(stimulus).run()
    records = []
    inputs = []
    outputs = []
    for segment in control.segments:
        inputs.append([])
        outputs.append([])
        records.extend(_segment_frames(control, segment, inputs[-1], outputs[-1]))
    reads = [record for record in stimulus.reads
             if k.SNAPSHOT_WINDOW <= record.values[0] <= k.SNAPSHOT_WINDOW_END]
    control.snapshot = Snapshot(control).run(control.segments, inputs, outputs, reads)
    control.timelines.update(control.snapshot.timelines)
    control.notes.extend(control.snapshot.notes)
    records.extend(_reads(control))
    for cycle, record in stimulus.map_flip_records.items():
        if cycle not in stimulus.map_flips_taken:
            raise ModelError(record, "no threshold-sum record of a data frame starts its token in this cycle")
    records.sort(key=lambda record: record[0])
    parameters = " ".join(f"{name}={value}" for name, value in stimulus.parameters.items())
    header = [f"note mtmodel {parameters}"] + [f"note {note}" for note in control.notes]
    return header + [text for _, text in records]


def run_lines(lines):
    return run(parse(lines))


def run_file(path):
    with open(path) as handle:
        return run_lines(handle)
