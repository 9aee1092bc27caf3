from dataclasses import replace
from types import SimpleNamespace

import numpy as np
import pytest

from bench import Bench, codes_with, field, frame_cycle, program, token_cycle, traffic
from mtmodel import ModelError
from mtmodel.buffer import PayloadBuffer, buffer_frames, threshold_record
from mtmodel.constants import FCMD_IDLE, FCMD_OUT_LINK_RESET
from mtmodel.registers import RESET_CONFIG

NONE = 0x1FF
FIELDS = ((0, True), (8, True), (20, True), (23, True), (27, True), (115, True), (35, True))


def config(cap=80, thresholds=None, mode=1, train_count=4, fields=FIELDS):
    if thresholds is None:
        thresholds = np.full(48, 4095, dtype=np.int64)
    return replace(RESET_CONFIG, mode=mode, payload_cap=cap, thresholds=np.asarray(thresholds),
                   train_count=train_count, fields=fields)


def thresholds(*cells):
    values = np.full(48, 4095, dtype=np.int64)
    values[list(cells)] = 0
    return values


def tokens(configs, commands=None, strobe_errors=()):
    return [
        SimpleNamespace(crossing=100 + n, cycle=13 * n, config=c, strobe_error=n in strobe_errors,
                        command=(commands or {}).get(n, FCMD_IDLE))
        for n, c in enumerate(configs)
    ]


def bits(value, first, count):
    return (value >> first) & ((1 << count) - 1)


# Records

def test_record_layout():
    # crossing 5, cells 2 (E 100, code 0x24) and 40 (E 7, code 7), link error, no strobe error
    row = np.zeros(48, dtype=np.int64)
    row[2], row[40], row[41] = 100, 7, 6
    record = threshold_record(5, row, thresholds(2, 40), 1, 0, 500)
    assert record.length == 83
    assert not record.truncated
    expected = 5 | 2 << 12 | 1 << 19 | 1 << (21 + 2) | 1 << (21 + 40) | 0x24 << 69 | 0x07 << 76
    assert record.bits == expected


def test_record_selects_at_equal_threshold():
    row = np.zeros(48, dtype=np.int64)
    row[7], row[8] = 300, 299
    limits = np.full(48, 300, dtype=np.int64)
    record = threshold_record(0, row, limits, 0, 1, 500)
    # cell 7 only; 300 has b = 8, e = 6, m = 300 / 32 - 8 = 1: code 0x31
    assert record.cells == [7]
    assert record.bits == 1 << 12 | 1 << 20 | 1 << 28 | 0x31 << 69


def test_empty_and_full_record():
    row = np.full(48, 16, dtype=np.int64)
    empty = threshold_record(3563, row, np.full(48, 17), 0, 0, 500)
    assert (empty.length, empty.bits) == (69, 3563)
    full = threshold_record(1, row, np.zeros(48), 0, 0, 405)
    assert full.length == 405
    assert bits(full.bits, 12, 6) == 48
    assert bits(full.bits, 21, 48) == (1 << 48) - 1
    assert all(bits(full.bits, 69 + 7 * j, 7) == 0x10 for j in range(48))


def test_record_cut_at_cell_boundary():
    # free 83 holds two cells exactly; free 82 holds one
    row = np.zeros(48, dtype=np.int64)
    row[2], row[40] = 100, 7
    whole = threshold_record(5, row, thresholds(2, 40), 0, 0, 83)
    assert (whole.length, whole.truncated) == (83, False)
    cut = threshold_record(5, row, thresholds(2, 40), 0, 0, 82)
    assert (cut.length, cut.truncated, cut.cells) == (76, True, [2])
    assert cut.bits == 5 | 1 << 12 | 1 << 18 | 1 << 23 | 0x24 << 69


def test_record_cut_to_no_cells():
    row = np.full(48, 16, dtype=np.int64)
    record = threshold_record(9, row, np.zeros(48), 0, 0, 75)
    assert (record.length, record.truncated) == (69, True)
    assert record.bits == 9 | 1 << 18


# The queue

def test_queue_pointer_and_straddle():
    # the example of the specification: P = 80, 83-bit records
    buffer = PayloadBuffer(depth=12)
    first = SimpleNamespace(bits=(1 << 83) - 1, length=83)
    second = SimpleNamespace(bits=0b101 << 80 | 0x1234, length=83)
    assert buffer.take(80) == (0, NONE)
    buffer.append(first)
    assert buffer.take(80) == ((1 << 80) - 1, 0)
    buffer.append(second)
    payload, pointer = buffer.take(80)
    assert pointer == 3
    assert payload == 0b111 | 0x1234 << 3
    payload, pointer = buffer.take(80)
    assert (payload, pointer) == (0b101000, NONE)
    assert buffer.length == 0


