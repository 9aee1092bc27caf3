"""Snapshot buffer: arm, triggers, post entries, stop, entry layouts, status and the window."""

from bench import Bench, LOCK_CYCLE, front_words, link_words, program, slot, token_cycle

STATUS = 0x0041
TRIGGER_ENTRY = 0x0042
VALID = 0x0043
NEXT = 0x0044
TRIG_LO = 0x0045
TRIG_HI = 0x0046
CTRL = 0x0040
CODES = [0x10] * 48


def entry_byte(entry, byte):
    return 0x1000 + 128 * entry + byte


def traffic(bench, last, dead_from=None, dead=5):
    bench.strobe(LOCK_CYCLE, front_words(3563))
    for n in range(last + 1):
        gone = (dead,) if dead_from is not None and n >= dead_from else ()
        bench.strobe(token_cycle(n), link_words(n, CODES, gone))


def status_reads(bench, at):
    for index, address in enumerate((STATUS, TRIGGER_ENTRY, VALID, NEXT, TRIG_LO, TRIG_HI)):
        bench.read(at + 15 * index, address)
    return [at + 15 * index for index in range(6)]


def settle(bench, end):
    bench.lines = [line for line in bench.lines if line.startswith("param") or int(line.split()[1]) <= end]
    return bench.run(end)


def test_frames_link_error_post_two():
    # The specification's example: the arm's first entry is the frame of crossing 16
    bench = Bench()
    traffic(bench, 70, dead_from=50)
    program(bench, 17, [(0x0048, 1), (0x0049, 0x04), (0x004A, 2), (CTRL, 0x01)])
    cycles = status_reads(bench, slot(66))
    bench.read(slot(60), entry_byte(2, 56))
    bench.read(slot(60) + 30, entry_byte(2, 58))
    bench.read(slot(61), entry_byte(2, 0))
    bench.read(slot(61) + 30, entry_byte(5, 56))
    bench.read(slot(62), entry_byte(4, 57))
    bench.read(slot(62) + 30, entry_byte(2, 100))
    result = settle(bench, token_cycle(74))
    assert [result.reads[c] for c in cycles] == [0x06, 2, 16, 5, 50, 0]
    assert result.reads[slot(60)] == 50
    assert result.reads[slot(60) + 30] == 0x02
    assert result.reads[slot(61)] == result.frames[token_cycle(50) + 64][0] & 0xFF
    assert result.reads[slot(61) + 30] == 37
    assert result.reads[slot(62)] == 0
    assert result.reads[slot(62) + 30] == 0


def test_refused_arm_and_read_while_armed():
    bench = Bench()
    traffic(bench, 50)
    program(bench, 10, [(0x0049, 0x04), (CTRL, 0x01)])
    bench.read(slot(13), STATUS)
    program(bench, 14, [(0x0049, 0x01), (0x004B, 0xFF), (CTRL, 0x01)])
    bench.read(slot(20), STATUS)
    bench.read(slot(22), entry_byte(0, 56))
    bench.read(slot(25), STATUS)
    result = settle(bench, token_cycle(50))
    assert result.reads[slot(13)] == 0x10
    assert result.reads[slot(20)] == 0x01
    assert result.reads[slot(22)] == 0x00
    assert result.reads[slot(25)] == 0x09


def test_input_manual_trigger_post_zero():
    bench = Bench()
    traffic(bench, 40)
    program(bench, 20, [(CTRL, 0x03)])
    cycles = status_reads(bench, slot(26))
    bench.read(slot(35), entry_byte(0, 0))
    bench.read(slot(35) + 30, entry_byte(0, 3))
    bench.read(slot(36), entry_byte(0, 56))
    bench.read(slot(36) + 30, entry_byte(0, 58))
    bench.read(slot(37), entry_byte(1, 56))
    bench.read(slot(37) + 30, entry_byte(0, 48))
    result = settle(bench, token_cycle(40))
    assert [result.reads[c] for c in cycles] == [0x06, 0, 1, 1, 21, 0]
    word = link_words(21, CODES)[0]
    assert result.reads[slot(35)] == word & 0xFF
    assert result.reads[slot(35) + 30] == word >> 24
    assert result.reads[slot(36)] == 21
    assert result.reads[slot(36) + 30] == 1
    assert result.reads[slot(37)] == 0
    assert result.reads[slot(37) + 30] == 0


