"""Pattern generator: memory window, replay, slip, header, prediction and parity."""

import pytest

import mtmodel
from mtmodel import constants as k
from mtmodel.aligner import align
from mtmodel.control import Control
from mtmodel.pattern import capture, parity, stage, takes_flagged, PatternMemory, Staged
from mtmodel.registers import CONFIG_RESET, RESET_CONFIG, check_table, decode_config
from mtmodel.stimulus import parse

from bench import LINK_ERROR, Bench, flags, frame_cycle, front_words, program, slot, steady, token_cycle

PATTERN_STATUS = 0x0024
GEN_ERROR_COUNT = 0x001F
COUNTER_CLEAR = 0x0018
LINK_LOCKED_LO = 0x0020
LINK = 3
VALUES = (0x12345670, 0x0F0F0F0F, 0x8000A001, 0x7FFFFFFE)


def window(entry, word, byte=0):
    return 0x0800 + 64 * entry + 4 * word + byte


def load(values, link=LINK):
    """Byte writes of word `link` of entries 0 up."""
    return [(window(entry, link, byte), value >> (8 * byte) & 0xFF)
            for entry, value in enumerate(values) for byte in range(4)]


def expected_word(value, crossing, header=1, tag_offset=0):
    if not header:
        return value
    tag = ((crossing - tag_offset) % 3564) % 8
    return (value & 0x0FFFFFFF) | (1 << 31) | (tag << 28)


def switched(last=60, length=2, slip=0, header=1, enable_link=False, target=30, extra=()):
    """Words of link 3 loaded, then the link switched to the generator on crossing 30."""
    bench = Bench()
    steady(bench, -1, last)
    writes = load(VALUES) + [(0x0138, 1 << LINK), (0x013A, length), (0x013B, slip), (0x013C, header)]
    if not enable_link:
        writes.append((0x0104, 0xFF & ~(1 << LINK)))
    writes += list(extra)
    program(bench, 0, writes, target)
    return bench


def cycle_of(line):
    return -1 if line.startswith("param") else int(line.split()[1])


def run(bench, end):
    """The bench's run, without the records past its end."""
    bench.lines = [line for line in bench.lines if cycle_of(line) <= end]
    return bench.run(end)


def tokens_of(bench, end):
    lines = sorted([line for line in bench.lines if cycle_of(line) <= end] + [f"end {end}"], key=cycle_of)
    return Control(parse(lines)).run().segments[0].tokens


def test_parity_and_window_places():
    assert parity(0) == 0 and parity(1) == 1 and parity(0xFFFFFFFF) == 0
    memory = PatternMemory()
    for byte in range(4):
        memory.write(2, 5, byte, 0x11 * (byte + 1))
    assert memory.word(2, 5) == 0x44332211
    assert memory.parity[2][5] == 0
    # row 8e + r holds word 2r in bits 31:0 and word 2r + 1 in bits 63:32; row 8e + 6 the parity bits
    memory.flip(8 * 2 + 2, 32 + 8)
    assert memory.word(2, 5) == 0x44332311
    memory.flip(8 * 2 + 6, 5)
    assert memory.parity[2][5] == 1
    memory.flip(8 * 2 + 7, 3)
    assert memory.word(2, 5) == 0x44332311


def test_length_code_check():
    shadow = dict(CONFIG_RESET)
    assert check_table(shadow, 13) == 0
    shadow[0x013A] = 5
    assert check_table(shadow, 13) == 1 << 1
    shadow[0x013A] = 7
    assert check_table(shadow, 13) == 1 << 1
    assert RESET_CONFIG.pattern_entries == 16 and RESET_CONFIG.pattern_header == 1


def test_window_read_back_and_refusal():
    bench = switched()
    bench.read(slot(25), window(0, LINK, 0))
    bench.read(slot(26), window(0, LINK, 3))
    bench.read(slot(27), window(1, LINK, 50 - 4 * LINK))  # offset 50: not mapped
    bench.read(slot(27) + 20, PATTERN_STATUS)
    bench.read(slot(45), window(1, LINK, 1))  # owned: refused
    bench.read(slot(48), PATTERN_STATUS)
    bench.write(slot(50), COUNTER_CLEAR, 0x80)
    bench.read(slot(53), PATTERN_STATUS)
    bench.read(slot(54), 0x013A)
    result = run(bench, token_cycle(60))
    assert result.reads[slot(25)] == 0x70
    assert result.reads[slot(26)] == 0x12
    assert result.reads[slot(27)] == 0x00
    assert result.reads[slot(27) + 20] == 0x00
    assert result.reads[slot(45)] == 0x00
    assert result.reads[slot(48)] == 0x03
    assert result.reads[slot(53)] == 0x01
    assert result.reads[slot(54)] == 0x02


