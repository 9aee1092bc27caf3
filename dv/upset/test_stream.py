"""Threshold-sum runs judged by their records, on made-up frames."""

import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_upsets  # noqa: E402
import stream  # noqa: E402
from run_upsets import SLOT  # noqa: E402

# Tag, flags and record pointer ahead of the payload, on four links
CAP = 4 * 32 - 25
LAYOUT = ["1", str(CAP), "0", "0", "0", "1", "0", "0", "12", "1", "0", "0", "16", "1", "25", "1"]
FIRST_CROSSING = 3550
COUNT = 40
SPOILED = 10


def record(crossing, cells, truncated=0):
    bits = [(crossing >> k) & 1 for k in range(12)]
    bits += [(len(cells) >> k) & 1 for k in range(6)]
    bits += [truncated, 0, 0]
    bits += [int(cell in cells) for cell in range(48)]
    for cell in sorted(cells):
        bits += [(cells[cell] >> k) & 1 for k in range(7)]
    return bits


def records(seed=3):
    rng = random.Random(seed)
    return [record((FIRST_CROSSING + n) % stream.CROSSINGS,
                   {cell: rng.randrange(128) for cell in rng.sample(range(48), rng.randrange(3, 8))})
            for n in range(COUNT)]


def frames(stream_records, flags=None):
    """Frames of crossings FIRST_CROSSING on, the record of each appended after its frame."""
    queue = []
    starts = []
    out = []
    for n, bits in enumerate(stream_records):
        crossing = (FIRST_CROSSING + n) % stream.CROSSINGS
        taken = queue[:CAP]
        taken_starts = [s for s in starts if s < CAP]
        queue = queue[CAP:]
        starts = [s - CAP for s in starts if s >= CAP]
        payload = sum(bit << k for k, bit in enumerate(taken))
        pointer = taken_starts[0] if taken_starts else stream.POINTER_NONE
        flag = (flags or {}).get(n, 0)
        out.append(crossing | (flag << 12) | (pointer << 16) | (payload << 25))
        starts.append(len(queue))
        queue += bits
    return out


def lengthen(stream_records, ordinal):
    """The record with one more cell, as after a flip in its map and count."""
    changed = list(stream_records)
    bits = changed[ordinal]
    count = stream.bits_value(bits, 12, 6)
    cells = {cell: stream.bits_value(bits, 69 + 7 * k, 7)
             for k, cell in enumerate(c for c in range(48) if bits[21 + c])}
    free = next(cell for cell in range(48) if cell not in cells)
    cells[free] = 0x55
    assert len(cells) == count + 1
    changed[ordinal] = record(stream.bits_value(bits, 0, 12), cells)
    return changed


def judge_frames(block_records, block_flags=None):
    layout = stream.Layout(LAYOUT)
    expected = frames(records())
    block = frames(block_records, block_flags)
    allowed = {SPOILED - 2, SPOILED - 1}
    cycles = [1000 + SLOT * n for n in range(COUNT)]
    return stream.differences(expected[2:], block[2:], layout, allowed, cycles[2:])


def test_stream_decodes():
    layout = stream.Layout(LAYOUT)
    expected = frames(records())
    payloads = [layout.value(frame, stream.PAYLOAD) for frame in expected]
    crossings = [layout.value(frame, stream.TAG) for frame in expected]
    pointers = [layout.value(frame, stream.POINTER) for frame in expected]
    assert pointers[1] == 0
    decoded = stream.Stream(payloads[1:], crossings[1:], pointers[1:], FIRST_CROSSING, CAP)
    assert decoded.records[:decoded.complete] == records()[:decoded.complete]
    assert decoded.complete >= COUNT - 3
    assert not decoded.dirty
    assert judge_frames(records()) is None


def test_shifted_stream_confined():
    # the longer record moves every later one, each still intact
    shifted = lengthen(records(), SPOILED)
    assert frames(shifted)[SPOILED + 2] != frames(records())[SPOILED + 2]
    assert judge_frames(shifted) is None
    # the next crossing may be spoiled as well
    assert judge_frames(lengthen(shifted, SPOILED + 1)) is None
    # a count that disagrees with the codes spoils only its own record, since
    # the pointers find the next one
    miscounted = list(shifted)
    bits = list(miscounted[SPOILED])
    bits[12:18] = [(stream.bits_value(bits, 12, 6) - 1 >> k) & 1 for k in range(6)]
    miscounted[SPOILED] = bits
    assert judge_frames(miscounted) is None


def cut_by_rule(stream_records, ordinal, keep):
    """The record cut to its first keep cells and flagged, as after a count and map that disagree."""
    changed = list(stream_records)
    bits = changed[ordinal]
    cells = {cell: stream.bits_value(bits, 69 + 7 * k, 7)
             for k, cell in enumerate(c for c in range(48) if bits[21 + c])}
    kept = {cell: cells[cell] for cell in sorted(cells)[:keep]}
    changed[ordinal] = record(stream.bits_value(bits, 0, 12), kept, truncated=1)
    return changed


