import pytest

from bench import Bench, crossing, flags, frame_cycle, front_words, steady, token_cycle
from mtmodel import ModelError

RESET_VALUES = {
    0x0000: 0x4D,
    0x0001: 0x06,
    0x0010: 0x00,
    0x0011: 0x00,
    0x0012: 0x00,
    0x0013: 0x00,
    0x0014: 0x00,
    0x0018: 0x00,
    0x0019: 0x00,
    0x001E: 0x00,
    0x0020: 0x00,
    0x0021: 0x00,
    0x0022: 0x00,
    0x0023: 0x00,
    0x0027: 0x00,
    0x0028: 0x00,
    0x0029: 0x00,
    0x002C: 0x00,
    0x0031: 0x00,
    0x0100: 0x00,
    0x0101: 0x05,
    0x0102: 0x10,
    0x0103: 0x04,
    0x0104: 0xFF,
    0x0105: 0x0F,
    0x0106: 0x03,
    0x0107: 0x04,
    0x0108: 0x00,
    0x0109: 0x04,
    0x010A: 0xA5,
    0x010B: 0x00,
    0x010C: 0x00,
    0x010F: 0x00,
    0x0110: 0xAA,
    0x0113: 0xAA,
    0x0120: 0x00,
    0x0121: 0x80,
    0x0122: 0x08,
    0x0123: 0x80,
    0x0124: 20,
    0x0126: 23,
    0x0128: 27,
    0x012A: 0x00,
    0x012B: 0x00,
    0x012C: 35,
    0x012D: 0x80,
    0x012E: 80,
    0x012F: 0x00,
    0x0130: 0x00,
    0x0131: 0x00,
    0x0132: 0x00,
    0x0133: 0x00,
    0x0134: 0x00,
    0x0135: 0x00,
    0x0200: 0x00,
    0x0201: 0x04,
    0x025F: 0x04,
    0x0300: 0xFF,
    0x0301: 0x0F,
    0x0435: 0x00,
    0x0447: 0x00,
    0x057F: 0x00,
    0x0580: 0x01,
    0x058F: 0x01,
    0x0590: 0x00,
    0x0600: 0x00,
    0xFFFF: 0x00,
}


def test_reset_values():
    bench = Bench(max_links=7)
    bench.line("param BUF_DEPTH 5")
    bench.line("param ACC_W 20")
    cycles = {}
    for number, address in enumerate([0x0002, 0x0003, 0x0004] + list(RESET_VALUES)):
        cycles[address] = 100 + 20 * number
        bench.read(cycles[address], address)
    result = bench.run(100 + 20 * (len(RESET_VALUES) + 4))
    assert result.reads[cycles[0x0002]] == 7
    assert result.reads[cycles[0x0003]] == 5
    assert result.reads[cycles[0x0004]] == 20
    for address, value in RESET_VALUES.items():
        assert result.reads[cycles[address]] == value, hex(address)


def test_write_lands_in_phases_three_to_nine():
    # No strobe: the phase runs freely from 0 in cycle 6, so phase 3 falls in 9, 22, 35 ...
    bench = Bench()
    bench.line("i2c_write 10 0x010a 0x5a")  # presented in 16 (phase 10), held until 22
    bench.read(19, 0x010A)
    bench.read(25, 0x010A)
    bench.line("i2c_write 44 0x0106 0xff")  # presented in 50 (phase 5), lands at once
    bench.read(53, 0x0106)
    bench.line("i2c_write 100 0x0000 0x12")  # read-only
    bench.line("i2c_write 150 0x0600 0x34")  # unmapped
    bench.read(200, 0x0000)
    bench.read(220, 0x0600)
    result = bench.run(300)
    assert result.reads[19] == 0xA5
    assert result.reads[25] == 0x5A
    assert result.reads[53] == 0x07
    assert result.reads[200] == 0x4D
    assert result.reads[220] == 0x00


def test_write_in_reset_is_ignored():
    bench = Bench(reset="reset 0 40")
    bench.line("i2c_write 10 0x010a 0x11")
    bench.read(100, 0x010A)
    result = bench.run(200)
    assert result.reads[100] == 0xA5