def test_write_refused_while_owned():
    bench = switched()
    bench.write(slot(40), window(0, LINK, 0), 0x55)
    bench.read(slot(44), PATTERN_STATUS)
    result = run(bench, token_cycle(60))
    assert result.reads[slot(44)] == 0x03
    tokens = tokens_of(switched(), token_cycle(50))
    assert tokens[40].words[LINK] == expected_word(VALUES[0], 40)


def test_unmapped_bytes_while_owned():
    # offsets 48 to 63 of an entry read 0, ignore writes and never set PATTERN_STATUS bit 1
    bench = switched()
    bench.write(slot(40), window(0, 12, 0), 0xA5)
    bench.write(slot(41), window(15, 15, 3), 0x5A)
    bench.read(slot(42), window(0, 12, 0))
    bench.read(slot(43), window(3, 15, 3))
    bench.read(slot(44), 0x0BFF)
    bench.read(slot(46), PATTERN_STATUS)
    bench.read(slot(48), window(0, LINK, 0))  # mapped: refused
    bench.read(slot(51), PATTERN_STATUS)
    result = run(bench, token_cycle(60))
    assert result.reads[slot(42)] == 0x00
    assert result.reads[slot(43)] == 0x00
    assert result.reads[slot(44)] == 0x00
    assert result.reads[slot(46)] == 0x01
    assert result.reads[slot(48)] == 0x00
    assert result.reads[slot(51)] == 0x03
    tokens = tokens_of(bench, token_cycle(50))
    for n in range(32, 50):
        assert tokens[n].words[LINK] == expected_word(VALUES[n % 4], n), n
        assert tokens[n].generated.fail_high == 0


def test_unmapped_bytes_without_generator():
    # the mapped neighbours of the unmapped bytes keep their values
    extra = [(window(0, 11, 3), 0x3C), (window(1, 0, 0), 0xC3),
             (window(0, 12, 0), 0xA5), (window(0, 13, 2), 0xFF), (window(0, 15, 3), 0x81)]
    bench = switched(last=70, target=40, extra=extra)
    bench.read(slot(29), window(0, 12, 0))
    bench.read(slot(30), window(0, 13, 2))
    bench.read(slot(31), window(0, 15, 3))
    bench.read(slot(32), PATTERN_STATUS)
    bench.read(slot(33), window(0, 11, 3))
    bench.read(slot(34), window(1, 0, 0))
    bench.read(slot(35), window(0, LINK, 0))
    bench.read(slot(36), PATTERN_STATUS)
    result = run(bench, token_cycle(70))
    assert [result.reads[slot(n)] for n in range(29, 37)] == [0x00, 0x00, 0x00, 0x00, 0x3C, 0xC3, 0x70, 0x00]


def test_unmapped_read_during_write():
    # row read one cycle after the write is applied, inside its read-modify-write
    def bench_with(address):
        bench = switched()
        bench.write(slot(26), window(1, 0, 0), 0x11)
        bench.read(slot(26) + 2, address)
        return bench

    result = run(bench_with(window(1, 12, 1)), token_cycle(40))
    assert result.reads[slot(26) + 2] == 0x00
    with pytest.raises(mtmodel.ModelError, match="meets the write"):
        run(bench_with(window(1, LINK, 1)), token_cycle(40))


