import cocotb
import numpy as np
import pytest

from dv.tests.top.tb import BUILDS, build_id, mask_of
from dv.tests.top.tb_periph import CAP, CONVERGED, PeriphBench, crc_appended, erased_block, run_periph
from atd_model.stream import llr_count  # noqa: E402

LENGTH = 120
WATCHDOG_US = 1500

POLYNOMIALS = {8: 0x07, 16: 0x1021, 24: 0x864CFB, 32: 0x04C11DB7}


def crc_fields(degree, init):
    return dict(crc_en=True, crc_degree=degree, crc_poly=POLYNOMIALS[degree], crc_init=init)


def message_with_crc(tb, length, degree, init, name):
    rng = tb.rng(name)
    return crc_appended(rng.integers(0, 2, length - degree), degree, POLYNOMIALS[degree], init)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def crc_stop(dut):
    tb = await PeriphBench.create(dut, "crc_stop", out_gaps=0.2)
    await tb.load_random(0, LENGTH)
    rng = tb.rng("inits")

    # every degree, alone and together with the stability stop
    passing = []
    for degree in POLYNOMIALS:
        for stab_en in (False, True):
            init = int(rng.integers(0, 1 << degree)) if stab_en else 0
            job = tb.job(LENGTH, soft_en=not stab_en, stab_en=stab_en, terminated=degree != 16, **crc_fields(degree, init))
            await tb.submit_job(job, 2.5, u=message_with_crc(tb, LENGTH, degree, init, f"crc {degree} {stab_en}"))
            passing.append(job)

    # a wrong CRC never stops the job, and the stability stop alone still works
    wrong = tb.job(LENGTH, iter_cap=3, **crc_fields(16, 0xFFFF))
    await tb.submit_job(wrong, 3.0)
    stable = tb.job(LENGTH, stab_en=True, crc_degree=5)
    await tb.submit_job(stable, 3.0)
    await tb.finish()

    for job in passing:
        record = tb.record_of(job.tag)
        assert record.result == CONVERGED and record.crc_pass, f"degree {job.crc_degree}: model gave {record}"
    assert tb.record_of(wrong.tag).result == CAP and not tb.record_of(wrong.tag).crc_pass
    assert tb.record_of(stable.tag).result == CONVERGED and not tb.record_of(stable.tag).crc_pass


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def all_erased(dut):
    tb = await PeriphBench.create(dut, "all_erased")
    await tb.load_random(0, LENGTH)

    # every LLR 0 gives APP 0 everywhere, so no stop rule may fire
    cases = [
        dict(stab_en=True),
        dict(**crc_fields(16, 0)),
        dict(**crc_fields(24, 0x123456)),
        dict(stab_en=True, **crc_fields(8, 0)),
        dict(stab_en=True, terminated=False, punct_period=2, punct_mask=mask_of([3, 5]), **crc_fields(32, 0)),
    ]
    for fields in cases:
        job = tb.job(LENGTH, iter_cap=2, soft_en=True, **fields)
        await tb.push(job)
        tb.send(erased_block(job))
    await tb.finish()

    for record, fields in zip(tb.records, cases):
        assert record.result == CAP and record.halves == 5, f"all-erased job ended as {record}"
        assert record.crc_pass == (fields.get("crc_en", False) and fields.get("crc_init") == 0)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def long_then_short(dut):
    tb = await PeriphBench.create(dut, "long_then_short", in_gaps=0.1)
    await tb.load_random(0, 6144)
    await tb.load_random(1, 40)

    long_job = tb.job(6144, stab_en=True, soft_en=True, **crc_fields(24, 0xABCDEF))
    await tb.submit_job(long_job, 1.5, u=message_with_crc(tb, 6144, 24, 0xABCDEF, "long"))
    for index in range(4):
        job = tb.job(40, table_sel=1, soft_en=index % 2 == 0, **crc_fields(8, index * 0x41))
        u = message_with_crc(tb, 40, 8, index * 0x41, f"short {index}") if index != 2 else None
        await tb.submit_job(job, 3.0, u=u)
    await tb.finish()
    assert tb.record_of(long_job.tag).crc_pass


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def contradictory_llrs(dut):
    tb = await PeriphBench.create(dut, "contradictory_llrs")
    await tb.load_random(0, 64)

    # systematic at one rail, parity and tails at the other, all saturated by the rescale
    for sign in (1, -1):
        for fields in (dict(stab_en=True), dict(**crc_fields(16, 0)), dict(stab_en=True, algorithm=1)):
            job = tb.job(64, rescale=3, soft_en=True, iter_cap=3, **fields)
            steps = np.tile([127 * sign, -128 * sign, -128 * sign], 64)
            llrs = np.concatenate([steps, np.full(16, -128 * sign)])
            assert len(llrs) == llr_count(job)
            llrs = np.where(llrs == 128, 127, llrs)
            await tb.submit_job(job, llrs=llrs)
    await tb.finish()
    for record in tb.records:
        assert record.saturated > 0


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_crc(parameters):
    run_periph(__file__, parameters)
