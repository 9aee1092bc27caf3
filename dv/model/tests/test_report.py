"""Upset report field (kind 8), the upset record and the upset counters."""

import binascii

import pytest

from bench import Bench, codes_with, field, frame_cycle, link_words, program, slot, token_cycle, traffic
from mtmodel import ModelError
from mtmodel.packer import pack_frame
from mtmodel.registers import CONFIG_RESET, check_table, decode_config

TRAIN = 0xAAAAAAAA
OUT_LINK_RESET = 0xCC
CONFIG_COUNT = 0x001D
CONTROL_COUNT = 0x001E
CHECK_STATUS = 0x0014
OVERLAP = 1 << 2
OUTSIDE = 1 << 3


def entry(address, start, enabled=True):
    return [(address, start & 0xFF), (address + 1, (start >> 8) | (0x80 if enabled else 0))]


def report_at(start, enabled=True):
    return entry(0x0134, start, enabled)


def shadow_of(writes):
    shadow = dict(CONFIG_RESET)
    shadow.update(writes)
    return shadow


def report(words, start=115):
    return field(words, start, 4)


def window(n):
    """Mismatch cycles of frame n when frames n - 1 and n are both data frames."""
    return frame_cycle(n - 1) - 6, frame_cycle(n) - 7


def plain_bench(last, writes=(), target=20, commands=None):
    """Reset table with the report at 115, committed on crossing target."""
    bench = Bench()
    traffic(bench, last, [0x10] * 48, commands=commands)
    program(bench, 1, report_at(115) + list(writes), target=target)
    return bench


# Worked example: the Frame CRC example at OUT_LINKS 3 with the report at 64

EXAMPLE_TABLE = ([(0x0100, 2), (0x0102, 1), (0x0103, 3), (0x012E, 13), (0x012F, 0)]
                 + entry(0x0132, 48) + report_at(64))
CLEAN = [0xF82064A5, 0x463B7E49, 0x00000000]
ALIGNER_UPSET = [0xF82064A5, 0xDAD47E49, 0x00000004]


def test_worked_example_by_crc_hqx():
    assert binascii.crc_hqx(bytes.fromhex("0000000000007E49F82064A5"), 0xFFFF) == 0x463B
    assert binascii.crc_hqx(bytes.fromhex("0000000400007E49F82064A5"), 0xFFFF) == 0xDAD4


def test_worked_example_packed():
    shadow = shadow_of(EXAMPLE_TABLE)
    assert check_table(shadow, 13) == 0
    config = decode_config(shadow, 1)

    class Token:
        crossing = 100
        strobe_error = False

    Token.config = config
    # pair 0 is cell 9 with code 0x3F, and so is the module sum
    arguments = (Token, 13, 0, 0, 0x3F, 9 | 0x3F << 6, False)
    assert pack_frame(*arguments) == CLEAN + [0] * 10
    assert pack_frame(*arguments, report=0b0100) == ALIGNER_UPSET + [0] * 10


def test_worked_example_from_stimulus():
    bench = Bench()
    traffic(bench, 102, codes_with(0, c9=0x3F))
    program(bench, 1, EXAMPLE_TABLE, target=20)
    first, last = window(100)
    bench.line(f"upset {first + 4} 2")
    result = bench.run(frame_cycle(102))
    assert result.frames[frame_cycle(100)][:3] == ALIGNER_UPSET
    # the frames around it carry no report, and their CRC covers the zero field
    for n in (99, 101):
        words = result.frames[frame_cycle(n)]
        link0 = 0xF80000A5 | 0x2 << 20 | n << 8
        message = (0x7E49).to_bytes(8, "big") + link0.to_bytes(4, "big")
        assert words[:3] == [link0, binascii.crc_hqx(message, 0xFFFF) << 16 | 0x7E49, 0]


# Windows


