import random

import cocotb
import pytest
from cocotb.triggers import ClockCycles

from dv.tests.top.tb import BUILDS, ID_VALUE, IRQ_CPL, IRQ_TBL_DONE, Reg, Bench, build_id, config_value, run_top

WRITE_ONLY = [Reg.ABORT, Reg.TAG_RELEASE, Reg.PUSH, Reg.CPL_POP, Reg.TBL_OPEN, Reg.TBL_DATA]
UNMAPPED = [0x038, 0x03C, 0x044, 0x048, 0x04C, 0x05C, 0x078, 0x07C, 0x0FC, 0x100, 0x400, 0x800, 0xFFC]
UNALIGNED = [0x001, 0x002, 0x003, 0x022, 0x041, 0x066]


def reset_values(params):
    values = {
        Reg.ID: ID_VALUE,
        Reg.CONFIG: config_value(params),
        Reg.STATUS: 0,
        Reg.IRQ_STATUS: 0,
        Reg.IRQ_ENABLE: 0,
        Reg.STRAY_COUNT: 0,
        Reg.CPL0: 0,
        Reg.CPL1: 0,
        Reg.TBL_STATUS: 0,
        Reg.TBL_LEN0: 0,
        Reg.TBL_LEN1: 0,
    }
    values.update({Reg.DESC0 + 4 * index: 0 for index in range(6)})
    values.update({reg: 0 for reg in WRITE_ONLY})
    return values


async def check_reset_values(tb):
    for address, value in reset_values(tb.params).items():
        await tb.expect_reg(address, value)


@cocotb.test()
async def identity_and_reset_values(dut):
    tb = await Bench.create(dut, "identity_and_reset_values", collect=False)
    await check_reset_values(tb)
    assert int(dut.irq_o.value) == 0


@cocotb.test()
async def staging_registers(dut):
    tb = await Bench.create(dut, "staging_registers", collect=False)
    rng = random.Random(tb.base_seed)

    # descriptor words, reserved bits kept at 0
    masks = [0xFFFFFFFF, 0xFF1FFFFF, 0xFFFFFFFF, 0x0000FFFF, 0xFFFFFFFF, 0xFFFFFFFF]
    for _ in range(3):
        words = [rng.getrandbits(32) & mask for mask in masks]
        for index, word in enumerate(words):
            await tb.write(Reg.DESC0 + 4 * index, word)
        for index, word in enumerate(words):
            await tb.expect_reg(Reg.DESC0 + 4 * index, word)

    for enables in (0x7, 0x5, 0x2, 0x0):
        await tb.write(Reg.IRQ_ENABLE, enables)
        await tb.expect_reg(Reg.IRQ_ENABLE, enables, mask=0x7)

    # read-only registers keep their value when written
    await tb.write(Reg.ID, 0)
    await tb.write(Reg.CONFIG, 0)
    await tb.write(Reg.TBL_LEN0, 0x1234)
    await tb.expect_reg(Reg.ID, ID_VALUE)
    await tb.expect_reg(Reg.CONFIG, config_value(tb.params))
    await tb.expect_reg(Reg.TBL_LEN0, 0)

    await tb.write(Reg.STRAY_COUNT, 0xFFFF)
    await tb.expect_reg(Reg.STRAY_COUNT, 0)

    # a reset returns the staging registers to 0
    await tb.write(Reg.DESC1, 0x00001234)
    await tb.write(Reg.IRQ_ENABLE, 0x7)
    await tb.reset()
    await check_reset_values(tb)


@cocotb.test()
async def unmapped_addresses(dut):
    tb = await Bench.create(dut, "unmapped_addresses", collect=False)

    for address in UNMAPPED + UNALIGNED:
        await tb.read(address, error=True)
        await tb.write(address, 0xFFFFFFFF, error=True)

    # refused accesses leave every register untouched
    await check_reset_values(tb)
    assert int(dut.irq_o.value) == 0


@cocotb.test()
async def refused_commands(dut):
    tb = await Bench.create(dut, "refused_commands", collect=False)
    limit = tb.params.max_block_len

    await tb.write(Reg.CPL_POP, 1, error=True)
    await tb.write(Reg.TBL_DATA, 0x00010000, error=True)
    for length in (0, 39, limit + 1, 0x7FFF):
        await tb.write(Reg.TBL_OPEN, length << 16, error=True)
        await tb.write(Reg.TBL_OPEN, 1 | length << 16, error=True)
    await check_reset_values(tb)


@cocotb.test()
async def completion_queue_and_irq(dut):
    tb = await Bench.create(dut, "completion_queue_and_irq", collect=False)
    tb.start_packet_checks()

    await tb.load_random_table(0, 40)
    assert await tb.read(Reg.IRQ_STATUS) & IRQ_TBL_DONE, "TBL_DONE not raised by a table load"
    await tb.write(Reg.IRQ_STATUS, IRQ_TBL_DONE)
    await tb.expect_reg(Reg.IRQ_STATUS, 0)

    records = [await tb.run_job(3.0, 40, soft_en=True) for _ in range(2)]

    # both records wait in the queue while irq_o is masked
    for _ in range(200):
        status = await tb.read(Reg.STATUS)
        if status == 2 << 5:
            break
        await ClockCycles(dut.clk_i, max(record.bound for record in records) // 200)
    else:
        raise AssertionError(f"STATUS reads {status:#x}, expected two completion records and no unfinished job")
    await tb.expect_reg(Reg.IRQ_STATUS, IRQ_CPL)
    assert int(dut.irq_o.value) == 0, "irq_o high with every cause masked"

    await tb.write(Reg.IRQ_ENABLE, IRQ_CPL)
    await ClockCycles(dut.clk_i, 4)
    assert int(dut.irq_o.value) == 1, "irq_o low with CPL set and enabled"

    # CPL is read only, so a write of 1 leaves it set
    await tb.write(Reg.IRQ_STATUS, IRQ_CPL)
    await tb.expect_reg(Reg.IRQ_STATUS, IRQ_CPL)

    for index in range(len(records)):
        cpl0, cpl1 = await tb.pop_completion()
        tb.check_status(cpl0, cpl1)
        await tb.expect_reg(Reg.STATUS, (1 - index) << 5)

    await ClockCycles(dut.clk_i, 4)
    assert int(dut.irq_o.value) == 0, "irq_o high with the completion queue empty"
    await tb.expect_reg(Reg.IRQ_STATUS, 0)
    await tb.expect_reg(Reg.CPL0, 0)
    await tb.expect_reg(Reg.CPL1, 0)
    await tb.write(Reg.CPL_POP, 1, error=True)
    await tb.finish()


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_registers(parameters):
    run_top(__file__, parameters)
