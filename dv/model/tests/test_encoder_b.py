import numpy as np
import pytest

from bench import Bench, codes_with, frame_cycle, mode, payload, program, slot, traffic
from mtmodel.datapath import conv_matrix, conv_sums, convolve, dense, dense_sums
from mtmodel.registers import CONFIG_RESET, check_table, decode_config

ALL_255 = np.full((1, 48), 255, dtype=np.int64)


def nibbles(values):
    """Bytes holding 4-bit weights, weight w in byte w / 2 at bits 4 (w mod 2) + 3 to 4 (w mod 2)."""
    data = [0] * ((len(values) + 1) // 2)
    for w, value in enumerate(values):
        data[w // 2] |= (value & 0xF) << (4 * (w % 2))
    return data


def shadow_b(**bytes_at):
    shadow = dict(CONFIG_RESET)
    shadow[0x0100] = 5
    for name, value in bytes_at.items():
        shadow[int(name[1:], 16)] = value
    return shadow


# Weight bytes


def test_first_conv_byte_in_both_readings():
    # W[0][0][0][0] = -8 and W[0][0][0][1] = +7 make byte 0x0400 read 0x78
    assert nibbles([-8, 7]) == [0x78]
    weights = decode_config(shadow_b(a0400=0x78), 1).conv_weights.reshape(4, 3, 3, 3)
    assert weights[0, 0, 0, 0] == -8
    assert weights[0, 0, 0, 1] == 7
    assert np.count_nonzero(weights) == 2

    # topology A reads 0x78 as codes 00, 10, 11, 01 in weights 0 to 3
    shadow = shadow_b(a0400=0x78)
    shadow[0x0100] = 0
    weights = decode_config(shadow, 1).conv_weights
    assert weights[:4].tolist() == [0, 0, -1, 1]
    assert np.count_nonzero(weights) == 2


def test_every_nibble_code_is_a_weight():
    # codes 0 to 7 are 0 to +7 and codes 8 to 15 are -8 to -1
    data = [code | (code << 4) for code in range(16)]
    shadow = shadow_b(**{f"a{0x0500 + byte:04x}": value for byte, value in enumerate(data)})
    weights = decode_config(shadow, 1).dense_weights
    assert weights[:32].tolist() == [value for code in range(16) for value in [code - 16 * (code >= 8)] * 2]


def test_dense_weight_places():
    # D[3][5] is weight 53: byte 26, bits 7:4; D[3][4] is weight 52, bits 3:0
    config = decode_config(shadow_b(a051a=0x9A), 1)
    weights = config.dense_weights.reshape(16, 16)
    assert weights[3, 5] == -7
    assert weights[3, 4] == -6
    assert np.count_nonzero(weights) == 2

    # W[3][2][2][2] is weight 107, the last one: byte 53, bits 7:4
    weights = decode_config(shadow_b(a0435=0x10), 1).conv_weights.reshape(4, 3, 3, 3)
    assert weights[3, 2, 2, 2] == 1
    assert np.count_nonzero(weights) == 1


def test_four_filters_and_their_shifts():
    shadow = shadow_b(a0440=1, a0443=4, a0444=9, a0447=15)
    config = decode_config(shadow, 1)
    assert config.conv_weights.size == 108
    assert config.conv_matrix.shape == (16, 48)
    assert config.conv_shifts.tolist() == [1, 0, 0, 4]
    assert config.dense_weights.size == 256


# Clamp to ACC_W


def uniform_filters(value):
    return np.full(108, value, dtype=np.int64)


def test_all_minus_eight_filter_clamps():
    # 27 fractions of 255 reach output (1, 1): -8 x 27 x 255 = -55,080. Output (0, 0) covers
    # 12 cells (-24,480), (0, 1) and (1, 0) cover 18 (-36,720).
    sums = conv_sums(ALL_255, conv_matrix(uniform_filters(-8)), 16)
    assert sums[0, :4].tolist() == [-24_480, -32_768, -32_768, -32_768]
    assert np.array_equal(sums.reshape(4, 4), np.tile(sums[0, :4], (4, 1)))
    activations = convolve(ALL_255, conv_matrix(uniform_filters(-8)), np.zeros(4, dtype=np.int64), 16)
    assert activations.tolist() == [[0] * 16]
    assert conv_sums(ALL_255, conv_matrix(uniform_filters(-8)), 17)[0, 3] == -55_080


@pytest.mark.parametrize(
    "acc_w, total, activation",
    [
        (14, 8_191, 32),  # (8,191 + 128) / 256 = 32.5
        (15, 16_383, 64),
        (16, 32_767, 128),
        (17, 48_195, 188),  # 7 x 27 x 255, not clamped
        (24, 48_195, 188),
    ],
)
def test_all_plus_seven_filter_clamps_then_shifts(acc_w, total, activation):
    matrix = conv_matrix(uniform_filters(7))
    shifts = np.full(4, 8, dtype=np.int64)
    assert conv_sums(ALL_255, matrix, acc_w)[0, 3] == total
    assert convolve(ALL_255, matrix, shifts, acc_w)[0, 3] == activation


@pytest.mark.parametrize(
    "acc_w, plus, minus",
    [(14, 8_191, -8_192), (15, 16_383, -16_384), (16, 28_560, -32_640), (24, 28_560, -32_640)],
)
def test_dense_sums_clamp(acc_w, plus, minus):
    # 16 activations of 255: weight +7 gives 28,560 and -8 gives -32,640
    activations = np.full((1, 16), 255, dtype=np.int64)
    weights = np.zeros((16, 16), dtype=np.int64)
    weights[0] = 7
    weights[1] = -8
    sums = dense_sums(activations, weights, acc_w)
    assert sums[0, :2].tolist() == [plus, minus]
    assert np.all(sums[0, 2:] == 0)


def test_clamped_dense_sum_through_the_quantizer():
    # B_0 = 8,191 at ACC_W 14, scale 3 and shift 10: (24,573 + 512) / 1024 = 24.5, so 24
    activations = np.full((1, 16), 255, dtype=np.int64)
    weights = np.zeros((16, 16), dtype=np.int64)
    weights[0] = 7
    scales = np.full(16, 3, dtype=np.int64)
    shifts = np.full(16, 10, dtype=np.int64)
    assert dense(activations, weights, scales, shifts, 9, 14)[0, 0] == 24
    assert dense(activations, weights, scales, shifts, 9, 16)[0, 0] == 84


def test_topology_a_never_clamps():
    # the largest sums of A fit 14 signed bits: 27 x 255 = 6,885 and 32 x 255 = 8,160
    matrix = conv_matrix(np.full(216, 1, dtype=np.int64))
    assert conv_sums(ALL_255, matrix, 14)[0, 3] == 6_885
    assert conv_sums(-ALL_255, matrix, 14)[0, 3] == -6_885
    weights = np.ones((16, 32), dtype=np.int64)
    assert dense_sums(np.full((1, 32), 255), weights, 14)[0, 0] == 8_160
    assert dense_sums(np.full((1, 32), 255), -weights, 14)[0, 0] == -8_160


# Table check


def test_mode_five_needs_the_mode_field():
    assert check_table(shadow_b(), 13) == 0
    assert check_table(shadow_b(a0125=0x00), 13) == 1 << 4
    assert check_table(shadow_b(a0101=6), 13) == 1 << 4  # 16 x 6 = 96 > 80
    assert check_table(shadow_b(a0101=6, a012e=96), 13) == 1 << 3  # payload ends at bit 131


# From stimulus to frame

# Every cell at code 0x10 (E = 16): S = 768, p = 9, R = floor(2^21 / 768) = 2,730 and
# t = 13, so every fraction is floor((16 x 2,730 + 4,096) / 8,192) = 5.
FRACTION = 5

# Topology A: W[0][0][1][1] = +1 (weight 4, byte 1 bits 1:0) and D[0][0] = +1
A_SETUP = [(0x0401, 0x01), (0x0500, 0x01)]


def test_mode_and_weights_change_on_one_crossing():
    # From crossing 28: MODE 5, W[0][0][1][1] = +7 (weight 4, byte 2 bits 3:0),
    # D[0][0] = +3, D[0][1] = -2 (byte 0 = 0xE3), D[1][0] = +1 (weight 16, byte 8)
    # and DENSE_SHIFT[0] = 1. Activations 0 to 3 are 7 x 5 = 35, B_0 = 3 x 35 - 2 x 35
    # = 35 and latent 0 = (35 + 1) / 2 = 18. B_1 = 35 saturates at 31.
    bench = Bench()
    traffic(bench, 30, codes_with())
    program(bench, 2, A_SETUP, target=12)
    b_setup = [(0x0100, 5), (0x0401, 0x00), (0x0402, 0x07), (0x0500, 0xE3), (0x0508, 0x01), (0x0590, 1)]
    after = program(bench, 17, b_setup, target=28)
    bench.read(slot(after + 8), 0x0013)
    result = bench.run(frame_cycle(30))
    assert result.reads[slot(after + 8)] == 0x02

    assert (mode(result.frames[frame_cycle(11)]), payload(result.frames[frame_cycle(11)])) == (0, 0)
    for n in (12, 20, 27):
        words = result.frames[frame_cycle(n)]
        assert (mode(words), payload(words)) == (0, FRACTION), n
    for n in (28, 29, 30):
        words = result.frames[frame_cycle(n)]
        assert (mode(words), payload(words)) == (5, 18 | 31 << 5), n


def test_mode_alone_reads_the_bytes_as_nibbles():
    # The same bytes under B: 0x0401 = 0x01 is W[0][0][0][2] = +1, which reaches the cell of
    # row 1, column 1 and 3 from outputs (1, 0) and (1, 1) only, so activations 0 to 3 are
    # 0, 0, 5 and 5. 0x0500 = 0x01 is D[0][0] = +1 and 0x0501 = 0x04 is D[0][2] = +4,
    # so B_0 = 20. Under A, 0x0501 = 0x04 is D[0][5] = +1 on activation 5, which is 0.
    bench = Bench()
    traffic(bench, 30, codes_with())
    program(bench, 2, A_SETUP + [(0x0501, 0x04)], target=12)
    program(bench, 17, [(0x0100, 5)], target=28)
    result = bench.run(frame_cycle(30))
    assert (mode(result.frames[frame_cycle(27)]), payload(result.frames[frame_cycle(27)])) == (0, FRACTION)
    assert (mode(result.frames[frame_cycle(28)]), payload(result.frames[frame_cycle(28)])) == (5, 20)


def test_mode_five_refused_without_the_mode_field():
    bench = Bench()
    traffic(bench, 16, codes_with())
    after = program(bench, 2, [(0x0100, 5), (0x0125, 0x00)], target=12)
    bench.read(slot(after), 0x0014)
    bench.read(slot(14), 0x0013)
    result = bench.run(frame_cycle(16))
    assert result.reads[slot(after)] == 0x10
    assert result.reads[slot(14)] == 0x10
    assert all(mode(result.frames[frame_cycle(n)]) == 0 for n in range(17))


def one_hot_setup():
    """Every filter of B sees cell 5 (plane 0, row 1, column 1) with +7 from each output, and D[0][a] = +7."""
    conv = [0] * 108
    for f in range(4):
        for kr, kq in ((0, 0), (0, 2), (2, 0), (2, 2)):
            conv[((3 * f + 0) * 3 + kr) * 3 + kq] = 7
    writes = [(0x0100, 5), (0x0590, 10)]
    writes += [(0x0400 + byte, value) for byte, value in enumerate(nibbles(conv)) if value]
    writes += [(0x0500 + byte, 0x77) for byte in range(8)]
    return writes


@pytest.mark.parametrize("acc_w, latent", [(14, 8), (15, 16), (16, 28), (24, 28)])
def test_dense_clamp_depends_on_acc_w(acc_w, latent):
    # Cell 5 alone at code 0x10 has fraction min(255, (16 x 4,096 + 128) / 256) = 255. Each
    # of the 16 activations is min(255, 7 x 255) = 255 and B_0 = 16 x 255 x 7 = 28,560,
    # clamped to 2^(ACC_W-1) - 1 below ACC_W 16, then rounded with DENSE_SHIFT[0] = 10.
    bench = Bench()
    bench.line(f"param ACC_W {acc_w}")
    traffic(bench, 40, codes_with(base=0, c5=0x10))
    program(bench, 2, one_hot_setup(), target=36)
    result = bench.run(frame_cycle(40))
    assert (mode(result.frames[frame_cycle(35)]), payload(result.frames[frame_cycle(35)])) == (0, 0)
    for n in (36, 40):
        words = result.frames[frame_cycle(n)]
        assert (mode(words), payload(words)) == (5, latent), n
