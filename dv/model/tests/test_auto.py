"""Automatic mode choice by occupancy (modes 6 and 7) from stimulus to frame."""

from bench import (
    LINK_ERROR,
    LOCK_CYCLE,
    STROBE_ERROR,
    ZERO_SUM,
    Bench,
    codes_with,
    field,
    flags,
    frame_cycle,
    link_words,
    mode,
    payload,
    program,
    slot,
    token_cycle,
    traffic,
)

NONE = 0x1FF
TRUNCATION = 4
TRAINING = [0xAAAAAAAA] * 4 + [0] * 9

# Cell 9 at code 0x38 (value 512) with GAIN[9] = 2000 gives E = 1000 (code 0x3F), and
# cell 10 at 0x38 with the reset gain gives E = 512. Every other cell is at 0x10 (E = 16).
# THRESHOLD[9] = 1000 and THRESHOLD[10] = 512, the rest stay at 4095.
ONE_CELL = codes_with(c9=0x38)
TWO_CELLS = codes_with(c9=0x38, c10=0x38)
CHOICE_SETUP = [
    (0x0130, 1),  # AUTO_MAX_CELLS
    (0x0212, 2000 & 0xFF),  # GAIN[9]
    (0x0213, 2000 >> 8),
    (0x0312, 1000 & 0xFF),  # THRESHOLD[9]
    (0x0313, 1000 >> 8),
    (0x0314, 512 & 0xFF),  # THRESHOLD[10]
    (0x0315, 512 >> 8),
]

# Two cells selected: S = 46 x 16 + 1000 + 512 = 2248, p = 11, R = floor(2^23 / 2248) = 3731,
# s = 0 and t = 15, so F_0 = floor((16 x 3731 + 16384) / 32768) = 2 and
# F_10 = floor((512 x 3731 + 16384) / 32768) = 58.

# Topology A: W[0][0][1][1] = +1 (weight 4, byte 1 bits 1:0), so activation 0 is F_0 = 2 and
# activation 3 is F_10 = 58. D[0][3] = +1 (byte 0 bits 7:6) with DENSE_SHIFT[0] = 1 gives
# latent 0 = (58 + 1) / 2 = 29, and D[1][0] = +1 (weight 32, byte 8) gives latent 1 = 2.
A_SETUP = [(0x0401, 0x01), (0x0500, 0x40), (0x0508, 0x01), (0x0590, 1)]
A_LATENTS = 29 | 2 << 5

# Topology B: W[0][0][1][1] = +7 (weight 4, byte 2 bits 3:0) and CONV_SHIFT[0] = 3, so
# activation 0 is (7 x 2 + 4) / 8 = 2 and activation 3 is (7 x 58 + 4) / 8 = 51.
# D[0][3] = +1 (byte 1 bits 7:4) with DENSE_SHIFT[0] = 1 gives latent 0 = (51 + 1) / 2 = 26,
# and D[1][0] = +3 (weight 16, byte 8 bits 3:0) gives latent 1 = 6.
B_SETUP = [(0x0402, 0x07), (0x0440, 3), (0x0501, 0x10), (0x0508, 0x03), (0x0590, 1)]
B_LATENTS = 26 | 6 << 5

# Record pointer on bits 115 to 123
POINTER_ON = [(0x012A, 115), (0x012B, 0x80)]


def pointer(words):
    return field(words, 115, 9)


def one_cell_record(n):
    """Record of a crossing that selects cell 9 alone, E = 1000 (code 0x3F)."""
    return n | 1 << 12 | 1 << (21 + 9) | 0x3F << 69


def alternating(bench, last, first=ONE_CELL, second=TWO_CELLS, commands=None):
    """Even crossings carry first, odd crossings second."""
    bench.strobe(LOCK_CYCLE, link_words(3563, first))
    for n in range(last + 1):
        codes = first if n % 2 == 0 else second
        bench.strobe(token_cycle(n), link_words(n, codes), (commands or {}).get(n, 0))


def test_mode_6_record_or_topology_a_latents():
    # The example of the specification: the reset table, LATENT_WIDTH 5 and AUTO_MAX_CELLS 1
    bench = Bench()
    alternating(bench, 25)
    program(bench, 1, [(0x0100, 6)] + CHOICE_SETUP + A_SETUP, target=20)
    result = bench.run(frame_cycle(25))
    frames = {n: result.frames[frame_cycle(n)] for n in range(18, 26)}

    # before the commit: encoder mode with zero weights
    assert (mode(frames[19]), payload(frames[19])) == (0, 0)

    for n in (20, 22, 24):
        words = frames[n]
        assert mode(words) == 6, n
        assert flags(words) == 0, n
        # 76 bits of record, zeros in payload bits 76 to 79
        assert payload(words) == one_cell_record(n), n
        assert one_cell_record(n) >> 76 == 0
    for n in (21, 23, 25):
        words = frames[n]
        assert (mode(words), flags(words), payload(words)) == (0, 0, A_LATENTS), n


