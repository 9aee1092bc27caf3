"""Calls into the reference model's public datapath functions."""

import numpy as np
from mtmodel import datapath
from mtmodel.constants import MODE_ENCODER, MODE_ENCODER_B
from mtmodel.registers import encoder_weights

from .program import ACC_W


def weights(setting):
    mode = MODE_ENCODER_B if setting.topology == "B" else MODE_ENCODER
    return encoder_weights(setting.conv_bytes, setting.dense_bytes, mode)


def energies(codes, gains):
    return datapath.calibrate(codes, gains)


def fractions(codes, gains):
    values, _, _ = datapath.normalize(datapath.calibrate(codes, gains))
    return values


def stages(setting, fractions, acc_w=ACC_W):
    """Sums and outputs of every encoder stage for the given fractions [N, 48]."""
    conv_weights, dense_weights = weights(setting)
    matrix = datapath.conv_matrix(conv_weights)
    activations = datapath.convolve(fractions, matrix, setting.conv_shifts, acc_w)
    return {
        "conv_sums": datapath.conv_sums(fractions, matrix, acc_w),
        "activations": activations,
        "dense_sums": datapath.dense_sums(activations, dense_weights, acc_w),
        "latents": datapath.dense(
            activations, dense_weights, setting.scales, setting.shifts, setting.latent_width, acc_w
        ),
    }


def latents(codes, setting, acc_w=ACC_W):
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
        acc_w,
    )
    return np.asarray(values)
