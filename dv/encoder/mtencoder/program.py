"""Encoder settings as software programs them: weight bytes, shifts, scales and latent width."""

from dataclasses import dataclass

import numpy as np

FILTERS = 8
PLANES = 3
KERNEL = 3
ACTIVATIONS = 32
LATENTS = 16
CELLS = 48
CONV_WEIGHTS = FILTERS * PLANES * KERNEL * KERNEL
DENSE_WEIGHTS = LATENTS * ACTIVATIONS
SHIFT_MAX = 15
SCALE_MAX = 15
GAIN_MAX = 2047
ACC_W = 16

# Topology B (mode 5): 4-bit weights on the same bytes
FILTERS_B = 4
ACTIVATIONS_B = 16
CONV_WEIGHTS_B = FILTERS_B * PLANES * KERNEL * KERNEL
DENSE_WEIGHTS_B = LATENTS * ACTIVATIONS_B
NIBBLE_MIN = -8
NIBBLE_MAX = 7

# Two-bit weight codes
CODE_ZERO = 0b00
CODE_PLUS = 0b01
CODE_SPARE_ZERO = 0b10
CODE_MINUS = 0b11


@dataclass
class Setting:
    """One programmed encoder: weight register bytes and the per-filter and per-latent fields."""

    name: str
    gains: np.ndarray
    conv_bytes: list
    conv_shifts: np.ndarray
    dense_bytes: list
    scales: np.ndarray
    shifts: np.ndarray
    latent_width: int
    topology: str = "A"

    @property
    def filters(self):
        return FILTERS_B if self.topology == "B" else FILTERS

    @property
    def activations(self):
        return ACTIVATIONS_B if self.topology == "B" else ACTIVATIONS


def pack_codes(codes):
    """Four two-bit codes to a byte, weight w at bits 2 (w mod 4) + 1 and 2 (w mod 4)."""
    data = [0] * ((len(codes) + 3) // 4)
    for w, code in enumerate(codes):
        data[w // 4] |= (int(code) & 3) << (2 * (w % 4))
    return data


def unpack_weights(data, count):
    """Register bytes to weights -1, 0, +1 (00 and 10 read as 0)."""
    raw = np.frombuffer(bytes(data), dtype=np.uint8)
    codes = (raw[:, None] >> (2 * np.arange(4))) & 3
    codes = codes.reshape(-1)[:count]
    return (codes == CODE_PLUS).astype(np.int8) - (codes == CODE_MINUS).astype(np.int8)


def pack_nibbles(weights):
    """4-bit weights two to a byte, weight w in byte w / 2 at bits 4 (w mod 2) + 3 to 4 (w mod 2)."""
    weights = np.asarray(weights).reshape(-1)
    data = [0] * ((len(weights) + 1) // 2)
    for w, weight in enumerate(weights):
        if not NIBBLE_MIN <= weight <= NIBBLE_MAX:
            raise ValueError(f"weight {weight} outside 4 bits")
        data[w // 2] |= (int(weight) & 0xF) << (4 * (w % 2))
    return data


def unpack_nibbles(data, count):
    """Register bytes to 4-bit two's complement weights, -8 to +7."""
    raw = np.frombuffer(bytes(data), dtype=np.uint8)
    codes = ((raw[:, None] >> (4 * np.arange(2))) & 0xF).reshape(-1)[:count].astype(np.int8)
    return np.where(codes >= 8, codes - 16, codes).astype(np.int8)


def layer_weights(setting):
    """Convolution weights [filters, 3, 3, 3] and dense weights [16, activations] as the setting's topology reads them."""
    if setting.topology == "B":
        conv = unpack_nibbles(setting.conv_bytes, CONV_WEIGHTS_B)
        dense = unpack_nibbles(setting.dense_bytes, DENSE_WEIGHTS_B)
    else:
        conv = unpack_weights(setting.conv_bytes, CONV_WEIGHTS)
        dense = unpack_weights(setting.dense_bytes, DENSE_WEIGHTS)
    return conv.reshape(setting.filters, PLANES, KERNEL, KERNEL), dense.reshape(LATENTS, setting.activations)


def random_nibbles(rng, count):
    """4-bit weights, every code equally likely."""
    return rng.integers(NIBBLE_MIN, NIBBLE_MAX + 1, count)


def random_codes(rng, count, nonzero):
    """Ternary weight codes, each nonzero with probability nonzero; zeros use both zero codes."""
    sign = rng.choice([CODE_PLUS, CODE_MINUS], size=count)
    zero = rng.choice([CODE_ZERO, CODE_SPARE_ZERO], size=count)
    return np.where(rng.random(count) < nonzero, sign, zero)


def codes_from_weights(weights):
    weights = np.asarray(weights).reshape(-1)
    return np.select([weights > 0, weights < 0], [CODE_PLUS, CODE_MINUS], CODE_ZERO)


def shift_for_range(largest, limit):
    """Smallest shift that brings largest, rounded half up, to at most limit."""
    for shift in range(SHIFT_MAX + 1):
        half = (1 << (shift - 1)) if shift else 0
        if (largest + half) >> shift <= limit:
            return shift
    return SHIFT_MAX


def gain_for_range(largest, limit):
    """Scale and shift whose ratio scale / 2^shift is the largest one not above limit / largest."""
    if largest <= 0:
        return 1, 0
    best = (0.0, 1, 0)
    for shift in range(SHIFT_MAX + 1):
        scale = min(SCALE_MAX, (limit << shift) // largest)
        if scale >= 1 and scale / (1 << shift) > best[0]:
            best = (scale / (1 << shift), scale, shift)
    if best[0] == 0.0:
        return 1, SHIFT_MAX
    return best[1], best[2]
