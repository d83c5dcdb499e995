import cocotb
import pytest
from cocotb.triggers import ClockCycles, RisingEdge

from dv.tests.top.tb import build_id, build_params
from dv.tests.top.tb_periph import ABORTED, CAP, CONFIG_ERROR, PeriphBench, Reg, run_periph

SHORT = 64
LONG = 300
WATCHDOG_US = 1500

# fewer random rounds on the slower builds with more engines. A seed that has not yet found
# every kind of abort the test requires runs further rounds, up to the limit.
RANDOM_ROUNDS = 24 if build_params().num_engines == 1 else 16
RANDOM_ROUNDS_LIMIT = 4 * RANDOM_ROUNDS

# one engine, and two and eight engines on the shipped builds that other modules share
BUILDS = [
    {"NUM_ENGINES": 1},
    {"NUM_ENGINES": 2, "WINDOW_LEN": 16, "LLR_WIDTH": 5, "MAX_BLOCK_LEN": 1024},
    {"NUM_ENGINES": 8},
]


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


def ebn0_of(job):
    return 1.0 if job.block_len == LONG else 2.5


async def submit_all(tb, jobs):
    for item in jobs:
        await tb.push(item)
    for item in jobs:
        tb.send(tb.block_of(item, ebn0_of(item)))


async def clean_jobs(tb, count=2):
    for index in range(count):
        await tb.submit_job(short_job(tb, terminated=index == 0), 2.5)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_queued(dut):
    tb = await bench(dut, "abort_queued")
    waiting, queued, behind = short_job(tb), short_job(tb), short_job(tb)
    for item in (waiting, queued, behind):
        await tb.push(item)

    assert await tb.abort(queued.tag) == {"queued"}
    record = await tb.wait_record(queued.tag)
    assert record.result == ABORTED and record.halves == 0

    # the tag stays reserved until its late packet is discarded
    await tb.push(short_job(tb).replace(tag=queued.tag), refused=True)
    for item in (waiting, queued, behind):
        tb.send(tb.block_of(item, 2.5))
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
    await submit_all(tb, [loading, behind])

    # the abort is written while the packet still streams in
    while tb.beats_taken < 6:
        await RisingEdge(dut.clk_i)
    assert await tb.abort(loading.tag) == {"loading"}
    record = await tb.wait_record(loading.tag)
    assert record.result == ABORTED and not record.length_error and record.erased < 3 * SHORT

    # the rest of the packet is stray, and its TLAST beat ends the reservation
    await tb.wait_input()
    await tb.check_stray()
    await tb.submit_job(short_job(tb).replace(tag=loading.tag), 2.5)
    await clean_jobs(tb)
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_waiting_for_buffer(dut):
    tb = await bench(dut, "abort_waiting_for_buffer")
    busy, loaded, waiting = long_job(tb), short_job(tb), short_job(tb)
    await submit_all(tb, [busy, loaded, waiting])

    # both channel buffers are taken, so the first beat of the third packet is held
    await tb.wait_state(waiting.tag, {"waiting"})
    assert await tb.input_held(100), "a packet was taken while both channel buffers were in use"
    assert await tb.abort(waiting.tag) == {"waiting"}
    record = await tb.wait_record(waiting.tag, cycles=2000)
    assert (record.result, record.halves, record.saturated, record.erased, record.length_error) == (ABORTED, 0, 0, 0, False)
    assert tb.record_of(busy.tag) is None, "the abort did not complete ahead of the decoding job"

    # the held packet keeps the tag reserved until the next job with a buffer discards it
    await tb.push(short_job(tb).replace(tag=waiting.tag), refused=True)
    after = short_job(tb)
    await tb.submit_job(after, 2.5)
    await tb.wait_input(cycles=tb.budget([busy, loaded]))
    await tb.check_stray()
    await tb.submit_job(short_job(tb).replace(tag=waiting.tag), 2.5)
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_loaded(dut):
    tb = await bench(dut, "abort_loaded")
    decoding, loaded = long_job(tb), short_job(tb, rescale=3)
    await submit_all(tb, [decoding, loaded])
    await tb.wait_state(loaded.tag, {"loaded"})
    await ClockCycles(dut.clk_i, 50)

    # loaded behind a long decode, so it completes at once with the counts of its packet
    assert await tb.abort(loaded.tag) == {"loaded"}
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

    # aim at the middle of a D1 (half 4), of a D2 (half 7) and of the first half
    seen = []
    for target in (4.5, 7.5, 0.3):
        victim, follower = long_job(tb, soft_en=True), short_job(tb)
        await submit_all(tb, [victim, follower])
        await tb.wait_input()
        await ClockCycles(tb.dut.clk_i, int(target * half))
        await tb.abort(victim.tag, decoding=True)
        record = await tb.wait_record(victim.tag, cycles=int(4 * half) + 2000)
        assert record.result == ABORTED, f"abort {target:.1f} halves into a 31-half job reported {record}"
        assert record.halves < 31 and not record.crc_pass
        seen.append(record.halves)
        await tb.wait_record(follower.tag, cycles=tb.budget([follower]))

    tb.log.info("aborts landed after %s halves", seen)
    assert all(abs(halves - int(target)) <= 1 for halves, target in zip(seen, (4.5, 7.5, 0.3))), (
        f"aborts aimed at halves 4, 7 and 0 cut the job after {seen} halves"
    )
    await clean_jobs(tb)
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_draining(dut):
    tb = await bench(dut, "abort_draining")
    tb.sink_stalled = True
    draining = long_job(tb, iter_cap=2, soft_en=True)
    await tb.submit_job(draining, 1.0)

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
    for item in jobs:
        tb.send(tb.block_of(item, 2.5))

    # unknown tags, and a job already taken with a configuration error
    for tag in (0x00, 0xFE, 0x1FE, jobs[-1].tag + 40):
        assert await tb.abort(tag) == {None}
    await tb.wait_state(failed.tag, {"failed", None})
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
    strays = tb.model.stray_count
    late = tb.block_of(aborted, 2.5)
    tb.send(tb.block_of(anchor, 2.5))
    tb.send(late)
    tb.send(tb.block_of(follow, 2.5))
    await tb.wait_input()
    await tb.check_stray()
    assert tb.model.stray_count == strays + len(late)
    await tb.submit_job(short_job(tb, terminated=False).replace(tag=aborted.tag), 2.5)

    # a job that completes normally frees its tag
    await tb.wait_record(first.tag)
    await tb.submit_job(short_job(tb).replace(tag=first.tag), 2.5)
    await tb.finish()