def test_write_cut_by_a_short_reset_is_dropped():
    # rst_n low in cycle 100 only: in reset 100 to 102, the phase restarts at 0 in 103.
    # The byte of cycle 98 would be presented in 104 and land in 106 (phase 3).
    bench = Bench()
    bench.line("reset 100 101")
    bench.line("i2c_write 98 0x010a 0x5a")
    bench.read(130, 0x010A)
    bench.line("i2c_write 140 0x010a 0x3c")  # presented in 146, phase 4
    bench.read(150, 0x010A)
    result = bench.run(200)
    assert result.reads[130] == 0xA5
    assert result.reads[150] == 0x3C


def test_read_next_to_a_reset():
    # HEADER is 0x5A from cycle 22 on. rst_n falls in cycle 200.
    bench = Bench()
    bench.line("i2c_write 10 0x010a 0x5a")
    bench.line("reset 200 210")
    bench.read(198, 0x010A)  # taken before the reset: the old value
    bench.read(199, 0x010A)
    bench.read(200, 0x010A)  # the reset falls in the cycle the byte is taken: nothing driven
    bench.read(205, 0x010A)  # the SCL fall before the byte meets the reset
    bench.read(218, 0x010A)  # record in 212, the first cycle after reset
    result = bench.run(300)
    assert result.reads[198] == 0x5A
    assert result.reads[199] == 0x5A
    assert result.reads[200] == 0xFF
    assert result.reads[205] == 0xFF
    assert result.reads[218] == 0xA5


def test_read_with_the_reset_release_before_it_is_taken():
    # The core leaves reset in 212; a byte whose SCL fall is in 211 is never taken.
    bench = Bench()
    bench.line("reset 200 210")
    bench.read(217, 0x0000)
    bench.read(218, 0x0000)
    result = bench.run(300)
    assert result.reads[217] == 0xFF
    assert result.reads[218] == 0x4D


def test_check_status():
    bench = Bench()
    settings = [
        (0x0100, 1, 0x10),  # threshold mode with the record pointer off
        (0x0100, 0, 0x00),
        (0x0106, 0, 0x02),  # LOCK_N 0
        (0x0106, 3, 0x00),
        (0x0103, 2, 0x08),  # OUT_LINKS 2: the payload ends at bit 115 > 64
        (0x0103, 4, 0x00),
        (0x0101, 9, 0x10),  # LATENT_WIDTH 9: W = 144 > P = 80
        (0x0101, 2, 0x02),  # LATENT_WIDTH 2: out of range, W = 32 fits
        (0x0101, 5, 0x00),
        (0x0122, 30, 0x04),  # crossing tag on 30..41 overlaps mode, flags, sum and payload
    ]
    for number, (address, value, _) in enumerate(settings):
        applied = 6 + 13 * (2 * number + 1) + 5
        bench.write(applied, address, value)
        bench.read(applied + 20, 0x0014)
    result = bench.run(6 + 13 * 2 * (len(settings) + 1))
    for number, (_, _, status) in enumerate(settings):
        assert result.reads[6 + 13 * (2 * number + 1) + 5 + 20] == status, number


def slot(n, at=5):
    return token_cycle(n) + at


