"""Frame CRC field (kind 7) from the CRC itself to stimulus and frame."""

import binascii
import random
from types import SimpleNamespace

import pytest

from bench import LOCK_CYCLE, Bench, codes_with, field, frame_cycle, link_words, program, slot, token_cycle, traffic
from mtmodel.packer import frame_crc, pack_frame
from mtmodel.registers import CONFIG_RESET, check_table, decode_config

IDLE = 0x9E3779B9
TRAIN = 0xAAAAAAAA
TRUNCATION = 4
NONE = 0x1FF


def reference_crc(message, links):
    return binascii.crc_hqx(message.to_bytes(4 * links, "big"), 0xFFFF)


def entry(address, start, enabled=True):
    return [(address, start & 0xFF), (address + 1, (start >> 8) | (0x80 if enabled else 0))]


def crc_at(start, enabled=True):
    return entry(0x0132, start, enabled)


def idle_word():
    return [(0x010C + byte, IDLE >> (8 * byte) & 0xFF) for byte in range(4)]


def shadow_of(writes):
    shadow = dict(CONFIG_RESET)
    shadow.update(writes)
    return shadow


def token(crossing, config, strobe_error=False):
    return SimpleNamespace(crossing=crossing, config=config, strobe_error=strobe_error)


def whole(words):
    return field(words, 0, 32 * len(words))


def bits(value, start, width):
    return (value >> start) & ((1 << width) - 1)


# The CRC itself


@pytest.mark.parametrize("links", range(1, 15))
def test_bitwise_crc_against_crc_hqx(links):
    generator = random.Random(links)
    frames = [0, (1 << 32 * links) - 1] + [generator.getrandbits(32 * links) for _ in range(40)]
    for frame in frames:
        assert frame_crc(frame, links) == reference_crc(frame, links), hex(frame)
        # links from OUT_LINKS up are not part of the message
        above = generator.getrandbits(32) << (32 * links)
        assert frame_crc(frame | above, links) == frame_crc(frame, links)


