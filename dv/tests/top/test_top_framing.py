import cocotb
import pytest
from cocotb.triggers import ClockCycles

from dv.tests.top.tb import BUILDS, build_id
from dv.tests.top.tb_periph import IRQ_STRAY, PeriphBench, Reg, beat, run_periph

LENGTHS = (120, 64)
WATCHDOG_US = 400


async def bench(dut, name, auto_pop=True, **gaps):
    tb = await PeriphBench.create(dut, name, auto_pop=auto_pop, **gaps)
    for sel, length in enumerate(LENGTHS):
        await tb.load_random(sel, length)
    return tb


def job(tb, sel=0, **fields):
    fields.setdefault("stab_en", True)
    fields.setdefault("soft_en", True)
    return tb.job(LENGTHS[sel], table_sel=sel, **fields)


def retagged(beats, **changes):
    return [beat(changes.get("tid", b.tid), changes.get("tuser", b.tuser), changes.get("tlast", b.tlast), b.tdata) for b in beats]


async def clean_jobs(tb, count=2):
    for index in range(count):
        await tb.submit_job(job(tb, index % 2, terminated=index % 2 == 0), 2.5)


async def close(tb, strays_expected=True):
    await tb.wait_input()
    await tb.check_stray()
    assert tb.model.stray_count > 0 or not strays_expected, "the case produced no stray beat"
    await clean_jobs(tb)
    await tb.finish()
    await tb.check_stray()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def short_packet(dut):
    tb = await bench(dut, "short_packet", in_gaps=0.2)
    first, second = job(tb), job(tb, 1)
    await tb.push(first)
    await tb.push(second)

    # TLAST is lost and the packet stops halfway, so the next first beat ends it
    beats = tb.block_of(first, 2.5)
    tb.send(retagged(beats[: len(beats) // 2], tlast=0))
    tb.send(tb.block_of(second, 2.5))
    await close(tb, strays_expected=False)
    assert tb.record_of(first.tag).length_error and not tb.record_of(second.tag).length_error


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def missing_tlast(dut):
    tb = await bench(dut, "missing_tlast")
    jobs = [job(tb), job(tb, 1), job(tb)]
    for item in jobs:
        await tb.push(item)

    # full length without TLAST, straight into the next packet
    tb.send(retagged(tb.block_of(jobs[0], 2.5), tlast=0))

    # full length without TLAST, then beats of any TID up to a TLAST are discarded
    tb.send(retagged(tb.block_of(jobs[1], 2.5), tlast=0))
    tb.send([beat(jobs[1].tag, data=1), beat(0x77, data=2), beat(jobs[2].tag, data=3), beat(0x55, tlast=1, data=4)])
    tb.send(tb.block_of(jobs[2], 2.5))
    await close(tb)
    assert [tb.record_of(item.tag).length_error for item in jobs] == [True, True, False]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lost_packet(dut):
    tb = await bench(dut, "lost_packet", in_gaps=0.1)
    jobs = [job(tb, index % 2) for index in range(3)]
    for item in jobs:
        await tb.push(item)

    # the first beat of job 2 shows that the packet of job 1 was lost
    for item in jobs[1:]:
        tb.send(tb.block_of(item, 2.5))
    await close(tb, strays_expected=False)
    lost = tb.record_of(jobs[0].tag)
    assert lost.length_error and lost.erased == 3 * LENGTHS[0] + 16, f"lost packet reported as {lost}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def duplicated_packet(dut):
    tb = await bench(dut, "duplicated_packet")
    jobs = [job(tb), job(tb, 1)]
    for item in jobs:
        await tb.push(item)

    beats = tb.block_of(jobs[0], 2.5)
    tb.send(beats)
    tb.send(beats)
    tb.send(tb.block_of(jobs[1], 2.5))
    await close(tb)
    assert tb.model.stray_count == len(beats)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stray_beats(dut):
    tb = await bench(dut, "stray_beats", in_gaps=0.3)
    jobs = [job(tb, index % 2, terminated=index != 1) for index in range(3)]
    for item in jobs:
        await tb.push(item)

    # between packets any TID, first beats included, and inside a packet only TUSER low
    tb.send([beat(0xEE, data=5), beat(0xEE, tuser=1, data=6), beat(0xEE, tlast=1, data=7)])
    for index, item in enumerate(jobs):
        beats = tb.block_of(item, 2.5)
        middle = len(beats) // 2
        strays = [beat(0xD0 + index, data=0xAB), beat((item.tag + 1) & 0xFF, tlast=1, data=0xCD)]
        tb.send(beats[:middle] + strays + beats[middle:])
        if index < len(jobs) - 1:
            tb.send([beat(0xC0 + index, tuser=1, tlast=1, data=index)])
    await close(tb)
    assert not any(tb.record_of(item.tag).length_error for item in jobs)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def early_tlast(dut):
    tb = await bench(dut, "early_tlast")
    jobs = [job(tb), job(tb, 1)]
    for item in jobs:
        await tb.push(item)

    # TLAST three beats early, and the rest of the packet arrives as strays
    beats = tb.block_of(jobs[0], 2.5)
    cut = len(beats) - 3
    tb.send(beats[: cut - 1] + retagged(beats[cut - 1 : cut], tlast=1) + beats[cut:])
    tb.send(tb.block_of(jobs[1], 2.5))
    await close(tb)
    assert tb.record_of(jobs[0].tag).length_error


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def long_packet(dut):
    tb = await bench(dut, "long_packet", in_gaps=0.2)
    jobs = [job(tb), job(tb, 1), job(tb)]
    for item in jobs:
        await tb.push(item)

    # two beats past the last LLR, TLAST on the second
    beats = tb.block_of(jobs[0], 2.5)
    tb.send(retagged(beats, tlast=0) + [beat(jobs[0].tag, data=-1 & (2**128 - 1)), beat(jobs[0].tag, tlast=1, data=9)])

    # one beat past the last LLR, ended by the next first beat instead of TLAST
    beats = tb.block_of(jobs[1], 2.5)
    tb.send(retagged(beats, tlast=0) + [beat(jobs[1].tag, data=3)])
    tb.send(tb.block_of(jobs[2], 2.5))
    await close(tb)
    assert tb.model.stray_count == 3
    assert [tb.record_of(item.tag).length_error for item in jobs] == [True, True, False]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def stray_count_and_irq(dut):
    tb = await bench(dut, "stray_count_and_irq", auto_pop=False)
    await tb.write(Reg.IRQ_ENABLE, IRQ_STRAY)

    # strays with no job waiting, TUSER low only, since a first beat would be held
    tb.send_idle_strays([beat(0x10 + index, data=index) for index in range(5)])
    await tb.wait_input()
    await tb.check_stray()
    await ClockCycles(dut.clk_i, 4)
    assert int(dut.irq_o.value) == 1, "irq_o low with STRAY set and enabled"

    # STRAY is sticky until written with 1, a write of 0 leaves it
    await tb.write(Reg.IRQ_STATUS, 0)
    await tb.check_stray()
    await tb.clear_stray()
    await tb.check_stray()
    await ClockCycles(dut.clk_i, 4)
    assert int(dut.irq_o.value) == 0, "irq_o high after STRAY was cleared"

    # a first beat with no job queued is held, not counted
    item = job(tb)
    beats = tb.block_of(item, 2.5)
    tb.send(beats)
    assert await tb.input_held(300), "a first beat was taken with no job queued"
    await tb.check_stray()
    await tb.push(item)
    await tb.wait_input()
    await tb.check_stray()

    # count again, then the enable is dropped and irq_o must follow
    tb.send([beat(0x20, data=1), beat(0x21, tlast=1, data=2)])
    extra = job(tb, 1)
    await tb.push(extra)
    tb.send(tb.block_of(extra, 2.5))
    await tb.wait_input()
    await tb.check_stray()
    assert int(dut.irq_o.value) == 1
    await tb.write(Reg.IRQ_ENABLE, 0)
    await ClockCycles(dut.clk_i, 4)
    assert int(dut.irq_o.value) == 0, "irq_o high with every cause masked"
    await close(tb)


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_framing(parameters):
    run_periph(__file__, parameters)