@cocotb.test(timeout_time=4 * WATCHDOG_US, timeout_unit="us")
async def random_aborts(dut):
    tb = await bench(dut, "random_aborts", in_gaps=0.2, out_gaps=0.2, out_stalls=0.05)
    rng = tb.rng("random aborts")
    outcomes = []

    # jobs stream in freely, and after a random delay any unfinished job may be aborted
    for round_index in range(RANDOM_ROUNDS_LIMIT):
        if round_index >= RANDOM_ROUNDS and not abort_goals_missing(outcomes):
            break
        while len(tb.pushed) - len(tb.records) > 3:
            await ClockCycles(dut.clk_i, 64)
        jobs = []
        for _ in range(2):
            if rng.random() < 0.6:
                jobs.append(long_job(tb, iter_cap=int(rng.integers(2, 8)), soft_en=bool(rng.integers(2))))
            else:
                jobs.append(short_job(tb, terminated=bool(rng.integers(2)), stab_en=bool(rng.integers(2))))
        await submit_all(tb, jobs)
        await ClockCycles(dut.clk_i, int(10 ** rng.uniform(0.0, 3.6)))
        unfinished = [job for job in tb.pushed if tb.record_of(job.tag) is None]
        if not unfinished:
            continue

        # some aborts chase a packet on its way out or in, half of the rest go to the oldest job
        choice = rng.random()
        victim = unfinished[int(rng.integers(len(unfinished)))]
        if choice < 0.4:
            for _ in range(20000):
                beats = tb.partial if choice < 0.2 else [tb.presented[0]] if tb.presented else []
                moving = [job for job in unfinished if beats and job.tag == beats[0].tid]
                if moving:
                    victim = moving[0]
                    break
                await RisingEdge(dut.clk_i)
        elif choice < 0.7:
            victim = unfinished[0]
        states = await tb.abort(victim.tag)
        await tb.wait_abort()
        record = tb.record_of(victim.tag) or await tb.wait_record(victim.tag)
        outcomes.append((sorted(map(str, states)), record.result, record.halves))
        tb.log.info("abort of tag %d found it %s and gave %s", victim.tag, outcomes[-1][0], record)

    await tb.finish()
    tb.log.info("%d random aborts", len(outcomes))
    missing = abort_goals_missing(outcomes)
    assert not missing, f"after {len(outcomes)} random aborts, none {'; none '.join(missing)} ({outcomes})"


def abort_goals_missing(outcomes):
    states = {state for seen, _, _ in outcomes for state in seen}
    cut = {halves % 2 for _, result, halves in outcomes if result == ABORTED and halves}
    missing = [f"found a job {state}" for state in ("queued", "loading", "waiting", "loaded") if state not in states]
    missing += [f"cut a half of decoder {decoder + 1}" for decoder in (0, 1) if decoder not in cut]
    if not any(result != ABORTED for _, result, _ in outcomes):
        missing.append("came after the last half")
    return missing


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_abort(parameters):
    run_periph(__file__, parameters)