def test_rule_cut_record_confined():
    cut = cut_by_rule(records(), SPOILED, 1)
    assert frames(cut)[SPOILED + 2] != frames(records())[SPOILED + 2]
    # the record's own frame carries the truncation flag, and the later
    # records move up intact
    assert judge_frames(cut, {SPOILED: 1 << 2}) is None
    assert "error flags" in judge_frames(cut, {SPOILED: 1 << 2, SPOILED + 2: 1 << 2})


def test_later_record_finding():
    changed = lengthen(records(), SPOILED)
    bits = list(changed[SPOILED + 3])
    bits[70] ^= 1
    changed[SPOILED + 3] = bits
    assert "record of crossing" in judge_frames(changed)
    # a record two crossings on is already beyond the allowed pair
    assert "record of crossing" in judge_frames(lengthen(records(), SPOILED + 2))


def test_later_record_cut_finding():
    cut = lengthen(records(), SPOILED)
    later = next(n for n in range(SPOILED + 2, COUNT) if stream.bits_value(cut[n], 12, 6) > 0)
    bits = cut[later]
    cells = {cell: stream.bits_value(bits, 69 + 7 * k, 7)
             for k, cell in enumerate(c for c in range(48) if bits[21 + c])}
    cells.pop(max(cells))
    cut[later] = record(stream.bits_value(bits, 0, 12), cells, truncated=1)
    assert "record of crossing" in judge_frames(cut)
    # the truncation flag of a later frame alone is a finding too
    flagged = judge_frames(lengthen(records(), SPOILED), {later: 1 << 2})
    assert "error flags" in flagged


def test_pointer_and_fill_findings():
    layout = stream.Layout(LAYOUT)
    shifted = lengthen(records(), SPOILED)
    expected = frames(records())
    block = frames(shifted)
    cycles = [1000 + SLOT * n for n in range(COUNT)]
    allowed = {SPOILED - 2, SPOILED - 1}
    target = next(n for n in range(SPOILED + 4, COUNT) if layout.value(block[n], stream.POINTER) != 0)
    wrong = list(block)
    wrong[target] ^= 1 << 16
    # a moved pointer cuts the record before it at the wrong place
    assert "record of crossing" in stream.differences(expected[2:], wrong[2:], layout, allowed, cycles[2:])
    # the crossing tag of a later frame
    wrong = list(block)
    wrong[target] ^= 1
    assert "crossing tag" in stream.differences(expected[2:], wrong[2:], layout, allowed, cycles[2:])


def monitor_events(expected, block, cycles):
    events = [("layout", cycles[0], *LAYOUT)]
    for cycle, want, got in zip(cycles, expected, block):
        if want != got:
            events.append(("bad", cycle, "0", "1", f"{got:x}"))
    return events


def test_judge_by_records():
    cycles = [1000 + SLOT * n for n in range(COUNT)]
    expected = frames(records())
    contents = dict(zip(cycles, expected))
    start = cycles[SPOILED] - 10
    stop = cycles[-1] + 1
    judge = run_upsets.datapath_classifier(cycles, 13, contents)
    shifted = monitor_events(expected, frames(lengthen(records(), SPOILED)), cycles)
    assert judge(shifted, start, stop, {"unit": "u_threshold_sel"})[0] == "records"
    # frame rule first, so one wrong frame stays confined
    one = [("layout", cycles[0], *LAYOUT), ("bad", cycles[SPOILED], "0", "1", f"{expected[SPOILED] ^ 1:x}")]
    assert judge(one, start, stop)[0] == "confined"
    changed = lengthen(records(), SPOILED)
    bits = list(changed[SPOILED + 4])
    bits[3] ^= 1
    changed[SPOILED + 4] = bits
    outcome, note = judge(monitor_events(expected, frames(changed), cycles), start, stop)
    assert outcome == "finding"
    assert "record of crossing" in note
    # no frame contents, or no packing table, can't be judged by records
    bare = [event[:4] for event in shifted if event[0] == "bad"]
    assert judge([shifted[0]] + bare, start, stop)[0] == "finding"
    assert judge(shifted[1:], start, stop)[0] == "finding"
    # the carry rule no longer applies once records are judged
    carried = [shifted[0], ("bad", cycles[SPOILED + 1], "0", "1", f"{expected[SPOILED + 1]:x}"),
               ("bad", cycles[SPOILED + 8], "0", "1", f"{expected[SPOILED + 8] ^ (1 << 12):x}")]
    assert judge(carried, start, stop, {"unit": "u_threshold_sel"})[0] == "finding"


def test_records_verdict(tmp_path):
    from test_classify import table_verdict
    assert table_verdict(tmp_path, ["masked", "confined", "records"]) == 0
    assert table_verdict(tmp_path, ["masked", "records", "finding"]) == 1