def test_replay_and_commit_timing():
    tokens = tokens_of(switched(), token_cycle(50))
    # token 30 still captures the deserializer, token 31 the zero word staged without the memory
    assert tokens[30].words[LINK] == front_words(30)[LINK]
    assert tokens[30].generated is None
    assert tokens[31].words[LINK] == 0
    assert tokens[31].unknown[LINK] == 0
    assert tokens[31].generated.fail_high == 1 << LINK
    assert tokens[31].generated.predict_fail == 1 << LINK
    assert tokens[31].generated.parity_fail == 0
    assert tokens[31].restart == 1 << LINK
    assert tokens[32].restart == 0
    for n in range(32, 50):
        assert tokens[n].words[LINK] == expected_word(VALUES[n % 4], n), n
        assert tokens[n].generated.fail_high == 0
        assert tokens[n].unknown == (0,) * 12
    # other links stay on the deserializer
    assert tokens[40].words[0] == front_words(40)[0]


def test_gen_error_count_once():
    bench = switched()
    bench.read(slot(45), GEN_ERROR_COUNT)
    result = run(bench, token_cycle(50))
    assert result.reads[slot(45)] == 1


def test_header_as_stored_and_tag_offset():
    tokens = tokens_of(switched(header=0), token_cycle(45))
    for n in range(32, 45):
        assert tokens[n].words[LINK] == VALUES[n % 4]
    tokens = tokens_of(switched(extra=[(0x0108, 3)]), token_cycle(45))
    for n in range(32, 45):
        assert tokens[n].words[LINK] == expected_word(VALUES[n % 4], n, tag_offset=3)


@pytest.mark.parametrize("code", range(5))
def test_every_length(code):
    values = [(0x01010101 * (e + 1)) ^ 0x00C0FFEE for e in range(16)]
    bench = Bench()
    steady(bench, -1, 110)
    writes = load(values[:1 << code]) + [(0x0138, 1 << LINK), (0x013A, code), (0x0104, 0xF7)]
    program(bench, 0, writes, 80)
    tokens = tokens_of(bench, token_cycle(110))
    for n in range(82, 110):
        assert tokens[n].words[LINK] == expected_word(values[n % (1 << code)], n), (code, n)


@pytest.mark.parametrize("slip", [1, 8, 31])
def test_slip_splice(slip):
    tokens = tokens_of(switched(slip=slip), token_cycle(50))
    for n in range(32, 49):
        now = expected_word(VALUES[n % 4], n)
        following = expected_word(VALUES[(n + 1) % 4], n + 1)
        assert tokens[n].words[LINK] == ((now << slip) | (following >> (32 - slip))) & 0xFFFFFFFF
    # the capture of 31 holds the zeros of W(31) and the good W(32) in its low bits
    assert tokens[31].unknown[LINK] == 0
    assert tokens[31].words[LINK] == expected_word(VALUES[0], 32) >> (32 - slip)
    assert tokens[31].generated.fail_low == 0


def test_slip_aligned_word_and_delivery():
    # slip 8, LOCK_N 4: the link finds W(n) at offset 8 and delivers the stored codes
    bench = switched(slip=8, enable_link=True, extra=[(0x0106, 4)])
    result = run(bench, token_cycle(60))
    frames = result.frames
    delivered = []
    for n in range(31, 56):
        words = frames[token_cycle(n) + 64]
        delivered.append(words[0] >> 23 & 1 == 0)
    # restart on 31, qualification from 33 (both words generated), LOCK_N 4 locks on 36
    assert delivered.index(True) == 36 - 31
    assert all(delivered[36 - 31:])


def link_errors(result, first, last):
    return [n for n in range(first, last) if flags(result.frames[frame_cycle(n)]) & LINK_ERROR]


@pytest.mark.parametrize("slip", [0, 1, 8, 31])
def test_switch_on_enabled_link(slip):
    # Restart on 31, so the search counts from 33. Word 31 holds the zeros staged without the
    # memory, and bits 9:6 of W(32) (a marker and tag 1) follow their zero tag, so offset k + 10
    # ties with the header on 33 at slips 0, 1 and 8. At slip 31 offsets 0, 8 and 11 do, from
    # W(33) after W(32). No offset but k qualifies twice in a row, so 34 to 36 are quiet and
    # LOCK_N 3 locks on 36.
    bench = switched(slip=slip, enable_link=True)
    bench.read(slot(55), GEN_ERROR_COUNT)
    bench.read(slot(56), LINK_LOCKED_LO)
    result = run(bench, token_cycle(60))
    assert link_errors(result, 26, 56) == [31, 32, 33, 34, 35]
    assert result.reads[slot(55)] == 1
    assert result.reads[slot(56)] == 0xFF

    # the stored codes from 36 on, and the link unlocked from its restart to its lock
    alignment = align(tokens_of(switched(slip=slip, enable_link=True), token_cycle(56)))
    for n in range(36, 56):
        word = expected_word(VALUES[n % 4], n)
        codes = [int(code) for code in alignment.codes[n][4 * LINK:4 * LINK + 4]]
        assert codes == [word >> shift & 0x7F for shift in (21, 14, 7, 0)], n
    assert [n for n in range(26, 56) if not alignment.locked[n] >> LINK & 1] == [31, 32, 33, 34, 35]


