import numpy as np

from mtmodel.datapath import (
    calibrate,
    charge_value,
    energy_code,
    energy_codes,
    normalize,
    reciprocal,
)


def cells(**energies):
    row = np.zeros((1, 48), dtype=np.int64)
    for name, value in energies.items():
        row[0, int(name[1:])] = value
    return row


def test_charge_code_values():
    # {e, m}: m when e is 0, else (8 + m) << (e - 1)
    assert charge_value([0x00, 0x07, 0x08, 0x0F, 0x10, 0x7F]).tolist() == [
        0,
        7,
        8,
        15,
        16,
        15 << 14,
    ]
    assert charge_value(0x7F) == 245_760


def test_calibration_floor():
    # 7 x 1023 / 1024 = 6.993, floored
    assert calibrate([[7]], [1023]).tolist() == [[6]]
    # unity gain keeps the value, gain 0 clears it
    assert calibrate([[0x7F]], [1024]).tolist() == [[245_760]]
    assert calibrate([[0x7F]], [0]).tolist() == [[0]]
    # the largest energy, 245760 x 2047 / 1024
    assert calibrate([[0x7F]], [2047]).tolist() == [[491_280]]


def test_normalizer_worked_example():
    # S = 4000, p = 11, R = 2097, s = 0, t = 15: (1000 x 2097 + 16384) >> 15 = 64
    fractions, total, zero = normalize(cells(c0=1000, c1=1000, c2=1000, c3=1000))
    assert total.tolist() == [4000]
    assert not zero[0]
    assert fractions[0, :4].tolist() == [64, 64, 64, 64]
    assert fractions[0, 4:].sum() == 0


def test_zero_sum():
    fractions, total, zero = normalize(np.zeros((1, 48), dtype=np.int64))
    assert total.tolist() == [0]
    assert zero.tolist() == [True]
    assert fractions.sum() == 0


def test_single_cell_saturates():
    # S = 1000, p = 9, R = 2097, t = 13: (1000 x 2097 + 4096) >> 13 = 256, saturated to 255
    fractions, _, _ = normalize(cells(c17=1000))
    assert fractions[0, 17] == 255
    # a lone large energy, where the cut shift is in use: S = 491280, p = 18, s = 7
    fractions, _, _ = normalize(cells(c47=491_280))
    assert fractions[0, 47] == 255


def test_cut_shift():
    # S = 8192 + 4096 = 12288, p = 13, s = 2, t = 15, R = 2^25 // 12288 = 2730
    # C = 2048 and 1024; (2048 x 2730 + 16384) >> 15 = 171, (1024 x 2730 + 16384) >> 15 = 85
    fractions, _, _ = normalize(cells(c0=8192, c1=4096))
    assert fractions[0, :2].tolist() == [171, 85]


def test_reciprocal_range():
    # S = 2^p gives 4096 exactly
    assert reciprocal([1, 2, 1024, 1 << 24]).tolist() == [4096] * 4
    # S = 2^(p+1) - 1: 2^12 // 1 ... 2^22 // 2047 = 2049
    assert reciprocal([3, 7, 2047]).tolist() == [2730, 2340, 2049]
    # from p = 11 on the floor reaches 2048: 2^23 // 4095 = 2048 (4095 x 2048 = 8386560)
    assert reciprocal([4095, (1 << 25) - 1]).tolist() == [2048, 2048]
    sums = np.arange(1, 1 << 16)
    values = reciprocal(sums)
    assert values.max() == 4096
    assert values.min() == 2048
    assert (values < 1 << 13).all()


def test_energy_codes_seven_bit():
    cases = {
        0: 0x00,
        7: 0x07,
        8: 0x08,  # b = 3, e = 1, m = 0
        15: 0x0F,  # b = 3, e = 1, m = 7
        16: 0x10,  # b = 4, e = 2, m = 0
        100: 0x24,  # b = 6, e = 4, m = 12 - 8
        245_760: 0x7F,  # b = 17, e = 15, m = 7
        262_143: 0x7F,  # b = 17, e = 15, m = 7 (floored)
        262_144: 0x7F,  # b = 18, e = 16: saturated
        491_280: 0x7F,
    }
    for energy, code in cases.items():
        assert energy_code(energy) == code, energy
    assert energy_codes(list(cases)).tolist() == list(cases.values())


def test_energy_codes_eight_bit():
    cases = {
        0: 0x00,
        5: 0x05,
        100: 0x24,
        262_144: 0x80,  # e = 16, m = 0: no saturation with five exponent bits
        4000: 0x4F,  # b = 11, e = 9, m = (4000 >> 8) - 8 = 7, (9 << 3) | 7 = 79
        23_581_440: 0xB3,  # b = 24, e = 22, m = 11 - 8
    }
    for energy, code in cases.items():
        assert energy_code(energy, exponent_bits=5) == code, energy
    assert energy_codes(list(cases), exponent_bits=5).tolist() == list(cases.values())