def test_mode_7_record_or_topology_b_latents():
    bench = Bench()
    alternating(bench, 25)
    program(bench, 1, [(0x0100, 7)] + CHOICE_SETUP + B_SETUP + POINTER_ON, target=20)
    result = bench.run(frame_cycle(25))
    frames = {n: result.frames[frame_cycle(n)] for n in range(19, 26)}
    assert pointer(frames[19]) == 0  # still the reset table
    for n in (20, 22, 24):
        words = frames[n]
        assert (mode(words), flags(words), pointer(words)) == (6, 0, 0), n
        assert payload(words) == one_cell_record(n), n
    for n in (21, 23, 25):
        words = frames[n]
        assert (mode(words), flags(words), pointer(words)) == (5, 0, NONE), n
        assert payload(words) == B_LATENTS, n


def test_mode_6_pointer_of_each_frame():
    bench = Bench()
    alternating(bench, 23)
    program(bench, 1, [(0x0100, 6)] + CHOICE_SETUP + A_SETUP + POINTER_ON, target=20)
    result = bench.run(frame_cycle(23))
    assert [pointer(result.frames[frame_cycle(n)]) for n in range(20, 24)] == [0, NONE, 0, NONE]
    assert [mode(result.frames[frame_cycle(n)]) for n in range(20, 24)] == [6, 0, 6, 0]


def test_occupancy_at_and_above_the_limit():
    # AUTO_MAX_CELLS 3 needs P >= 69 + 21 = 90: P = 100 on OUT_LINKS 5, record pointer on
    # bits 140 to 148. Cells at code 0x50 have E = 4096 and pass the reset threshold of 4095.
    none = codes_with()
    three = codes_with(c0=0x50, c5=0x50, c47=0x50)
    four = codes_with(c0=0x50, c5=0x50, c20=0x50, c47=0x50)
    patterns = [none, three, four]
    bench = Bench()
    bench.strobe(LOCK_CYCLE, link_words(3563, none))
    for n in range(27):
        bench.strobe(token_cycle(n), link_words(n, patterns[n % 3]))
    writes = [(0x0103, 5), (0x012E, 100), (0x012A, 140), (0x012B, 0x80), (0x0130, 3), (0x0100, 6)]
    after = program(bench, 1, writes, target=18)
    bench.read(slot(after), 0x0014)
    result = bench.run(frame_cycle(26))
    assert result.reads[slot(after)] == 0

    for n in range(18, 27):
        words = result.frames[frame_cycle(n)]
        kind = n % 3
        if kind == 0:
            expected = (6, 0, n)  # empty record of 69 bits
        elif kind == 1:
            record = n | 3 << 12 | (1 << 21 | 1 << 26 | 1 << 68) | 0x50 << 69 | 0x50 << 76 | 0x50 << 83
            expected = (6, 0, record)  # 90 bits, zeros in 90 to 99
        else:
            expected = (0, NONE, 0)  # latents of zero weights
        assert (mode(words), field(words, 140, 9), payload(words, 100)) == expected, n
        assert flags(words) == 0, n


def compact_table(cap, links):
    """Mode field at bit 0, error flags at 3 and payload at 7; header, tag and sum off."""
    return [
        (0x0121, 0x00),
        (0x0123, 0x00),
        (0x0129, 0x00),
        (0x0124, 0),
        (0x0126, 3),
        (0x012C, 7),
        (0x0103, links),
        (0x012E, cap & 0xFF),
        (0x012F, cap >> 8),
    ]


def test_longest_record_at_13_links():
    # 405 + 3 + 4 = 412 of 416 bits: every cell at E = 4096 (code 0x50) is selected
    bench = Bench()
    traffic(bench, 34, codes_with(0x50))
    first = program(bench, 1, compact_table(404, 13) + [(0x0100, 6), (0x0130, 48)])
    bench.read(slot(first) + 20, 0x0014)
    bench.write(slot(first + 2), 0x012E, 405 & 0xFF)
    bench.read(slot(first + 2) + 20, 0x0014)
    program(bench, first + 4, [], target=30)
    result = bench.run(frame_cycle(34))
    assert result.reads[slot(first) + 20] == 0x10  # 69 + 7 x 48 = 405 > 404
    assert result.reads[slot(first + 2) + 20] == 0x00

    record = 48 << 12 | ((1 << 48) - 1) << 21 | sum(0x50 << (69 + 7 * i) for i in range(48))
    for n in (30, 31, 34):
        words = result.frames[frame_cycle(n)]
        assert (field(words, 0, 3), field(words, 3, 4)) == (6, 0), n
        assert field(words, 7, 405) == record | n, n
        assert field(words, 412, 4) == 0  # IDLE_WORD


