import numpy as np
import pytest
from model_blocks import CODES, PUNCTURED

from atd_model import Job, encode, interleaver_random, llr_count, transmitted_bits
from atd_model.stream import kept_steps


@pytest.mark.parametrize("g0,g1", CODES + [(0b10001, 0b11011)])
def test_termination_reaches_state_zero(g0, g1):
    rng = np.random.default_rng(g0 * 32 + g1)
    for length in (40, 41, 333):
        job = Job(block_len=length, g0=g0, g1=g1)
        pi = interleaver_random(length, rng)
        cw = encode(rng.integers(0, 2, length), job, pi)
        assert (cw.state1, cw.state2) == (0, 0)
        assert len(cw.tail) == 16


def test_encoder_follows_the_recursion():
    job = Job(block_len=40)
    u = np.zeros(40, dtype=np.int64)
    u[0] = 1
    cw = encode(u, job, np.arange(40))
    # impulse response of (1 + D^2 + D^3 + D^4) / (1 + D + D^4), period 15
    register = [0] * 60
    for k in range(40):
        register[k + 4] = u[k] ^ register[k + 3] ^ register[k]
    expected = [register[k + 4] ^ register[k + 2] ^ register[k + 1] ^ register[k] for k in range(40)]
    assert list(cw.z1) == expected
    assert list(cw.x) == list(u)
    assert list(cw.z2) == list(cw.z1)


def test_unterminated_and_punctured_stream():
    rng = np.random.default_rng(3)
    job = Job(block_len=50, terminated=False, **PUNCTURED)
    pi = interleaver_random(50, rng)
    cw = encode(rng.integers(0, 2, 50), job, pi)
    bits = transmitted_bits(cw, job)
    assert len(cw.tail) == 0
    assert len(bits) == llr_count(job) == 100
    assert list(bits[:4]) == [cw.x[0], cw.z1[0], cw.x[1], cw.z2[1]]

    terminated = job.replace(terminated=True)
    cw = encode(cw.x, terminated, pi)
    bits = transmitted_bits(cw, terminated)
    assert llr_count(terminated) == 116
    assert list(bits[-16:]) == list(cw.tail)


def test_pattern_entries_beyond_period_are_ignored():
    job = Job(block_len=40, punct_period=3, punct_mask=(0b111 << 9) | 0b001_010_100)
    keep = kept_steps(job)
    assert keep[:3].tolist() == [[False, False, True], [False, True, False], [True, False, False]]
    assert llr_count(job) == 40 + 16