def test_switch_header_in_deserializer_bits():
    # Slip 8: the earlier word of 32 takes its marker and tag from bits 7:4 of the deserializer's
    # word of 30, which hold a marker and tag 7. The restart on 31 makes that word not valid,
    # so the search still counts from 33, where offset 18 ties with the header, and LOCK_N 3
    # locks on 36.
    bench = Bench()
    for n in range(-1, 61):
        words = list(front_words(3563 if n < 0 else n))
        if n == 30:
            words[LINK] = (words[LINK] & ~0xF0) | 0xF0
        bench.strobe(token_cycle(n), words)
    writes = load(VALUES) + [(0x0138, 1 << LINK), (0x013A, 2), (0x013B, 8), (0x013C, 1)]
    program(bench, 0, writes, 30)
    result = run(bench, token_cycle(60))
    assert link_errors(result, 26, 56) == [31, 32, 33, 34, 35]


def test_switch_header_zero_enabled():
    # The stored words carry no consistent tags, so the link never locks on them; the zeros of
    # 31 get no header either
    tokens = tokens_of(switched(header=0, enable_link=True), token_cycle(50))
    assert tokens[31].words[LINK] == 0
    result = run(switched(header=0, enable_link=True), token_cycle(60))
    assert link_errors(result, 26, 56) == list(range(31, 56))


def test_switch_back_enabled():
    # The generated stream locks on 36 as in test_switch_on_enabled_link. Back to the
    # deserializer on 45: the link restarts on 46, whose earlier words are then not valid, so
    # the search counts from 48 and LOCK_N 3 locks at offset 0 on 50
    def back():
        bench = switched(last=70, enable_link=True)
        program(bench, 36, [(0x0138, 0)], 45)
        bench.read(slot(66), GEN_ERROR_COUNT)
        return bench

    result = run(back(), token_cycle(70))
    tokens = tokens_of(back(), token_cycle(70))
    assert tokens[45].generated is not None and tokens[46].generated is None
    assert tokens[46].restart == 1 << LINK
    assert tokens[46].words[LINK] == front_words(46)[LINK]
    assert link_errors(result, 26, 66) == [31, 32, 33, 34, 35, 46, 47, 48, 49]
    assert result.reads[slot(66)] == 1


def test_crossing_reset_off_wrap_flags_two():
    # The specification's example at length 16: a crossing reset on the token after crossing 109
    values = [0x00112233 + 0x01000000 * e for e in range(16)]
    bench = Bench()
    bench.strobe(6, front_words(3563))
    reset_at = 110
    for n in range(130):
        crossing = n if n < reset_at else n - reset_at
        bench.strobe(token_cycle(n), front_words(crossing), 0x0F if n == reset_at else 0)
    program(bench, 0, load(values) + [(0x0138, 1 << LINK), (0x0104, 0xF7)], 90)
    bench.read(slot(120), GEN_ERROR_COUNT)
    tokens = tokens_of(bench, token_cycle(125))
    assert tokens[reset_at].crossing == 0
    flagged = [n for n in range(92, 125) if tokens[n].generated.fail_high]
    assert flagged == [reset_at, reset_at + 1]
    # entry 14 staged for crossing 110 lands on crossing 0, and crossing 2 on takes entry 2
    assert tokens[reset_at].words[LINK] == expected_word(values[110 % 16], 110)
    assert tokens[reset_at + 2].words[LINK] == expected_word(values[2], 2)
    result = run(bench, token_cycle(125))
    # crossing 91, staged before the generator owned the memory, and crossings 0 and 1
    assert result.reads[slot(120)] == 3


