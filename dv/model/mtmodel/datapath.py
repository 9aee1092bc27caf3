"""Integer datapath steps, vectorized over crossings (rows)."""

import numpy as np

from .constants import CELLS, PARAMETERS

PLANE_DIM = 4
PLANES = 3
FILTERS = 8
KERNEL = 3
ACTIVATIONS = 32
LATENTS = 16
ACC_W = PARAMETERS["ACC_W"][0]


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


def clamp(values, acc_w):
    """Limit exact sums to the signed ACC_W range."""
    top = (1 << (acc_w - 1)) - 1
    return np.clip(values, -top - 1, top)


def conv_matrix(weights):
    """Fold the kernels, stride 2 and padding 1 into one row per activation and one column per cell."""
    filters = np.asarray(weights).size // (PLANES * KERNEL * KERNEL)
    weights = np.asarray(weights, dtype=np.int64).reshape(filters, PLANES, KERNEL, KERNEL)
    matrix = np.zeros((4 * filters, CELLS), dtype=np.int64)
    for f in range(filters):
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


def conv_sums(fractions, matrix, acc_w=ACC_W):
    """Sums A before ReLU, one column a = 4f + 2 orow + ocol per matrix row."""
    return clamp(np.asarray(fractions, dtype=np.int64) @ matrix.T, acc_w)


def convolve(fractions, matrix, shifts, acc_w=ACC_W):
    sums = conv_sums(fractions, matrix, acc_w)
    filter_shift = np.repeat(np.asarray(shifts, dtype=np.int64), 4)
    return np.minimum(round_shift(np.maximum(sums, 0), filter_shift), 255)


def dense_sums(activations, weights, acc_w=ACC_W):
    """Sums B before ReLU and scale, [N, 16]."""
    activations = np.asarray(activations, dtype=np.int64)
    weights = np.asarray(weights, dtype=np.int64).reshape(LATENTS, activations.shape[-1])
    return clamp(activations @ weights.T, acc_w)


def dense(activations, weights, scales, shifts, latent_width, acc_w=ACC_W):
    sums = dense_sums(activations, weights, acc_w)
    scaled = np.maximum(sums, 0) * np.asarray(scales, dtype=np.int64)
    latents = round_shift(scaled, shifts)
    return np.minimum(latents, (1 << latent_width) - 1)


def encode(codes, gains, conv_weights, conv_shifts, dense_weights, scales, shifts, latent_width, acc_w=ACC_W):
    """Charge codes [N, 48] to latents [N, 16], module sums and zero-sum flags, in either topology."""
    energies = calibrate(codes, gains)
    fractions, total, zero = normalize(energies)
    activations = convolve(fractions, conv_matrix(conv_weights), conv_shifts, acc_w)
    latents = dense(activations, dense_weights, scales, shifts, latent_width, acc_w)
    return latents, total, zero
