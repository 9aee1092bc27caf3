import numpy as np
import pytest

from mtencoder import graph
from mtencoder.program import CODE_MINUS, CODE_PLUS, Setting, pack_codes, pack_nibbles


def programmed(conv_taps, dense_taps, conv_shifts=None, scales=None, shifts=None, latent_width=9):
    conv = [0] * 216
    for index, code in conv_taps.items():
        conv[index] = code
    dense = [0] * 512
    for index, code in dense_taps.items():
        dense[index] = code
    return Setting(
        name="test",
        gains=np.full(48, 1024),
        conv_bytes=pack_codes(conv),
        conv_shifts=np.zeros(8, dtype=np.int64) if conv_shifts is None else np.asarray(conv_shifts),
        dense_bytes=pack_codes(dense),
        scales=np.ones(16, dtype=np.int64) if scales is None else np.asarray(scales),
        shifts=np.zeros(16, dtype=np.int64) if shifts is None else np.asarray(shifts),
        latent_width=latent_width,
    )


def test_centre_tap_reads_even_cells():
    # filter 0, plane 0, centre tap (index 4): output (orow, ocol) reads row 2 orow, column 2 ocol
    x = np.zeros((1, 48), dtype=np.int64)
    x[0, [0, 2, 8, 10, 1]] = [10, 20, 30, 40, 99]
    out = graph.run_encoder(programmed({4: CODE_PLUS}, {}), x)
    assert out["conv_sums"][0, :4].tolist() == [10, 20, 30, 40]
    assert np.all(out["conv_sums"][0, 4:] == 0)


@pytest.mark.parametrize("total, shift, expected", [(3, 1, 2), (5, 2, 1), (6, 2, 2), (510, 1, 255), (300, 0, 255)])
def test_activation_round_half_up_and_saturation(total, shift, expected):
    # centre and right taps of filter 0 on plane 0 read cells 0 and 1 at output (0, 0)
    x = np.zeros((1, 48), dtype=np.int64)
    x[0, 0] = min(total, 255)
    x[0, 1] = total - x[0, 0]
    out = graph.run_encoder(programmed({4: CODE_PLUS, 5: CODE_PLUS}, {}, conv_shifts=[shift] + [0] * 7), x)
    assert out["conv_sums"][0, 0] == total
    assert out["activations"][0, 0] == expected


def test_negative_sums_give_zero_latent():
    # latent 0 = act0 - act1, scale 3, shift 3: (25 x 3 + 4) >> 3 = 9, and latent 1 = act1 - act0 < 0
    x = np.zeros((1, 48), dtype=np.int64)
    x[0, 0] = 40
    x[0, 2] = 15
    dense = {0: CODE_PLUS, 1: CODE_MINUS, 32: CODE_MINUS, 33: CODE_PLUS}
    out = graph.run_encoder(programmed({4: CODE_PLUS}, dense, scales=[3] * 16, shifts=[3] * 16), x)
    assert out["dense_sums"][0, :2].tolist() == [25, -25]
    assert out["latents"][0, :2].tolist() == [9, 0]


def test_fractions_outside_eight_bits_are_refused():
    with pytest.raises(ValueError):
        graph.run_encoder(programmed({}, {}), np.full((1, 48), 256))


def programmed_b(conv, dense, conv_shifts=None, scales=None, shifts=None, latent_width=9):
    return Setting(
        name="test_b",
        gains=np.full(48, 1024),
        conv_bytes=pack_nibbles(conv),
        conv_shifts=np.zeros(4, dtype=np.int64) if conv_shifts is None else np.asarray(conv_shifts),
        dense_bytes=pack_nibbles(dense),
        scales=np.ones(16, dtype=np.int64) if scales is None else np.asarray(scales),
        shifts=np.zeros(16, dtype=np.int64) if shifts is None else np.asarray(shifts),
        latent_width=latent_width,
        topology="B",
    )


def test_b_centre_tap_and_negative_weight():
    # W[0][0][1][1] = +5 (weight 4), W[1][0][1][1] = -3 (weight 31), D[0][0] = +7, D[2][1] = -8 (weight 33)
    conv = np.zeros(108, dtype=np.int64)
    conv[4] = 5
    conv[31] = -3
    dense = np.zeros(256, dtype=np.int64)
    dense[33] = -8
    dense[0] = 7
    x = np.zeros((1, 48), dtype=np.int64)
    x[0, [0, 2, 8, 10]] = [10, 20, 30, 40]
    out = graph.run_encoder(programmed_b(conv, dense), x)
    assert out["conv_sums"].shape == (1, 16)
    assert out["conv_sums"][0, :8].tolist() == [50, 100, 150, 200, -30, -60, -90, -120]
    assert out["activations"][0, :8].tolist() == [50, 100, 150, 200, 0, 0, 0, 0]
    assert out["dense_sums"][0, :3].tolist() == [350, 0, -800]


@pytest.mark.parametrize("acc_w, conv_sum, dense_sum", [(14, -8_192, 8_191), (16, -32_768, 28_560), (17, -55_080, 28_560)])
def test_b_sums_clamp_to_acc_w(acc_w, conv_sum, dense_sum):
    # all -8 on 27 fractions of 255 at output (1, 1); 16 activations of 255 with weight +7
    x = np.full((1, 48), 255)
    out = graph.run_encoder(programmed_b(np.full(108, -8), np.zeros(256, dtype=np.int64)), x, acc_w)
    assert out["conv_sums"][0, 3] == conv_sum
    sums = graph.run_dense(programmed_b(np.zeros(108, dtype=np.int64), np.full(256, 7)), np.full((1, 16), 255), acc_w)
    assert np.all(sums == dense_sum)
