import numpy as np
import pytest

from mtencoder.program import gain_for_range, pack_codes, shift_for_range, unpack_weights


def test_codes_read_as_weights():
    # 00 and 10 are both 0, 01 is +1, 11 is -1
    assert unpack_weights(pack_codes([0b00, 0b01, 0b10, 0b11]), 4).tolist() == [0, 1, 0, -1]


def test_weight_position_in_bytes():
    # W[1][2][0][1] is weight 46: byte 11, bits 5:4
    codes = [0] * 216
    codes[46] = 0b11
    data = pack_codes(codes)
    assert len(data) == 54
    assert data[11] == 0x30
    assert sum(data) == 0x30
    assert np.flatnonzero(unpack_weights(data, 216)).tolist() == [46]


@pytest.mark.parametrize("largest, shift", [(0, 0), (255, 0), (256, 1), (510, 1), (511, 2), (6885, 5)])
def test_conv_shift_keeps_peak_in_range(largest, shift):
    assert shift_for_range(largest, 255) == shift


def test_dense_gain_is_largest_below_limit():
    # 31 / 200 = 0.155: shift 5 allows 4/32, shift 6 allows 9/64 = 0.1406, shift 7 is capped at 15/128
    assert gain_for_range(200, 31) == (9, 6)
    # equal ratios keep the smaller shift
    assert gain_for_range(62, 31) == (1, 1)
    assert gain_for_range(0, 31) == (1, 0)
    assert gain_for_range(2, 31) == (15, 0)
