import cocotb
import pytest

from dv.tests.top.tb import BUILDS, SWEEP, Bench, build_id, mask_of, run_top

# keep bits per entry: 1 = x, 2 = z1, 4 = z2
PATTERNS = {
    "rate 1/3": (1, [7], 1.0),
    "rate 1/2, z1 and z2 alternating": (2, [3, 5], 3.0),
    "period 5, x dropped once": (5, [7, 3, 1, 5, 6], 3.0),
    "period 3, junk past the period": (3, [3, 5, 6] + [7, 0, 5, 2, 1, 4, 6, 3, 7, 7, 1, 0, 2], 3.0),
    "period 16": (16, [5, 3, 6, 3, 7, 6, 7, 6, 6, 5, 1, 7, 4, 7, 2, 6], 3.5),
}


@cocotb.test()
async def puncturing_patterns(dut):
    tb = await Bench.create(dut, "puncturing_patterns", in_gaps=0.1)
    await tb.load_random_table(0, 1000)

    repeats = 3 if SWEEP else 1
    for _ in range(repeats):
        for index, (period, entries, ebn0_db) in enumerate(PATTERNS.values()):
            await tb.run_job(
                ebn0_db,
                1000,
                punct_period=period,
                punct_mask=mask_of(entries),
                terminated=index % 2 == 0,
                soft_en=True,
                stab_en=True,
            )

    results = tb.results_of(tb.status_order)
    assert results.count(0) >= len(results) // 2, f"too few blocks converged to be a useful check (results {results})"
    await tb.finish()


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_puncture(parameters):
    run_top(__file__, parameters)
