"""Selection modes from stimulus to frame."""

import pytest

from bench import (
    Bench,
    codes_with,
    crossing,
    field,
    flags,
    frame_cycle,
    mode,
    payload,
    program,
    slot,
    traffic,
)
from mtmodel import ModelError

NONE = 0x1FF
TRUNCATION = 4


def test_best_choice_frame():
    # cells of code 0x10 (E 16), cells 9 and 30 at 0x20 (64), cell 2 at 0x18 (32); gain 1024
    bench = Bench()
    traffic(bench, 16, codes_with(c9=0x20, c30=0x20, c2=0x18))
    after = program(bench, 2, [(0x0100, 2), (0x0102, 3)], target=12)
    bench.read(slot(after), 0x0014)
    result = bench.run(frame_cycle(16))
    assert result.reads[slot(after)] == 0
    before = result.frames[frame_cycle(11)]
    assert mode(before) == 0
    for n in range(12, 17):
        words = result.frames[frame_cycle(n)]
        assert mode(words) == 2
        assert crossing(words) == n
        assert payload(words) == (9 | 0x20 << 6) | (30 | 0x20 << 6) << 13 | (2 | 0x18 << 6) << 26


def test_best_choice_all_zero_cells():
    # every energy 0: addresses 0 to 5 in order with code 0, and the zero-sum flag
    bench = Bench()
    traffic(bench, 14, [0] * 48)
    program(bench, 2, [(0x0100, 2), (0x0102, 6)], target=12)
    result = bench.run(frame_cycle(14))
    words = result.frames[frame_cycle(13)]
    assert mode(words) == 2
    assert flags(words) == 2
    assert payload(words) == sum(r << 13 * r for r in range(6))


def test_super_cell_frame():
    # group 0 is cells 0, 1, 4, 5: 16 + 16 + 16 + 64 = 112, b = 6, e = 4, m = 6: code 0x26, and
    # the largest cell 5 sits at dr = 1, dc = 1, position 3. Every other group sums to 64 (0x20).
    bench = Bench()
    traffic(bench, 16, codes_with(c5=0x20))
    writes = [(0x0100, 3), (0x0103, 5), (0x012E, 120)]
    after = program(bench, 2, writes, target=12)
    bench.read(slot(after), 0x0014)
    result = bench.run(frame_cycle(16))
    assert result.reads[slot(after)] == 0
    words = result.frames[frame_cycle(14)]
    assert mode(words) == 3
    assert len(words) == 13
    assert payload(words, 120) == (0x26 | 3 << 8) | sum(0x20 << 10 * k for k in range(1, 12))
    # OUT_LINKS 5: links 5 to 12 carry IDLE_WORD (0)
    assert words[5:] == [0] * 8


def test_repeater_frame_with_a_dead_link():
    # link 3 sends zero words and never locks: cells 12 to 15 give zero codes and the link
    # error flag is set
    codes = [0x20 + i for i in range(48)]
    bench = Bench()
    traffic(bench, 18, codes, dead=(3,))
    writes = [(0x0100, 4), (0x0103, 12), (0x012E, 0x50), (0x012F, 0x01)]
    after = program(bench, 2, writes, target=14)
    bench.read(slot(after), 0x0014)
    result = bench.run(frame_cycle(18))
    assert result.reads[slot(after)] == 0
    delivered = [0 if 12 <= i < 16 else code for i, code in enumerate(codes)]
    for n in (14, 18):
        words = result.frames[frame_cycle(n)]
        assert mode(words) == 4
        assert flags(words) == 1
        assert payload(words, 336) == sum(code << 7 * i for i, code in enumerate(delivered))


def test_repeater_rejected_with_four_links():
    bench = Bench(max_links=4)
    traffic(bench, 18, codes_with())
    bench.write(slot(2), 0x0100, 4)
    bench.read(slot(2) + 20, 0x0014)  # W = 336 > P = 80
    bench.write(slot(4), 0x012F, 0x01)  # P = 336 ends at bit 370, past 4 links
    bench.read(slot(4) + 20, 0x0014)
    bench.write(slot(6), 0x0103, 12)  # OUT_LINKS out of range, and 32 x 12 now holds the payload
    bench.read(slot(6) + 20, 0x0014)
    program(bench, 8, [], target=14)
    bench.read(slot(17), 0x0013)
    result = bench.run(frame_cycle(18))
    assert result.reads[slot(2) + 20] == 0x10
    assert result.reads[slot(4) + 20] == 0x08
    assert result.reads[slot(6) + 20] == 0x02
    assert result.reads[slot(17)] == 0x10
    assert all(mode(result.frames[frame_cycle(n)]) == 0 for n in range(19))