def test_largest_limit_at_4_links():
    # 128 - 3 - 4 = 121 payload bits hold 69 + 7 x 7 = 118, not 69 + 7 x 8 = 125
    bench = Bench(max_links=4)
    seven = codes_with(**{f"c{cell}": 0x50 for cell in range(0, 48, 7)})
    traffic(bench, 30, seven)
    first = program(bench, 1, compact_table(121, 4) + [(0x0100, 7), (0x0130, 8)])
    bench.read(slot(first) + 20, 0x0014)
    bench.write(slot(first + 2), 0x0130, 7)
    bench.read(slot(first + 2) + 20, 0x0014)
    program(bench, first + 4, [], target=26)
    result = bench.run(frame_cycle(30))
    assert result.reads[slot(first) + 20] == 0x10
    assert result.reads[slot(first + 2) + 20] == 0x00

    cells = list(range(0, 48, 7))
    record = 7 << 12 | sum(1 << (21 + cell) for cell in cells) | sum(0x50 << (69 + 7 * i) for i in range(7))
    for n in (26, 30):
        words = result.frames[frame_cycle(n)]
        assert len(words) == 4
        assert (field(words, 0, 3), field(words, 3, 4)) == (6, 0), n
        assert field(words, 7, 121) == record | n, n


def test_limit_above_48_alone():
    # At 14 links AUTO_MAX_CELLS 49 fits P = 412 (bit 1 alone); 63 needs 510 bits
    bench = Bench(max_links=14)
    traffic(bench, 24, codes_with())
    first = program(bench, 1, compact_table(412, 14) + [(0x0100, 6)])
    settings = [
        (0x0130, 49, 0x02),
        (0x0130, 48, 0x00),
        (0x0130, 0xFF, 0x12),  # reads 63: 69 + 441 = 510 > 412
        (0x0100, 5, 0x00),  # not checked outside the automatic modes
    ]
    for number, (address, value, _) in enumerate(settings):
        bench.write(slot(first + 2 * number), address, value)
        bench.read(slot(first + 2 * number) + 20, 0x0014)
    bench.read(slot(first + 2 * len(settings)), 0x0130)
    result = bench.run(frame_cycle(24))
    for number, (_, _, status) in enumerate(settings):
        assert result.reads[slot(first + 2 * number) + 20] == status, number
    assert result.reads[slot(first + 2 * len(settings))] == 0x3F


def test_check_status_in_the_automatic_modes():
    bench = Bench()
    settings = [
        (0x0100, 6, 0x00),  # reset table: W = 80, 69 + 7 x 0 <= 80, mode and flags on
        (0x0127, 0x00, 0x10),  # error flags field off
        (0x0127, 0x80, 0x00),
        (0x0130, 1, 0x00),  # 76 <= 80
        (0x0130, 2, 0x10),  # 83 > 80
        (0x012E, 83, 0x00),  # P = 83
        (0x0130, 49, 0x12),  # above 48, and 412 > 83
        (0x0100, 0, 0x00),  # mode 0 does not check it
        (0x0100, 7, 0x12),
        (0x0130, 2, 0x00),
        (0x0101, 6, 0x10),  # W = 96 > 83
        (0x0101, 5, 0x00),
        (0x0125, 0x00, 0x10),  # mode field off
        (0x0125, 0x80, 0x00),
        (0x012D, 0x00, 0x10),  # payload field off
        (0x012D, 0x80, 0x00),
        (0x0128, 80, 0x04),  # module sum on 80 to 87 overlaps the payload
        (0x0128, 27, 0x00),
        (0x0103, 3, 0x08),  # the payload ends at bit 118 > 96
        (0x0103, 4, 0x00),
    ]
    for number, (address, value, _) in enumerate(settings):
        bench.write(slot(2 * number), address, value)
        bench.read(slot(2 * number) + 20, 0x0014)
    result = bench.run(slot(2 * len(settings)))
    for number, (_, _, status) in enumerate(settings):
        assert result.reads[slot(2 * number) + 20] == status, number


