import cocotb
import pytest

from dv.tests.top.tb import BUILDS, Bench, build_id, run_top

LONGEST = 16384


@cocotb.test()
async def longest_block(dut):
    tb = await Bench.create(dut, "longest_block", in_gaps=0.2, out_gaps=0.3)
    assert tb.params.max_block_len == LONGEST

    await tb.load_random_table(1, LONGEST)
    for terminated in (True, False):
        await tb.run_job(0.7, LONGEST, table_sel=1, terminated=terminated, soft_en=terminated, stab_en=True)

    halves = tb.halves_of(tb.status_order)
    assert max(halves) >= 5, f"no block needed several iterations (halves {halves})"
    await tb.finish()


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_long(parameters):
    run_top(__file__, parameters)