def test_frames_of_the_specification_example():
    # cells 0 (E 100, code 0x24) and 1 (E 7) selected: every record is 83 bits
    energies = np.zeros((4, 48), dtype=np.int64)
    energies[:, 0], energies[:, 1] = 100, 7
    active = config(thresholds=thresholds(0, 1))
    frames = buffer_frames(tokens([active] * 4), energies, [0] * 4, [False] * 4, 12)
    record = 2 << 12 | 0b11 << 21 | 0x24 << 69 | 0x07 << 76

    assert (frames[0].payload, frames[0].pointer, frames[0].truncation) == (0, NONE, False)
    assert frames[1].pointer == 0
    assert frames[1].payload == bits(100 | record, 0, 80)
    # frame 2: bits 80..82 of record 100 (code 7 ends there: 0b000), then record 101 from bit 3
    assert frames[2].pointer == 3
    assert frames[2].payload == bits(100 | record, 80, 3) | bits(101 | record, 0, 77) << 3
    # frame 3: bits 77..82 of record 101, then record 102 from bit 6
    assert frames[3].pointer == 6
    assert frames[3].payload == bits(101 | record, 77, 6) | bits(102 | record, 0, 74) << 6


def test_pointer_none_inside_a_long_record():
    # cells 0..19 selected: 69 + 140 = 209-bit records with P = 80
    energies = np.full((4, 48), 16, dtype=np.int64)
    active = config(thresholds=thresholds(*range(20)))
    frames = buffer_frames(tokens([active] * 4), energies, [0] * 4, [False] * 4, 12)
    assert [frame.pointer for frame in frames] == [NONE, 0, NONE, 49]
    record = 100 | 20 << 12 | ((1 << 20) - 1) << 21 | sum(0x10 << (69 + 7 * j) for j in range(20))
    assert frames[2].payload == bits(record, 80, 80)
    assert frames[3].payload == bits(record, 160, 49) | bits(record + 1, 0, 31) << 49


def test_buffer_full_cuts_records():
    # BUF_DEPTH 4, P = 75: the limit is 300 = 69 + 7 x 33. All 48 cells are selected.
    energies = np.full((4, 48), 16, dtype=np.int64)
    active = config(cap=75, thresholds=np.zeros(48))
    frames = buffer_frames(tokens([active] * 4), energies, [0] * 4, [False] * 4, 4)
    # record 0 gets the whole limit: 33 cells, 300 bits; frame 0 carries the flag
    assert frames[0].record.cells == list(range(33))
    assert frames[0].record.length == 300
    assert frames[0].truncation
    # frame 1 takes 75, leaving 225: free 75 holds no cell
    assert (frames[1].record.length, frames[1].record.truncated, frames[1].truncation) == (69, True, True)
    # frame 2 leaves 225 - 75 + 69 = 219: free 81 holds one cell
    assert frames[2].record.cells == [0]
    assert frames[2].truncation


def test_buffer_exactly_full_is_not_cut():
    # 33 cells give exactly the 300 bits of the limit
    energies = np.full((2, 48), 16, dtype=np.int64)
    active = config(cap=75, thresholds=thresholds(*range(33)))
    frames = buffer_frames(tokens([active] * 2), energies, [0] * 2, [False] * 2, 4)
    assert frames[0].record.length == 300
    assert not frames[0].truncation
    assert not frames[0].record.truncated


def test_record_flags_of_its_own_crossing():
    energies = np.full((3, 48), 16, dtype=np.int64)
    active = config()
    frames = buffer_frames(tokens([active] * 3, strobe_errors=(1,)), energies, [1, 0, 0], [False] * 3, 12)
    # record 100 has the link error, record 101 the strobe error; each leaves in the next frame
    assert frames[1].payload == 100 | 1 << 19
    assert frames[2].payload == 101 | 1 << 20


# Discard events

def test_commit_leaving_the_mode():
    energies = np.full((8, 48), 16, dtype=np.int64)
    first = config(thresholds=thresholds(*range(20)))
    encoder = config(mode=0)
    again = config(thresholds=thresholds(*range(20)))
    configs = [first] * 3 + [encoder] * 3 + [again] * 2
    frames = buffer_frames(tokens(configs), energies, [0] * 8, [False] * 8, 12)
    assert [frame.truncation for frame in frames] == [False] * 3 + [True, False, False, False, False]
    assert all(frame.payload == 0 and frame.pointer == NONE for frame in frames[3:7])
    # entering again finds the buffer empty: frame 6 takes nothing and its flag is clear
    assert frames[7].pointer == 0
    assert bits(frames[7].payload, 0, 12) == 106