def test_parity_flip_flags_every_replay():
    bench = switched(last=80)
    # row 8e + 1 holds word 3 of entry e in bits 63:32; flip bit 5 of word 3 of entry 2
    bench.line(f"pattern_flip {token_cycle(20)} {8 * 2 + 1} {32 + 5}")
    bench.read(slot(75), GEN_ERROR_COUNT)
    tokens = tokens_of(bench, token_cycle(78))
    flagged = [n for n in range(32, 78) if tokens[n].generated.fail_high]
    assert flagged == [n for n in range(32, 78) if n % 4 == 2]
    assert all(tokens[n].generated.parity_fail for n in flagged)
    assert tokens[34].words[LINK] == expected_word(VALUES[2] ^ 1 << 5, 34)
    result = run(bench, token_cycle(78))
    # crossing 31 (predicted wrong) and the eleven replays of entry 2 up to crossing 74
    assert result.reads[slot(75)] == 1 + len([n for n in flagged if n <= 74])


def test_rewrite_after_flip_clears_parity():
    bench = switched(last=60, target=40)
    bench.line(f"pattern_flip {token_cycle(24)} {8 * 2 + 1} {32 + 5}")
    bench.write(slot(25), window(2, LINK, 1), (VALUES[2] >> 8) & 0xFF)
    tokens = tokens_of(bench, token_cycle(58))
    assert not any(tokens[n].generated.fail_high for n in range(42, 58))
    assert tokens[42].words[LINK] == expected_word(VALUES[2] ^ 1 << 5, 42)


def test_unwritten_word_refused():
    bench = Bench()
    steady(bench, -1, 40)
    program(bench, 0, [(0x0138, 1 << LINK), (0x0104, 0xF7)], 20)
    with pytest.raises(mtmodel.ModelError, match="never"):
        run(bench, token_cycle(40))


def test_takes_flagged_rule():
    # offset 0 reads cur whole
    assert takes_flagged(0, 0, 1, 0, 0, 0, 0)
    assert not takes_flagged(0, 0, 0, 0, 0, 1, 1)
    assert takes_flagged(0, 8, 0, 1, 0, 0, 0)
    # at the slip's own offset the aligned word is cur's high part and prev's low part
    assert takes_flagged(8, 8, 1, 0, 8, 0, 0)
    assert not takes_flagged(8, 8, 0, 1, 8, 0, 0)
    assert takes_flagged(8, 8, 0, 0, 8, 0, 1)
    assert not takes_flagged(8, 8, 0, 0, 8, 1, 0)
    # a lower offset reaches cur's low part, a higher one prev's high part
    assert takes_flagged(4, 8, 0, 1, 8, 0, 0)
    assert takes_flagged(12, 8, 0, 0, 8, 1, 0)


def test_capture_checks_both_numbers():
    config = decode_config({**CONFIG_RESET, 0x0138: 1}, 1)
    memory = PatternMemory()
    for entry in range(16):
        for byte in range(4):
            memory.write(entry, 0, byte, entry)
    first = stage(memory, config, 5, None)
    second = stage(memory, config, 6, None)
    assert (first.number, second.number) == (7, 8)
    good = capture(1, 4, 7, first, second)
    assert good.fail_high == good.fail_low == 0
    late = capture(1, 4, 8, first, second)
    assert late.fail_high == 1 and late.fail_low == 1
    alone = capture(1, 0, 8, first, second)
    assert alone.fail_high == 1 and alone.fail_low == 0
    # the wrap from 3563 to 0 is predicted
    wrap = stage(memory, config, 3562, None), stage(memory, config, 3563, None)
    assert wrap[1].number == 1 and capture(1, 4, 0, *wrap).fail_high == 0


