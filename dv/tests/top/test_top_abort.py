import cocotb
import pytest
from cocotb.triggers import ClockCycles

from dv.tests.top.tb import BUILDS, build_id
from dv.tests.top.tb_periph import ABORTED, CAP, CONFIG_ERROR, PeriphBench, Reg, run_periph

SHORT = 64
LONG = 300
WATCHDOG_US = 1500


async def bench(dut, name, **options):
    tb = await PeriphBench.create(dut, name, **options)
    await tb.load_random(0, SHORT)
    await tb.load_random(1, LONG)
    return tb


def short_job(tb, **fields):
    fields.setdefault("stab_en", True)
    fields.setdefault("soft_en", True)
    return tb.job(SHORT, **fields)


def long_job(tb, **fields):
    # a cap of 15 without a stop rule runs all 31 halves
    fields.setdefault("iter_cap", 15)
    return tb.job(LONG, table_sel=1, **fields)


async def clean_jobs(tb, count=2):
    for index in range(count):
        await tb.submit_job(short_job(tb, terminated=index == 0), 2.5)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_queued(dut):
    tb = await bench(dut, "abort_queued")
    waiting, queued, behind = short_job(tb), short_job(tb), short_job(tb)
    for item in (waiting, queued, behind):
        await tb.push(item)

    await tb.abort(queued.tag)
    record = await tb.wait_record(queued.tag)
    assert record.result == ABORTED and record.halves == 0

    # the tag stays reserved until its late packet is discarded
    await tb.push(short_job(tb).replace(tag=queued.tag), refused=True)
    tb.send(tb.block_of(waiting, 2.5))
    tb.send(tb.block_of(queued, 2.5))
    tb.send(tb.block_of(behind, 2.5))
    await tb.wait_input()
    await tb.check_stray()

    # the new job reuses the tag and must decode its own packet
    await tb.submit_job(short_job(tb, terminated=False).replace(tag=queued.tag), 2.5)
    await clean_jobs(tb)
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_loading(dut):
    tb = await bench(dut, "abort_loading", in_gaps=0.2)
    loading, behind = short_job(tb), short_job(tb)
    await tb.push(loading)
    await tb.push(behind)

    beats = tb.block_of(loading, 2.5)
    half = len(beats) // 2
    tb.send(beats[:half])
    await tb.wait_input()
    await ClockCycles(dut.clk_i, 20)
    await tb.abort(loading.tag)
    record = await tb.wait_record(loading.tag)
    assert record.result == ABORTED and not record.length_error and record.erased < 3 * SHORT

    # the rest of the packet is stray, and its TLAST beat ends the reservation
    await tb.push(short_job(tb).replace(tag=loading.tag), refused=True)
    tb.send(beats[half:])
    tb.send(tb.block_of(behind, 2.5))
    await tb.wait_input()
    await tb.check_stray()
    await tb.submit_job(short_job(tb).replace(tag=loading.tag), 2.5)
    await clean_jobs(tb)
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_loaded(dut):
    tb = await bench(dut, "abort_loaded")
    decoding, loaded = long_job(tb), short_job(tb, rescale=3)
    await tb.submit_job(decoding, 1.0)
    await tb.submit_job(loaded, 2.5)
    await tb.wait_input()
    await ClockCycles(dut.clk_i, 50)

    # loaded behind a long decode, so it completes at once with the counts of its packet
    await tb.abort(loaded.tag)
    record = await tb.wait_record(loaded.tag, cycles=2000)
    assert record.result == ABORTED and record.halves == 0 and record.saturated > 0
    assert tb.record_of(decoding.tag) is None, "the abort did not complete ahead of the decoding job"

    # the whole packet was taken, so the tag is free at once
    await tb.submit_job(short_job(tb).replace(tag=loaded.tag), 2.5)
    await clean_jobs(tb)
    await tb.finish()


