import math

import numpy as np
import pytest
import model_reference
from model_blocks import CODES, PUNCTURED, make_block

from atd_model import Job, Params, decode, maxstar, siso_half, wrap
from atd_model.fixed import schedule
from atd_model.trellis import CORR_LOG, corr_by_residue


def test_corr_table_matches_formula():
    assert list(CORR_LOG) == [round(4 * math.log(1 + math.exp(-d / 4))) for d in range(9)] + [0] * 7
    assert [round(4 * math.log(1 + math.exp(-d / 4))) for d in range(9, 16)] == [0] * 7


def test_maxstar_bit_exact():
    assert maxstar(10, 10) == 13
    assert maxstar(10, 7) == 12
    assert maxstar(7, 10) == 12
    assert maxstar(100, 60) == 100
    assert maxstar(8191, 8190) == wrap(8191 + 2) == -8191
    assert maxstar(-8192, 8191) == -8190
    assert maxstar(10, 10, algorithm=1) == 10
    rng = np.random.default_rng(0)
    for algorithm in (0, 1):
        corr = corr_by_residue(algorithm)
        p = rng.integers(-8192, 8192, 2000)
        q = wrap(p + rng.integers(-3000, 3001, 2000))
        scalar = [maxstar(int(a), int(b), algorithm) for a, b in zip(p, q)]
        swapped = [maxstar(int(b), int(a), algorithm) for a, b in zip(p, q)]
        residue = (p - q) & 0x3FFF
        vector = wrap(np.where(residue < 0x2000, p, q) + corr[residue])
        assert scalar == swapped == list(vector)


def test_schedule_cut():
    sched = schedule(1000, Params(num_engines=8, window_len=32))
    assert (sched.segment, sched.segments, sched.windows) == (128, 8, 32)
    sched = schedule(130, Params(num_engines=8, window_len=32))
    assert (sched.segment, sched.segments, sched.windows) == (32, 5, 5)
    sched = schedule(16384, Params(num_engines=1, window_len=64))
    assert (sched.segment, sched.segments, sched.windows) == (16384, 1, 256)


def random_carried(rng, sched):
    return {
        "alpha": {p * sched.segment: list(rng.integers(-511, 512, 16)) for p in range(1, sched.segments)},
        "beta": {m * sched.window: list(rng.integers(-511, 512, 16)) for m in range(sched.windows)},
    }


HALF_CASES = [
    # length, engines, window, algorithm, terminated, code
    (150, 2, 16, 0, True, 0),
    (150, 4, 16, 1, False, 1),
    (97, 8, 16, 0, True, 2),
    (200, 1, 32, 0, False, 3),
    (48, 2, 64, 1, True, 0),
    (130, 8, 32, 0, True, 1),
]


@pytest.mark.parametrize("length,engines,window,algorithm,terminated,code", HALF_CASES)
def test_half_matches_literal_reference(length, engines, window, algorithm, terminated, code):
    rng = np.random.default_rng(length * 7 + engines)
    g0, g1 = CODES[code]
    job = Job(block_len=length, g0=g0, g1=g1, algorithm=algorithm, terminated=terminated, ext_scale=11)
    params = Params(num_engines=engines, window_len=window)
    lsa = rng.integers(-511, 512, length)
    lz = rng.integers(-127, 128, length)
    tail = list(rng.integers(-127, 128, 8)) if terminated else None
    carried = random_carried(rng, schedule(length, params))

    out = siso_half("D1", lsa, lz, tail, carried, job, params)
    le, app, les, stored = model_reference.Half(g0, g1, algorithm, lsa, lz, tail, carried, engines, window, 11).run()
    assert list(out.le) == le
    assert list(out.app) == app
    assert list(out.les) == les
    assert out.carried == stored
    assert out.spread < 3000


