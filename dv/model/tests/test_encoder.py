import numpy as np
import pytest

from mtmodel.datapath import conv_matrix, convolve, dense
from mtmodel.registers import CONFIG_RESET, decode_config


def kernels(**taps):
    """Weights W[f][c][kr][kq] from keywords like w1_0_2_2=-1."""
    weights = np.zeros((8, 3, 3, 3), dtype=np.int64)
    for name, value in taps.items():
        f, c, kr, kq = (int(part) for part in name[1:].split("_"))
        weights[f, c, kr, kq] = value
    return weights


def fractions(**values):
    row = np.zeros((1, 48), dtype=np.int64)
    for name, value in values.items():
        row[0, int(name[1:])] = value
    return row


def test_corner_cell_padding():
    weights = kernels(w0_0_1_1=1, w1_0_0_0=1, w2_0_2_2=1, w3_2_2_2=-1)
    x = fractions(c0=100, c15=50, c47=40)
    act = convolve(x, conv_matrix(weights), np.zeros(8, dtype=np.int64))[0]
    # filter 0 centre tap at output (0, 0) reads row 0, column 0
    assert act[0:4].tolist() == [100, 0, 0, 0]
    # filter 1 top-left tap: row 2 orow - 1 and column 2 ocol - 1 reach only odd cells
    # or the padding, so the corner cell 0 never contributes
    assert act[4:8].tolist() == [0, 0, 0, 0]
    # filter 2 bottom-right tap at output (1, 1) reads row 3, column 3 (cell 15)
    assert act[8:12].tolist() == [0, 0, 0, 50]
    # filter 3 reads cell 47 (plane 2, row 3, column 3) with weight -1: ReLU gives 0
    assert act[12:16].tolist() == [0, 0, 0, 0]


def test_corner_cell_sees_only_its_window():
    # every tap of filter 0 on plane 0 set: output (0, 0) covers rows and columns 0 and 1
    weights = kernels(**{f"w0_0_{kr}_{kq}": 1 for kr in range(3) for kq in range(3)})
    x = fractions(c0=1, c1=2, c4=4, c5=8, c2=16, c10=32)
    act = convolve(x, conv_matrix(weights), np.zeros(8, dtype=np.int64))[0]
    # (0,0): cells 0, 1, 4, 5 = 15; (0,1): columns 1 to 3 of rows 0, 1: cells 1, 2, 5 = 26
    # (1,0): rows 1 to 3, columns 0, 1: cells 4, 5 = 12; (1,1): cells 5, 10 = 40
    assert act[0:4].tolist() == [15, 26, 12, 40]


@pytest.mark.parametrize(
    "value, shift, expected",
    [(3, 1, 2), (5, 2, 1), (6, 2, 2), (7, 2, 2), (2, 1, 1), (1, 1, 1), (300, 0, 255), (510, 1, 255)],
)
def test_conv_round_half_up(value, shift, expected):
    weights = kernels(w0_0_1_1=1, w0_0_1_2=1)
    x = fractions(c0=min(value, 255), c1=max(value - 255, 0))
    shifts = np.zeros(8, dtype=np.int64)
    shifts[0] = shift
    assert convolve(x, conv_matrix(weights), shifts)[0, 0] == expected


@pytest.mark.parametrize(
    "total, shift, expected",
    [(2, 2, 1), (1, 2, 0), (6, 2, 2), (5, 2, 1), (3, 1, 2), (-40, 0, 0), (9, 0, 9)],
)
def test_dense_round_half_up(total, shift, expected):
    act = np.zeros((1, 32), dtype=np.int64)
    weights = np.zeros((16, 32), dtype=np.int64)
    act[0, 0] = abs(total)
    weights[0, 0] = 1 if total >= 0 else -1
    scales = np.ones(16, dtype=np.int64)
    shifts = np.zeros(16, dtype=np.int64)
    shifts[0] = shift
    assert dense(act, weights, scales, shifts, 9)[0, 0] == expected


def test_dense_scale_then_shift():
    # B = 10 + 20 - 5 = 25, Q = 25 x 3 = 75, (75 + 4) >> 3 = 9
    act = np.zeros((1, 32), dtype=np.int64)
    act[0, :3] = [10, 20, 5]
    weights = np.zeros((16, 32), dtype=np.int64)
    weights[4, :3] = [1, 1, -1]
    scales = np.full(16, 3, dtype=np.int64)
    shifts = np.full(16, 3, dtype=np.int64)
    assert dense(act, weights, scales, shifts, 9)[0, 4] == 9


@pytest.mark.parametrize("width, largest", [(3, 7), (4, 15), (5, 31), (6, 63), (7, 127), (8, 255), (9, 511)])
def test_latent_saturation(width, largest):
    # B = 255, Q = 255 x 15 = 3825, above every 2^LW - 1
    act = np.full((1, 32), 255, dtype=np.int64)
    weights = np.zeros((16, 32), dtype=np.int64)
    weights[:, 0] = 1
    scales = np.full(16, 15, dtype=np.int64)
    shifts = np.zeros(16, dtype=np.int64)
    latents = dense(act, weights, scales, shifts, width)
    assert latents[0].tolist() == [largest] * 16
    # one below the limit passes unchanged: Q = largest - 1 with scale 1
    act[0, 0] = largest - 1
    assert dense(act, weights, np.ones(16, dtype=np.int64), shifts, width)[0, 0] == largest - 1


def test_weight_packing():
    shadow = dict(CONFIG_RESET)
    # D[1][2]: w = 34, byte 8 of 0x0500, bits 5:4 = 11 (-1)
    shadow[0x0500 + 8] = 0x30
    # D[0][0] coded 10 reads as 0, D[0][1] coded 01 is +1: byte 0 = 0b0110
    shadow[0x0500] = 0x06
    # W[1][2][0][1]: w = ((3 + 2) x 3 + 0) x 3 + 1 = 46, byte 11 of 0x0400, bits 5:4 = 01
    shadow[0x0400 + 11] = 0x10
    config = decode_config(shadow, 1)
    dense_weights = config.dense_weights.reshape(16, 32)
    assert dense_weights[1, 2] == -1
    assert dense_weights[0, 0] == 0
    assert dense_weights[0, 1] == 1
    assert np.count_nonzero(dense_weights) == 2
    conv_weights = config.conv_weights.reshape(8, 3, 3, 3)
    assert conv_weights[1, 2, 0, 1] == 1
    assert np.count_nonzero(conv_weights) == 1
