"""Share of integer latents within 1 LSB of the floating-point network on synthetic showers."""

import argparse
import sys
import time

import numpy as np

from . import floatnet, reference
from .program import (
    ACC_W,
    CELLS,
    CONV_WEIGHTS,
    CONV_WEIGHTS_B,
    DENSE_WEIGHTS,
    DENSE_WEIGHTS_B,
    FILTERS,
    FILTERS_B,
    LATENTS,
    Setting,
    gain_for_range,
    pack_codes,
    pack_nibbles,
    random_codes,
    random_nibbles,
    shift_for_range,
)
from .showers import showers

SETTING_SEED = 11
CALIBRATION_SEED = 12
MEASURE_SEED = 13
CALIBRATION_SHOWERS = 1000
MEASURE_SHOWERS = 10000
LATENT_WIDTH = 5
WEIGHT_DENSITY = 0.5
GAIN_LOW = 870
GAIN_HIGH = 1178
ACT_MAX = 255
TARGET = 0.99
TOLERANCE = 1.0
TOPOLOGIES = ("A", "B")

# B's dense sums can reach the clamp below ACC_W 16, so B is also measured at the narrowest build
ALL_WIDTHS_ACC_W = {"A": (ACC_W,), "B": (ACC_W, 14)}


def programmed(latent_width=LATENT_WIDTH, topology="A", acc_w=ACC_W):
    """Weights and gains from fixed seeds, shifts and scales from the range of sums on calibration showers."""
    rng = np.random.default_rng(SETTING_SEED)
    gains = rng.integers(GAIN_LOW, GAIN_HIGH + 1, CELLS)
    if topology == "B":
        conv_bytes = pack_nibbles(random_nibbles(rng, CONV_WEIGHTS_B))
        dense_bytes = pack_nibbles(random_nibbles(rng, DENSE_WEIGHTS_B))
    else:
        conv_bytes = pack_codes(random_codes(rng, CONV_WEIGHTS, WEIGHT_DENSITY))
        dense_bytes = pack_codes(random_codes(rng, DENSE_WEIGHTS, WEIGHT_DENSITY))
    setting = Setting(
        name=f"showers_{topology}_lw{latent_width}",
        gains=gains,
        conv_bytes=conv_bytes,
        conv_shifts=np.zeros(FILTERS_B if topology == "B" else FILTERS, dtype=np.int64),
        dense_bytes=dense_bytes,
        scales=np.ones(LATENTS, dtype=np.int64),
        shifts=np.zeros(LATENTS, dtype=np.int64),
        latent_width=latent_width,
        topology=topology,
    )
    codes = showers(np.random.default_rng(CALIBRATION_SEED), CALIBRATION_SHOWERS, setting.gains)
    x = reference.fractions(codes, setting.gains)

    # each filter: the smallest shift that keeps its largest sum within 8 bits
    conv_sums = reference.stages(setting, x, acc_w)["conv_sums"]
    conv_peak = np.maximum(conv_sums, 0).reshape(-1, setting.filters, 4).max(axis=(0, 2))
    setting.conv_shifts = np.array([shift_for_range(int(peak), ACT_MAX) for peak in conv_peak], dtype=np.int64)

    # each latent: the largest gain that maps its largest sum to at most 2^LW - 1
    dense_peak = np.maximum(reference.stages(setting, x, acc_w)["dense_sums"], 0).max(axis=0)
    gains = [gain_for_range(int(peak), (1 << latent_width) - 1) for peak in dense_peak]
    setting.scales = np.array([scale for scale, _ in gains], dtype=np.int64)
    setting.shifts = np.array([shift for _, shift in gains], dtype=np.int64)
    return setting