def test_slot_without_memory_stages_zeros():
    memory = PatternMemory()
    for entry in range(16):
        for byte in range(4):
            memory.write(entry, LINK, byte, 0x5A)
    memory.flip(8 * 7 + k.PATTERN_PARITY_ROW, LINK)
    off = decode_config(dict(CONFIG_RESET), 1)
    on = decode_config({**CONFIG_RESET, 0x0138: 1 << LINK}, 2)
    assert off.pattern_header == 1

    # zero words with no header put in and no parity failure, though entry 7 fails its parity
    without = stage(memory, off, 5, None)
    assert without == Staged(7, False, (0,) * 12, 0)
    following = stage(memory, on, 6, None)
    assert following.number == 8 and following.owned

    # flagged as staged for a wrong number, but seen by the search as captured
    alone = capture(1 << LINK, 0, 7, without, following)
    assert alone.words[LINK] == 0 and alone.unknown == (0,) * 12
    assert alone.fail_high == 1 << LINK and alone.predict_fail == 1 << LINK
    assert alone.parity_fail == 0 and alone.fail_low == 0
    spliced = capture(1 << LINK, 8, 7, without, following)
    assert spliced.words[LINK] == following.words[LINK] >> 24
    assert spliced.unknown == (0,) * 12
    assert spliced.fail_high == 1 << LINK and spliced.fail_low == 0

    # the zeros also stand in the low part when the following slot had no memory
    late = capture(1 << LINK, 8, 6, stage(memory, on, 4, None), without)
    assert late.fail_high == 0 and late.fail_low == 1 << LINK


def copy_words(tags):
    """Stored words whose bits 6:3 hold a marker and the given tag, a header copy at offset 7."""
    return [0x40 | tag << 3 for tag in tags]


# Copy tags of entries 0 to 7. Offset 7 reads the copy of the word before, so the copy
# qualifies on 4 and 5 but not 6 and 7, or on none of 4 to 7, and never on 7 crossings in a row
COPY_LEADING = copy_words([7, 0, 1, 2, 3, 5, 5, 6])
COPY_BROKEN = copy_words([7, 0, 1, 5, 3, 5, 5, 6])


def test_unstaged_entry_refused():
    # A commit on the first token after reset: the capture of the second token takes an entry
    # that no slot staged, which is open. The restart on 1 makes word 0 not valid, so the
    # search counts from 3, whose prev2 is the open word 1. Word 1 can reach the frames only
    # through the offsets whose earlier word on 3 takes its bits: 7 when its bits 5:3 are 0,
    # 30 when bits 28:26 hold 3 or 7, and 4 when bits 2:0 do. Any of them keeps 3 from being
    # quiet. The writes end before the time base locks
    lock = token_cycle(45)
    end = lock + 13 * 38

    def first_commit(enable_link, values=VALUES, length=2):
        bench = Bench()
        bench.strobe(lock, front_words(3563))
        for n in range(38):
            bench.strobe(lock + 13 * (n + 1), front_words(n))
        writes = load(values) + [(0x0138, 1 << LINK), (0x013A, length), (0x0011, 0), (0x0012, 0), (0x0010, 1)]
        if not enable_link:
            writes.insert(0, (0x0104, 0xFF & ~(1 << LINK)))
        for number, (address, value) in enumerate(writes):
            bench.write(slot(number), address, value)
        return bench

    def link_errors_after_lock(result):
        return [n for n in range(30) if flags(result.frames[lock + 13 * (n + 1) + 64]) & LINK_ERROR]

    tokens = tokens_of(first_commit(False), end)
    assert tokens[1].unknown[LINK] == 0xFFFFFFFF
    assert tokens[1].generated.predict_fail == 1 << LINK
    assert tokens[2].unknown[LINK] == 0
    run(first_commit(False), end)

    # Copy at offset 7 that follows on 4 and 5: its run is 2 or more on 5 whatever word 1
    # holds, so 5 is not quiet and the lock waits for 6, 7 and 8. The other links lock on 4,
    # link 3 on 8.
    tokens = tokens_of(first_commit(True, COPY_LEADING, 3), end)
    assert tokens[1].restart == 1 << LINK
    assert tokens[3].words[LINK] == expected_word(COPY_LEADING[3], 3)
    result = run(first_commit(True, COPY_LEADING, 3), end)
    assert link_errors_after_lock(result) == list(range(8))

    # Copy whose tag in entry 3 does not follow that of entry 2: only offset 0 qualifies on
    # 4 to 7, so link 3 locks on 5 when 3 is quiet and on 6 when it is not
    with pytest.raises(mtmodel.ModelError, match=r"crossing 5 \(.*no slot has staged"):
        run(first_commit(True, COPY_BROKEN, 3), end)