def test_limit_is_taken_at_the_commit():
    # AUTO_MAX_CELLS 0 sends the one-cell crossings as latents. A shadow write of 1 changes
    # nothing until the next commit, on crossing 30.
    bench = Bench()
    traffic(bench, 32, ONE_CELL)
    setup = [(0x0100, 6)] + [(a, v) for a, v in CHOICE_SETUP if a != 0x0130] + A_SETUP
    program(bench, 1, setup, target=16)
    bench.write(slot(21), 0x0130, 1)
    bench.read(slot(22), 0x0130)
    program(bench, 24, [], target=30)
    result = bench.run(frame_cycle(32))
    assert result.reads[slot(22)] == 1
    # One cell: S = 47 x 16 + 1000 = 1752, p = 10, R = floor(2^22 / 1752) = 2394, t = 14,
    # F_0 = floor((16 x 2394 + 8192) / 16384) = 2. Cell 10 gives F_10 = 2, so latent 0 = 1.
    latents = 1 | 2 << 5
    for n in (16, 22, 29):
        words = result.frames[frame_cycle(n)]
        assert (mode(words), payload(words)) == (0, latents), n
    for n in (30, 32):
        words = result.frames[frame_cycle(n)]
        assert (mode(words), payload(words)) == (6, one_cell_record(n)), n


def test_zero_sum_crossing_is_an_empty_record():
    # Every code 0: no energy reaches a threshold above zero, so the frame is an empty
    # record of 69 bits with the zero-sum flag, whatever AUTO_MAX_CELLS is
    bench = Bench()
    traffic(bench, 26, [0] * 48)
    program(bench, 1, [(0x0100, 6), (0x0130, 1)], target=14)
    program(bench, 19, [(0x0130, 0)], target=24)
    result = bench.run(frame_cycle(26))
    for n in (14, 23, 24, 26):
        words = result.frames[frame_cycle(n)]
        assert (mode(words), flags(words), payload(words)) == (6, ZERO_SUM, n), n


def test_zero_threshold_cells_count_on_a_zero_sum():
    # THRESHOLD[4] = THRESHOLD[7] = 0 select two cells of E = 0: occupancy 2 > 1 sends
    # the latents of topology B, all zero, with mode field 5
    bench = Bench()
    traffic(bench, 20, [0] * 48)
    writes = [(0x0100, 7), (0x0130, 1), (0x0308, 0), (0x0309, 0), (0x030E, 0), (0x030F, 0)]
    program(bench, 1, writes, target=16)
    result = bench.run(frame_cycle(20))
    for n in (16, 20):
        words = result.frames[frame_cycle(n)]
        assert (mode(words), flags(words), payload(words)) == (5, ZERO_SUM, 0), n


def test_error_bits_of_the_record():
    # Link 3 is dead in every crossing: the link error flag and record bit 19. A stray
    # strobe at phase 5 of crossing 22 flags it with a strobe error (record bit 20). With
    # no strobe on crossing 26 every word is zero and invalid: no link delivers, so link
    # error and zero sum, and links locked at offset 0 fail again on crossing 27.
    codes = codes_with()
    bench = Bench()
    bench.strobe(LOCK_CYCLE, link_words(3563, codes, dead=(3,)))
    for n in range(31):
        if n != 26:
            bench.strobe(token_cycle(n), link_words(n, codes, dead=(3,)))
    bench.strobe(token_cycle(22) + 5, link_words(22, codes, dead=(3,)))
    program(bench, 1, [(0x0100, 6)], target=14)
    result = bench.run(frame_cycle(30))

    link, strobe = 1 << 19, 1 << 20
    expected = {
        21: (LINK_ERROR, 21 | link),
        22: (LINK_ERROR | STROBE_ERROR, 22 | link | strobe),
        23: (LINK_ERROR, 23 | link),
        26: (LINK_ERROR | ZERO_SUM | STROBE_ERROR, 26 | link | strobe),
        27: (LINK_ERROR | ZERO_SUM, 27 | link),
        28: (LINK_ERROR, 28 | link),
    }
    for n, (frame_flags, record) in expected.items():
        words = result.frames[frame_cycle(n)]
        assert (mode(words), flags(words), payload(words)) == (6, frame_flags, record), n


def cell_zero_record(n):
    """Record of a crossing that selects cell 0 alone, E = 64 (code 0x20)."""
    return n | 1 << 12 | 1 << 21 | 0x20 << 69


THRESHOLD_SETUP = [(0x0100, 1), (0x0300, 0), (0x0301, 0)] + POINTER_ON