async def measure_halves(tb):
    # one undisturbed long job gives the length of a half, in cycles
    reference = long_job(tb)
    await tb.submit_job(reference, 1.0)
    await tb.wait_input()
    start = tb.cycle
    record = await tb.wait_record(reference.tag, cycles=tb.budget([reference]))
    assert record.result == CAP and record.halves == 31
    return (tb.cycle - start) / 31


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_decoding(dut):
    tb = await bench(dut, "abort_decoding")
    half = await measure_halves(tb)
    tb.log.info("a half of K=%d takes about %.0f cycles", LONG, half)

    # aim at the middle of a D1 (half 4) and of a D2 (half 7); the spec fixes only the result
    seen = []
    for target in (4.5, 7.5, 0.3):
        victim, follower = long_job(tb, soft_en=True), short_job(tb)
        await tb.submit_job(victim, 1.0)
        await tb.submit_job(follower, 2.5)
        await tb.wait_input()
        await ClockCycles(dut.clk_i, int(target * half))
        await tb.abort(victim.tag, decoding=True)
        record = await tb.wait_record(victim.tag, cycles=int(4 * half) + 2000)
        assert record.result == ABORTED, f"abort {target:.1f} halves into a 31-half job reported {record}"
        assert record.halves < 31 and not record.crc_pass
        seen.append(record.halves)
        await tb.wait_record(follower.tag, cycles=tb.budget([follower]))

    tb.log.info("aborts landed after %s halves", seen)
    await clean_jobs(tb)
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_draining(dut):
    tb = await bench(dut, "abort_draining")
    tb.sink_stalled = True
    draining = long_job(tb, iter_cap=2, soft_en=True)
    await tb.submit_job(draining, 1.0)
    await tb.wait_input()

    # the last half has ended long before, so the abort must leave packet and status alone
    await ClockCycles(dut.clk_i, tb.bound(draining) // 4)
    assert not tb.packets_matched
    await tb.abort(draining.tag, decoding=True)
    await ClockCycles(dut.clk_i, 200)
    tb.sink_stalled = False
    record = await tb.wait_record(draining.tag)
    assert record.result != ABORTED
    await clean_jobs(tb)
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_without_effect(dut):
    tb = await bench(dut, "abort_without_effect")
    jobs = [short_job(tb), short_job(tb, terminated=False), short_job(tb)]
    failed = short_job(tb, ext_scale=0)
    for item in jobs[:2] + [failed] + jobs[2:]:
        await tb.push(item)

    # unknown tags, and a job already taken with a configuration error
    for tag in (0x00, 0xFE, 0x1FE, jobs[-1].tag + 40):
        await tb.abort(tag)
    for item in jobs:
        tb.send(tb.block_of(item, 2.5))
    await tb.wait_input()
    await tb.abort(failed.tag)
    await tb.abort(0x80)
    record = await tb.wait_record(failed.tag)
    assert record.result == CONFIG_ERROR
    await tb.finish()
    assert all(tb.record_of(item.tag).result != ABORTED for item in jobs)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def tag_reuse(dut):
    tb = await bench(dut, "tag_reuse")
    first = short_job(tb)
    await tb.push(first)

    # a queued or waiting tag refuses the push and nothing is queued
    await tb.push(short_job(tb).replace(tag=first.tag), refused=True)
    await tb.expect_reg(Reg.STATUS, 1 << 10)
    second = short_job(tb)
    await tb.push(second)
    await tb.push(short_job(tb).replace(tag=second.tag), refused=True)
    await tb.expect_reg(Reg.STATUS, 1 | 1 << 10)
    tb.send(tb.block_of(first, 2.5))
    tb.send(tb.block_of(second, 2.5))

    # a failed job keeps its tag until TAG_RELEASE
    failed = short_job(tb, iter_cap=0)
    await tb.push(failed)
    await tb.wait_record(failed.tag)
    await tb.push(short_job(tb).replace(tag=failed.tag), refused=True)
    await tb.release(failed.tag)
    reused = short_job(tb).replace(tag=failed.tag)
    await tb.submit_job(reused, 2.5)

    # an aborted job keeps its tag until a stray TLAST beat with that TID, and the late
    # packet must not be taken by the job that reuses the tag
    anchor, aborted, follow = short_job(tb), short_job(tb), short_job(tb)
    for item in (anchor, aborted, follow):
        await tb.push(item)
    await tb.abort(aborted.tag)
    await tb.push(short_job(tb).replace(tag=aborted.tag), refused=True)
    late = tb.block_of(aborted, 2.5)
    tb.send(tb.block_of(anchor, 2.5))
    tb.send(late)
    tb.send(tb.block_of(follow, 2.5))
    await tb.wait_input()
    await tb.check_stray()
    assert tb.model.stray_count == len(late)
    await tb.submit_job(short_job(tb, terminated=False).replace(tag=aborted.tag), 2.5)

    # a job that completes normally frees its tag
    await tb.wait_record(first.tag)
    await tb.submit_job(short_job(tb).replace(tag=first.tag), 2.5)
    await tb.finish()


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_abort(parameters):
    run_periph(__file__, parameters)
