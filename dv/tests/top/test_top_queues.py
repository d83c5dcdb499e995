import cocotb
import pytest
from cocotb.triggers import ClockCycles

from dv.tests.top.tb import BUILDS, build_id
from dv.tests.top.tb_periph import (
    ABORTED,
    CAP,
    CONFIG_ERROR,
    CONVERGED,
    IRQ_CPL,
    IRQ_STRAY,
    IRQ_TBL_DONE,
    TABLE_ERROR,
    PeriphBench,
    Reg,
    beat,
    crc_appended,
    run_periph,
)

LENGTH = 40
DEPTH = 16
WATCHDOG_US = 800


def status_word(queued, records, unfinished):
    return queued | records << 5 | int(unfinished) << 10


def short_job(tb, **fields):
    fields.setdefault("stab_en", True)
    fields.setdefault("iter_cap", 3)
    return tb.job(LENGTH, **fields)


async def wait_status(tb, expected, cycles=50000):
    for _ in range(cycles // 100):
        status = await tb.read(Reg.STATUS)
        if status == expected:
            return
        await ClockCycles(tb.dut.clk_i, 100)
    raise AssertionError(f"STATUS reads {status:#x}, expected {expected:#x} within {cycles} cycles")


async def irq_level(tb):
    await ClockCycles(tb.dut.clk_i, 4)
    return int(tb.dut.irq_o.value)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def descriptor_queue_full(dut):
    tb = await PeriphBench.create(dut, "descriptor_queue_full")
    await tb.load_random(0, LENGTH)

    # one job awaits its packet and sixteen wait in the queue
    jobs = []
    for count in range(DEPTH + 1):
        jobs.append(short_job(tb, soft_en=count % 2 == 0))
        await tb.push(jobs[-1])
    await tb.expect_reg(Reg.STATUS, status_word(DEPTH, 0, True))

    # refused when full, and nothing is queued
    await tb.push(short_job(tb), refused=True)
    await tb.expect_reg(Reg.STATUS, status_word(DEPTH, 0, True))

    for item in jobs:
        tb.send(tb.block_of(item, 3.0))
    await tb.settle()

    # room again once jobs have been taken
    await tb.submit_job(short_job(tb), 3.0)
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def irq_causes(dut):
    tb = await PeriphBench.create(dut, "irq_causes", auto_pop=False)

    # TBL_DONE and STRAY are sticky, CPL follows the completion queue
    await tb.load_random(0, LENGTH)
    tb.send_idle_strays([beat(0x33, tlast=1)])
    await tb.wait_input()
    await tb.write(Reg.IRQ_STATUS, 0)
    await tb.expect_reg(Reg.IRQ_STATUS, IRQ_STRAY | IRQ_TBL_DONE)
    item = short_job(tb)
    await tb.submit_job(item, 3.0)
    await wait_status(tb, status_word(0, 1, False))
    causes = IRQ_CPL | IRQ_STRAY | IRQ_TBL_DONE
    await tb.expect_reg(Reg.IRQ_STATUS, causes)

    # irq_o is the OR of the enabled causes
    for enables in range(8):
        await tb.write(Reg.IRQ_ENABLE, enables)
        assert await irq_level(tb) == int(bool(enables & causes)), f"irq_o wrong with IRQ_ENABLE {enables:#x}"

    # each sticky cause clears on its own with a write of 1, CPL only by popping
    await tb.write(Reg.IRQ_ENABLE, IRQ_TBL_DONE)
    await tb.write(Reg.IRQ_STATUS, IRQ_TBL_DONE | IRQ_CPL)
    causes &= ~IRQ_TBL_DONE
    await tb.expect_reg(Reg.IRQ_STATUS, causes)
    assert await irq_level(tb) == 0

    await tb.write(Reg.IRQ_ENABLE, IRQ_STRAY)
    assert await irq_level(tb) == 1
    await tb.write(Reg.IRQ_STATUS, IRQ_STRAY)
    causes &= ~IRQ_STRAY
    tb.model.irq_stray = False
    await tb.expect_reg(Reg.IRQ_STATUS, causes)
    assert await irq_level(tb) == 0

    await tb.write(Reg.IRQ_ENABLE, IRQ_CPL)
    assert await irq_level(tb) == 1
    await tb.pop_all()
    await tb.expect_reg(Reg.IRQ_STATUS, 0)
    assert await irq_level(tb) == 0

    # a new table load raises TBL_DONE again, even one that closes invalid
    await tb.write(Reg.IRQ_ENABLE, IRQ_TBL_DONE)
    await tb.load(1, [0] * LENGTH)
    await tb.expect_reg(Reg.IRQ_STATUS, IRQ_TBL_DONE)
    assert await irq_level(tb) == 1
    await tb.write(Reg.IRQ_STATUS, IRQ_TBL_DONE)
    assert await irq_level(tb) == 0
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def status_fields(dut):
    tb = await PeriphBench.create(dut, "status_fields")
    await tb.load_random(0, LENGTH)
    await tb.load_random(1, 128)

    # every field of CPL0 and CPL1 set at least once by a real job
    message = tb.rng("message").integers(0, 2, 128 - 16)
    crc = dict(crc_en=True, crc_degree=16, crc_poly=0x1021, crc_init=0xFFFF)
    converged = tb.job(128, table_sel=1, soft_en=True, **crc)
    await tb.submit_job(converged, 3.0, u=crc_appended(message, 16, 0x1021, 0xFFFF))
    capped = short_job(tb, stab_en=False, iter_cap=2, rescale=3, crc_en=True, crc_degree=8, crc_poly=0x07)
    await tb.submit_job(capped, 1.0)
    short = short_job(tb)
    await tb.push(short)
    beats = tb.block_of(short, 3.0)
    tb.send(beats[:-2] + [beat(short.tag, tlast=1, data=0)])
    queued_abort, after = short_job(tb), short_job(tb)
    failed = short_job(tb, iter_cap=0)
    tableless = tb.job(LENGTH + 8)
    for item in (queued_abort, after, failed, tableless):
        await tb.push(item)
    await tb.abort(queued_abort.tag)
    tb.send(tb.block_of(after, 3.0))
    await tb.finish()

    records = {record.tag: record for record in tb.records}
    assert records[converged.tag].result == CONVERGED and records[converged.tag].crc_pass
    assert records[capped.tag].result == CAP and records[capped.tag].saturated > 0
    assert records[short.tag].length_error and records[short.tag].erased > 0
    assert records[queued_abort.tag].result == ABORTED
    assert records[failed.tag].result == CONFIG_ERROR
    assert records[tableless.tag].result == TABLE_ERROR
    assert max(record.halves for record in tb.records) > 1


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_queues(parameters):
    run_periph(__file__, parameters)
