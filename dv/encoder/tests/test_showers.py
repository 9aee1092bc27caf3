import numpy as np
import pytest

from mtencoder.showers import CELLS, charge_codes, code_values, shower_shape, showers


@pytest.mark.parametrize(
    "value, code",
    [(0, 0), (7, 7), (8, 0x08), (15, 0x0F), (16, 0x10), (17, 0x10), (31, 0x17), (245_760, 0x7F), (300_000, 0x7F)],
)
def test_charge_code_format(value, code):
    assert charge_codes(np.array([value]))[0] == code


def test_codes_round_down_within_one_mantissa_step():
    values = np.arange(0, 245_761, 7)
    back = code_values(charge_codes(values))
    assert np.all(back <= values)
    assert np.all(values - back < np.maximum(values / 8, 1))


def test_showers_are_seeded_and_in_range():
    gains = np.full(CELLS, 1024)
    first = showers(np.random.default_rng(3), 50, gains)
    again = showers(np.random.default_rng(3), 50, gains)
    assert first.shape == (50, CELLS)
    assert np.array_equal(first, again)
    assert first.min() >= 0 and first.max() <= 0x7F


def test_narrow_shower_stays_in_its_cell_and_plane():
    # centred on row 1, column 2 and on plane 2
    one = np.array([1.0])
    energy = shower_shape(1000.0 * one, 1.0 * one, 2.0 * one, 0.3 * one, 2.0 * one)[0]
    assert np.argmax(energy) == 32 + 4 * 1 + 2
    assert energy.reshape(3, 16).sum(axis=1).argmax() == 2
    assert energy.sum() == pytest.approx(1000.0, rel=5e-3)


def test_shower_off_the_edge_loses_energy():
    one = np.array([1.0])
    inside = shower_shape(1000.0 * one, 1.5 * one, 1.5 * one, 1.0 * one, 1.0 * one)[0].sum()
    edge = shower_shape(1000.0 * one, -0.5 * one, 1.5 * one, 1.0 * one, 1.0 * one)[0].sum()
    assert edge < 0.6 * inside
    assert inside < 1000.0
