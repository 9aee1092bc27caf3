import pytest

from bench import (
    LINK_ERROR,
    STROBE_ERROR,
    ZERO_SUM,
    Bench,
    crossing,
    flags,
    frame_cycle,
    front_words,
    steady,
    token_cycle,
)
from mtmodel import ModelError

# 48 cells of value 16: S = 768, code 0x3C (b = 9, e = 7, m = 12 - 8)
SUM_768 = 0x3C
# header A5, sum code low bits 0x1C at 27: word 0 of a clean crossing n
def clean_word0(n):
    return 0xE00000A5 | (n << 8)


def test_reset_release_and_first_frames():
    bench = Bench()
    # "reset 0 4": cycle 5 is still in reset, cycle 6 is the first after it
    bench.strobe(5, front_words(3562))
    steady(bench, -1, 5)
    result = bench.run(frame_cycle(5))
    assert sorted(result.frames) == [frame_cycle(n) for n in range(6)] == [83, 96, 109, 122, 135, 148]
    assert [crossing(result.frames[frame_cycle(n)]) for n in range(6)] == [0, 1, 2, 3, 4, 5]
    # The captured words are zero after reset and the locking strobe's words are
    # not captured, so crossing 2 is the first with three valid words. LOCK_N = 3:
    # crossings 2, 3, 4 are counted, locked and delivered from 4.
    assert flags(result.frames[83]) == LINK_ERROR | ZERO_SUM
    assert flags(result.frames[96]) == LINK_ERROR | ZERO_SUM
    assert flags(result.frames[109]) == LINK_ERROR | ZERO_SUM
    assert flags(result.frames[122]) == LINK_ERROR | ZERO_SUM
    assert result.frames[135][:2] == [clean_word0(4), SUM_768 >> 5]
    assert result.frames[148][0] == clean_word0(5)


def test_strobe_in_last_reset_cycle_is_ignored():
    bench = Bench(reset="reset 0 4")
    bench.strobe(5, front_words(3563))  # in reset
    for n in range(4):
        bench.strobe(5 + 13 * (n + 1), front_words(n))
    result = bench.run(200)
    # the strobe of cycle 18 locks, so the first token is the one of cycle 31, not 18
    assert min(result.frames) == 31 + 64
    assert crossing(result.frames[31 + 64]) == 0


def test_missing_strobe():
    bench = Bench()
    steady(bench, -1, 9, skip={5})
    result = bench.run(frame_cycle(9))
    assert flags(result.frames[frame_cycle(4)]) == 0
    # zero words on crossing 5
    assert flags(result.frames[frame_cycle(5)]) == STROBE_ERROR | LINK_ERROR | ZERO_SUM
    # crossing 6: tag 6 does not follow the zero word's tag, so every link fails once more
    assert flags(result.frames[frame_cycle(6)]) == LINK_ERROR | ZERO_SUM
    assert flags(result.frames[frame_cycle(7)]) == 0
    assert crossing(result.frames[frame_cycle(7)]) == 7


def test_off_phase_strobe_flags_its_slot():
    bench = Bench()
    steady(bench, -1, 12)
    bench.strobe(token_cycle(6) + 5, front_words(99))
    bench.read(token_cycle(9) + 5, 0x0019)
    result = bench.run(frame_cycle(12))
    assert flags(result.frames[frame_cycle(5)]) == 0
    assert flags(result.frames[frame_cycle(6)]) == STROBE_ERROR
    assert flags(result.frames[frame_cycle(7)]) == 0
    assert result.reads[token_cycle(9) + 5] == 1


def test_doubled_strobe_never_relocks():
    bench = Bench()
    steady(bench, -1, 14)
    for n in range(3, 12):
        bench.strobe(token_cycle(n) + 6, front_words(n))
    result = bench.run(frame_cycle(14))
    assert sorted(result.frames) == [frame_cycle(n) for n in range(15)]
    assert [crossing(result.frames[frame_cycle(n)]) for n in range(15)] == list(range(15))
    assert [bool(flags(result.frames[frame_cycle(n)]) & STROBE_ERROR) for n in range(15)] == (
        [False] * 3 + [True] * 9 + [False] * 3
    )


