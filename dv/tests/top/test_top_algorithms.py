import cocotb
import pytest

from dv.tests.top.tb import BUILDS, SWEEP, Bench, build_id, run_top

LOG_MAP = 0
MAX_LOG = 1


@cocotb.test()
async def algorithms_and_scales(dut):
    tb = await Bench.create(dut, "algorithms_and_scales")
    await tb.load_random_table(0, 1000)

    cases = [(algorithm, scale, 1.2) for algorithm in (LOG_MAP, MAX_LOG) for scale in (16, 12, 11)]
    # a low SNR runs each algorithm to the cap with stopping on
    cases += [(LOG_MAP, 11, 0.2), (MAX_LOG, 12, 0.2)]
    if SWEEP:
        cases += [(algorithm, scale, 0.9) for algorithm in (LOG_MAP, MAX_LOG) for scale in (1, 8, 13, 15, 16)]

    for index, (algorithm, scale, ebn0_db) in enumerate(cases):
        await tb.run_job(
            ebn0_db,
            1000,
            algorithm=algorithm,
            ext_scale=scale,
            iter_cap=4 if ebn0_db < 0.5 else 6,
            terminated=index % 3 != 2,
            soft_en=True,
            stab_en=True,
        )

    results = tb.results_of(tb.status_order)
    assert 0 in results and 1 in results, f"results {results} do not cover both convergence and the cap"
    await tb.finish()


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_algorithms(parameters):
    run_top(__file__, parameters)
