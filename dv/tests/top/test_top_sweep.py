import cocotb
import pytest

from dv.tests.top.tb import Bench, Reg, build_id, config_value
from dv.tests.top.tb_multi import labelled_seed, one_bank_table, run_multi

SWEEP_BUILDS = [
    {"NUM_ENGINES": 1, "WINDOW_LEN": 64, "LLR_WIDTH": 7, "MAX_BLOCK_LEN": 1024},
    {"NUM_ENGINES": 2, "WINDOW_LEN": 16, "LLR_WIDTH": 5, "MAX_BLOCK_LEN": 1024},
    {"NUM_ENGINES": 4, "WINDOW_LEN": 48, "LLR_WIDTH": 6, "MAX_BLOCK_LEN": 1024},
    {"NUM_ENGINES": 8, "WINDOW_LEN": 64, "LLR_WIDTH": 5, "MAX_BLOCK_LEN": 1024},
    {"NUM_ENGINES": 4, "WINDOW_LEN": 32, "LLR_WIDTH": 8, "MAX_BLOCK_LEN": 2048},
]

LOG_MAP = 0
MAX_LOG = 1


def sweep_lengths(params):
    # a length that leaves the last segment and its last window short
    span = params.num_engines * params.window_len
    ragged = span + span // 2 + 5
    while ragged > 1000:
        ragged -= span
    return [40, ragged, 1000]


@cocotb.test()
async def sweep_blocks(dut):
    tb = await Bench.create(dut, "sweep_blocks", in_gaps=0.1, out_gaps=0.2)
    await tb.expect_reg(Reg.CONFIG, config_value(tb.params))

    # the one-bank table reloads while the random table's jobs decode
    users = {0: [], 1: []}
    for block_len in sweep_lengths(tb.params):
        await tb.wait_jobs(users[0])
        await tb.load_random_table(0, block_len)
        users[0] = [
            await tb.run_job(1.5, block_len, terminated=True, algorithm=LOG_MAP, iter_cap=5, soft_en=True, stab_en=True),
            await tb.run_job(1.0, block_len, terminated=False, algorithm=MAX_LOG, rescale=1, iter_cap=4, soft_en=True),
        ]

        await tb.wait_jobs(users[1])
        pi = one_bank_table(block_len, labelled_seed(tb, "one bank", block_len), whole_half=True, params=tb.params)
        await tb.load_table(1, pi)
        users[1] = [
            await tb.run_job(1.2, block_len, table_sel=1, algorithm=MAX_LOG, rescale=-1, iter_cap=5, soft_en=True),
        ]

    await tb.finish()


@pytest.mark.parametrize("parameters", SWEEP_BUILDS, ids=build_id)
def test_top_sweep(parameters):
    run_multi(__file__, parameters)
