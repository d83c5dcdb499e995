import cocotb
import pytest

from dv.tests.top.tb import BUILDS, SWEEP, Bench, build_id, run_top


@cocotb.test()
async def block_lengths(dut):
    tb = await Bench.create(dut, "block_lengths")

    cases = [(40, 2.0), (41, 2.0), (1000, 1.0), (6144, 0.8)]
    if SWEEP:
        cases += [(48, 2.0), (127, 1.6), (128, 1.6), (129, 1.6), (2047, 0.9), (5000, 0.8)]

    # lengths alternate between the tables, so one loads while the other decodes
    users = {0: [], 1: []}
    for index, (block_len, ebn0_db) in enumerate(cases):
        sel = index % 2
        await tb.wait_jobs(users[sel])
        await tb.load_random_table(sel, block_len)
        users[sel] = [
            await tb.run_job(ebn0_db, block_len, table_sel=sel, terminated=terminated, soft_en=terminated, stab_en=True)
            for terminated in (True, False)
        ]

    halves = tb.halves_of(tb.status_order)
    assert max(halves) >= 7, f"no block needed several iterations (halves {halves})"
    await tb.finish()


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_blocks(parameters):
    run_top(__file__, parameters)