def test_commit_takes_effect_on_target_crossing():
    bench = Bench()
    steady(bench, -1, 26)
    bench.write(slot(3), 0x010A, 0x5A)  # HEADER (pack)
    bench.write(slot(4), 0x0201, 0x00)  # GAIN[0] = 0 (calib)
    bench.write(slot(5), 0x0108, 0x01)  # TAG_OFFSET (tag)
    bench.write(slot(6), 0x0402, 0x01)  # W[0][0][2][2] = +1 (conv), index 8
    bench.write(slot(7), 0x0500, 0x01)  # D[0][0] = +1 (dense)
    bench.write(slot(8), 0x0011, 20)  # COMMIT_TARGET
    bench.write(slot(9), 0x0010, 0x01)  # arm
    bench.read(slot(12), 0x0013)
    bench.read(slot(22), 0x0013)  # cycle 31 of the target token: window open
    bench.write(slot(21), 0x010A, 0x77)  # held to cycle 58 of the target token, not committed
    bench.read(slot(22, 1), 0x010A)
    bench.read(token_cycle(20) + 62, 0x010A)
    bench.read(slot(26), 0x0013)
    result = bench.run(frame_cycle(26))

    # crossing 19: reset configuration, S = 768
    assert result.frames[frame_cycle(19)][:2] == [0xE00000A5 | 19 << 8, 0x1]
    # crossing 20: header 5A; tag 20; link error from TAG_OFFSET; S = 47 x 16 = 752, code 0x3B;
    # F5 = (16 x 2788 + 4096) >> 13 = 5 reaches latent 0 through the new kernels
    assert result.frames[frame_cycle(20)][:2] == [0xD880145A, 0x29]
    assert result.frames[frame_cycle(26)][0] & 0xFF == 0x5A
    assert result.reads[slot(12)] == 0x01
    assert result.reads[slot(22)] == 0x20
    assert result.reads[slot(22, 1)] == 0x5A
    assert result.reads[token_cycle(20) + 62] == 0x77
    assert result.reads[slot(26)] == 0x02


def test_rewritten_target_does_not_move_an_armed_commit():
    bench = Bench()
    steady(bench, -1, 20)
    bench.write(slot(2), 0x010A, 0x3C)  # HEADER (pack)
    bench.write(slot(3), 0x0011, 12)
    bench.write(slot(4), 0x0010, 0x01)  # armed for crossing 12
    bench.write(slot(5), 0x0011, 9)  # COMMIT_TARGET rewritten while armed
    bench.read(slot(11), 0x0013)
    bench.read(slot(18), 0x0013)
    result = bench.run(frame_cycle(20))
    assert result.reads[slot(11)] == 0x01  # still armed after crossing 9
    assert result.reads[slot(18)] == 0x02  # done
    assert all(result.frames[frame_cycle(n)][0] & 0xFF == 0xA5 for n in range(12))
    assert all(result.frames[frame_cycle(n)][0] & 0xFF == 0x3C for n in range(12, 21))


def test_rejected_target():
    bench = Bench()
    bench.write(slot(2), 0x0011, 0xEC)
    bench.write(slot(3), 0x0012, 0x0D)  # 3564
    bench.write(slot(4), 0x0010, 0x01)
    bench.read(slot(6), 0x0013)
    bench.write(slot(7), 0x0011, 0xEB)  # 3563 is a crossing
    bench.write(slot(8), 0x0010, 0x01)
    bench.read(slot(10), 0x0013)
    bench.write(slot(11), 0x0010, 0x02)  # cancel
    bench.read(slot(13), 0x0013)
    bench.write(slot(14), 0x0010, 0x02)  # cancel with nothing armed
    bench.read(slot(16), 0x0013)
    result = bench.run(slot(18))
    assert result.reads[slot(6)] == 0x08
    assert result.reads[slot(10)] == 0x01
    assert result.reads[slot(13)] == 0x04
    assert result.reads[slot(16)] == 0x04


def test_rejected_check_keeps_active_copies():
    bench = Bench()
    steady(bench, -1, 20)
    bench.write(slot(2), 0x010A, 0x3C)
    bench.write(slot(3), 0x0106, 0x00)  # LOCK_N 0 fails the check
    bench.write(slot(4), 0x0011, 12)
    bench.write(slot(5), 0x0010, 0x01)
    bench.read(slot(15), 0x0013)
    result = bench.run(frame_cycle(20))
    assert result.reads[slot(15)] == 0x10
    assert all(result.frames[frame_cycle(n)][0] & 0xFF == 0xA5 for n in range(21))