def test_late_relock():
    # Front-end strobes 4 to 7 come 3 cycles late: slots 4, 5, 6 hold one strobe at phase 3,
    # and the fourth (front-end crossing 7, cycle 113) relocks. The next token is cycle 126.
    bench = Bench()
    steady(bench, -1, 3)
    for n in range(4, 8):
        bench.strobe(token_cycle(n) + 3, front_words(n))
    for m in range(6):
        bench.strobe(126 + 13 * m, front_words(8 + m))
    result = bench.run(126 + 13 * 5 + 64)
    assert token_cycle(7) + 3 == 113
    expected = [frame_cycle(n) for n in range(8)] + [126 + 64 + 13 * m for m in range(6)]
    assert sorted(result.frames) == expected
    numbers = [crossing(result.frames[cycle]) for cycle in expected]
    assert numbers == list(range(14))
    strobe_flags = [bool(flags(result.frames[cycle]) & STROBE_ERROR) for cycle in expected]
    # tokens 3 to 7 are in flight at cycle 113 (frames from 122 on); token 2 has left (109)
    assert strobe_flags == [False] * 3 + [True] * 5 + [False] * 6


def test_early_relock():
    # Front-end strobes from crossing 4 on come 2 cycles early (phase 11). Slot 3 also has
    # its own phase-0 strobe, so slots 4, 5, 6 are the three singles and crossing 8's strobe
    # (cycle 121) relocks. Crossing 8 is passed over; the token of cycle 134 is crossing 9.
    bench = Bench()
    steady(bench, -1, 3)
    for n in range(4, 9):
        bench.strobe(token_cycle(n) - 2, front_words(n))
    for m in range(6):
        bench.strobe(134 + 13 * m, front_words(9 + m))
    result = bench.run(134 + 13 * 5 + 64)
    assert token_cycle(8) - 2 == 121
    expected = [frame_cycle(n) for n in range(8)] + [134 + 64 + 13 * m for m in range(6)]
    assert sorted(result.frames) == expected
    numbers = [crossing(result.frames[cycle]) for cycle in expected]
    assert numbers == list(range(8)) + list(range(9, 15))
    strobe_flags = [bool(flags(result.frames[cycle]) & STROBE_ERROR) for cycle in expected]
    assert strobe_flags == [False] * 3 + [True] * 5 + [False] * 6


def test_crossing_reset_off_wrap_and_orbit():
    bench = Bench()
    # the front end restarts at 0 along with the crossing reset on token 10
    for n in range(-1, 16):
        front = n if n < 10 else n - 10
        words = front_words(3563 if n < 0 else front)
        cycle = 6 if n < 0 else token_cycle(n)
        bench.strobe(cycle, words, 0x0F if n == 10 else 0)
    probe = token_cycle(14) + 5
    bench.read(probe, 0x001B)  # OFF_WRAP_COUNT
    bench.read(probe + 13, 0x0022)  # ORBIT_COUNT
    bench.read(probe + 26, 0x001C)  # TAG_MISMATCH_COUNT
    result = bench.run(frame_cycle(15))
    assert [crossing(result.frames[frame_cycle(n)]) for n in range(8, 14)] == [8, 9, 0, 1, 2, 3]
    # the tag sequence breaks once: every link fails one header and keeps its lock
    assert flags(result.frames[frame_cycle(10)]) == LINK_ERROR | ZERO_SUM
    assert flags(result.frames[frame_cycle(11)]) == 0
    assert result.reads[probe] == 1
    assert result.reads[probe + 13] == 1
    assert result.reads[probe + 26] == 0


def test_orbit_reset_and_invalid_commands():
    bench = Bench()
    steady(bench, -1, 14, commands={3: 0x01, 4: 0x3C, 5: 0xF0, 6: 0x0F})
    probe = token_cycle(12) + 5
    bench.read(probe, 0x001A)  # FCMD_INVALID_COUNT
    bench.read(probe + 13, 0x0022)  # ORBIT_COUNT
    bench.read(probe + 26, 0x001B)  # OFF_WRAP_COUNT
    result = bench.run(frame_cycle(14))
    assert result.reads[probe] == 2
    # orbit reset on crossing 5, then the crossing reset on token 6 counts one orbit
    assert result.reads[probe + 13] == 1
    assert result.reads[probe + 26] == 1
    # an invalid word is otherwise ignored
    assert crossing(result.frames[frame_cycle(4)]) == 4
    assert crossing(result.frames[frame_cycle(6)]) == 0