def test_commit_changing_the_table():
    energies = np.full((6, 48), 16, dtype=np.int64)
    first = config(thresholds=thresholds(*range(20)))
    moved = dict(enumerate(FIELDS))
    moved[5] = (116, True)
    second = config(thresholds=thresholds(*range(20)), fields=tuple(moved.values()))
    frames = buffer_frames(tokens([first] * 3 + [second] * 3), energies, [0] * 6, [False] * 6, 12)
    assert (frames[3].payload, frames[3].pointer, frames[3].truncation) == (0, NONE, True)
    # record 103 is the first under the new table
    assert frames[4].pointer == 0
    assert bits(frames[4].payload, 0, 12) == 103
    assert not frames[4].truncation


def test_commit_changing_the_capacity():
    energies = np.full((4, 48), 16, dtype=np.int64)
    first = config(thresholds=thresholds(0))
    second = config(cap=90, thresholds=thresholds(0))
    frames = buffer_frames(tokens([first] * 2 + [second] * 2), energies, [0] * 4, [False] * 4, 12)
    assert frames[1].pointer == 0
    assert (frames[2].payload, frames[2].truncation) == (0, True)
    # record 102 (76 bits) whole in frame 3
    assert frames[3].payload == 102 | 1 << 12 | 1 << 21 | 0x10 << 69


def test_commit_keeping_the_table_keeps_the_queue():
    energies = np.full((4, 48), 16, dtype=np.int64)
    first = config(thresholds=thresholds(0))
    second = config(thresholds=thresholds(1))
    frames = buffer_frames(tokens([first] * 2 + [second] * 2), energies, [0] * 4, [False] * 4, 12)
    assert not any(frame.truncation for frame in frames)
    assert bits(frames[2].payload, 0, 12) == 101
    assert bits(frames[3].payload, 21, 48) == 0b10


def test_output_link_reset():
    # reset on token 2 with TRAIN_COUNT 2: frames 2 and 3 train, and records 101 to 103 are lost
    energies = np.full((7, 48), 16, dtype=np.int64)
    active = config(train_count=2)
    training = [False, False, True, True, False, False, False]
    frames = buffer_frames(tokens([active] * 7, {2: FCMD_OUT_LINK_RESET}), energies, [0] * 7, training, 12)
    assert frames[1].payload == 100
    assert (frames[4].payload, frames[4].pointer, frames[4].truncation) == (0, NONE, True)
    assert frames[4].record is not None
    assert (frames[5].payload, frames[5].pointer, frames[5].truncation) == (104, 0, False)
    assert frames[6].payload == 105


def test_output_link_reset_with_no_training():
    # TRAIN_COUNT 0: frame 2 is the first data frame and record 101 is lost
    energies = np.full((4, 48), 16, dtype=np.int64)
    active = config(train_count=0)
    frames = buffer_frames(tokens([active] * 4, {2: FCMD_OUT_LINK_RESET}), energies, [0] * 4, [False] * 4, 12)
    assert (frames[2].payload, frames[2].truncation) == (0, True)
    assert frames[3].payload == 102
    assert not frames[3].truncation


def test_output_link_reset_outside_the_mode_sets_no_flag():
    energies = np.full((5, 48), 16, dtype=np.int64)
    encoder = config(mode=0, train_count=1)
    training = [False, True, False, False, False]
    frames = buffer_frames(tokens([encoder] * 5, {1: FCMD_OUT_LINK_RESET}), energies, [0] * 5, training, 12)
    assert not any(frame.truncation for frame in frames)


# Commits during training: output link reset on token 1 (R) with TRAIN_COUNT 2,
# so frames 1 and 2 train and frame 3 is the first data frame (D). Records of
# 209 bits at P = 80 keep the queue busy before R.

def training_run(configs, commands=None, training=(False, True, True, False, False)):
    energies = np.full((len(configs), 48), 16, dtype=np.int64)
    return buffer_frames(tokens(configs, commands if commands is not None else {1: FCMD_OUT_LINK_RESET}),
                         energies, [0] * len(configs), list(training), 12)


BUSY = config(train_count=2, thresholds=thresholds(*range(20)))
WIDER = config(cap=90, train_count=2, thresholds=thresholds(*range(20)))
ENCODER = config(mode=0, train_count=2)