@pytest.mark.parametrize("lock_n", [1, 3])
def test_stored_header_copy_holds_link_unlocked(lock_n):
    # Slip 12 and 8 entries whose word 3 holds cell 12's code 0x40 | e << 3 | 5: bits 27:24 of
    # W(n) are a marker and tag n mod 8, so offset 8 follows like the true header at offset 12.
    # The commit on 40 restarts the link on 41, and the input link reset of 45 every link.
    # Link 0 needs three quiet crossings under either LOCK_N, so it locks again on 47.
    values = [(0x40 | entry << 3 | 5) << 21 for entry in range(8)]

    def bench_with():
        bench = Bench()
        steady(bench, -1, 60, commands={45: k.FCMD_IN_LINK_RESET})
        writes = load(values) + [(0x0106, lock_n), (0x0138, 1 << LINK), (0x013A, 3), (0x013B, 12), (0x013C, 1)]
        program(bench, 0, writes, 40)
        bench.read(slot(58), LINK_LOCKED_LO)
        return bench

    tokens = tokens_of(bench_with(), token_cycle(58))
    assert tokens[41].restart == 1 << LINK
    now, following = (expected_word(values[n % 8], n) for n in (44, 45))
    assert tokens[44].words[LINK] == ((now << 12) | (following >> 20)) & 0xFFFFFFFF
    alignment = align(tokens)
    assert [n for n in range(58) if alignment.locked[n] >> LINK & 1] == list(range(4, 41))
    assert not alignment.codes[41:, 4 * LINK:4 * LINK + 4].any()
    assert [alignment.locked[n] & 1 for n in range(44, 48)] == [1, 0, 0, 1]

    # Lock-in under LOCK_N 3 before the commit; the other links count the reset's crossing
    result = run(bench_with(), token_cycle(60))
    errors = [n for n in range(56) if flags(result.frames[frame_cycle(n)]) & LINK_ERROR]
    assert errors == [0, 1, 2, 3] + list(range(41, 56))
    assert result.reads[slot(58)] == 0xFF & ~(1 << LINK)


@pytest.mark.parametrize("lock_n", [1, 2, 3])
def test_stored_copy_miss_and_header_error_hold_link_unlocked(lock_n):
    # Sixteen entries under PATTERN_HEADER 0 and slip 12. Word 3 of entry e is a header with
    # tag e mod 8 and cell 12's code 0x40 | (e mod 8) << 3 | 5, so offset 8 follows like the
    # header at 12. Entry 3 lacks the copy's marker and entry 5 the header's. The commit on
    # 80 restarts the link on 81 and its search counts from 83, so the copy misses the first
    # counted crossing and again 99 and 115, where both runs have reached 7. Each time the
    # header leads x and x + 1, the copy leads x + 2 and x + 3, and x + 4 is not quiet.
    values = []
    for entry in range(16):
        tag = entry % 8
        marker = 0 if entry == 5 else 1 << 31
        copy = (0 if entry == 3 else 0x40) | tag << 3 | 5
        values.append(marker | tag << 28 | copy << 21)

    def bench_with():
        bench = Bench()
        steady(bench, -1, 125)
        writes = load(values) + [(0x0106, lock_n), (0x0138, 1 << LINK), (0x013A, 4), (0x013B, 12), (0x013C, 0)]
        program(bench, 0, writes, 80)
        bench.read(slot(118), LINK_LOCKED_LO)
        return bench

    tokens = tokens_of(bench_with(), token_cycle(122))
    assert tokens[81].restart == 1 << LINK
    now, following = (values[n % 16] for n in (99, 100))
    assert tokens[99].words[LINK] == ((now << 12) | (following >> 20)) & 0xFFFFFFFF
    alignment = align(tokens)
    assert [n for n in range(122) if alignment.locked[n] >> LINK & 1] == list(range(4, 81))
    assert not alignment.codes[81:, 4 * LINK:4 * LINK + 4].any()

    result = run(bench_with(), token_cycle(125))
    errors = [n for n in range(121) if flags(result.frames[frame_cycle(n)]) & LINK_ERROR]
    assert errors == [0, 1, 2, 3] + list(range(81, 121))
    assert result.reads[slot(118)] == 0xFF & ~(1 << LINK)