def test_window_boundaries():
    # Frames 29, 30 and 31 leave in 460, 473 and 486, so frame 30 takes 454 to 466.
    assert [frame_cycle(n) for n in (29, 30, 31)] == [460, 473, 486]
    assert window(30) == (454, 466)
    bench = plain_bench(33)
    bench.line("upset 453 2")
    bench.line("upset 454 0")
    bench.line("upset 466 1")
    bench.line("upset 467 3")
    result = bench.run(frame_cycle(33))
    reports = [report(result.frames[frame_cycle(n)]) for n in range(28, 33)]
    assert reports == [0, 0b0100, 0b0011, 0b1000, 0]


def test_specification_windows():
    # Lock in 13, so token n starts in 26 + 13n and frames 70 and 71 leave in 1000 and 1013.
    bench = Bench()
    codes = [0x10] * 48
    bench.strobe(13, link_words(3563, codes))
    for n in range(74):
        bench.strobe(26 + 13 * n, link_words(n, codes))
    writes = report_at(115) + [(0x0011, 20), (0x0012, 0), (0x0010, 0x01)]
    for number, (address, value) in enumerate(writes):
        bench.write(26 + 13 * (number + 1) + 5, address, value)
    bench.line("upset 993 0")
    bench.line("upset 994 1")
    bench.line("upset 1006 3")
    bench.line("upset 1007 2")
    result = bench.run(1040)
    assert [report(result.frames[cycle]) for cycle in (987, 1000, 1013, 1026, 1039)] == [
        0, 0b0001, 0b1010, 0b0100, 0]


def test_two_regions_in_one_window():
    bench = plain_bench(33)
    bench.line("upset 455 3")
    bench.line("upset 460 0")
    # two cells in one cycle
    bench.line("upset 462 1")
    bench.line("upset 462 3")
    result = bench.run(frame_cycle(33))
    assert report(result.frames[frame_cycle(30)]) == 0b1011
    assert report(result.frames[frame_cycle(29)]) == 0
    assert report(result.frames[frame_cycle(31)]) == 0


def test_report_across_training():
    # Output link reset on 40: frames 40 to 43 are training frames, and frame 44 (in 655)
    # takes every mismatch from 584, the cycle after frame 39's window, to 648.
    assert frame_cycle(39) - 7 == 583 and frame_cycle(44) - 7 == 648
    bench = plain_bench(47, commands={40: OUT_LINK_RESET})
    bench.line("upset 583 0")
    bench.line("upset 584 1")
    bench.line(f"upset {frame_cycle(42) - 10} 2")
    bench.line("upset 648 3")
    bench.line("upset 649 0")
    result = bench.run(frame_cycle(47))
    assert report(result.frames[frame_cycle(39)]) == 0b0001
    for n in range(40, 44):
        assert result.frames[frame_cycle(n)] == [TRAIN] * 4 + [0] * 9
    assert report(result.frames[frame_cycle(44)]) == 0b1110
    assert report(result.frames[frame_cycle(45)]) == 0b0001
    assert report(result.frames[frame_cycle(46)]) == 0


def test_disabled_field_takes_its_window():
    # The report is enabled from crossing 20 on; frame 19 (in 330) takes 311 to 323 unseen.
    assert window(19) == (311, 323)
    upsets = ["upset 300 0", "upset 323 2", "upset 324 1"]
    runs = []
    for lines in ([], upsets):
        bench = plain_bench(22)
        for line in lines:
            bench.line(line)
        runs.append(bench.run(frame_cycle(22)))
    plain, upset = runs
    assert any("field disabled" in line for line in upset.lines)
    for cycle, words in plain.frames.items():
        if cycle == frame_cycle(20):
            continue
        assert upset.frames[cycle] == words, cycle
    # frame 20 differs in its report bits alone
    frame = [a ^ b for a, b in zip(plain.frames[frame_cycle(20)], upset.frames[frame_cycle(20)])]
    assert frame == [0, 0, 0, 0b0010 << 19] + [0] * 9