def test_initial_value_and_bit_terms():
    assert frame_crc(0, 1) == 0x84C0
    assert frame_crc(0, 13) == 0x4685
    # frame bit b adds the same term at every OUT_LINKS that holds it
    for bit in (0, 15, 16, 31, 32, 100, 447):
        terms = {frame_crc(1 << bit, links) ^ frame_crc(0, links) for links in range(bit // 32 + 1, 15)}
        assert len(terms) == 1, bit


# Worked frame: OUT_LINKS 2, best-choice with BC_N 1, P = 13, CRC at 48

WORKED_TABLE = [(0x0100, 2), (0x0102, 1), (0x0103, 2), (0x012E, 13), (0x012F, 0)] + crc_at(48)


def test_worked_frame():
    assert binascii.crc_hqx(bytes.fromhex("00007E49F82064A5"), 0xFFFF) == 0xF3FC
    shadow = shadow_of(WORKED_TABLE)
    assert check_table(shadow, 13) == 0
    config = decode_config(shadow, 1)
    # pair 0: cell 9 with code 0x3F
    words = pack_frame(token(100, config), 13, 0, 0, 0x3F, 9 | 0x3F << 6, False)
    assert words == [0xF82064A5, 0xF3FC7E49] + [0] * 11


def test_worked_frame_from_stimulus():
    # cell 9 at code 0x3F (E = 960) and every other cell at 0: S = 960, code 0x3F
    bench = Bench()
    traffic(bench, 101, codes_with(0, c9=0x3F))
    after = program(bench, 1, WORKED_TABLE, target=20)
    bench.read(slot(after), 0x0014)
    bench.read(slot(after + 1), 0x0133)
    result = bench.run(frame_cycle(101))
    assert result.reads[slot(after)] == 0
    assert result.reads[slot(after + 1)] == 0x80
    assert result.frames[frame_cycle(100)] == [0xF82064A5, 0xF3FC7E49] + [0] * 11


# Field positions: every other bit as without the CRC, the CRC over the enabled links

POSITIONS = {
    "bit 0": (13, 5, entry(0x0120, 16) + entry(0x0122, 24) + entry(0x0124, 36) + entry(0x0126, 39)
              + entry(0x0128, 43) + entry(0x012C, 51) + crc_at(0)),
    "high half word": (13, 5, entry(0x012C, 64) + crc_at(48)),
    "last half word": (13, 5, crc_at(144)),
    "last half word of 14 links": (14, 14, crc_at(432)),
}


@pytest.mark.parametrize("name", POSITIONS)
def test_field_position(name):
    max_links, out_links, table = POSITIONS[name]
    writes = idle_word() + [(0x0103, out_links)] + table
    shadow = shadow_of(writes)
    assert check_table(shadow, max_links) == 0
    start = shadow[0x0132] | (shadow[0x0133] & 1) << 8
    config = decode_config(shadow, 1)
    without = decode_config(shadow_of(writes + crc_at(start, enabled=False)), 1)
    mask = 0xFFFF << start
    enabled_links = (1 << 32 * out_links) - 1

    generator = random.Random(start)
    for _ in range(30):
        crossing = generator.randrange(3564)
        link_error, zero_sum, truncation = (generator.randrange(2) for _ in range(3))
        sum_code = generator.randrange(256)
        payload = generator.getrandbits(80)
        arguments = (max_links, link_error, zero_sum, sum_code, payload, False)
        frame = whole(pack_frame(token(crossing, config), *arguments, truncation=truncation))
        plain = whole(pack_frame(token(crossing, without), *arguments, truncation=truncation))
        assert frame & ~mask == plain & ~mask
        assert bits(frame, start, 16) == reference_crc(frame & ~mask & enabled_links, out_links)
        # with the field disabled its bits are idle fill
        assert bits(plain, start, 16) == bits(IDLE, start % 32, 16)


def test_random_frames_from_stimulus():
    # Repeater at 14 links, P = 336 from bit 35, CRC in link 13's high half. Output link
    # reset on 30: frames 30 to 33 are training frames and carry TRAIN_WORD in the CRC bits.
    generator = random.Random(5)
    bench = Bench(max_links=14)
    bench.strobe(LOCK_CYCLE, link_words(3563, [0x10] * 48))
    for n in range(41):
        codes = [generator.randrange(128) for _ in range(48)]
        bench.strobe(token_cycle(n), link_words(n, codes), 0xCC if n == 30 else 0)
    table = idle_word() + [(0x0100, 4), (0x0103, 14), (0x012E, 336 & 0xFF), (0x012F, 336 >> 8)] + crc_at(432)
    program(bench, 1, table, target=20)
    result = bench.run(frame_cycle(40))

    # IDLE_WORD is 0 before the commit
    assert field(result.frames[frame_cycle(19)], 432, 16) == 0
    payloads = set()
    for n in list(range(20, 30)) + list(range(34, 41)):
        frame = whole(result.frames[frame_cycle(n)])
        assert bits(frame, 8, 12) == n
        payloads.add(bits(frame, 35, 336))
        assert frame >> 432 == reference_crc(bits(frame, 0, 432), 14), n
    assert len(payloads) == 17
    for n in range(30, 34):
        assert result.frames[frame_cycle(n)] == [TRAIN] * 14, n


def test_training_frames_at_fewer_links():
    # Links from OUT_LINKS up carry IDLE_WORD in a training frame too
    bench = Bench()
    traffic(bench, 20, codes_with(), commands={16: 0xCC})
    program(bench, 1, idle_word() + [(0x0103, 5)] + crc_at(144), target=12)
    result = bench.run(frame_cycle(20))
    assert result.frames[frame_cycle(16)] == [TRAIN] * 5 + [IDLE] * 8
    frame = whole(result.frames[frame_cycle(15)])
    assert bits(frame, 144, 16) == reference_crc(bits(frame, 0, 144), 5)


# Table rule


@pytest.mark.parametrize(
    "writes, status",
    [
        (crc_at(8), 0x24),  # off a multiple of 16, on the crossing tag
        ([(0x0103, 5)] + crc_at(120), 0x20),
        ([(0x0103, 5)] + crc_at(128), 0x00),
        ([(0x0103, 5)] + crc_at(120, enabled=False), 0x00),
        (crc_at(8, enabled=False), 0x00),
        (crc_at(112), 0x04),  # on the payload's last bits
        (crc_at(128), 0x08),  # past 4 links
        ([(0x0103, 9)] + crc_at(256), 0x00),  # start bit 8 in 0x0133
        ([(0x0103, 9)] + crc_at(264), 0x20),
        ([(0x0103, 9)] + crc_at(0x1F8), 0x28),
    ],
)
def test_table_rule(writes, status):
    assert check_table(shadow_of(writes), 13) == status


def compact_auto(cap, links, limit):
    """CRC at 0, mode field at 16, error flags at 19 and payload at 23; header, tag and sum off."""
    writes = entry(0x0120, 0, False) + entry(0x0122, 8, False) + entry(0x0128, 27, False)
    writes += entry(0x0124, 16) + entry(0x0126, 19) + entry(0x012C, 23) + crc_at(0)
    return writes + [(0x0100, 6), (0x0103, links), (0x012E, cap & 0xFF), (0x012F, cap >> 8), (0x0130, limit)]


def test_crc_in_the_automatic_mode_limits():
    # 416 - 16 - 3 - 4 = 393 bits hold 69 + 7 x 46 = 391 at 13 links, and 121 - 16 = 105
    # hold 69 + 7 x 5 = 104 at 4 links
    assert check_table(shadow_of(compact_auto(391, 13, 46)), 13) == 0
    assert check_table(shadow_of(compact_auto(398, 13, 47)), 13) == 0x08
    assert check_table(shadow_of(compact_auto(391, 13, 47)), 13) == 0x10
    assert check_table(shadow_of(compact_auto(104, 4, 5)), 4) == 0
    assert check_table(shadow_of(compact_auto(111, 4, 6)), 4) == 0x08


def test_check_status_and_rejected_commit():
    # CHECK_STATUS settles within 16 cycles of a write, so each read waits two slots
    bench = Bench()
    traffic(bench, 30, codes_with())
    bench.write(slot(1), 0x0132, 8)
    bench.write(slot(2), 0x0133, 0xFF)  # enabled, start bit 8 set: 264 is past 4 links
    bench.read(slot(3), 0x0133)
    bench.read(slot(4), 0x0014)
    bench.write(slot(5), 0x0133, 0x80)  # start 8: on the tag and off a multiple of 16
    bench.read(slot(7), 0x0014)
    program(bench, 8, [], target=16)
    bench.read(slot(18), 0x0013)
    bench.write(slot(19), 0x0132, 112)  # a multiple of 16, on the payload
    bench.read(slot(21), 0x0014)
    bench.write(slot(22), 0x0133, 0x00)
    bench.read(slot(24), 0x0014)
    result = bench.run(frame_cycle(30))
    assert result.reads[slot(3)] == 0x81
    assert result.reads[slot(4)] == 0x28
    assert result.reads[slot(7)] == 0x24
    assert result.reads[slot(18)] == 0x10  # rejected (check)
    assert result.reads[slot(21)] == 0x04
    assert result.reads[slot(24)] == 0x00
    assert result.frames[frame_cycle(20)][:2] == [0xE00000A5 | 20 << 8, 0x1]


# Threshold-sum: the CRC entry is part of the field table


def test_enabling_the_crc_changes_the_threshold_table():
    # Threshold-sum from 14 with cell 0 selected (76-bit records); a commit on 26 that only
    # enables the CRC at 128 discards record 25, as a change of any other entry would
    pointer_on = entry(0x012A, 115)
    bench = Bench()
    traffic(bench, 30, codes_with(c0=0x20))
    program(bench, 1, [(0x0100, 1), (0x0300, 0), (0x0301, 0), (0x0103, 5)] + pointer_on, target=14)
    program(bench, 19, crc_at(128), target=26)
    result = bench.run(frame_cycle(30))
    before = result.frames[frame_cycle(25)]
    assert (field(before, 23, 4), field(before, 115, 9), field(before, 128, 16)) == (0, 0, 0)
    first = result.frames[frame_cycle(26)]
    assert (field(first, 23, 4), field(first, 35, 80), field(first, 115, 9)) == (TRUNCATION, 0, NONE)
    assert field(first, 128, 16) == reference_crc(bits(whole(first), 0, 128), 5)
    second = result.frames[frame_cycle(27)]
    record = 26 | 1 << 12 | 1 << 21 | 0x20 << 69
    assert (field(second, 23, 4), field(second, 35, 80), field(second, 115, 9)) == (0, record, 0)
