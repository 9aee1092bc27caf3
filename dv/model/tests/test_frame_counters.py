"""Frame counters: flags counted at S + 4, clear, saturation and the latched high byte."""

import binascii

from bench import (
    FIRST_CYCLE,
    LINK_ERROR,
    LOCK_CYCLE,
    STROBE_ERROR,
    ZERO_SUM,
    Bench,
    field,
    flags,
    frame_cycle,
    front_words,
    link_words,
    program,
    slot,
    token_cycle,
)
from mtmodel import constants as k
from mtmodel.timeline import FrameCounter

CLEAR = 0x0027
LINK_ERR = 0x0028
ZERO_SUM_FRAMES = 0x002A
TRUNC = 0x002C
STROBE_ERR = 0x002E
CRC_MISMATCH = 0x0030
COUNTERS = (LINK_ERR, ZERO_SUM_FRAMES, TRUNC, STROBE_ERR, CRC_MISMATCH)
TRUNCATION = 4
DEAD = (11,)
TRAIN = 0xAAAAAAAA


def counted(n):
    """Cycle in which the frame of token n is counted, at slot phase 3 of token n + 5."""
    return frame_cycle(n) + 4


def flag_traffic(bench, last):
    """Link error and zero sum on 0 to 3 (lock), zero sum on 8 to 10, strobe errors on 12
    and 13, and truncation on 30 after training in threshold-sum (from 20, reset on 26)."""
    bench.strobe(LOCK_CYCLE, front_words(3563))
    for n in range(last + 1):
        words = link_words(n, [0] * 48) if 8 <= n <= 10 else front_words(n)
        bench.strobe(token_cycle(n), words, 0xCC if n == 26 else 0)
    for n in (12, 13):
        bench.strobe(token_cycle(n) + 5, front_words(99))
    program(bench, 2, [(0x0100, 1), (0x012A, 115), (0x012B, 0x80)], target=20)


FLAG_COUNTS = {LINK_ERR: 4, ZERO_SUM_FRAMES: 7, TRUNC: 1, STROBE_ERR: 2, CRC_MISMATCH: 0}


def dead_link(bench, last, first_token=0, lock=LOCK_CYCLE):
    """Every frame with the link error flag: link 11 never delivers."""
    codes = [0x10] * 48
    bench.strobe(lock, link_words(3563, codes, DEAD))
    for n in range(last + 1):
        bench.strobe(lock + 13 * (n + 1), link_words(first_token + n, codes, DEAD))


def test_each_flag_is_counted():
    bench = Bench()
    flag_traffic(bench, 50)
    for number, address in enumerate(COUNTERS):
        bench.read(slot(40 + 2 * number), address)
        bench.read(slot(41 + 2 * number), address + 1)
    result = bench.run(frame_cycle(50))

    frames = [result.frames[frame_cycle(n)] for n in range(51)]
    assert [flags(frames[n]) for n in range(5)] == [LINK_ERROR | ZERO_SUM] * 4 + [0]
    assert [flags(frames[n]) for n in range(7, 15)] == [0] + [ZERO_SUM] * 3 + [0, STROBE_ERROR, STROBE_ERROR, 0]
    assert all(frames[n] == [TRAIN] * 4 + [0] * 9 for n in range(26, 30))
    assert (flags(frames[30]), flags(frames[31])) == (TRUNCATION, 0)
    data = [frames[n] for n in range(51) if not 26 <= n < 30]
    assert sum(flags(words) != 0 for words in data) == 4 + 3 + 2 + 1

    for number, address in enumerate(COUNTERS):
        assert result.reads[slot(40 + 2 * number)] == FLAG_COUNTS[address], hex(address)
        assert result.reads[slot(41 + 2 * number)] == 0, hex(address)


def test_flags_count_with_the_field_disabled():
    # Error flags field off from crossing 8; link 11 dead from 20, so frames 0 to 3 and
    # 20 on have the link error flag. Frames counted by slot 30 are those up to 25.
    bench = Bench()
    bench.strobe(LOCK_CYCLE, front_words(3563))
    for n in range(33):
        bench.strobe(token_cycle(n), link_words(n, [0x10] * 48, DEAD if n >= 20 else ()))
    program(bench, 1, [(0x0127, 0x00)], target=8)
    bench.read(slot(30), LINK_ERR)
    bench.read(slot(31), ZERO_SUM_FRAMES)
    result = bench.run(frame_cycle(32))
    assert flags(result.frames[frame_cycle(3)]) == LINK_ERROR | ZERO_SUM
    # the freed bits are idle fill (IDLE_WORD 0)
    assert all(field(result.frames[frame_cycle(n)], 23, 4) == 0 for n in range(8, 33))
    assert result.reads[slot(30)] == 4 + 6
    assert result.reads[slot(31)] == 4


