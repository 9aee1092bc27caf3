"""Compare the reference model's encoder sums with the integer ONNX graph, crossing by crossing."""

import argparse
import sys
import time

import numpy as np

from .program import (
    CODE_MINUS,
    CODE_PLUS,
    CODE_SPARE_ZERO,
    CODE_ZERO,
    CONV_WEIGHTS,
    DENSE_WEIGHTS,
    FILTERS,
    GAIN_MAX,
    LATENTS,
    SCALE_MAX,
    SHIFT_MAX,
    Setting,
    pack_codes,
    random_codes,
)
from .showers import CODE_MAX, CELLS, showers

SEED = 7
RANDOM_ROWS = 400
SHOWER_ROWS = 800
FRACTION_ROWS = 400
SUM_LIMIT = 1 << 13
MIN_CROSSINGS = 5000
STAGES = ("conv_sums", "activations", "dense_sums", "latents")


def uniform_setting(name, conv_code, dense_code, rng):
    """Every weight of a layer the same code, no shift and the largest scale, so sums and latents reach their limits."""
    return Setting(
        name=name,
        gains=rng.integers(0, GAIN_MAX + 1, CELLS),
        conv_bytes=pack_codes([conv_code] * CONV_WEIGHTS),
        conv_shifts=np.zeros(FILTERS, dtype=np.int64),
        dense_bytes=pack_codes([dense_code] * DENSE_WEIGHTS),
        scales=np.full(LATENTS, SCALE_MAX, dtype=np.int64),
        shifts=np.zeros(LATENTS, dtype=np.int64),
        latent_width=9,
    )


def random_setting(index, rng):
    """Ternary weights of one density; odd sets keep conv shifts small so that activations stay busy."""
    density = (0.25, 0.5, 0.75, 1.0)[index % 4]
    conv_shift_max = 2 if index % 2 else SHIFT_MAX
    return Setting(
        name=f"random{index}",
        gains=rng.integers(0, GAIN_MAX + 1, CELLS),
        conv_bytes=pack_codes(random_codes(rng, CONV_WEIGHTS, density)),
        conv_shifts=rng.integers(0, conv_shift_max + 1, FILTERS),
        dense_bytes=pack_codes(random_codes(rng, DENSE_WEIGHTS, density)),
        scales=rng.integers(0, SCALE_MAX + 1, LATENTS),
        shifts=rng.integers(0, SHIFT_MAX + 1, LATENTS),
        latent_width=int(rng.integers(3, 10)),
    )


def settings(rng):
    programmed = [
        uniform_setting("zero", CODE_ZERO, CODE_ZERO, rng),
        uniform_setting("spare_zero", CODE_SPARE_ZERO, CODE_SPARE_ZERO, rng),
        uniform_setting("plus", CODE_PLUS, CODE_PLUS, rng),
        uniform_setting("minus", CODE_MINUS, CODE_MINUS, rng),
        uniform_setting("plus_minus", CODE_PLUS, CODE_MINUS, rng),
    ]
    programmed += [random_setting(index, rng) for index in range(8)]
    return programmed


def code_inputs(rng, gains):
    """Charge codes: dense random, sparse random and showers."""
    shape = (RANDOM_ROWS, CELLS)
    dense = rng.integers(0, CODE_MAX + 1, shape)
    sparse = np.where(rng.random(shape) < 0.15, rng.integers(1, CODE_MAX + 1, shape), 0)
    return np.vstack([dense, sparse, showers(rng, SHOWER_ROWS, gains)])


def direct_fractions(rng):
    """Fractions fed straight to the convolution, including the largest ones."""
    rows = [
        rng.integers(0, 256, (FRACTION_ROWS, CELLS)),
        np.full((1, CELLS), 255),
        np.zeros((1, CELLS), dtype=np.int64),
        255 * np.eye(CELLS, dtype=np.int64),
    ]
    planes = np.zeros((3, CELLS), dtype=np.int64)
    for plane in range(3):
        planes[plane, 16 * plane : 16 * plane + 16] = 255
    rows.append(planes)
    return np.vstack(rows)


def check(reference, graph):
    rng = np.random.default_rng(SEED)
    mismatches = {stage: 0 for stage in STAGES}
    mismatches["dense_sums_from_model_activations"] = 0
    crossings = 0
    seen = {"negative_conv": 0, "positive_conv": 0, "saturated_act": 0, "nonzero_dense": 0, "nonzero_latent": 0}
    out_of_range = 0

    for setting in settings(rng):
        x = np.vstack([reference.fractions(code_inputs(rng, setting.gains), setting.gains), direct_fractions(rng)])
        expected = reference.stages(setting, x)
        got = graph.run_encoder(setting, x)
        dense_only = graph.run_dense(setting, expected["activations"])

        bad = {stage: np.any(expected[stage] != got[stage], axis=1) for stage in STAGES}
        bad["dense_sums_from_model_activations"] = np.any(expected["dense_sums"] != dense_only, axis=1)
        for stage, rows in bad.items():
            mismatches[stage] += int(rows.sum())
            if rows.any():
                first = int(np.flatnonzero(rows)[0])
                print(f"{setting.name}: {stage} differs on {int(rows.sum())} crossings, first at row {first}")

        out_of_range += int(np.sum(np.abs(got["conv_sums"]) >= SUM_LIMIT) + np.sum(np.abs(got["dense_sums"]) >= SUM_LIMIT))
        seen["negative_conv"] += int(np.sum(got["conv_sums"] < 0))
        seen["positive_conv"] += int(np.sum(got["conv_sums"] > 0))
        seen["saturated_act"] += int(np.sum(got["activations"] == 255))
        seen["nonzero_dense"] += int(np.sum(got["dense_sums"] != 0))
        seen["nonzero_latent"] += int(np.sum(got["latents"] != 0))
        crossings += len(x)
        print(
            f"{setting.name}: {len(x)} crossings, conv sums {got['conv_sums'].min()} to {got['conv_sums'].max()}, "
            f"dense sums {got['dense_sums'].min()} to {got['dense_sums'].max()}"
        )

    print(f"{crossings} crossings, mismatching crossings per stage: {mismatches}")
    print(f"values seen: {seen}, sums outside 14 signed bits: {out_of_range}")
    failed = any(mismatches.values()) or out_of_range > 0
    # a comparison that never saw these values would prove little
    failed = failed or crossings < MIN_CROSSINGS or not all(seen.values())
    return not failed


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--model", help="folder holding the mtmodel package, instead of the one on the path")
    args = parser.parse_args(argv)
    if args.model:
        sys.path.insert(0, args.model)

    from . import graph, reference

    start = time.monotonic()
    passed = check(reference, graph)
    print(f"time {time.monotonic() - start:.1f} s")
    print("PASS encoder_onnx" if passed else "FAIL encoder_onnx")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