def test_input_missing_strobe_entry_and_link_trigger():
    # The missing strobe of 30 makes every link fail: trigger kind 1 with the input words
    bench = Bench()
    bench.strobe(LOCK_CYCLE, front_words(3563))
    for n in range(45):
        if n != 30:
            bench.strobe(token_cycle(n), link_words(n, CODES))
    program(bench, 20, [(0x0049, 0x02), (0x004A, 1), (CTRL, 0x01)])
    cycles = status_reads(bench, slot(36))
    bench.read(slot(40), entry_byte(7, 58))
    bench.read(slot(41), entry_byte(7, 0))
    bench.read(slot(42), entry_byte(8, 56))
    result = settle(bench, token_cycle(45))
    # entries from token 23 (the arm lands in the slot of 22); the missing strobe is entry 7
    assert [result.reads[c] for c in cycles] == [0x06, 7, 9, 9, 30, 0]
    assert result.reads[slot(40)] == 0
    assert result.reads[slot(41)] == 0
    assert result.reads[slot(42)] == 31


def test_stop_and_crossing_trigger_post_fifteen():
    bench = Bench()
    traffic(bench, 90)
    program(bench, 20, [(0x0048, 1), (0x0049, 0x01), (0x004A, 15), (0x004B, 40), (CTRL, 0x01)])
    cycles = status_reads(bench, slot(62))
    result = settle(bench, token_cycle(70))
    # arm in the slot of 24: the first entry is the frame of crossing 20; 40 is entry 4
    assert [result.reads[c] for c in cycles] == [0x06, 4, 16, 4, 40, 0]

    bench = Bench()
    traffic(bench, 60)
    program(bench, 20, [(CTRL, 0x01)])
    bench.write(token_cycle(27) + 3, CTRL, 0x04)
    cycles = status_reads(bench, slot(32))
    result = settle(bench, token_cycle(60))
    # entries of tokens 21 to 26 end in cycle 7 of their tokens, and 27's is cut
    assert [result.reads[c] for c in cycles] == [0x04, 0, 6, 6, 0, 0]


def test_stop_at_entry_end_counts_entry_first():
    bench = Bench()
    traffic(bench, 60)
    program(bench, 20, [(0x004A, 3), (CTRL, 0x03)])
    bench.write(token_cycle(23) + 7, CTRL, 0x04)
    cycles = status_reads(bench, slot(30))
    result = settle(bench, token_cycle(60))
    # the arm lands in the slot of 21: entries of 22 (trigger) and 23, whose last row cycle
    # the stop shares, so 23 is counted before the stop
    assert [result.reads[c] for c in cycles] == [0x06, 0, 2, 2, 22, 0]


def test_manual_trigger_at_entry_end_takes_next_entry():
    # The entry of 24 ends in the cycle of the trigger and is decided first, so the entry of 25,
    # the next to end, is the trigger entry
    bench = Bench()
    traffic(bench, 40)
    program(bench, 20, [(CTRL, 0x01)])
    bench.write(token_cycle(24) + 7, CTRL, 0x02)
    cycles = status_reads(bench, slot(30))
    result = settle(bench, token_cycle(40))
    assert [result.reads[c] for c in cycles] == [0x06, 4, 5, 5, 25, 0]

    # one cycle earlier the entry of 24 takes it
    bench = Bench()
    traffic(bench, 40)
    program(bench, 20, [(CTRL, 0x01)])
    bench.write(token_cycle(24) + 6, CTRL, 0x02)
    cycles = status_reads(bench, slot(30))
    result = settle(bench, token_cycle(40))
    assert [result.reads[c] for c in cycles] == [0x06, 3, 4, 4, 24, 0]


def test_reset_clears_the_buffer():
    bench = Bench()
    traffic(bench, 29)
    program(bench, 20, [(CTRL, 0x03)])
    bench.line(f"reset {token_cycle(30)} {token_cycle(30) + 4}")
    first = token_cycle(30) + 6
    bench.read(first + 60, STATUS)
    bench.read(first + 400, entry_byte(0, 56))
    result = settle(bench, first + 800)
    assert result.reads[first + 60] == 0
    assert result.reads[first + 400] == 0
