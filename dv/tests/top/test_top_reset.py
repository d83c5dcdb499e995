import cocotb
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

from dv.tests.top.tb import BUILDS, build_id
from dv.tests.top.tb_periph import PeriphBench, Reg, run_periph

LENGTH = 96
WATCHDOG_US = 800


async def bench(dut, name, **options):
    tb = await PeriphBench.create(dut, name, **options)
    await tb.load_random(0, LENGTH)
    await tb.load_random(1, 300)
    return tb


async def clean_after_reset(tb):
    await tb.check_after_reset()
    await tb.load_random(0, LENGTH)
    for index in range(2):
        job = tb.job(LENGTH, stab_en=True, soft_en=True, terminated=index == 0)
        await tb.submit_job(job, 2.5)
    await tb.finish()


def long_job(tb, **fields):
    return tb.job(300, table_sel=1, iter_cap=15, soft_en=True, **fields)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_idle(dut):
    tb = await bench(dut, "reset_idle")
    await tb.write(Reg.IRQ_ENABLE, 0x7)
    await tb.write(Reg.DESC1, 0x12345678)
    await tb.reset_now()
    await ClockCycles(dut.clk_i, 4)
    await tb.expect_reg(Reg.IRQ_ENABLE, 0x1)
    await tb.expect_reg(Reg.TBL_LEN0, 0)
    await clean_after_reset(tb)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_during_input(dut):
    tb = await bench(dut, "reset_during_input", in_gaps=0.3)
    first, second = tb.job(LENGTH, soft_en=True), tb.job(LENGTH)
    await tb.push(first)
    await tb.push(second)
    beats = tb.block_of(first, 2.5)
    tb.send(beats)
    while tb.beats_taken < len(beats) // 2:
        await RisingEdge(dut.clk_i)
    await tb.reset_now()

    # the tail of the old packet is discarded until a first beat
    tb.send_idle_strays(beats[len(beats) // 2 + 2 :])
    await tb.wait_input()
    await tb.check_stray()
    await tb.clear_stray()
    await clean_after_reset(tb)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_during_output(dut):
    tb = await bench(dut, "reset_during_output")
    job = long_job(tb, stab_en=True)
    await tb.submit_job(job, 3.0)
    await tb.wait_record(job.tag, cycles=tb.budget([job]))

    # a soft packet is stalled part way and then cut by the reset
    other = tb.job(300, table_sel=1, soft_en=True, iter_cap=2)
    await tb.submit_job(other, 3.0)
    while not tb.partial:
        await RisingEdge(dut.clk_i)
    tb.sink_stalled = True
    await ClockCycles(dut.clk_i, 50)
    assert tb.partial and not tb.received
    await tb.reset_now()
    tb.sink_stalled = False
    await clean_after_reset(tb)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_during_table_load(dut):
    tb = await bench(dut, "reset_during_table_load")
    pi = tb.rng("table").permutation(LENGTH)
    await tb.open_table(1, LENGTH)
    await tb.table_data(pi[:20])
    await tb.reset_now()

    # the abandoned load leaves both tables invalid and no load open
    await tb.expect_reg(Reg.TBL_STATUS, 0)
    await tb.write(Reg.TBL_DATA, 0x00010000, error=True)
    await clean_after_reset(tb)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def reset_during_decoding(dut):
    tb = await bench(dut, "reset_during_decoding", out_gaps=0.3)
    victim, behind = long_job(tb), tb.job(LENGTH, stab_en=True)
    await tb.submit_job(victim, 1.0)
    await tb.submit_job(behind, 2.5)
    queued = tb.job(LENGTH)
    await tb.push(queued)
    await tb.wait_input()
    await ClockCycles(dut.clk_i, 3000)
    assert not tb.records
    await tb.reset_now()

    # nothing of the three jobs may come out after the reset
    await ClockCycles(dut.clk_i, 2000)
    assert not tb.records and not tb.received and not tb.partial
    await clean_after_reset(tb)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_and_reset_while_table_loads(dut):
    tb = await bench(dut, "abort_and_reset_while_table_loads", out_gaps=0.3)
    pi = tb.rng("reload").permutation(200)

    # jobs decode on table 0 while table 1 reloads, and the decoding job is aborted mid-load
    victim, follower = tb.job(LENGTH, iter_cap=15), tb.job(LENGTH, stab_en=True, soft_en=True)
    await tb.submit_job(victim, 0.0)
    await tb.submit_job(follower, 2.5)
    await tb.wait_input()
    await tb.open_table(1, len(pi))
    await tb.table_data(pi[:60])
    await tb.abort(victim.tag, decoding=True)
    await tb.table_data(pi[60:])
    await tb.wait_table(1)
    tb.model_table(1, pi)
    await tb.wait_record(victim.tag)
    await tb.wait_record(follower.tag)
    reloaded = await tb.submit_job(tb.job(len(pi), table_sel=1, stab_en=True), 2.5)
    await tb.wait_record(reloaded.tag)

    # a second reload is cut by reset while another job decodes on table 0
    await tb.submit_job(tb.job(LENGTH, iter_cap=15), 0.0)
    await tb.wait_input()
    await tb.open_table(1, len(pi))
    await tb.table_data(pi[:40])
    await tb.reset_now()
    await ClockCycles(dut.clk_i, 2000)
    assert not tb.records and not tb.received and not tb.partial
    await clean_after_reset(tb)


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_reset(parameters):
    run_periph(__file__, parameters)