def test_output_link_reset_training():
    bench = Bench(max_links=6)
    steady(bench, -1, 12, commands={6: 0xCC})
    result = bench.run(frame_cycle(12))
    train = [0xAAAAAAAA] * 4 + [0, 0]
    assert result.frames[frame_cycle(5)] != train
    for n in range(6, 10):
        assert result.frames[frame_cycle(n)] == train
    assert result.frames[frame_cycle(10)][0] == clean_word0(10)


def test_reset_in_mid_run_drops_tokens_in_flight():
    bench = Bench()
    steady(bench, -1, 9)
    # reset from the cycle of frame 5: frames 0 to 4 have left, tokens 5 to 9 are dropped
    bench.line(f"reset {frame_cycle(5)} {frame_cycle(5) + 2}")
    restart = frame_cycle(5) + 4
    for m in range(4):
        bench.strobe(restart + 13 * m, front_words(100 + m))
    result = bench.run(restart + 13 * 3 + 70)
    after = [restart + 13 * m + 64 for m in (1, 2, 3)]
    assert sorted(result.frames) == [frame_cycle(n) for n in range(5)] + after
    # the first token after the new reset is crossing 0 again, with all links unlocked
    first = result.frames[restart + 13 + 64]
    assert crossing(first) == 0
    assert flags(first) == LINK_ERROR | ZERO_SUM


def test_crossing_counter_wraps():
    bench = Bench(max_links=4)
    steady(bench, -1, 3566)
    probe = token_cycle(3566) + 30
    bench.read(probe, 0x0022)
    result = bench.run(frame_cycle(3566))
    assert [crossing(result.frames[frame_cycle(n)]) for n in (3562, 3563, 3564, 3565)] == [3562, 3563, 0, 1]
    # the front end wraps too (tag 3 to 0), so the links stay clean
    assert flags(result.frames[frame_cycle(3564)]) == 0
    assert result.reads[probe] == 1


def test_strobe_error_count_saturates():
    bench = Bench(max_links=4)
    steady(bench, -1, 3)
    bench.read(token_cycle(300) + 5, 0x0019)
    result = bench.run(token_cycle(300) + 20)
    # tokens 4 to 300 all miss their strobe: 297 errors, saturated at 255
    assert result.reads[token_cycle(300) + 5] == 255


def test_read_next_to_a_counted_error_is_refused():
    bench = Bench()
    steady(bench, -1, 6)
    bench.strobe(token_cycle(4) + 5, front_words(99))
    bench.read(token_cycle(4) + 7, 0x0019)
    with pytest.raises(ModelError, match="STROBE_ERR_COUNT"):
        bench.run(frame_cycle(6))


def test_reset_in_mid_run_restores_registers_and_counters():
    bench = Bench()
    steady(bench, -1, 9, skip={4})
    bench.write(token_cycle(6) + 5, 0x010A, 0x3C)
    bench.read(token_cycle(7) + 5, 0x010A)
    bench.read(token_cycle(8) + 5, 0x0019)
    bench.line("reset 200 210")
    bench.read(260, 0x010A)
    bench.read(280, 0x0019)
    bench.read(300, 0x0023)
    result = bench.run(320)
    assert result.reads[token_cycle(7) + 5] == 0x3C
    # only token 4 has missed its strobe by then
    assert result.reads[token_cycle(8) + 5] == 1
    assert result.reads[260] == 0xA5
    assert result.reads[280] == 0
    assert result.reads[300] == 0


def test_orbit_counter_wraps_under_crossing_resets():
    # A crossing reset on tokens 0 to 259. Token 0 is the first after reset: it
    # neither counts an orbit nor an off-wrap reset. Tokens 1 to 259 are each
    # numbered 0 after a crossing numbered 0, so each counts one orbit (259
    # modulo 256 is 3) and one reset off the wrap (saturated at 255).
    bench = Bench(max_links=4)
    steady(bench, -1, 266, commands={n: 0x0F for n in range(260)})
    probe = token_cycle(264) + 5
    bench.read(probe, 0x0022)  # ORBIT_COUNT
    bench.read(probe + 13, 0x001B)  # OFF_WRAP_COUNT
    result = bench.run(frame_cycle(266))
    assert [crossing(result.frames[frame_cycle(n)]) for n in (0, 1, 259, 260, 261)] == [0, 0, 0, 1, 2]
    assert result.reads[probe] == 3
    assert result.reads[probe + 13] == 255