def test_training_frames_are_not_counted():
    # Link 11 dead throughout; output link reset on 10 with TRAIN_COUNT 4 (frames 10 to 13)
    bench = Bench()
    bench.strobe(LOCK_CYCLE, link_words(3563, [0x10] * 48, DEAD))
    for n in range(25):
        bench.strobe(token_cycle(n), link_words(n, [0x10] * 48, DEAD), 0xCC if n == 10 else 0)
    bench.read(slot(23), LINK_ERR)
    result = bench.run(frame_cycle(24))
    assert result.frames[frame_cycle(10)] == [TRAIN] * 4 + [0] * 9
    # frames 0 to 18 are counted by slot 23, less the four training frames
    assert result.reads[slot(23)] == 19 - 4


def test_frame_is_counted_in_cycle_s_plus_4():
    bench = Bench()
    dead_link(bench, 30)
    bench.read(counted(20), LINK_ERR)
    bench.read(counted(22) + 1, LINK_ERR)
    result = bench.run(frame_cycle(30))
    assert result.reads[counted(20)] == 20
    assert result.reads[counted(22) + 1] == 23


def test_clear_takes_the_frame_counted_in_its_cycle():
    bench = Bench()
    dead_link(bench, 45)
    # held at phase 10 and applied at phase 3 of token 21, the cycle that counts frame 16
    bench.write(token_cycle(20) + 10, CLEAR, 0x01)
    bench.read(slot(25), LINK_ERR)
    # presented and applied at phase 3 of token 30, the cycle that counts frame 25
    bench.write(counted(25), CLEAR, 0x01)
    bench.read(slot(33), LINK_ERR)
    # applied at phase 9 of token 36, after frame 31 was counted
    bench.write(token_cycle(36) + 9, CLEAR, 0x01)
    bench.read(slot(40), LINK_ERR)
    bench.read(slot(41), ZERO_SUM_FRAMES)
    result = bench.run(frame_cycle(45))
    assert token_cycle(21) + 3 == counted(16)
    assert result.reads[slot(25)] == len(range(17, 21))
    assert result.reads[slot(33)] == len(range(26, 29))
    assert result.reads[slot(40)] == len(range(32, 36))
    # the lock-in frames 0 to 3 had all links missing
    assert result.reads[slot(41)] == 4


def test_each_clear_bit_alone():
    bench = Bench()
    flag_traffic(bench, 90)
    order = (4, 0, 1, 2, 3)
    for step, bit in enumerate(order):
        bench.write(slot(40 + 8 * step), CLEAR, 1 << bit)
        for number, address in enumerate(COUNTERS):
            bench.read(slot(41 + 8 * step + number), address)
    result = bench.run(frame_cycle(90))
    cleared = set()
    for step, bit in enumerate(order):
        cleared.add(COUNTERS[bit])
        for number, address in enumerate(COUNTERS):
            expected = 0 if address in cleared else FLAG_COUNTS[address]
            assert result.reads[slot(41 + 8 * step + number)] == expected, (bit, hex(address))


def test_latched_high_byte():
    bench = Bench(max_links=4)
    dead_link(bench, 720)
    bench.read(slot(300), LINK_ERR)  # frames 0 to 295: 296 = 0x128
    bench.read(slot(600), LINK_ERR + 1)  # live 596 = 0x254, the latch still holds 1
    bench.read(slot(610), LINK_ERR + 1)
    bench.read(slot(611), TRUNC + 1)  # another counter's latch
    bench.read(slot(700), LINK_ERR)  # 696 = 0x2B8
    bench.read(slot(701), LINK_ERR + 1)
    bench.write(slot(705), CLEAR, 0x01)  # applied 2 cycles after frame 700 is counted
    bench.read(slot(708), LINK_ERR + 1)
    bench.read(slot(710), LINK_ERR)  # frames 701 to 705
    bench.read(slot(711), LINK_ERR + 1)
    result = bench.run(frame_cycle(720))
    assert result.reads[slot(300)] == 0x28
    assert result.reads[slot(600)] == 0x01
    assert result.reads[slot(610)] == 0x01
    assert result.reads[slot(611)] == 0x00
    assert result.reads[slot(700)] == 0xB8
    assert result.reads[slot(701)] == 0x02
    assert result.reads[slot(708)] == 0x02  # a clear keeps the latched byte
    assert result.reads[slot(710)] == 5
    assert result.reads[slot(711)] == 0x00