@pytest.mark.parametrize("case", range(4))
def test_decode_matches_literal_reference(case):
    rng = np.random.default_rng(100 + case)
    g0, g1 = CODES[case]
    job = Job(
        block_len=[120, 133, 96, 160][case],
        g0=g0,
        g1=g1,
        terminated=case != 1,
        algorithm=case % 2,
        iter_cap=[2, 3, 1, 2][case],
        ext_scale=[16, 12, 9, 14][case],
        stab_en=case in (0, 3),
        crc_en=case == 3,
        crc_degree=8,
        crc_poly=0x07,
        **(PUNCTURED if case == 2 else {}),
    )
    params = Params(num_engines=[2, 4, 8, 1][case], window_len=16)
    u, pi, _, chan = make_block(job, rng, sigma=[1.3, 1.0, 0.9, 1.2][case])
    result = decode(job, chan, pi, params)
    hard, soft, halves, status, crc_pass = model_reference.decode(
        job, chan.x, chan.z1, chan.z2, chan.tail, list(pi), params.num_engines, params.window_len
    )
    assert list(result.hard) == hard
    assert list(result.soft) == soft
    assert (result.halves, result.result, result.crc_pass) == (halves, status, crc_pass)


@pytest.mark.parametrize("terminated", [True, False])
@pytest.mark.parametrize("code", range(len(CODES)))
@pytest.mark.parametrize("punctured", [False, True])
def test_noiseless_and_high_snr_decode(code, terminated, punctured):
    rng = np.random.default_rng(code * 4 + terminated * 2 + punctured)
    g0, g1 = CODES[code]
    job = Job(block_len=1000, g0=g0, g1=g1, terminated=terminated, iter_cap=4, **(PUNCTURED if punctured else {}))
    for sigma in (0.0, 0.6):
        u, pi, _, chan = make_block(job, rng, sigma=sigma)
        result = decode(job, chan, pi, Params())
        assert np.array_equal(result.hard, u)
        assert result.max_spread < 3000


@pytest.mark.parametrize("algorithm", [0, 1])
def test_spread_bound_on_worst_inputs(algorithm):
    rng = np.random.default_rng(7 + algorithm)
    params = Params(num_engines=4, window_len=16)
    job = Job(block_len=400, algorithm=algorithm)
    sched = schedule(job.block_len, params)
    for _ in range(3):
        lsa = rng.choice([-511, 511], job.block_len)
        lz = rng.choice([-127, 127], job.block_len)
        tail = list(rng.choice([-127, 127], 8))
        out = siso_half("D2", lsa, lz, tail, random_carried(rng, sched), job, params)
        assert out.spread < 3000

    # full-scale channel values of random sign, where the extrinsic saturates
    chan_job = job.replace(iter_cap=3)
    u, pi, _, chan = make_block(chan_job, rng)
    chan.x = rng.choice([-127, 127], job.block_len)
    chan.z1 = rng.choice([-127, 127], job.block_len)
    assert decode(chan_job, chan, pi, params).max_spread < 3000


def test_stop_rules_and_halves():
    rng = np.random.default_rng(5)
    job = Job(block_len=512, iter_cap=3)
    u, pi, _, chan = make_block(job, rng, sigma=0.5)
    params = Params()

    capped = decode(job, chan, pi, params)
    assert (capped.result, capped.halves) == (1, 7)

    stable = decode(job.replace(stab_en=True), chan, pi, params)
    assert (stable.result, stable.halves) == (0, 3)
    assert np.array_equal(stable.hard, u)

    erased = chan.__class__(*(np.zeros_like(a) for a in (chan.x, chan.z1, chan.z2, chan.tail)))
    never = decode(job.replace(stab_en=True, crc_en=True, crc_poly=0x07, crc_degree=8), erased, pi, params)
    assert (never.result, never.halves, never.crc_pass) == (1, 7, True)
    assert not never.hard.any()


def test_half_pieces_chain_into_decode():
    rng = np.random.default_rng(9)
    job = Job(block_len=300, iter_cap=1)
    params = Params(num_engines=2, window_len=16)
    u, pi, _, chan = make_block(job, rng, sigma=1.1)
    first = siso_half("D1", np.clip(chan.x, -511, 511), chan.z1, list(chan.tail[:8]), {}, job, params)
    x_mem = np.clip(chan.x + first.les, -511, 511)
    second = siso_half("D2", x_mem[pi], chan.z2, list(chan.tail[8:]), {}, job, params)
    y_ext = np.zeros(job.block_len, dtype=np.int64)
    y_ext[pi] = second.les
    third = siso_half("D1", np.clip(chan.x + y_ext, -511, 511), chan.z1, list(chan.tail[:8]), first.carried, job, params)
    result = decode(job, chan, pi, params)
    assert np.array_equal(result.app_per_half[2], third.app)
    assert np.array_equal(result.soft, np.clip(third.app, -127, 127))
