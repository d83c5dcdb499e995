import random

import cocotb
import pytest

from dv.tests.top.tb import BUILDS, SWEEP, Bench, build_id, run_top


async def random_jobs(tb, count, lengths, soft=None):
    rng = random.Random(tb.test_seed * 1000 + tb.base_seed)
    for _ in range(count):
        sel = rng.randrange(2)
        await tb.run_job(
            rng.uniform(1.5, 3.0),
            lengths[sel],
            table_sel=sel,
            terminated=rng.random() < 0.5,
            algorithm=rng.randrange(2),
            ext_scale=rng.choice([16, 12, 11]),
            iter_cap=rng.randint(2, 6),
            soft_en=rng.random() < 0.6 if soft is None else soft,
            stab_en=rng.random() < 0.8,
        )


async def run_case(dut, name, count, lengths, soft=None, **gaps):
    tb = await Bench.create(dut, name, **gaps)
    for sel, length in enumerate(lengths):
        await tb.load_random_table(sel, length)
    await random_jobs(tb, count * (4 if SWEEP else 1), lengths, soft)
    await tb.finish()


@cocotb.test()
async def back_to_back(dut):
    await run_case(dut, "back_to_back", 12, (200, 129), in_gaps=0.3, out_gaps=0.5, out_stalls=0.01)


@cocotb.test()
async def output_stalls(dut):
    await run_case(dut, "output_stalls", 6, (129, 40), soft=True, out_gaps=0.8, out_stalls=0.02)


@cocotb.test()
async def input_starved(dut):
    await run_case(dut, "input_starved", 5, (41, 300), in_gaps=0.85, in_stalls=0.02)


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_backpressure(parameters):
    run_top(__file__, parameters)
