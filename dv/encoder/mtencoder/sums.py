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
    CONV_WEIGHTS_B,
    DENSE_WEIGHTS,
    DENSE_WEIGHTS_B,
    FILTERS,
    FILTERS_B,
    GAIN_MAX,
    LATENTS,
    NIBBLE_MAX,
    NIBBLE_MIN,
    SCALE_MAX,
    SHIFT_MAX,
    Setting,
    pack_codes,
    pack_nibbles,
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

# A never reaches the clamp, so one width is enough. B's convolution sums clamp at
# 16 and its dense sums only below 16.
ACC_W_A = (16,)
ACC_W_B = (16, 14)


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


def nibble_setting(name, conv, dense, rng, conv_shift=0, scale=SCALE_MAX, shift=0):
    """Topology B with the given 4-bit weights, by default with no shift and the largest scale."""
    return Setting(
        name=name,
        gains=rng.integers(0, GAIN_MAX + 1, CELLS),
        conv_bytes=pack_nibbles(conv),
        conv_shifts=np.full(FILTERS_B, conv_shift, dtype=np.int64),
        dense_bytes=pack_nibbles(dense),
        scales=np.full(LATENTS, scale, dtype=np.int64),
        shifts=np.full(LATENTS, shift, dtype=np.int64),
        latent_width=9,
        topology="B",
    )


def random_setting_b(index, rng):
    """4-bit weights of one density, every nonzero code equally likely; odd sets keep conv shifts small."""
    density = (0.25, 0.5, 0.75, 1.0)[index % 4]
    conv_shift_max = 3 if index % 2 else SHIFT_MAX

    nonzero = [value for value in range(NIBBLE_MIN, NIBBLE_MAX + 1) if value]

    def weights(count):
        return np.where(rng.random(count) < density, rng.choice(nonzero, size=count), 0)

    return Setting(
        name=f"random_b{index}",
        gains=rng.integers(0, GAIN_MAX + 1, CELLS),
        conv_bytes=pack_nibbles(weights(CONV_WEIGHTS_B)),
        conv_shifts=rng.integers(0, conv_shift_max + 1, FILTERS_B),
        dense_bytes=pack_nibbles(weights(DENSE_WEIGHTS_B)),
        scales=rng.integers(0, SCALE_MAX + 1, LATENTS),
        shifts=rng.integers(0, SHIFT_MAX + 1, LATENTS),
        latent_width=int(rng.integers(3, 10)),
        topology="B",
    )


def settings_b(rng):
    def uniform(count, value):
        return np.full(count, value)

    def alternating(count, first, second):
        return np.where(np.arange(count) % 2, second, first)

    programmed = [
        nibble_setting("b_zero", uniform(CONV_WEIGHTS_B, 0), uniform(DENSE_WEIGHTS_B, 0), rng),
        nibble_setting("b_minus", uniform(CONV_WEIGHTS_B, NIBBLE_MIN), uniform(DENSE_WEIGHTS_B, NIBBLE_MIN), rng),
        nibble_setting("b_plus", uniform(CONV_WEIGHTS_B, NIBBLE_MAX), uniform(DENSE_WEIGHTS_B, NIBBLE_MAX), rng),
        nibble_setting("b_plus_minus", uniform(CONV_WEIGHTS_B, NIBBLE_MAX), uniform(DENSE_WEIGHTS_B, NIBBLE_MIN), rng),
        # shifts that let a clamped sum show in the activations and latents
        nibble_setting(
            "b_plus_shifted",
            uniform(CONV_WEIGHTS_B, NIBBLE_MAX),
            uniform(DENSE_WEIGHTS_B, NIBBLE_MAX),
            rng,
            conv_shift=8,
            scale=1,
            shift=6,
        ),
        nibble_setting(
            "b_alternating",
            alternating(CONV_WEIGHTS_B, NIBBLE_MAX, NIBBLE_MIN),
            alternating(DENSE_WEIGHTS_B, NIBBLE_MAX, NIBBLE_MIN),
            rng,
        ),
        nibble_setting(
            "b_alternating_minus_first",
            alternating(CONV_WEIGHTS_B, NIBBLE_MIN, NIBBLE_MAX),
            alternating(DENSE_WEIGHTS_B, NIBBLE_MIN, NIBBLE_MAX),
            rng,
        ),
    ]
    programmed += [random_setting_b(index, rng) for index in range(8)]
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


