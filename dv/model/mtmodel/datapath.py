"""Integer datapath steps, vectorized over crossings (rows)."""

import numpy as np

from .constants import CELLS

PLANE_DIM = 4
PLANES = 3
FILTERS = 8
KERNEL = 3
ACTIVATIONS = 32
LATENTS = 16


def charge_value(codes):
    codes = np.asarray(codes, dtype=np.int64)
    exponent = codes >> 3
    mantissa = codes & 7
    scaled = (8 + mantissa) << np.maximum(exponent - 1, 0)
    return np.where(exponent == 0, mantissa, scaled)


def leading_one(values):
    # frexp is exact here because every value is far below 2**53
    _, exponent = np.frexp(np.asarray(values, dtype=np.float64))
    return exponent.astype(np.int64) - 1


def energy_code(energy, exponent_bits=4):
    energy = int(energy)
    if energy < 8:
        return energy
    top = energy.bit_length() - 1
    exponent = top - 2
    if exponent >= 1 << exponent_bits:
        return (1 << (exponent_bits + 3)) - 1
    mantissa = (energy >> (top - 3)) - 8
    return (exponent << 3) | mantissa


def energy_codes(energies, exponent_bits=4):
    energies = np.asarray(energies, dtype=np.int64)
    top = leading_one(np.maximum(energies, 1))
    exponent = top - 2
    mantissa = (energies >> np.maximum(top - 3, 0)) - 8
    code = (exponent << 3) | (mantissa & 7)
    code = np.where(exponent >= 1 << exponent_bits, (1 << (exponent_bits + 3)) - 1, code)
    return np.where(energies < 8, energies, code)


def calibrate(codes, gains):
    return (charge_value(codes) * np.asarray(gains, dtype=np.int64)) >> 10


def reciprocal(total):
    total = np.asarray(total, dtype=np.int64)
    top = leading_one(total)
    return np.left_shift(np.int64(1), top + 12) // total


def normalize(energies):
    """Return the fractions, the module sums and the zero-sum flags."""
    energies = np.asarray(energies, dtype=np.int64)
    total = energies.sum(axis=-1)
    zero = total == 0
    safe = np.where(zero, 1, total)
    top = leading_one(safe)
    recip = np.left_shift(np.int64(1), top + 12) // safe
    cut_shift = np.maximum(top - 11, 0)
    cut = energies >> cut_shift[..., None]
    shift = top - cut_shift + 4
    half = np.left_shift(np.int64(1), shift - 1)
    fractions = (cut * recip[..., None] + half[..., None]) >> shift[..., None]
    fractions = np.minimum(fractions, 255)
    fractions[zero] = 0
    return fractions, total, zero


def round_shift(values, shifts):
    shifts = np.asarray(shifts, dtype=np.int64)
    half = np.where(shifts > 0, np.left_shift(np.int64(1), np.maximum(shifts - 1, 0)), 0)
    return (values + half) >> shifts


def conv_matrix(weights):
    """Fold the 8x3x3x3 ternary kernels, stride 2 and padding 1 into a 32x48 matrix."""
    weights = np.asarray(weights, dtype=np.int64).reshape(FILTERS, PLANES, KERNEL, KERNEL)
    matrix = np.zeros((ACTIVATIONS, CELLS), dtype=np.int64)
    for f in range(FILTERS):
        for orow in range(2):
            for ocol in range(2):
                a = 4 * f + 2 * orow + ocol
                for c in range(PLANES):
                    for kr in range(KERNEL):
                        row = 2 * orow - 1 + kr
                        if not 0 <= row < PLANE_DIM:
                            continue
                        for kq in range(KERNEL):
                            col = 2 * ocol - 1 + kq
                            if not 0 <= col < PLANE_DIM:
                                continue
                            cell = 16 * c + 4 * row + col
                            matrix[a, cell] += weights[f, c, kr, kq]
    return matrix


def conv_sums(fractions, matrix):
    """Sums A before ReLU, [N, 32] with activation index a = 4f + 2 orow + ocol."""
    return np.asarray(fractions, dtype=np.int64) @ matrix.T


def convolve(fractions, matrix, shifts):
    sums = conv_sums(fractions, matrix)
    filter_shift = np.repeat(np.asarray(shifts, dtype=np.int64), 4)
    return np.minimum(round_shift(np.maximum(sums, 0), filter_shift), 255)


def dense_sums(activations, weights):
    """Sums B before ReLU and scale, [N, 16]."""
    weights = np.asarray(weights, dtype=np.int64).reshape(LATENTS, ACTIVATIONS)
    return np.asarray(activations, dtype=np.int64) @ weights.T


def dense(activations, weights, scales, shifts, latent_width):
    sums = dense_sums(activations, weights)
    scaled = np.maximum(sums, 0) * np.asarray(scales, dtype=np.int64)
    latents = round_shift(scaled, shifts)
    return np.minimum(latents, (1 << latent_width) - 1)


def encode(codes, gains, conv_weights, conv_shifts, dense_weights, scales, shifts, latent_width):
    """Charge codes [N, 48] to latents [N, 16], module sums and zero-sum flags."""
    energies = calibrate(codes, gains)
    fractions, total, zero = normalize(energies)
    activations = convolve(fractions, conv_matrix(conv_weights), conv_shifts)
    latents = dense(activations, dense_weights, scales, shifts, latent_width)
    return latents, total, zero
