"""Calls into the reference model's public datapath functions."""

import numpy as np
from mtmodel import datapath
from mtmodel.registers import decode_weights

from .program import CONV_WEIGHTS, DENSE_WEIGHTS


def weights(setting):
    return decode_weights(setting.conv_bytes, CONV_WEIGHTS), decode_weights(setting.dense_bytes, DENSE_WEIGHTS)


def energies(codes, gains):
    return datapath.calibrate(codes, gains)


def fractions(codes, gains):
    values, _, _ = datapath.normalize(datapath.calibrate(codes, gains))
    return values


def stages(setting, fractions):
    """Sums and outputs of every encoder stage for the given fractions [N, 48]."""
    conv_weights, dense_weights = weights(setting)
    matrix = datapath.conv_matrix(conv_weights)
    activations = datapath.convolve(fractions, matrix, setting.conv_shifts)
    return {
        "conv_sums": datapath.conv_sums(fractions, matrix),
        "activations": activations,
        "dense_sums": datapath.dense_sums(activations, dense_weights),
        "latents": datapath.dense(activations, dense_weights, setting.scales, setting.shifts, setting.latent_width),
    }


def latents(codes, setting):
    conv_weights, dense_weights = weights(setting)
    values, _, _ = datapath.encode(
        codes,
        setting.gains,
        conv_weights,
        setting.conv_shifts,
        dense_weights,
        setting.scales,
        setting.shifts,
        setting.latent_width,
    )
    return np.asarray(values)