def training_bring_up(bench, origin, last, upsets=()):
    """After the reset that ends in origin + 4: training frames 0 to 9, and the report
    at 115 committed on crossing 8, so that frame 10 is the first data frame and has it."""
    codes = [0x10] * 48
    commands = {0: OUT_LINK_RESET, 3: OUT_LINK_RESET, 6: OUT_LINK_RESET}
    bench.strobe(origin + 6, link_words(3563, codes))
    for n in range(last + 1):
        bench.strobe(origin + token_cycle(n), link_words(n, codes), commands.get(n, 0))
    writes = report_at(115) + [(0x0011, 8), (0x0012, 0), (0x0010, 0x01)]
    for number, (address, value) in enumerate(writes):
        bench.write(origin + slot(number), address, value)
    for cycle, region in upsets:
        bench.line(f"upset {origin + cycle} {region}")


def test_first_data_frame_after_reset():
    # Frame 10 leaves in 213 and takes every mismatch from 6, the first cycle after reset,
    # to 206.
    assert frame_cycle(10) == 213
    bench = Bench()
    training_bring_up(bench, 0, 13, [(8, 3), (100, 3), (206, 0), (207, 2)])
    result = bench.run(frame_cycle(13))
    for n in range(10):
        assert result.frames[frame_cycle(n)] == [TRAIN] * 4 + [0] * 9
    assert [report(result.frames[frame_cycle(n)]) for n in (10, 11, 12)] == [0b1001, 0b0100, 0]


def test_reset_clears_the_report_and_counters():
    # Frame 70 leaves in 993 before the reset of 1000 and takes 985. 990 falls in the
    # window of frame 71, which the reset cuts, so nothing reports it.
    bench = Bench()
    training_bring_up(bench, 0, 74, [(985, 0), (990, 2)])
    bench.line("reset 1000 1004")
    training_bring_up(bench, 1000, 13, [(8, 1)])
    bench.read(1200, CONFIG_COUNT)
    bench.read(1220, CONTROL_COUNT)
    result = bench.run(1000 + frame_cycle(13))
    assert report(result.frames[frame_cycle(70)]) == 0b0001
    assert max(cycle for cycle in result.frames if cycle < 1000) == frame_cycle(70)
    assert report(result.frames[1000 + frame_cycle(10)]) == 0b0010
    assert report(result.frames[1000 + frame_cycle(11)]) == 0
    assert result.reads[1200] == 0
    assert result.reads[1220] == 1
    assert "note upsets from cycle 990 on are reported in no frame of the run" in result.lines


# Upset counters


def test_counters_count_cycles_per_counter():
    bench = Bench()
    for line in ("upset 100 0", "upset 120 0", "upset 140 1", "upset 140 3", "upset 160 2",
                 "upset 180 0", "upset 180 2", "upset 200 3", "upset 200 3"):
        bench.line(line)
    bench.read(189, CONFIG_COUNT)
    bench.read(190, CONTROL_COUNT)
    # a region 0 upset leaves UPSET_CONTROL_COUNT alone, so it may be read next to it
    bench.read(122, CONTROL_COUNT)
    bench.read(300, CONFIG_COUNT)
    bench.read(320, CONTROL_COUNT)
    result = bench.run(400)
    assert result.reads[122] == 0
    assert result.reads[189] == 3
    assert result.reads[190] == 3
    assert result.reads[300] == 3
    assert result.reads[320] == 4


def test_counter_saturates_and_clears():
    bench = Bench()
    for cycle in range(100, 400):
        bench.line(f"upset {cycle} 1")
    bench.read(450, CONTROL_COUNT)
    bench.read(460, CONFIG_COUNT)
    # the phase runs freely from 6, so 506 is at phase 6 and the clear lands at once
    bench.write(506, 0x0018, 1 << 5)
    bench.read(520, CONTROL_COUNT)
    bench.line("upset 600 3")
    bench.line("upset 601 2")
    bench.read(700, CONTROL_COUNT)
    result = bench.run(800)
    assert result.reads[450] == 255
    assert result.reads[460] == 0
    assert result.reads[520] == 0
    assert result.reads[700] == 2


@pytest.mark.parametrize("taken", [198, 200, 208])
def test_counter_read_next_to_an_upset_is_refused(taken):
    bench = Bench()
    bench.line("upset 200 2")
    bench.read(taken, CONTROL_COUNT)
    with pytest.raises(ModelError, match="UPSET_CONTROL_COUNT"):
        bench.run(300)


