import cocotb
import numpy as np
import pytest

from dv.tests.ldpc.tb_ldpc import BUILDS, Bench, build_id, random_fields, reference_code, run_ldpc
from atd_ldpc_model import Entry, Profile, staircase_profile
from atd_ldpc_model.code import l2_profile, l2_short_profile, limits_profile


def hazard_profile(lift, layers=20, degree=24):
    # every layer on the same columns, in opposite orders, so the first read of each layer
    # waits for the last write of the layer before it
    entries = []
    for layer in range(layers):
        columns = range(degree) if layer % 2 == 0 else range(degree - 1, -1, -1)
        entries += [Entry(column, (3 * layer + column) % lift, position == degree - 1) for position, column in enumerate(columns)]
    return Profile(lift, degree + 1, layers, 1, entries)


def bound_profiles(lanes):
    first = reference_code() if lanes >= 96 else staircase_profile(np.random.default_rng(61), lanes, 12, [6, 7] * 6)
    return [hazard_profile(lanes), l2_profile(), l2_short_profile(), first]


async def run_bound(dut, name, jobs, **gaps):
    tb = await Bench.create(dut, name, cycles=250_000, **gaps)
    tb.check_bound = True
    for index, profile in enumerate(bound_profiles(tb.params.lanes)):
        await tb.load_profile(index, profile)
    rng = tb.rng("jobs")
    for count in range(jobs):
        index = count % 4
        fields = random_fields(rng, tb.profiles[index], cap=(1, 6))
        fields["stop_en"] = False
        await tb.submit(tb.job(index, ebn0_db=float(rng.uniform(0.5, 3)), label=f"bound {count} profile {index}", **fields))

    # the L2 profiles alone, so that each job's window holds its whole decode and packet
    for index in (1, 2):
        await tb.wait_jobs()
        label = f"alone profile {index}, cap 8"
        await tb.submit(tb.job(index, ebn0_db=1.0, label=label, iter_cap=8, stop_en=False, soft_en=True, out_all=True))

    # the worst hazard profile and the largest profile, at their longest
    await tb.wait_jobs()
    await tb.load_profile(3, limits_profile(tb.params.lanes))
    await tb.submit(tb.job(0, ebn0_db=1.0, label="hazard, cap 8", iter_cap=8, stop_en=False, soft_en=True, out_all=True))
    await tb.submit(tb.job(3, ebn0_db=1.0, label="limits, cap 2", iter_cap=2, stop_en=False, soft_en=True, out_all=True))
    await tb.wait_jobs()
    for job, took, limit, stalls in tb.bound_report:
        tb.log.info("%-28s %6d of %6d cycles, %d stalled", job.label, took, limit, stalls)
    await tb.finish()
    return tb


def assert_all_checked(tb):
    assert len(tb.bound_report) == len(tb.jobs), "some job was not measured against the bound"
    assert not tb.bound_unchecked, f"jobs not checked against the bound: {[job.label for job in tb.bound_unchecked]}"


def assert_stalled_on(tb, profiles):
    # the stalls must fall inside the windows of jobs on the hazard and L2 profiles, or the
    # stall term of the bound goes untested for them
    stalled = {job.desc.profile for job, _, _, stalls in tb.bound_report if stalls}
    missing = sorted(set(profiles) - stalled)
    assert not missing, f"no job on profiles {missing} saw the sink stall in its window"


@cocotb.test()
async def bound_with_free_sink(dut):
    tb = await run_bound(dut, "bound_with_free_sink", 10, in_gaps=0.2)
    assert_all_checked(tb)


@cocotb.test()
async def bound_with_stalling_sink(dut):
    tb = await run_bound(dut, "bound_with_stalling_sink", 10, out_gaps=0.05, out_bursts=0.004)
    assert_all_checked(tb)
    assert any(stalls for *_, stalls in tb.bound_report), "the sink never stalled a job"


@cocotb.test()
async def bound_with_choppy_sink(dut):
    # single-cycle stalls on about every other beat, on every job's packet
    tb = await run_bound(dut, "bound_with_choppy_sink", 12, out_gaps=0.5)
    assert_all_checked(tb)
    assert_stalled_on(tb, (0, 1, 2))


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_ldpc_bound(parameters):
    run_ldpc(__file__, parameters)