def test_high_byte_alone_and_across_a_reset():
    # rst_n low from 4000 to 4009: the first cycle after reset is 4012, with a new lock
    # strobe there and crossing 0 on the next token
    bench = Bench(max_links=4)
    dead_link(bench, 300)
    bench.read(slot(280), LINK_ERR + 1)  # 276 frames counted, none read low since reset
    bench.read(slot(290), LINK_ERR)  # 286 = 0x11E, latches 1
    bench.line("reset 4000 4010")
    dead_link(bench, 312, lock=4012)
    after = 4012 + 13 * 310
    bench.read(after, LINK_ERR + 1)  # latch cleared by the reset
    bench.read(after + 13, LINK_ERR)
    bench.read(after + 26, LINK_ERR + 1)
    result = bench.run(after + 100)
    assert result.reads[slot(280)] == 0
    assert result.reads[slot(290)] == 0x1E
    assert result.reads[after] == 0
    # tokens in 4025 + 13 n: frames 0 to 304 are counted before cycle after + 13
    assert result.reads[after + 13] == 305 & 0xFF
    assert result.reads[after + 26] == 305 >> 8


def test_read_in_the_first_cycle_after_reset():
    # I2C bytes whose record lies in the first cycle after reset, at power-up and after a
    # reset that follows 305 counted frames (tokens 0 to 300, and four more without a
    # strobe, by cycle 4100). The frame of 4193 leaves just before rst_n falls in 4195 and
    # would have been counted in 4197, so it is lost with the rest.
    bench = Bench(max_links=4)
    bench.line(f"i2c_read {FIRST_CYCLE} 0x{LINK_ERR:04x}")
    bench.line(f"i2c_read {FIRST_CYCLE + 20} 0x{LINK_ERR + 1:04x}")
    dead_link(bench, 300, lock=60)
    bench.read(4100, LINK_ERR)
    bench.read(4150, LINK_ERR + 1)
    bench.line("reset 4195 4199")
    bench.line(f"i2c_read 4201 0x{LINK_ERR:04x}")
    bench.line(f"i2c_read 4220 0x{LINK_ERR + 1:04x}")
    bench.line(f"i2c_read 4240 0x{CLEAR:04x}")
    result = bench.run(4300)
    assert result.reads[FIRST_CYCLE + 6] == 0
    assert result.reads[FIRST_CYCLE + 26] == 0
    assert (result.reads[4100], result.reads[4150]) == (305 & 0xFF, 305 >> 8)
    assert max(result.frames) == 4193
    assert result.reads[4207] == 0
    assert result.reads[4226] == 0
    assert result.reads[4246] == 0  # FRAME_COUNTER_CLEAR is write-only


def test_crc_mismatch_stays_zero():
    # Frame CRC at 128 with OUT_LINKS 5 from crossing 8; the model has no upsets to count
    bench = Bench()
    dead_link(bench, 40)
    program(bench, 1, [(0x0103, 5), (0x0132, 128), (0x0133, 0x80)], target=8)
    bench.read(slot(38), CRC_MISMATCH)
    bench.read(slot(39), CRC_MISMATCH + 1)
    result = bench.run(frame_cycle(40))
    frame = field(result.frames[frame_cycle(20)], 0, 160)
    message = (frame & ((1 << 128) - 1)).to_bytes(20, "big")
    assert frame >> 128 == binascii.crc_hqx(message, 0xFFFF)
    assert (result.reads[slot(38)], result.reads[slot(39)]) == (0, 0)


def test_counter_saturates():
    assert k.FRAME_COUNTER_MAX == 65535
    counter = FrameCounter("LINK_ERR_FRAMES", k.FRAME_COUNTER_MAX)
    counter.reset(0)
    for cycle in range(10, 10 + 65534):
        counter.count(cycle)
    edge = 10 + 65534
    assert counter.value_at(edge, None) == 65534
    counter.count(edge)
    assert counter.value_at(edge + 1, None) == 65535
    for cycle in range(edge + 1, edge + 40):
        counter.count(cycle)
    assert counter.read_low(edge + 50, None) == 0xFF
    assert counter.read_high(edge + 60, None) == 0xFF

    # a clear loses the frame counted in its own cycle and keeps the latch
    counter.clear(edge + 70)
    counter.count(edge + 70)
    counter.count(edge + 71)
    assert counter.value_at(edge + 71, None) == 0
    assert counter.read_high(edge + 72, None) == 0xFF
    assert counter.read_low(edge + 73, None) == 1
    assert counter.read_high(edge + 74, None) == 0