class Tally:
    """Mismatches and the values seen over the settings of one topology at one ACC_W."""

    def __init__(self, topology, acc_w):
        self.topology = topology
        self.acc_w = acc_w
        self.top = (1 << (acc_w - 1)) - 1
        self.mismatches = {stage: 0 for stage in STAGES + ("dense_sums_from_model_activations",)}
        self.crossings = 0
        self.out_of_range = 0
        self.seen = {"negative_conv": 0, "positive_conv": 0, "saturated_act": 0, "nonzero_dense": 0, "nonzero_latent": 0}
        if topology == "B":
            self.seen.update(conv_clamped_low=0, conv_clamped_high=0)
            if acc_w < 16:
                self.seen.update(dense_clamped_low=0, dense_clamped_high=0)

    def add(self, setting, expected, got, dense_only):
        label = f"{setting.name} ACC_W {self.acc_w}"
        bad = {stage: np.any(expected[stage] != got[stage], axis=1) for stage in STAGES}
        bad["dense_sums_from_model_activations"] = np.any(expected["dense_sums"] != dense_only, axis=1)
        for stage, rows in bad.items():
            self.mismatches[stage] += int(rows.sum())
            if rows.any():
                first = int(np.flatnonzero(rows)[0])
                print(f"{label}: {stage} differs on {int(rows.sum())} crossings, first at row {first}")

        sums = np.concatenate([got["conv_sums"].reshape(-1), got["dense_sums"].reshape(-1)])
        if self.topology == "A":
            self.out_of_range += int(np.sum(np.abs(sums) >= SUM_LIMIT))
        else:
            self.out_of_range += int(np.sum((sums < -self.top - 1) | (sums > self.top)))
        seen = self.seen
        seen["negative_conv"] += int(np.sum(got["conv_sums"] < 0))
        seen["positive_conv"] += int(np.sum(got["conv_sums"] > 0))
        seen["saturated_act"] += int(np.sum(got["activations"] == 255))
        seen["nonzero_dense"] += int(np.sum(got["dense_sums"] != 0))
        seen["nonzero_latent"] += int(np.sum(got["latents"] != 0))
        for stage in ("conv", "dense"):
            if f"{stage}_clamped_low" in seen:
                seen[f"{stage}_clamped_low"] += int(np.sum(got[f"{stage}_sums"] == -self.top - 1))
                seen[f"{stage}_clamped_high"] += int(np.sum(got[f"{stage}_sums"] == self.top))
        self.crossings += len(got["conv_sums"])
        print(
            f"{label}: {len(got['conv_sums'])} crossings, conv sums {got['conv_sums'].min()} to "
            f"{got['conv_sums'].max()}, dense sums {got['dense_sums'].min()} to {got['dense_sums'].max()}"
        )

    def passed(self):
        bound = "14 signed bits" if self.topology == "A" else f"the signed ACC_W {self.acc_w} range"
        print(f"topology {self.topology} at ACC_W {self.acc_w}: {self.crossings} crossings, "
              f"mismatching crossings per stage: {self.mismatches}")
        print(f"values seen: {self.seen}, sums outside {bound}: {self.out_of_range}")
        failed = any(self.mismatches.values()) or self.out_of_range > 0
        # a comparison that never saw these values would prove little
        return not (failed or self.crossings < MIN_CROSSINGS or not all(self.seen.values()))


def inputs(rng, setting, reference):
    return np.vstack([reference.fractions(code_inputs(rng, setting.gains), setting.gains), direct_fractions(rng)])


def check(reference, graph):
    rng = np.random.default_rng(SEED)
    tallies = {("A", acc_w): Tally("A", acc_w) for acc_w in ACC_W_A}
    tallies.update({("B", acc_w): Tally("B", acc_w) for acc_w in ACC_W_B})

    # B's settings are drawn after A's crossings, so that A keeps its own draws
    for topology, programmed, widths in (("A", settings, ACC_W_A), ("B", settings_b, ACC_W_B)):
        for setting in programmed(rng):
            x = inputs(rng, setting, reference)
            for acc_w in widths:
                expected = reference.stages(setting, x, acc_w)
                got = graph.run_encoder(setting, x, acc_w)
                dense_only = graph.run_dense(setting, expected["activations"], acc_w)
                tallies[topology, acc_w].add(setting, expected, got, dense_only)

    results = [tally.passed() for tally in tallies.values()]
    return all(results)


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
