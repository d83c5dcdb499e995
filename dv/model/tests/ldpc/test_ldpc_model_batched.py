from pathlib import Path

import numpy as np
import pytest

from atd_ldpc_model import Encoder, awgn_llrs, corner_profiles, decode, decode_float, quantize, read_profile, sigma_for
from atd_ldpc_model.batched import decode_app, decode_float_app
from atd_ldpc_model.fixed import NORMALIZED, OFFSET

REFERENCE = Path(__file__).resolve().parents[3] / "tests" / "cases" / "ldpc_reference_code.txt"
SETTINGS = [(NORMALIZED, scale, 0) for scale in range(4, 9)] + [(OFFSET, 0, offset) for offset in range(8)]


def noisy_words(profile, rng, count, low_db, high_db):
    words = Encoder(profile).random_codeword(rng, count)
    rate = profile.info_bits / words.shape[1]
    llrs = np.concatenate([awgn_llrs(word[None], sigma_for(ebn0, rate), rng) for word, ebn0 in zip(words, rng.uniform(low_db, high_db, count))])
    return words, llrs


@pytest.fixture(scope="module")
def reference():
    profile = read_profile(REFERENCE)
    words, llrs = noisy_words(profile, np.random.default_rng(41), 312, 0.8, 2.2)
    return profile, words, llrs


@pytest.mark.parametrize("setting", SETTINGS, ids=[f"alg{a}-scale{s}-offset{o}" for a, s, o in SETTINGS])
def test_fixed_matches_decode_on_reference_code(reference, setting):
    profile, words, llrs = reference
    index = SETTINGS.index(setting)
    # every setting gets its own 24 frames, and the LSB runs from 1/8 to 1/2 so some saturate
    part = slice(24 * index, 24 * (index + 1))
    channel = quantize(llrs[part], 2.0 ** -(3 - index % 3))
    expected = decode(profile, channel, 10, False, *setting, 8)
    assert np.array_equal(decode_app(profile, channel, 10, *setting, 8), expected.app)
    assert (expected.hard != words[part]).any()


@pytest.mark.parametrize("kind, scale, offset", [("sum_product", 1.0, 0.0), ("min_sum", 1.0, 0.0), ("min_sum", 0.75, 0.5)])
def test_float_matches_decode_float_on_reference_code(reference, kind, scale, offset):
    profile, words, llrs = reference
    part = slice(0, 104) if kind == "sum_product" else slice(104, 208) if scale == 1.0 else slice(208, 312)
    expected, _ = decode_float(profile, llrs[part], 10, kind, scale, offset)
    assert np.array_equal(decode_float_app(profile, llrs[part], 10, kind, scale, offset), expected)
    assert ((expected < 0) != words[part]).any()


def test_corner_profiles_and_widths():
    rng = np.random.default_rng(42)
    for number, (name, profile) in enumerate(corner_profiles(32).items()):
        words, llrs = noisy_words(profile, rng, 6, -1.0, 3.0)
        width = 5 + number % 4
        setting = SETTINGS[int(rng.integers(len(SETTINGS)))]
        channel = quantize(llrs, 0.25, width)
        expected = decode(profile, channel, 6, False, *setting, width)
        assert np.array_equal(decode_app(profile, channel, 6, *setting, width), expected.app), (name, width, setting)
        for kind in ("sum_product", "min_sum"):
            expected, _ = decode_float(profile, llrs, 6, kind, 0.8, 0.1)
            assert np.array_equal(decode_float_app(profile, llrs, 6, kind, 0.8, 0.1), expected), (name, kind)


def test_width_outside_16_bit_range_is_refused():
    profile = corner_profiles(32)["one_layer"]
    with pytest.raises(ValueError):
        decode_app(profile, np.zeros((1, profile.columns * profile.lift)), 1, llr_width=9)
