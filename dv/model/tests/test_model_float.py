import numpy as np
import pytest
from model_blocks import CODES, PUNCTURED, make_block

from atd_model import Job, Params, decode, decode_float


@pytest.mark.parametrize("algorithm", ["log", "maxlog"])
@pytest.mark.parametrize("terminated", [True, False])
def test_float_and_fixed_agree_at_high_snr(algorithm, terminated):
    rng = np.random.default_rng(terminated + 2 * (algorithm == "log"))
    job = Job(block_len=800, terminated=terminated, algorithm=int(algorithm == "maxlog"), iter_cap=4)
    for sigma in (0.0, 0.7):
        u, pi, _, chan = make_block(job, rng, sigma=sigma)
        fixed = decode(job, chan, pi, Params())
        floating = decode_float(job, chan.x, chan.z1, chan.z2, chan.tail, pi, algorithm, iterations=4, lsb=0.25)
        assert np.array_equal(floating, u)
        assert np.array_equal(fixed.hard, floating)


@pytest.mark.parametrize("code", range(len(CODES)))
def test_float_decodes_punctured_blocks(code):
    rng = np.random.default_rng(code)
    g0, g1 = CODES[code]
    job = Job(block_len=500, g0=g0, g1=g1, **PUNCTURED)
    u, pi, _, chan = make_block(job, rng, sigma=0.55)
    hard, app = decode_float(job, chan.x, chan.z1, chan.z2, chan.tail, pi, window=16, lsb=0.25, details=True)
    assert np.array_equal(hard, u)
    assert np.all((app < 0) == (u == 1))


def test_float_window_acquisition_is_close_to_full_block():
    rng = np.random.default_rng(11)
    job = Job(block_len=400)
    u, pi, _, chan = make_block(job, rng, sigma=1.0)
    args = (job, chan.x, chan.z1, chan.z2, chan.tail, pi)
    _, narrow = decode_float(*args, window=32, iterations=1, lsb=0.25, details=True)
    _, wide = decode_float(*args, window=400, iterations=1, lsb=0.25, details=True)
    assert np.mean(np.abs(narrow - wide)) < 0.05 * np.mean(np.abs(wide))
