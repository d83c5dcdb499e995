import cocotb

from dv.tests.top.tb import SWEEP, Bench, Reg, config_value, random_table
from dv.tests.top.tb_multi import fast_table_load, labelled_seed, one_bank_table, run_multi

LOG_MAP = 0
MAX_LOG = 1

RANDOM = "random"
BANK_WINDOW = "one bank for a window"
BANK_HALF = "one bank for the half"


def table_for(tb, kind, block_len, index):
    seed = labelled_seed(tb, kind, block_len, index)
    if kind == RANDOM:
        return random_table(block_len, seed)
    return one_bank_table(block_len, seed, whole_half=kind == BANK_HALF, params=tb.params)


async def run_plan(tb, plan):
    # the two tables alternate, so one loads while the other's jobs decode
    users = {0: [], 1: []}
    for index, (block_len, kind, jobs) in enumerate(plan):
        sel = index % 2
        await tb.wait_jobs(users[sel])
        await fast_table_load(tb, sel, table_for(tb, kind, block_len, index))
        users[sel] = []
        for terminated, algorithm, ebn0_db, stab_en in jobs:
            record = await tb.run_job(
                ebn0_db,
                block_len,
                table_sel=sel,
                terminated=terminated,
                algorithm=algorithm,
                iter_cap=6,
                soft_en=True,
                stab_en=stab_en,
            )
            users[sel].append(record)
            tb.log.info("%s, %s table, %d halves expected", record.name, kind, tb.halves_of([record])[0])


def both_ends(ebn0_db, stab_en=True):
    return [(True, LOG_MAP, ebn0_db, stab_en), (False, MAX_LOG, ebn0_db, stab_en)]


@cocotb.test()
async def short_blocks(dut):
    tb = await Bench.create(dut, "short_blocks", in_gaps=0.1, out_gaps=0.2)
    assert tb.params.num_engines == 8
    await tb.expect_reg(Reg.CONFIG, config_value(tb.params))

    plan = []
    for block_len, ebn0_db in ((40, 2.5), (200, 1.5), (1000, 1.0)):
        plan += [
            (block_len, RANDOM, both_ends(ebn0_db) + [(True, MAX_LOG, ebn0_db - 0.8, False)]),
            (block_len, BANK_WINDOW, both_ends(ebn0_db)),
            (block_len, BANK_HALF, both_ends(ebn0_db, stab_en=False)),
        ]
    await run_plan(tb, plan)

    halves = tb.halves_of(tb.status_order)
    assert max(halves) == 13 and min(halves) < 13, f"halves {halves} miss either the cap or an early stop"
    await tb.finish()


@cocotb.test()
async def long_blocks(dut):
    tb = await Bench.create(dut, "long_blocks")

    plan = [
        (6143, RANDOM, both_ends(0.9)),
        (6143, BANK_WINDOW, both_ends(0.9)[::-1]),
        (16383, BANK_WINDOW, both_ends(0.8)),
        (16384, RANDOM, both_ends(0.8)[::-1]),
        (16384, BANK_HALF, [(True, MAX_LOG, 0.9, True)]),
    ]
    if SWEEP:
        plan += [
            (16383, RANDOM, both_ends(0.7, stab_en=False)),
            (16383, BANK_HALF, both_ends(0.8)),
            (16384, BANK_WINDOW, both_ends(0.8)),
            (16384, BANK_HALF, [(False, LOG_MAP, 0.6, False)]),
        ]
    await run_plan(tb, plan)
    await tb.finish()


# the last segment is one step short of S
@cocotb.test()
async def one_bank_ragged_segment(dut):
    tb = await Bench.create(dut, "one_bank_ragged_segment")
    await run_plan(tb, [(6143, BANK_HALF, [(False, MAX_LOG, 0.9, True), (True, LOG_MAP, 0.9, True)])])
    await tb.finish()


def test_top_engines8():
    run_multi(__file__, {"NUM_ENGINES": 8})
