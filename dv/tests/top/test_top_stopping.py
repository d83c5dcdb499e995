import cocotb
import pytest

from dv.tests.top.tb import BUILDS, Bench, build_id, run_top

CONVERGED = 0
CAP_REACHED = 1


@cocotb.test()
async def soft_output_and_stability(dut):
    tb = await Bench.create(dut, "soft_output_and_stability", out_gaps=0.3)
    await tb.load_random_table(0, 512)

    records = []
    for stab_en in (True, False):
        for soft_en in (True, False):
            for ebn0_db in (1.2, 2.0):
                records.append(await tb.run_job(ebn0_db, 512, soft_en=soft_en, stab_en=stab_en))

    stable = [record for record in records if record.job.stab_en]
    assert CONVERGED in tb.results_of(stable), "no job stopped early on stability"
    for record, halves in zip(records, tb.halves_of(records)):
        if not record.job.stab_en:
            assert halves == 2 * record.job.iter_cap + 1, f"model ran {halves} halves without stopping"
    await tb.finish()


@cocotb.test()
async def iteration_caps(dut):
    tb = await Bench.create(dut, "iteration_caps")
    await tb.load_random_table(1, 256)

    cases = [(1, False, 2.0), (15, False, 2.0), (1, True, 4.0), (15, True, -1.0)]
    records = [
        await tb.run_job(ebn0_db, 256, table_sel=1, iter_cap=cap, stab_en=stab_en, soft_en=cap == 15)
        for cap, stab_en, ebn0_db in cases
    ]

    # without a stop a cap of N runs 2N+1 halves, and every stop comes after half 2 at the earliest
    for record, halves, result in zip(records, tb.halves_of(records), tb.results_of(records)):
        cap = record.job.iter_cap
        if not record.job.stab_en or result == CAP_REACHED:
            assert (halves, result) == (2 * cap + 1, CAP_REACHED), f"cap {cap}: model gave {halves} halves, result {result}"
        else:
            assert halves >= 3
    await tb.finish()


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_stopping(parameters):
    run_top(__file__, parameters)
