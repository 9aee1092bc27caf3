import numpy as np

from mtencoder import floatnet, reference
from mtencoder.program import CODE_PLUS, Setting, pack_codes, pack_nibbles, random_codes, random_nibbles


def setting(conv_codes, dense_codes, conv_shifts, scales, shifts, latent_width=9):
    return Setting(
        name="test",
        gains=np.full(48, 1024),
        conv_bytes=pack_codes(conv_codes),
        conv_shifts=np.asarray(conv_shifts),
        dense_bytes=pack_codes(dense_codes),
        scales=np.asarray(scales),
        shifts=np.asarray(shifts),
        latent_width=latent_width,
    )


def test_one_cell_saturates_fraction():
    energies = np.zeros((1, 48))
    energies[0, 5] = 1000.0
    assert floatnet.fractions(energies)[0, 5] == 255.0
    assert floatnet.fractions(np.zeros((1, 48))).sum() == 0.0


def test_no_rounding_between_stages():
    # filter 0 centre tap on plane 0, dense latent 0 reads activation 0
    conv = [0] * 216
    conv[4] = CODE_PLUS
    dense = [0] * 512
    dense[0] = CODE_PLUS
    energies = np.zeros((1, 48))
    energies[0, 0] = 1.0
    energies[0, 1] = 2.0
    # fraction of cell 0 is 256 / 3 = 85.33, shift 2 gives 21.33, scale 3 and shift 4 give 4.0
    latents = floatnet.encode(energies, setting(conv, dense, [2] + [0] * 7, [3] * 16, [4] * 16))
    assert np.isclose(latents[0, 0], 256 / 3 / 4 * 3 / 16)
    assert np.all(latents[0, 1:] == 0.0)


def test_convolution_matches_model_on_integer_fractions():
    rng = np.random.default_rng(9)
    programmed = setting(random_codes(rng, 216, 0.6), random_codes(rng, 512, 0.6), [0] * 8, [1] * 16, [0] * 16)
    x = rng.integers(0, 256, (200, 48))
    weights, _ = reference.weights(programmed)
    sums = floatnet.convolution(x.reshape(-1, 3, 4, 4).astype(float), weights.reshape(8, 3, 3, 3).astype(float))
    assert np.array_equal(sums.reshape(-1, 32), reference.stages(programmed, x)["conv_sums"])


def test_latent_width_limit():
    dense = [CODE_PLUS] * 512
    conv = [CODE_PLUS] * 216
    energies = np.ones((1, 48))
    latents = floatnet.encode(energies, setting(conv, dense, [0] * 8, [15] * 16, [0] * 16, latent_width=3))
    assert np.all(latents == 7.0)


def test_b_matches_model_on_integer_fractions():
    rng = np.random.default_rng(10)
    programmed = Setting(
        name="test_b",
        gains=np.full(48, 1024),
        conv_bytes=pack_nibbles(random_nibbles(rng, 108)),
        conv_shifts=np.zeros(4, dtype=np.int64),
        dense_bytes=pack_nibbles(random_nibbles(rng, 256)),
        scales=np.ones(16, dtype=np.int64),
        shifts=np.zeros(16, dtype=np.int64),
        latent_width=9,
        topology="B",
    )
    x = rng.integers(0, 20, (200, 48))
    weights, _ = reference.weights(programmed)
    sums = floatnet.convolution(x.reshape(-1, 3, 4, 4).astype(float), weights.reshape(4, 3, 3, 3).astype(float))
    assert np.array_equal(sums.reshape(-1, 16), reference.stages(programmed, x)["conv_sums"])
    # with no shift and no clamp at ACC_W 16 the two paths agree exactly
    assert np.array_equal(floatnet.encode_fractions(x, programmed), reference.stages(programmed, x)["latents"])