def test_second_arm_replaces_target():
    bench = Bench()
    steady(bench, -1, 24)
    bench.write(slot(2), 0x010A, 0x3C)
    bench.write(slot(3), 0x0011, 12)
    bench.write(slot(4), 0x0010, 0x01)
    bench.write(slot(5), 0x0011, 16)
    bench.write(slot(6), 0x0010, 0x01)
    bench.read(slot(22), 0x0013)
    result = bench.run(frame_cycle(24))
    headers = [result.frames[frame_cycle(n)][0] & 0xFF for n in range(25)]
    assert headers == [0xA5] * 16 + [0x3C] * 9
    assert result.reads[slot(22)] == 0x02


def test_commit_waits_for_the_counter():
    # Target 12; a crossing reset on token 10 sends the counter back to 0, so crossing 12
    # comes on token 22.
    bench = Bench()
    steady(bench, -1, 26, commands={10: 0x0F})
    bench.write(slot(2), 0x010A, 0x3C)
    bench.write(slot(3), 0x0011, 12)
    bench.write(slot(4), 0x0010, 0x01)
    result = bench.run(frame_cycle(26))
    headers = [result.frames[frame_cycle(n)][0] & 0xFF for n in range(27)]
    assert headers == [0xA5] * 22 + [0x3C] * 5
    assert crossing(result.frames[frame_cycle(22)]) == 12


def test_counter_clear():
    bench = Bench()
    steady(bench, -1, 20, commands={3: 0x55})
    bench.strobe(slot(4), front_words(50))
    bench.strobe(slot(5), front_words(51))
    bench.read(slot(8), 0x0019)
    bench.write(slot(10), 0x0018, 0x01)
    bench.read(slot(12), 0x0019)
    bench.read(slot(13), 0x001A)
    result = bench.run(frame_cycle(20))
    assert result.reads[slot(8)] == 2
    assert result.reads[slot(12)] == 0
    assert result.reads[slot(13)] == 1


def test_link_locked_and_time_status():
    bench = Bench()
    bench.read(6 + 30, 0x0023)
    steady(bench, -1, 10)
    bench.read(slot(1), 0x0020)
    bench.read(slot(6), 0x0020)
    bench.read(slot(7), 0x0021)
    bench.read(slot(8), 0x0023)
    result = bench.run(frame_cycle(10))
    assert result.reads[36] == 0x01
    assert result.reads[slot(1)] == 0x00
    assert result.reads[slot(6)] == 0xFF
    assert result.reads[slot(7)] == 0x0F
    assert result.reads[slot(8)] == 0x01


def test_read_next_to_an_arm_is_refused():
    bench = Bench()
    bench.write(slot(4), 0x0010, 0x01)
    bench.read(slot(4) + 1, 0x0013)
    with pytest.raises(ModelError, match="COMMIT_STATUS"):
        bench.run(slot(8))


def test_write_waiting_across_a_relock_is_refused():
    bench = Bench()
    steady(bench, -1, 3)
    for n in range(4, 8):
        bench.strobe(token_cycle(n) + 3, front_words(n))
    # the relock strobe is in cycle 113, phase 3 of the old count and 0 of the new one
    bench.line("i2c_write 107 0x010a 0x11")
    with pytest.raises(ModelError, match="jump"):
        bench.run(300)


def test_write_next_to_the_first_strobe_is_refused():
    bench = Bench()
    bench.strobe(11, front_words(0))  # free-running phase 5 becomes phase 0
    bench.line("i2c_write 6 0x010a 0x11")
    with pytest.raises(ModelError, match="jump"):
        bench.run(100)


def test_commit_of_the_align_group():
    # LINK_ENABLE 0 from crossing 14 on: no link delivers and none is flagged, so S = 0
    bench = Bench()
    steady(bench, -1, 18)
    bench.write(slot(2), 0x0104, 0x00)
    bench.write(slot(3), 0x0105, 0x00)
    bench.write(slot(4), 0x0011, 14)
    bench.write(slot(5), 0x0010, 0x01)
    bench.read(slot(17), 0x0020)
    result = bench.run(frame_cycle(18))
    assert flags(result.frames[frame_cycle(13)]) == 0
    assert flags(result.frames[frame_cycle(14)]) == 0x2
    # disabled links are still searched and locked
    assert result.reads[slot(17)] == 0xFF