def test_leaving_and_entering_threshold_sum():
    # Threshold-sum from 10 with one record of 76 bits a crossing, mode 6 with
    # AUTO_MAX_CELLS 1 from 20, threshold-sum again from 30
    bench = Bench()
    traffic(bench, 33, codes_with(c0=0x20))
    program(bench, 1, THRESHOLD_SETUP, target=10)
    program(bench, 15, [(0x0100, 6), (0x0130, 1)], target=20)
    program(bench, 25, [(0x0100, 1)], target=30)
    result = bench.run(frame_cycle(33))
    frames = {n: result.frames[frame_cycle(n)] for n in range(34)}

    assert (mode(frames[19]), payload(frames[19]), pointer(frames[19])) == (1, cell_zero_record(18), 0)

    # leaving: record 19 is lost and the first frame in mode 6 carries the flag
    assert (mode(frames[20]), flags(frames[20]), pointer(frames[20])) == (6, TRUNCATION, 0)
    assert payload(frames[20]) == cell_zero_record(20)
    for n in (21, 29):
        assert (mode(frames[n]), flags(frames[n]), payload(frames[n])) == (6, 0, cell_zero_record(n)), n

    # entering: nothing was queued in mode 6
    assert (mode(frames[30]), flags(frames[30]), payload(frames[30]), pointer(frames[30])) == (1, 0, 0, NONE)
    assert (flags(frames[31]), payload(frames[31]), pointer(frames[31])) == (0, cell_zero_record(30), 0)


def test_training_in_mode_6_owes_no_flag():
    bench = Bench()
    traffic(bench, 30, codes_with(c0=0x20), commands={20: 0xCC})
    program(bench, 1, [(0x0100, 6), (0x0130, 1), (0x0300, 0), (0x0301, 0)], target=14)
    result = bench.run(frame_cycle(30))
    words = result.frames[frame_cycle(19)]
    assert (flags(words), payload(words)) == (0, cell_zero_record(19))
    assert all(result.frames[frame_cycle(n)] == TRAINING for n in range(20, 24))
    for n in (24, 25):
        words = result.frames[frame_cycle(n)]
        assert (mode(words), flags(words), payload(words)) == (6, 0, cell_zero_record(n)), n


def test_commit_into_mode_6_during_training():
    # Threshold-sum from 10, output link reset on 20 (TRAIN_COUNT 4, D = 24), commit to
    # mode 6 on 22: the queue before 20 and records 20 and 21 are lost, frame 24 is flagged
    bench = Bench()
    traffic(bench, 27, codes_with(c0=0x20), commands={20: 0xCC})
    program(bench, 1, THRESHOLD_SETUP, target=10)
    program(bench, 15, [(0x0100, 6), (0x0130, 1)], target=22)
    result = bench.run(frame_cycle(27))
    assert payload(result.frames[frame_cycle(19)]) == cell_zero_record(18)
    assert all(result.frames[frame_cycle(n)] == TRAINING for n in range(20, 24))
    words = result.frames[frame_cycle(24)]
    assert (mode(words), flags(words), payload(words), pointer(words)) == (6, TRUNCATION, cell_zero_record(24), 0)
    words = result.frames[frame_cycle(25)]
    assert (mode(words), flags(words), payload(words)) == (6, 0, cell_zero_record(25))


def test_commit_out_of_mode_6_during_training():
    # Mode 6 from 12, output link reset on 20, commit to threshold-sum on 22: the training
    # frames 22 and 23 discard their records, so frame 24 takes nothing and is flagged
    bench = Bench()
    traffic(bench, 27, codes_with(c0=0x20), commands={20: 0xCC})
    program(bench, 1, [(0x0100, 6), (0x0130, 1), (0x0300, 0), (0x0301, 0)] + POINTER_ON, target=12)
    program(bench, 17, [(0x0100, 1)], target=22)
    result = bench.run(frame_cycle(27))
    assert (mode(result.frames[frame_cycle(19)]), pointer(result.frames[frame_cycle(19)])) == (6, 0)
    assert all(result.frames[frame_cycle(n)] == TRAINING for n in range(20, 24))
    words = result.frames[frame_cycle(24)]
    assert (mode(words), flags(words), payload(words), pointer(words)) == (1, TRUNCATION, 0, NONE)
    words = result.frames[frame_cycle(25)]
    assert (mode(words), flags(words), payload(words), pointer(words)) == (1, 0, cell_zero_record(24), 0)


def test_choice_note():
    bench = Bench()
    alternating(bench, 25)
    program(bench, 1, [(0x0100, 6)] + CHOICE_SETUP + A_SETUP, target=20)
    result = bench.run(frame_cycle(25))
    notes = [line for line in result.lines if line.startswith("note automatic")]
    assert len(notes) == 1
    assert "crossings 20 to 25" in notes[0]
    assert "3 record frames (longest 76 bits), 3 latents frames" in notes[0]
