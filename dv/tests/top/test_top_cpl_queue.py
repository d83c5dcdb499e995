import cocotb
import pytest
from cocotb.triggers import ClockCycles

from dv.tests.top.tb import BUILDS, build_id
from dv.tests.top.tb_periph import ABORTED, PeriphBench, Reg, run_periph
from dv.tests.top.test_top_queues import DEPTH, LENGTH, short_job, status_word, wait_status

WATCHDOG_US = 800


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def completion_queue_full(dut):
    tb = await PeriphBench.create(dut, "completion_queue_full", auto_pop=False, out_gaps=0.3)
    await tb.load_random(0, LENGTH)

    jobs = [short_job(tb, soft_en=True) for _ in range(DEPTH + 2)]
    for item in jobs:
        await tb.submit_job(item, 3.0)

    # nothing is popped, so the queue fills and two completions wait
    await wait_status(tb, status_word(0, DEPTH, True), cycles=sum(tb.bound(item) for item in jobs))
    await ClockCycles(dut.clk_i, 3000)
    await tb.expect_reg(Reg.STATUS, status_word(0, DEPTH, True))

    # an aborted queued job keeps its place while its record waits for room
    anchor, queued = short_job(tb), short_job(tb)
    await tb.push(anchor)
    await tb.push(queued)
    await ClockCycles(dut.clk_i, 20)
    before = await tb.read(Reg.STATUS)
    assert before == status_word(1, DEPTH, True), f"STATUS reads {before:#x} with one job queued"
    await tb.abort(queued.tag)
    await ClockCycles(dut.clk_i, 20)
    after = await tb.read(Reg.STATUS)

    # the rest still runs, so a wrong count is reported together with the records
    tb.send(tb.block_of(anchor, 3.0))
    await tb.settle()
    tags = [item.tag for item in jobs]
    assert [record.tag for record in tb.records if record.tag in tags] == tags
    assert tb.record_of(queued.tag).result == ABORTED
    await tb.finish()
    assert after == before, f"STATUS reads {after:#x} after the abort, {before:#x} before"


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_cpl_queue(parameters):
    run_periph(__file__, parameters)