def measure(setting, codes, acc_w=ACC_W):
    exact = reference.latents(codes, setting, acc_w)
    real = floatnet.encode(reference.energies(codes, setting.gains), setting)
    error = np.abs(exact - real)
    active = (exact > 0) | (real > 0)
    stages = reference.stages(setting, reference.fractions(codes, setting.gains), acc_w)
    top = (1 << (acc_w - 1)) - 1
    sums = np.concatenate([stages["conv_sums"].reshape(-1), stages["dense_sums"].reshape(-1)])
    return {
        "latents": error.size,
        "within": float(np.mean(error <= TOLERANCE)),
        "within_active": float(np.mean(error[active] <= TOLERANCE)) if active.any() else 0.0,
        "active": float(np.mean(active)),
        "saturated": float(np.mean(exact == (1 << setting.latent_width) - 1)),
        "worst": float(error.max()),
        "mean_error": float(error.mean()),
        "largest_sum": int(np.abs(sums).max()),
        "clamped": int(np.sum((sums == top) | (sums == -top - 1))),
    }


def describe(setting):
    return (
        f"topology {setting.topology}, latent width {setting.latent_width}, conv shifts {setting.conv_shifts.tolist()}, "
        f"dense scales {setting.scales.tolist()}, dense shifts {setting.shifts.tolist()}"
    )


def width_line(topology, width, acc_w, result):
    return (
        f"topology {topology} ACC_W {acc_w} latent width {width}: {100 * result['within']:.2f}% within 1 LSB, "
        f"{100 * result['within_active']:.2f}% of nonzero, worst {result['worst']:.2f} LSB, "
        f"largest sum {result['largest_sum']}, {result['clamped']} sums clamped"
    )


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--showers", type=int, default=MEASURE_SHOWERS)
    parser.add_argument("--all-widths", action="store_true", help="also print the figures at every latent width")
    parser.add_argument("--topology", choices=TOPOLOGIES, action="append",
                        help="measure only this topology (repeatable), every one by default")
    args = parser.parse_args(argv)
    topologies = args.topology or list(TOPOLOGIES)
    name = "encoder_accuracy" + ("_b" if topologies == ["B"] else "")
    if args.showers < MEASURE_SHOWERS:
        print(f"FAIL {name}: at least {MEASURE_SHOWERS} showers are needed")
        return 1

    start = time.monotonic()
    figures = {}
    for topology in topologies:
        setting = programmed(topology=topology)
        codes = showers(np.random.default_rng(MEASURE_SEED), args.showers, setting.gains)
        result = measure(setting, codes)
        figures[topology] = result["within"]
        zero_sum = int(np.sum(reference.energies(codes, setting.gains).sum(axis=1) == 0))
        print(describe(setting))
        print(
            f"{args.showers} showers ({zero_sum} with zero sum), {result['latents']} latents: "
            f"{100 * result['within']:.2f}% within 1 LSB of the floating-point network "
            f"({100 * result['within_active']:.2f}% of the {100 * result['active']:.1f}% that are nonzero in either), "
            f"{100 * result['saturated']:.2f}% saturated, mean error {result['mean_error']:.3f}, "
            f"worst {result['worst']:.2f} LSB, largest sum {result['largest_sum']}, {result['clamped']} sums clamped"
        )

        # the same comparison with the normalizer's own 8-bit fractions as the network's input
        rounded = floatnet.encode_fractions(reference.fractions(codes, setting.gains), setting)
        fed = float(np.mean(np.abs(reference.latents(codes, setting) - rounded) <= TOLERANCE))
        print(f"with the integer fractions as input: {100 * fed:.2f}% within 1 LSB")

        if args.all_widths:
            for acc_w in ALL_WIDTHS_ACC_W[topology]:
                for width in range(3, 10):
                    other = measure(programmed(width, topology, acc_w), codes, acc_w)
                    print(width_line(topology, width, acc_w, other))

    print(f"time {time.monotonic() - start:.1f} s")
    passed = all(within >= TARGET for within in figures.values())
    text = ", ".join(f"{topology} {100 * within:.2f}%" for topology, within in figures.items())
    print(f"{'PASS' if passed else 'FAIL'} {name} {text} (target {100 * TARGET:.0f}%)")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
