from types import SimpleNamespace

from mtmodel.constants import FCMD_IDLE, FCMD_OUT_LINK_RESET
from mtmodel.packer import pack, training_frames
from mtmodel.registers import CONFIG_RESET, RESET_CONFIG, check_table, decode_config


def token(crossing, config=RESET_CONFIG, strobe_error=False, command=FCMD_IDLE):
    return SimpleNamespace(crossing=crossing, config=config, strobe_error=strobe_error, command=command)


def latents(**values):
    row = [0] * 16
    for name, value in values.items():
        row[int(name[1:])] = value
    return row


def test_reset_table_frame():
    # Reset table: header 0..7, tag 8..19, mode 20..22, flags 23..26, sum 27..34, payload 35..114.
    # Crossing 5, link error only, sum code 0x24, LW = 5:
    #   word 0 = A5 | 5 << 8 | 1 << 23 | (0x24 & 0x1F) << 27 = 0x208005A5
    #   sum bits 5..7 (= 1) land in word 1 bits 0..2
    #   latent 0 = 31 at payload bits 0..4 -> frame 35..39 -> word 1 bits 3..7 -> 0xF8
    #   latent 6 = 5 at payload bits 30..34 -> frame 65 and 67 -> word 2 = 0xA
    #   latent 15 = 17 at payload bits 75..79 -> frame 110 and 114 -> word 3 bits 14, 18 = 0x44000
    words = pack(token(5), 13, 1, 0, 0x24, latents(l0=31, l6=5, l15=17), False)
    assert words[:4] == [0x208005A5, 0x000000F9, 0x0000000A, 0x00044000]
    assert words[4:] == [0] * 9


def test_idle_fill_and_flags():
    shadow = dict(CONFIG_RESET)
    for byte, value in enumerate((0x78, 0x56, 0x34, 0x12)):
        shadow[0x010C + byte] = value
    config = decode_config(shadow, 1)
    # zero sum and strobe error: flags 0b1010 at bit 23 -> 0x05000000; crossing 0xDEB = 3563
    words = pack(token(3563, config, strobe_error=True), 6, 0, 1, 0, latents(), False)
    assert words[0] == 0x0500_0000 | (0xDEB << 8) | 0xA5
    assert words[1] == 0
    assert words[2] == 0
    # bits 115..127 are uncovered: IDLE_WORD bits 19..31 = 0x12300000
    assert words[3] == 0x12300000
    # links from OUT_LINKS (4) up carry IDLE_WORD whole
    assert words[4:] == [0x12345678, 0x12345678]


def test_moved_field_and_disabled_header():
    shadow = dict(CONFIG_RESET)
    shadow[0x0121] = 0x00  # header field off
    shadow[0x0122] = 0  # crossing tag moved to start 0
    shadow[0x0123] = 0x80
    for byte in range(4):
        shadow[0x010C + byte] = 0xFF  # IDLE_WORD all ones
    assert check_table(shadow, 13) == 0
    config = decode_config(shadow, 1)
    words = pack(token(0x123, config), 4, 0, 0, 0, latents(), False)
    # tag 0x123 in bits 0..11, idle ones in the freed bits 12..19, mode, flags and sum zero
    assert words[0] == 0x000FF123
    # payload zero through bit 114, idle ones from bit 115 (word 3 bit 19) up
    assert words[1:] == [0, 0, 0xFFF80000]


def test_overlapping_table_is_refused():
    shadow = dict(CONFIG_RESET)
    shadow[0x0122] = 40  # crossing tag on 40..51 runs into the payload at 35
    assert check_table(shadow, 13) == 1 << 2


def test_training_frames():
    shadow = dict(CONFIG_RESET)
    shadow[0x0109] = 3  # TRAIN_COUNT
    config = decode_config(shadow, 1)
    tokens = [token(n, config, command=FCMD_IDLE) for n in range(8)]
    tokens[1].command = FCMD_OUT_LINK_RESET
    tokens[5].command = FCMD_OUT_LINK_RESET
    assert training_frames(tokens) == [False, True, True, True, False, True, True, True]
    words = pack(tokens[2], 6, 1, 1, 0, latents(), True)
    assert words == [0xAAAAAAAA] * 4 + [0, 0]


def test_training_count_zero():
    shadow = dict(CONFIG_RESET)
    shadow[0x0109] = 0
    config = decode_config(shadow, 1)
    tokens = [token(n, config) for n in range(3)]
    tokens[0].command = FCMD_OUT_LINK_RESET
    assert training_frames(tokens) == [False, False, False]