@pytest.mark.parametrize("configs, flagged", [
    ([ENCODER, ENCODER, BUSY, BUSY, BUSY], True),  # enters, T < D: record 102 lost
    ([ENCODER, ENCODER, ENCODER, BUSY, BUSY], False),  # enters, T = D: nothing lost
    ([ENCODER, BUSY, BUSY, BUSY, BUSY], True),  # enters, T = R: records 101 and 102 lost
])
def test_commit_entering_during_training(configs, flagged):
    frames = training_run(configs)
    assert not any(frame.truncation for frame in frames[:3])
    assert (frames[3].payload, frames[3].pointer, frames[3].truncation) == (0, NONE, flagged)
    assert frames[4].pointer == 0
    assert bits(frames[4].payload, 0, 12) == 103
    assert not frames[4].truncation


@pytest.mark.parametrize("configs", [
    [BUSY, BUSY, ENCODER, ENCODER, ENCODER],  # leaves, T < D
    [BUSY, BUSY, BUSY, ENCODER, ENCODER],  # leaves, T = D
    [BUSY, ENCODER, ENCODER, ENCODER, ENCODER],  # leaves, T = R: only the queue before R
])
def test_commit_leaving_during_training(configs):
    frames = training_run(configs)
    assert not any(frame.truncation for frame in frames[:3])
    # one flag for every discard before D, in the new mode
    assert (frames[3].payload, frames[3].pointer, frames[3].truncation, frames[3].record) == (0, NONE, True, None)
    assert not frames[4].truncation
    assert frames[4].record is None


@pytest.mark.parametrize("configs", [
    [BUSY, BUSY, WIDER, WIDER, WIDER],  # changes P, T < D
    [BUSY, BUSY, BUSY, WIDER, WIDER],  # changes P, T = D
    [BUSY, WIDER, WIDER, WIDER, WIDER],  # changes P, T = R
])
def test_commit_changing_the_table_during_training(configs):
    frames = training_run(configs)
    assert (frames[3].payload, frames[3].pointer, frames[3].truncation) == (0, NONE, True)
    # record 103 is the first under P = 90
    assert frames[4].pointer == 0
    assert frames[4].payload == bits(frames[3].record.bits, 0, 90)
    assert bits(frames[4].payload, 0, 12) == 103
    assert not frames[4].truncation


def test_commit_on_a_reset_with_no_training():
    # TRAIN_COUNT 0: R is the first data frame
    no_training = (False,) * 3
    entering = training_run([ENCODER, BUSY, BUSY], training=no_training)
    assert (entering[1].payload, entering[1].pointer, entering[1].truncation) == (0, NONE, False)
    assert bits(entering[2].payload, 0, 12) == 101
    leaving = training_run([BUSY, ENCODER, ENCODER], training=no_training)
    assert [frame.truncation for frame in leaving] == [False, True, False]
    changing = training_run([BUSY, WIDER, WIDER], training=no_training)
    assert (changing[1].payload, changing[1].truncation) == (0, True)
    assert bits(changing[2].payload, 0, 12) == 101


def test_training_outside_the_mode_after_an_empty_leave():
    # leaving finds the queue empty after a training stretch in the encoder: no flag
    energies = np.full((6, 48), 16, dtype=np.int64)
    configs = [BUSY, ENCODER, ENCODER, ENCODER, ENCODER, ENCODER]
    frames = buffer_frames(tokens(configs, {3: FCMD_OUT_LINK_RESET}), energies, [0] * 6,
                           [False, False, False, True, True, False], 12)
    assert [frame.truncation for frame in frames] == [False, True, False, False, False, False]


def test_commit_leaving_into_another_selection_mode():
    # the flag is set in frame 3 whatever its mode, here best-choice
    energies = np.full((5, 48), 16, dtype=np.int64)
    first = config(thresholds=thresholds(0, 1))
    best_choice = config(mode=2)
    frames = buffer_frames(tokens([first] * 3 + [best_choice] * 2), energies, [0] * 5, [False] * 5, 12)
    assert [frame.truncation for frame in frames] == [False, False, False, True, False]
    assert (frames[3].payload, frames[3].pointer, frames[3].record) == (0, NONE, None)


def test_records_started_per_frame():
    # 83-bit records with P = 80: each record starts in the frame after its crossing
    energies = np.zeros((4, 48), dtype=np.int64)
    energies[:, 0], energies[:, 1] = 100, 7
    active = config(thresholds=thresholds(0, 1))
    frames = buffer_frames(tokens([active] * 4), energies, [0] * 4, [False] * 4, 12)
    assert [frame.started for frame in frames] == [[], [100], [101], [102]]


