import cocotb
import pytest

from dv.tests.top.tb import BUILDS, IRQ_TBL_DONE, Reg, Bench, build_id, run_top

VALID_BOTH = 0b11
LOCKED_1 = 1 << 5


@cocotb.test()
async def both_tables(dut):
    tb = await Bench.create(dut, "both_tables", in_gaps=0.1, out_gaps=0.2)

    await tb.load_random_table(0, 1000)
    assert await tb.read(Reg.IRQ_STATUS) & IRQ_TBL_DONE, "TBL_DONE not raised by a table load"
    await tb.write(Reg.IRQ_STATUS, IRQ_TBL_DONE)
    await tb.load_random_table(1, 577)
    await tb.expect_reg(Reg.TBL_STATUS, VALID_BOTH)
    await tb.expect_reg(Reg.TBL_LEN0, 1000)
    await tb.expect_reg(Reg.TBL_LEN1, 577)

    # a pushed job locks its table, so a reload is refused until it completes
    block = tb.block(tb.new_job(577, table_sel=1, soft_en=True, stab_en=True), 1.5)
    held = await tb.submit(block, send=False)
    await tb.expect_reg(Reg.TBL_STATUS, VALID_BOTH | LOCKED_1)
    await tb.write(Reg.TBL_OPEN, 1 | 577 << 16, error=True)
    await tb.send(held, block)

    first = []
    for sel, block_len in [(0, 1000), (1, 577), (0, 1000), (1, 577)]:
        first.append(await tb.run_job(1.3, block_len, table_sel=sel, soft_en=sel == 0, stab_en=True))

    # table 1 jobs still run in push order while table 0 is reloaded
    later = [await tb.run_job(1.0, 577, table_sel=1, stab_en=True, iter_cap=8) for _ in range(2)]
    await tb.wait_jobs([record for record in first if record.job.table_sel == 0])
    await tb.load_random_table(0, 2000)
    for terminated in (True, False):
        await tb.run_job(1.0, 2000, table_sel=0, terminated=terminated, soft_en=True, stab_en=True)

    await tb.wait_jobs(later)
    await tb.finish()
    await tb.expect_reg(Reg.TBL_STATUS, VALID_BOTH)
    await tb.expect_reg(Reg.TBL_LEN0, 2000)


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_tables(parameters):
    run_top(__file__, parameters)