def test_clear_next_to_an_upset_is_refused():
    bench = Bench()
    bench.line("upset 500 3")
    bench.write(506, 0x0018, 1 << 5)
    bench.read(600, CONTROL_COUNT)
    with pytest.raises(ModelError, match="UPSET_CONTROL_COUNT"):
        bench.run(700)


def test_counter_read_after_the_upset():
    bench = Bench()
    bench.line("upset 200 2")
    bench.read(197, CONTROL_COUNT)
    bench.read(209, CONTROL_COUNT)
    result = bench.run(300)
    assert result.reads[197] == 0
    assert result.reads[209] == 1


# Refused records


@pytest.mark.parametrize("line, reason", [
    ("upset 3 1", "in reset"),
    ("upset 5 0", "in reset"),
    ("upset 1005 1", "in reset"),
    ("upset 1005 3", "in reset"),
    ("upset 100 4", "outside 0 to 3"),
    ("upset 100", "takes 2 values"),
    ("upset 100 1 chain 2", "takes 2 values"),
    ("upset 100 3 chain", "only 'upset C 1 chain'"),
    ("upset 100 1 flop", "only 'upset C 1 chain'"),
])
def test_refused_upsets(line, reason):
    bench = Bench()
    bench.line("reset 1000 1004")
    bench.line(line)
    with pytest.raises(ModelError, match=reason):
        bench.run(1100)


def test_upset_before_the_first_reset_is_refused():
    bench = Bench(reset="reset 10 14")
    bench.line("upset 5 0")
    with pytest.raises(ModelError, match="before the first reset"):
        bench.run(100)


def test_chain_before_the_first_reset_is_refused():
    bench = Bench(reset="reset 10 14")
    bench.line("upset 5 1 chain")
    with pytest.raises(ModelError, match="before the first reset"):
        bench.run(100)


def test_first_cycles_after_reset():
    # Every region counts and reports from 6, the first cycle after reset, on
    bench = Bench()
    training_bring_up(bench, 0, 11, [(6, 1), (7, 0), (7, 3)])
    bench.line("reset 1000 1004")
    bench.line("upset 1006 0")
    bench.line("upset 1007 2")
    bench.read(300, CONFIG_COUNT)
    bench.read(320, CONTROL_COUNT)
    bench.read(1100, CONFIG_COUNT)
    bench.read(1120, CONTROL_COUNT)
    result = bench.run(1200)
    assert report(result.frames[frame_cycle(10)]) == 0b1011
    assert report(result.frames[frame_cycle(11)]) == 0
    assert (result.reads[300], result.reads[320]) == (1, 2)
    assert (result.reads[1100], result.reads[1120]) == (1, 1)


def test_chain_in_the_settle_window():
    # A chain mismatch in reset (4 and 5) or in 6 and 7 is neither reported nor counted,
    # and one in 8 is both, as are the other regions' mismatches in 6 and 7.
    bench = Bench()
    training_bring_up(bench, 0, 11)
    for line in ("upset 4 1 chain", "upset 5 1 chain", "upset 6 1 chain", "upset 7 1 chain"):
        bench.line(line)
    bench.read(300, CONTROL_COUNT)
    bench.line("reset 1000 1004")
    training_bring_up(bench, 1000, 11, [(7, 2)])
    bench.line("upset 1006 1 chain")
    bench.line("upset 1007 1 chain")
    bench.line("upset 1008 1 chain")
    bench.read(1200, CONTROL_COUNT)
    result = bench.run(1000 + frame_cycle(11))
    assert report(result.frames[frame_cycle(10)]) == 0
    assert result.reads[300] == 0
    assert report(result.frames[1000 + frame_cycle(10)]) == 0b0110
    assert result.reads[1200] == 2
    assert sum("settle window, ignored" in line for line in result.lines) == 4
    assert sum("in reset, ignored" in line for line in result.lines) == 2


