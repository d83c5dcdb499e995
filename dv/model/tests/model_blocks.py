import numpy as np

from atd_model import condition, depuncture, encode, interleaver_random, noisy_llrs, transmitted_bits

CODES = [(0b10011, 0b11101), (0b11001, 0b10111), (0b11111, 0b10001), (0b11001, 0b11111)]
PUNCTURED = dict(punct_period=2, punct_mask=0b101011)


def make_block(job, rng, sigma=0.0, bits=None, pi=None, llr_width=8):
    length = job.block_len
    u = rng.integers(0, 2, length) if bits is None else np.asarray(bits)
    pi = interleaver_random(length, rng) if pi is None else pi
    sent = transmitted_bits(encode(u, job, pi), job)
    v = noisy_llrs(sent, sigma, rng)
    y, _, _ = condition(v, job.rescale, llr_width)
    return u, pi, v, depuncture(y, job)
