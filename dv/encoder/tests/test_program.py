import numpy as np
import pytest

from mtencoder.program import (
    Setting,
    gain_for_range,
    layer_weights,
    pack_codes,
    pack_nibbles,
    shift_for_range,
    unpack_nibbles,
    unpack_weights,
)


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


def test_nibbles_two_to_a_byte():
    # W[0][0][0][0] = -8 and W[0][0][0][1] = +7 make the first byte 0x78
    assert pack_nibbles([-8, 7]) == [0x78]
    assert unpack_nibbles([0x78], 2).tolist() == [-8, 7]
    every = list(range(-8, 8))
    assert unpack_nibbles(pack_nibbles(every), 16).tolist() == every


def test_nibble_out_of_range_is_refused():
    with pytest.raises(ValueError):
        pack_nibbles([8])


def test_layer_weights_of_each_topology():
    # the byte 0x78 is codes 00, 10, 11, 01 in A and -8, +7 in B
    data = [0x78] + [0] * 53
    dense = [0] * 128
    a = Setting("a", np.full(48, 1024), data, np.zeros(8), dense, np.ones(16), np.zeros(16), 5)
    b = Setting("b", np.full(48, 1024), data, np.zeros(4), dense, np.ones(16), np.zeros(16), 5, topology="B")
    conv_a, dense_a = layer_weights(a)
    conv_b, dense_b = layer_weights(b)
    assert (conv_a.shape, dense_a.shape, conv_b.shape, dense_b.shape) == ((8, 3, 3, 3), (16, 32), (4, 3, 3, 3), (16, 16))
    assert conv_a.reshape(-1)[:4].tolist() == [0, 0, -1, 1]
    assert conv_b.reshape(-1)[:2].tolist() == [-8, 7]
