import numpy as np
import pytest

from mtmodel.selection import (
    SUPER_CELL_MEMBERS,
    best_choice_payload,
    repeater_payload,
    super_cell_fields,
    super_cell_payload,
)


def energies(**values):
    row = np.zeros(48, dtype=np.int64)
    for name, value in values.items():
        row[int(name[1:])] = value
    return row


def pairs(payload, count):
    """(address, code) of each pair: address in bits 13r..13r+5, code in 13r+6..13r+12."""
    return [((payload >> 13 * r) & 0x3F, (payload >> (13 * r + 6)) & 0x7F) for r in range(count)]


# Best-choice

def test_best_choice_order_and_ties():
    # 200 has b = 7, e = 5, m = 200 / 16 - 8 = 4: code 0x2C; 100 gives 0x24.
    # Cells 3 and 5 tie at 100 and go in address order.
    row = energies(e5=100, e10=200, e3=100)
    payload = best_choice_payload(row, 3)
    assert pairs(payload, 3) == [(10, 0x2C), (3, 0x24), (5, 0x24)]
    assert payload == 10 | 0x2C << 6 | (3 | 0x24 << 6) << 13 | (5 | 0x24 << 6) << 26
    assert payload >> 39 == 0


def test_best_choice_tie_with_higher_address_listed_later():
    # cell 40 beats cell 41 on the tie, and both follow the larger cell 47
    row = energies(e41=7, e40=7, e47=8)
    assert pairs(best_choice_payload(row, 3), 3) == [(47, 0x08), (40, 0x07), (41, 0x07)]


def test_best_choice_one_cell():
    row = energies(e12=5, e33=6, e47=6)
    # N = 1: only cell 33 (6, code 6; the lower of the two sixes)
    assert best_choice_payload(row, 1) == 33 | 6 << 6


def test_best_choice_sixteen_all_equal():
    # every cell 16 (code 0x10): the first sixteen addresses in order
    row = np.full(48, 16, dtype=np.int64)
    assert pairs(best_choice_payload(row, 16), 16) == [(r, 0x10) for r in range(16)]
    assert best_choice_payload(row, 16) >> 208 == 0


def test_best_choice_all_zero():
    payload = best_choice_payload(np.zeros(48, dtype=np.int64), 16)
    assert payload == sum(r << 13 * r for r in range(16))


@pytest.mark.parametrize("energy", [245760, 491280])
def test_best_choice_all_at_maximum(energy):
    # 245760 (gain 1024): b = 17, e = 15, m = 7, code 0x7F; 491280 (gain 2047): e = 16, saturates to 0x7F
    row = np.full(48, energy, dtype=np.int64)
    assert pairs(best_choice_payload(row, 16), 16) == [(r, 0x7F) for r in range(16)]


def test_best_choice_small_energies_below_eight():
    row = energies(e0=1, e1=2, e2=3)
    assert pairs(best_choice_payload(row, 4), 4) == [(2, 3), (1, 2), (0, 1), (3, 0)]


# Super-trigger-cell

def test_super_cell_groups():
    assert SUPER_CELL_MEMBERS[0].tolist() == [0, 1, 4, 5]
    assert SUPER_CELL_MEMBERS[1].tolist() == [2, 3, 6, 7]
    assert SUPER_CELL_MEMBERS[2].tolist() == [8, 9, 12, 13]
    assert SUPER_CELL_MEMBERS[3].tolist() == [10, 11, 14, 15]
    assert SUPER_CELL_MEMBERS[4].tolist() == [16, 17, 20, 21]
    assert SUPER_CELL_MEMBERS[11].tolist() == [42, 43, 46, 47]
    assert sorted(SUPER_CELL_MEMBERS.ravel().tolist()) == list(range(48))


def test_super_cell_sum_and_position():
    # group 0: 10 + 30 + 30 + 5 = 75, b = 6, e = 4, m = 1: code 0x21; cells 1 (position 1) and
    # 4 (position 2) tie at 30, so position 1.
    # group 11: only cell 47 (position 3) at 1000: b = 9, e = 7, m = 7, code 0x3F
    row = energies(e0=10, e1=30, e4=30, e5=5, e47=1000)
    codes, positions = super_cell_fields(row)
    assert codes.tolist() == [0x21] + [0] * 10 + [0x3F]
    assert positions.tolist() == [1] + [0] * 10 + [3]
    assert super_cell_payload(row) == (0x21 | 1 << 8) | (0x3F | 3 << 8) << 110


def test_super_cell_position_of_each_corner():
    # group 5 is cells 18, 19, 22, 23; the largest is placed at each position in turn
    for position, cell in enumerate([18, 19, 22, 23]):
        row = energies(e18=4, e19=4, e22=4, e23=4)
        row[cell] = 5
        codes, positions = super_cell_fields(row)
        # 17 has b = 4, e = 2, m = 0: code 0x10
        assert codes[5] == 0x10
        assert positions[5] == position


def test_super_cell_all_equal_and_all_zero():
    codes, positions = super_cell_fields(np.full(48, 3, dtype=np.int64))
    # 12 has b = 3, e = 1, m = 4: code 0x0C
    assert codes.tolist() == [0x0C] * 12
    assert positions.tolist() == [0] * 12
    assert super_cell_payload(np.zeros(48, dtype=np.int64)) == 0


@pytest.mark.parametrize("energy, code", [(245760, 0x8F), (491280, 0x96)])
def test_super_cell_all_at_maximum(energy, code):
    # 4 x 245760 = 983040: b = 19, e = 17, m = 7, code 0x8F
    # 4 x 491280 = 1965120: b = 20, e = 18, m = 14 - 8 = 6, code 0x96 (5-bit exponent, no saturation)
    payload = super_cell_payload(np.full(48, energy, dtype=np.int64))
    assert payload == sum(code << 10 * k for k in range(12))
    assert payload >> 120 == 0


# Repeater

def test_repeater_places_codes():
    codes = np.zeros(48, dtype=np.int64)
    codes[0] = 0x7F
    codes[1] = 0x01
    codes[47] = 0x55
    assert repeater_payload(codes) == 0x7F | 0x01 << 7 | 0x55 << 329


def test_repeater_all_at_maximum():
    assert repeater_payload(np.full(48, 0x7F, dtype=np.int64)) == (1 << 336) - 1