def test_check_status_of_each_mode():
    bench = Bench()
    settings = [
        (0x0100, 2, 0x10),  # BC_N 16: W = 208 > 80
        (0x0102, 6, 0x00),  # W = 78
        (0x0102, 7, 0x10),  # W = 91
        (0x0100, 3, 0x10),  # W = 120
        (0x0100, 4, 0x10),  # W = 336
        (0x0100, 5, 0x00),  # encoder B: W = 16 x 5
        (0x0101, 6, 0x10),  # W = 96
        (0x0101, 5, 0x00),
        (0x0125, 0x00, 0x10),  # mode field off, required in mode 5
        (0x0100, 0, 0x10),  # and in mode 0
        (0x0102, 6, 0x10),
        (0x0100, 2, 0x00),  # best-choice, W = 78, needs no mode field
        (0x0100, 6, 0x10),  # automatic A: latents need the mode field
        (0x0125, 0x80, 0x00),  # W = 80 and 69 + 7 x 0 <= 80
        (0x0100, 7, 0x00),
        (0x012D, 0x00, 0x10),  # payload field off
        (0x012D, 0x80, 0x00),
        (0x0100, 1, 0x10),  # no record pointer
        (0x0100, 0, 0x00),
    ]
    for number, (address, value, _) in enumerate(settings):
        bench.write(slot(2 * number), address, value)
        bench.read(slot(2 * number) + 20, 0x0014)
    result = bench.run(slot(2 * len(settings)))
    for number, (_, _, status) in enumerate(settings):
        assert result.reads[slot(2 * number) + 20] == status, number


# Threshold-sum

THRESHOLD_SETUP = [
    (0x0100, 1),  # MODE
    (0x012A, 115),  # record pointer on bits 115..123
    (0x012B, 0x80),
    (0x0300, 0),  # THRESHOLD[0] = 0
    (0x0301, 0),
]


def threshold_run(bench):
    # cell 0 at code 0x20 (E 64) is the only one selected: records of 76 bits.
    # Output link reset on crossing 16 (TRAIN_COUNT 4), commit back to the encoder at 28.
    traffic(bench, 31, codes_with(c0=0x20), commands={16: 0xCC})
    program(bench, 2, THRESHOLD_SETUP, target=12)
    program(bench, 17, [(0x0100, 0)], target=28)
    bench.read(slot(16, 25), 0x0013)
    return bench.run(frame_cycle(31))


def record(n):
    return n | 1 << 12 | 1 << 21 | 0x20 << 69


def test_threshold_stream():
    result = threshold_run(Bench())
    frames = {n: result.frames[frame_cycle(n)] for n in range(32)}
    assert result.reads[slot(16, 25)] == 0x02

    # entering: frame 12 takes nothing, pointer 0x1FF, flag clear
    assert mode(frames[12]) == 1
    assert (payload(frames[12]), field(frames[12], 115, 9), flags(frames[12])) == (0, NONE, 0)
    for n in (13, 14, 15):
        assert (payload(frames[n]), field(frames[n], 115, 9), flags(frames[n])) == (record(n - 1), 0, 0)

    # training on 16 to 19; records 15 to 19 are lost and frame 20 takes nothing
    assert frames[16] == [0xAAAAAAAA] * 4 + [0] * 9
    assert (payload(frames[20]), field(frames[20], 115, 9), flags(frames[20])) == (0, NONE, TRUNCATION)
    assert (payload(frames[21]), field(frames[21], 115, 9), flags(frames[21])) == (record(20), 0, 0)

    # leaving at 28: the flag is set in the first encoder frame only
    assert payload(frames[27]) == record(26)
    assert (mode(frames[28]), flags(frames[28]), field(frames[28], 115, 9)) == (0, TRUNCATION, NONE)
    assert (mode(frames[29]), flags(frames[29])) == (0, 0)


def test_output_link_reset_on_the_commit_that_leaves():
    # training on 28 to 31 in the encoder; the queue before 28 is lost and frame 32 is flagged
    bench = Bench()
    traffic(bench, 33, codes_with(c0=0x20), commands={28: 0xCC})
    program(bench, 2, THRESHOLD_SETUP, target=12)
    program(bench, 17, [(0x0100, 0)], target=28)
    result = bench.run(frame_cycle(33))
    frames = {n: result.frames[frame_cycle(n)] for n in range(34)}
    assert payload(frames[27]) == record(26)
    assert all(frames[n] == [0xAAAAAAAA] * 4 + [0] * 9 for n in range(28, 32))
    assert (mode(frames[32]), flags(frames[32]), field(frames[32], 115, 9)) == (0, TRUNCATION, NONE)
    assert (mode(frames[33]), flags(frames[33])) == (0, 0)


def test_mode_mask_is_no_stimulus_parameter():
    bench = Bench()
    bench.line("param PROVIDED_MODES 31")
    with pytest.raises(ModelError, match="unknown parameter PROVIDED_MODES"):
        bench.run(100)


def test_leaving_into_best_choice_sets_the_flag():
    # Threshold-sum from 12, best-choice with N = 3 from 24. Cell 0 (E 64, code 0x20)
    # ranks first, then cells 1 and 2 (E 16, code 0x10), ties to the lower address.
    bench = Bench()
    traffic(bench, 27, codes_with(c0=0x20))
    program(bench, 2, THRESHOLD_SETUP, target=12)
    program(bench, 17, [(0x0100, 2), (0x0102, 3)], target=24)
    result = bench.run(frame_cycle(27))
    frames = {n: result.frames[frame_cycle(n)] for n in range(28)}
    best = 0 | 0x20 << 6 | (1 | 0x10 << 6) << 13 | (2 | 0x10 << 6) << 26
    assert payload(frames[23]) == record(22)
    assert (mode(frames[24]), flags(frames[24]), field(frames[24], 115, 9)) == (2, TRUNCATION, NONE)
    assert payload(frames[24]) == best
    assert (mode(frames[25]), flags(frames[25]), payload(frames[25])) == (2, 0, best)
