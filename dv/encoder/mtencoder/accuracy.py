"""Share of integer latents within 1 LSB of the floating-point network on synthetic showers."""

import argparse
import sys
import time

import numpy as np

from . import floatnet, reference
from .program import (
    CELLS,
    CONV_WEIGHTS,
    DENSE_WEIGHTS,
    FILTERS,
    LATENTS,
    Setting,
    gain_for_range,
    pack_codes,
    random_codes,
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


def programmed(latent_width=LATENT_WIDTH):
    """Weights and gains from fixed seeds, shifts and scales from the range of sums on calibration showers."""
    rng = np.random.default_rng(SETTING_SEED)
    setting = Setting(
        name=f"showers_lw{latent_width}",
        gains=rng.integers(GAIN_LOW, GAIN_HIGH + 1, CELLS),
        conv_bytes=pack_codes(random_codes(rng, CONV_WEIGHTS, WEIGHT_DENSITY)),
        conv_shifts=np.zeros(FILTERS, dtype=np.int64),
        dense_bytes=pack_codes(random_codes(rng, DENSE_WEIGHTS, WEIGHT_DENSITY)),
        scales=np.ones(LATENTS, dtype=np.int64),
        shifts=np.zeros(LATENTS, dtype=np.int64),
        latent_width=latent_width,
    )
    codes = showers(np.random.default_rng(CALIBRATION_SEED), CALIBRATION_SHOWERS, setting.gains)
    x = reference.fractions(codes, setting.gains)

    # each filter: the smallest shift that keeps its largest sum within 8 bits
    conv_peak = np.maximum(reference.stages(setting, x)["conv_sums"], 0).reshape(-1, FILTERS, 4).max(axis=(0, 2))
    setting.conv_shifts = np.array([shift_for_range(int(peak), ACT_MAX) for peak in conv_peak], dtype=np.int64)

    # each latent: the largest gain that maps its largest sum to at most 2^LW - 1
    dense_peak = np.maximum(reference.stages(setting, x)["dense_sums"], 0).max(axis=0)
    gains = [gain_for_range(int(peak), (1 << latent_width) - 1) for peak in dense_peak]
    setting.scales = np.array([scale for scale, _ in gains], dtype=np.int64)
    setting.shifts = np.array([shift for _, shift in gains], dtype=np.int64)
    return setting


def measure(setting, codes):
    exact = reference.latents(codes, setting)
    real = floatnet.encode(reference.energies(codes, setting.gains), setting)
    error = np.abs(exact - real)
    active = (exact > 0) | (real > 0)
    return {
        "latents": error.size,
        "within": float(np.mean(error <= TOLERANCE)),
        "within_active": float(np.mean(error[active] <= TOLERANCE)) if active.any() else 0.0,
        "active": float(np.mean(active)),
        "saturated": float(np.mean(exact == (1 << setting.latent_width) - 1)),
        "worst": float(error.max()),
        "mean_error": float(error.mean()),
    }


def describe(setting):
    return (
        f"latent width {setting.latent_width}, conv shifts {setting.conv_shifts.tolist()}, "
        f"dense scales {setting.scales.tolist()}, dense shifts {setting.shifts.tolist()}"
    )


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--showers", type=int, default=MEASURE_SHOWERS)
    parser.add_argument("--all-widths", action="store_true", help="also print the figure at every latent width")
    args = parser.parse_args(argv)
    if args.showers < MEASURE_SHOWERS:
        print(f"FAIL encoder_accuracy: at least {MEASURE_SHOWERS} showers are needed")
        return 1

    start = time.monotonic()
    setting = programmed()
    codes = showers(np.random.default_rng(MEASURE_SEED), args.showers, setting.gains)
    result = measure(setting, codes)
    zero_sum = int(np.sum(reference.energies(codes, setting.gains).sum(axis=1) == 0))
    print(describe(setting))
    print(
        f"{args.showers} showers ({zero_sum} with zero sum), {result['latents']} latents: "
        f"{100 * result['within']:.2f}% within 1 LSB of the floating-point network "
        f"({100 * result['within_active']:.2f}% of the {100 * result['active']:.1f}% that are nonzero in either), "
        f"{100 * result['saturated']:.2f}% saturated, mean error {result['mean_error']:.3f}, worst {result['worst']:.2f} LSB"
    )

    # the same comparison with the normalizer's own 8-bit fractions as the network's input
    rounded = floatnet.encode_fractions(reference.fractions(codes, setting.gains), setting)
    fed = float(np.mean(np.abs(reference.latents(codes, setting) - rounded) <= TOLERANCE))
    print(f"with the integer fractions as input: {100 * fed:.2f}% within 1 LSB")

    if args.all_widths:
        for width in range(3, 10):
            other = measure(programmed(width), codes)
            print(
                f"latent width {width}: {100 * other['within']:.2f}% within 1 LSB, "
                f"{100 * other['within_active']:.2f}% of nonzero, worst {other['worst']:.2f} LSB"
            )

    print(f"time {time.monotonic() - start:.1f} s")
    passed = result["within"] >= TARGET
    print(f"{'PASS' if passed else 'FAIL'} encoder_accuracy {100 * result['within']:.2f}% (target {100 * TARGET:.0f}%)")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