def test_record_waits_behind_a_long_queue():
    # BUF_DEPTH 4, P = 75, all cells selected. Record 100 takes the whole 300 bits,
    # records 101 (69 bits) and 102 (76) follow, and both start in frame 105: a wait
    # of BUF_DEPTH crossings for record 101.
    energies = np.full((6, 48), 16, dtype=np.int64)
    active = config(cap=75, thresholds=np.zeros(48))
    frames = buffer_frames(tokens([active] * 6), energies, [0] * 6, [False] * 6, 4)
    assert [frame.started for frame in frames] == [[], [100], [], [], [], [101, 102]]


# Map bits flipped after the count was taken


def map_flip_run(flips=(), cap=120, last=24):
    """Threshold-sum from crossing 14 with cells 3 and 9 selected in every crossing (83-bit
    records), P = cap over six links with the record pointer at 160, and the map bits of
    record 20 flipped."""
    bench = Bench()
    traffic(bench, last, codes_with(c3=0x20, c9=0x30))
    writes = [(0x0100, 1), (0x0103, 6), (0x012E, cap), (0x012F, 0), (0x0306, 0), (0x0307, 0), (0x0312, 0),
              (0x0313, 0), (0x012A, 160), (0x012B, 0x80)]
    program(bench, 1, writes, target=14)
    for cell in flips:
        bench.line(f"record_map {token_cycle(20)} {cell}")
    return bench.run(frame_cycle(last))


def record_fields(words, cap=120):
    bits = field(words, 35, cap)
    count = bits >> 12 & 0x3F
    return {
        "crossing": bits & 0xFFF,
        "count": count,
        "flag": bits >> 18 & 1,
        "map": bits >> 21 & ((1 << 48) - 1),
        "codes": [bits >> (69 + 7 * slot) & 0x7F for slot in range(count)],
        "rest": bits >> (69 + 7 * count),
        "frame_flag": field(words, 23, 4) >> 2 & 1,
        "pointer": field(words, 160, 9),
    }


def test_map_flip_examples():
    plain = map_flip_run()
    whole = record_fields(plain.frames[frame_cycle(21)])
    assert (whole["crossing"], whole["count"], whole["flag"], whole["map"]) == (20, 2, 0, 1 << 3 | 1 << 9)
    assert whole["pointer"] == 0 and whole["rest"] == 0
    codes = whole["codes"]
    assert field_flag(plain, 20) == 0

    # a bit set between the two cells: cut to 2 cells, map bits 3 and 5, the codes of the first two slots
    added = map_flip_run([5])
    record = record_fields(added.frames[frame_cycle(21)])
    assert (record["count"], record["flag"], record["map"], record["codes"]) == (2, 1, 1 << 3 | 1 << 5, codes)
    assert field_flag(added, 20) == 1

    # cell 9 cleared: cell 3 alone, 76 bits
    cleared = map_flip_run([9])
    record = record_fields(cleared.frames[frame_cycle(21)])
    assert (record["count"], record["flag"], record["map"], record["codes"]) == (1, 1, 1 << 3, codes[:1])
    assert record["rest"] == 0
    assert field_flag(cleared, 20) == 1

    # a bit set above both cells: the map's lowest two set bits are 3 and 9, so only the flag changes
    above = map_flip_run([30])
    record = record_fields(above.frames[frame_cycle(21)])
    assert (record["count"], record["flag"], record["map"], record["codes"]) == (2, 1, 1 << 3 | 1 << 9, codes)

    # every other frame is as without the flip
    for run in (added, cleared, above):
        for cycle, words in plain.frames.items():
            if cycle not in (frame_cycle(20), frame_cycle(21)):
                assert run.frames[cycle] == words, cycle


def field_flag(result, n):
    return record_fields(result.frames[frame_cycle(n)])["frame_flag"]


def test_map_flip_cut_for_room():
    # P = 80 and BUF_DEPTH 12: 83-bit records fill the queue by 3 bits a crossing, so record 20
    # is whole, and a set bit still cuts it to its two cells with both flags
    plain = map_flip_run(cap=80)
    flipped = map_flip_run([5], cap=80)
    assert field_flag(plain, 20) == 0
    assert field_flag(flipped, 20) == 1


def test_map_flip_outside_a_record_is_refused():
    bench = Bench()
    bench.line("record_map 500 3")
    with pytest.raises(ModelError, match="no threshold-sum record"):
        bench.run(700)