def test_chain_after_the_window_is_a_time_base_upset():
    runs = []
    for kind in ("", " chain"):
        bench = Bench()
        training_bring_up(bench, 0, 11)
        bench.line("upset 8 1" + kind)
        bench.read(200, CONTROL_COUNT)
        runs.append(bench.run(frame_cycle(11)))
    assert runs[0].frames == runs[1].frames
    assert runs[0].reads[200] == runs[1].reads[200] == 1
    assert report(runs[1].frames[frame_cycle(10)]) == 0b0010


# Table check and registers


@pytest.mark.parametrize("writes, status", [
    (report_at(115), 0),
    (report_at(117), 0),
    (report_at(124), 0),
    (report_at(0, enabled=False), 0),
    (report_at(0), OVERLAP),
    (report_at(114), OVERLAP),
    (report_at(125), OUTSIDE),
    (report_at(508), OUTSIDE),
    (report_at(508, enabled=False), 0),
    ([(0x0103, 5)] + entry(0x0132, 128) + report_at(140), OVERLAP),
    ([(0x0103, 5)] + entry(0x0132, 128) + report_at(144), 0),
    ([(0x0103, 5)] + entry(0x0132, 128) + report_at(110), OVERLAP),
])
def test_table_check(writes, status):
    assert check_table(shadow_of(writes), 13) == status


def test_table_check_at_fourteen_links():
    assert check_table(shadow_of([(0x0103, 14)] + report_at(444)), 14) == 0
    assert check_table(shadow_of([(0x0103, 14)] + report_at(445)), 14) == OUTSIDE
    assert check_table(shadow_of([(0x0103, 14)] + report_at(445)), 13) == OUTSIDE | 1 << 1


def test_registers():
    bench = Bench()
    bench.read(60, 0x0001)
    bench.read(80, 0x0134)
    bench.read(100, 0x0135)
    # with no strobe the phase runs freely from 6, so 116, 142 and 194 are at phase 6
    bench.write(116, 0x0134, 0x7D)
    bench.write(142, 0x0135, 0xFF)
    bench.read(150, 0x0134)
    bench.read(160, 0x0135)
    bench.read(170, CHECK_STATUS)
    bench.write(194, 0x0134, 0x00)
    bench.read(215, CHECK_STATUS)
    result = bench.run(300)
    assert result.reads[60] == 0x05
    assert result.reads[80] == 0x00
    assert result.reads[100] == 0x00
    assert result.reads[150] == 0x7D
    assert result.reads[160] == 0x81
    # start 0x17D = 381 is outside the reset table's four links
    assert result.reads[170] == OUTSIDE
    # start 256 is still outside
    assert result.reads[215] == OUTSIDE


# Threshold-sum: the report entry is part of the field table


def test_enabling_the_report_changes_the_threshold_table():
    # Threshold-sum from 14 with cell 0 selected (76-bit records, record pointer at 115);
    # a commit on 26 that only enables the report at 124 discards record 25 and flags frame 26.
    bench = Bench()
    traffic(bench, 30, codes_with(c0=0x20))
    program(bench, 1, [(0x0100, 1), (0x0300, 0), (0x0301, 0)] + entry(0x012A, 115), target=14)
    program(bench, 19, report_at(124), target=26)
    bench.line(f"upset {frame_cycle(26) - 8} 1")
    result = bench.run(frame_cycle(30))
    before = result.frames[frame_cycle(25)]
    record = 24 | 1 << 12 | 1 << 21 | 0x20 << 69
    assert (field(before, 23, 4), field(before, 35, 80), field(before, 115, 9)) == (0, record, 0)
    first = result.frames[frame_cycle(26)]
    assert (field(first, 23, 4), field(first, 35, 80), field(first, 115, 9)) == (4, 0, 0x1FF)
    assert report(first, 124) == 0b0010
    second = result.frames[frame_cycle(27)]
    record = 26 | 1 << 12 | 1 << 21 | 0x20 << 69
    assert (field(second, 23, 4), field(second, 35, 80), field(second, 115, 9)) == (0, record, 0)
    assert report(second, 124) == 0
