"""The encoder network in floating point: same weights, shifts and scales, no intermediate rounding."""

import numpy as np

from .program import KERNEL, PLANES, layer_weights

PLANE_DIM = 4
OUT_DIM = 2
STRIDE = 2
PAD = 1
FRACTION_MAX = 255.0
ACT_MAX = 255.0


def fractions(energies):
    """Real fractions E_i x 256 / S, saturated at 255 like the normalizer; zero when S = 0."""
    energies = np.asarray(energies, dtype=np.float64)
    total = energies.sum(axis=-1, keepdims=True)
    safe = np.where(total > 0, total, 1.0)
    return np.where(total > 0, np.minimum(energies * 256.0 / safe, FRACTION_MAX), 0.0)


def convolution(planes, weights):
    """Stride 2, padding 1 convolution of [N, 3, 4, 4] with [F, 3, 3, 3], giving [N, F, 2, 2]."""
    padded = np.pad(planes, ((0, 0), (0, 0), (PAD, PAD), (PAD, PAD)))
    out = np.zeros((planes.shape[0], weights.shape[0], OUT_DIM, OUT_DIM))
    for orow in range(OUT_DIM):
        for ocol in range(OUT_DIM):
            window = padded[:, :, STRIDE * orow : STRIDE * orow + KERNEL, STRIDE * ocol : STRIDE * ocol + KERNEL]
            out[:, :, orow, ocol] = np.einsum("nckq,fckq->nf", window, weights)
    return out


def encode(energies, setting):
    """Calibrated energies [N, 48] to real latents [N, 16]."""
    return encode_fractions(fractions(energies), setting)


def encode_fractions(values, setting):
    """Fractions [N, 48] to real latents [N, 16]."""
    conv, dense = (weights.astype(np.float64) for weights in layer_weights(setting))
    x = np.asarray(values, dtype=np.float64).reshape(-1, PLANES, PLANE_DIM, PLANE_DIM)

    sums = convolution(x, conv)
    conv_gain = 2.0 ** -np.asarray(setting.conv_shifts, dtype=np.float64)
    act = np.minimum(np.maximum(sums, 0.0) * conv_gain[None, :, None, None], ACT_MAX)

    dense_sums = act.reshape(-1, setting.activations) @ dense.T
    dense_gain = np.asarray(setting.scales, dtype=np.float64) * 2.0 ** -np.asarray(setting.shifts, dtype=np.float64)
    latent_max = float((1 << setting.latent_width) - 1)
    return np.minimum(np.maximum(dense_sums, 0.0) * dense_gain, latent_max)
