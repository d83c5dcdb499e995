import cocotb
import numpy as np
import pytest

from dv.tests.top.tb import build_id, mask_of
from dv.tests.top.tb_periph import PeriphBench, run_periph
from atd_model.encoder import encode, transmitted_bits  # noqa: E402
from atd_model.stream import condition, llr_count  # noqa: E402

LENGTH = 64
WATCHDOG_US = 1500
RESCALES = range(-3, 4)

# both ends of LLR_WIDTH, each on a shipped build
BUILDS = [
    {"NUM_ENGINES": 1},
    {"NUM_ENGINES": 2, "WINDOW_LEN": 16, "LLR_WIDTH": 5, "MAX_BLOCK_LEN": 1024},
]

# magnitudes around every shift boundary, so each rescale meets values that
# saturate, values that round to zero and values that round half up
MAGNITUDES = [0, 1, 2, 3, 4, 5, 7, 8, 9, 15, 16, 17, 31, 32, 33, 63, 64, 65, 100, 127, 128]


def rail_llrs(bits, rng, flips=0.15):
    magnitude = rng.choice(MAGNITUDES, size=len(bits))
    sign = np.where(np.asarray(bits) == 0, 1, -1)
    sign = np.where(rng.random(len(bits)) < flips, -sign, sign)
    llrs = sign * magnitude
    return np.clip(llrs, -128, 127)


def conditioned(llrs, rescale, llr_width):
    v = np.asarray(llrs, dtype=np.int64)
    y, saturated, erased = condition(v, rescale, llr_width)
    rounded_to_zero = int(np.sum((y == 0) & (v != 0)))
    return saturated, erased, rounded_to_zero


def can_saturate(rescale, llr_width):
    _, saturated, _ = condition(np.array([-128, 127]), rescale, llr_width)
    return saturated > 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def every_rescale(dut):
    tb = await PeriphBench.create(dut, "every_rescale", in_gaps=0.1, out_gaps=0.1)
    llr_width = tb.params.llr_width
    await tb.load_random(0, LENGTH)
    pi = tb.tables[0]
    rng = tb.rng("rail llrs")

    # a terminated log-MAP job at rate 1/3 and an unterminated max-log job at rate 1/2
    shapes = [
        dict(terminated=True, algorithm=0, stab_en=True),
        dict(terminated=False, algorithm=1, ext_scale=11, punct_period=2, punct_mask=mask_of([3, 5])),
    ]
    expected = {}
    for rescale in RESCALES:
        for shape in shapes:
            job = tb.job(LENGTH, rescale=rescale, iter_cap=3, soft_en=True, **shape)
            u = rng.integers(0, 2, LENGTH)
            llrs = rail_llrs(transmitted_bits(encode(u, job, pi), job), rng)
            assert len(llrs) == llr_count(job)
            expected[job.tag] = (job, conditioned(llrs, rescale, llr_width))
            await tb.submit_job(job, llrs=llrs)
    await tb.finish()

    # the stimulus must reach every case it is meant to, whatever the model says of it
    for tag, (job, (saturated, erased, rounded_to_zero)) in expected.items():
        record = tb.record_of(tag)
        assert (record.saturated, record.erased) == (saturated, erased), f"rescale {job.rescale}: {record}"
        assert erased > 0, f"rescale {job.rescale}: no zero input"
        if can_saturate(job.rescale, llr_width):
            assert saturated > 0, f"rescale {job.rescale}: nothing saturated at L = {llr_width}"
        if job.rescale < 0:
            assert rounded_to_zero > 0, f"rescale {job.rescale}: nothing rounded to zero"


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_rescale(parameters):
    run_periph(__file__, parameters)
