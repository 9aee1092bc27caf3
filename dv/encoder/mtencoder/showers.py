"""Synthetic electromagnetic-like showers over the three 4x4 planes, as charge codes."""

import math

import numpy as np

PLANES = 3
PLANE_DIM = 4
CELLS = PLANES * PLANE_DIM * PLANE_DIM
VALUE_MAX = 245_760
CODE_MAX = 0x7F

# Shower population
ENERGY_MIN = 200.0
ENERGY_MAX = 200_000.0
CENTRE_LOW = -0.5
CENTRE_HIGH = 3.5
WIDTH_MIN = 0.5
WIDTH_MAX = 1.5
WIDTH_GROWTH = 0.3
DEPTH_MIN = 0.0
DEPTH_MAX = 2.0
DEPTH_SPREAD = 0.8
QUANTUM = 4
NOISE_MEAN = 0.2

_erf = np.frompyfunc(math.erf, 1, 1)


def charge_codes(values):
    """Charge values to 7-bit codes {e, m}, truncating the mantissa and saturating at 0x7F."""
    values = np.minimum(np.asarray(values, dtype=np.int64), VALUE_MAX)
    top = np.floor(np.log2(np.maximum(values, 1))).astype(np.int64)

    # log2 can land one off near powers of two
    top = np.where(np.left_shift(np.int64(1), top) > values, top - 1, top)
    top = np.where(np.left_shift(np.int64(1), top + 1) <= values, top + 1, top)

    exponent = top - 2
    mantissa = (values >> np.maximum(top - 3, 0)) - 8
    codes = np.where(exponent > 15, CODE_MAX, (exponent << 3) | (mantissa & 7))
    return np.where(values < 8, values, codes)


def code_values(codes):
    codes = np.asarray(codes, dtype=np.int64)
    exponent = codes >> 3
    mantissa = codes & 7
    return np.where(exponent == 0, mantissa, (8 + mantissa) << np.maximum(exponent - 1, 0))


def _cell_shares(centre, width):
    """Share of a unit 2D Gaussian falling in each cell along one axis, [N, planes, 4]."""
    edges = np.arange(PLANE_DIM + 1, dtype=np.float64) - 0.5
    scaled = (edges[None, None, :] - centre[:, None, None]) / (width[:, :, None] * math.sqrt(2.0))
    cumulative = 0.5 * (1.0 + _erf(scaled).astype(np.float64))
    return np.diff(cumulative, axis=-1)


def shower_shape(total, row, col, width, depth):
    """Expected energy of every cell, [N, 48], from each shower's energy, centre, width and depth."""
    planes = np.arange(PLANES, dtype=np.float64)

    # longitudinal profile
    profile = np.exp(-((planes[None, :] - depth[:, None]) ** 2) / (2 * DEPTH_SPREAD**2))
    profile /= profile.sum(axis=1, keepdims=True)

    # transverse shape, wider in deeper planes, losing what falls outside
    plane_width = width[:, None] * (1.0 + WIDTH_GROWTH * planes[None, :])
    rows = _cell_shares(row, plane_width)
    cols = _cell_shares(col, plane_width)
    shape = rows[:, :, :, None] * cols[:, :, None, :]

    energy = total[:, None, None, None] * profile[:, :, None, None] * shape
    return energy.reshape(len(total), CELLS)


def mean_energies(rng, count):
    """Expected cell energies of count random showers."""
    total = np.exp(rng.uniform(math.log(ENERGY_MIN), math.log(ENERGY_MAX), count))
    row = rng.uniform(CENTRE_LOW, CENTRE_HIGH, count)
    col = rng.uniform(CENTRE_LOW, CENTRE_HIGH, count)
    width = rng.uniform(WIDTH_MIN, WIDTH_MAX, count)
    depth = rng.uniform(DEPTH_MIN, DEPTH_MAX, count)
    return shower_shape(total, row, col, width, depth)


def showers(rng, count, gains):
    """Charge codes [N, 48] of count showers with Poisson fluctuations and noise in every cell."""
    mean = mean_energies(rng, count)
    quanta = rng.poisson(mean / QUANTUM) + rng.poisson(NOISE_MEAN, mean.shape)
    energy = quanta * QUANTUM

    # back to charge through the gain, which has 10 fraction bits. A zero gain gives no charge.
    gains = np.asarray(gains, dtype=np.float64)
    values = np.rint(energy * 1024.0 / np.maximum(gains, 1.0)).astype(np.int64)
    values = np.where(gains > 0, values, 0)
    return charge_codes(values)
