import dataclasses

import cocotb
import numpy as np
import pytest
from cocotb import start_soon
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from dv.tests.top.tb import build_id, build_params
from dv.tests.top.tb_periph import ABORTED, CAP, CONFIG_ERROR, PeriphBench, Reg, run_periph

from atd_model.stream import condition, llr_count, unpack_lanes  # noqa: E402

SHORT = 64
LONG = 300
WATCHDOG_US = 1500
UNUSED_TAG = 0

# cycles from the ABORT write to the record entering the completion queue
QUEUED_RECORD = 1
LOADING_RECORD = 3
CUT_RECORD = 8
BETWEEN_RECORD = 4

# the job behind a loading abort reads its held first beat in t+25, and a job that waits
# for a channel buffer reads it in t+2
NEXT_JOB_READ = 25
WAITING_JOB_READ = 2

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


class Aim(RuntimeError):
    # the stimulus missed the cycle it aimed at, which is no verdict on the block
    pass


class Watch:
    def __init__(self, tb):
        self.tb = tb
        self.ready = {}
        self.irq = {}
        self.task = start_soon(self._run())

    async def _run(self):
        dut = self.tb.dut
        while True:
            await RisingEdge(dut.clk_i)
            self.ready[self.tb.cycle] = int(dut.s_axis_tready_o.value)
            self.irq[self.tb.cycle] = int(dut.irq_o.value)

    def low(self, first, last):
        return [cycle for cycle in range(first, last + 1) if not self.ready[cycle]]

    def irq_rise(self, first):
        return next((cycle for cycle in sorted(self.irq) if cycle >= first and self.irq[cycle]), None)

    async def check_record_at(self, written, delay, what):
        # the record shows in STATUS one cycle after it enters the queue and raises irq_o two
        # cycles after
        await ClockCycles(self.tb.dut.clk_i, delay + 4)
        assert not self.irq[written], f"irq_o already high in the cycle of the ABORT write ({what})"
        rise = self.irq_rise(written)
        assert rise == written + delay + 2, (
            f"{what}: irq_o rose {None if rise is None else rise - written} cycles after the ABORT write, "
            f"expected {delay + 2} (record in t+{delay})"
        )


async def bench(dut, name, **options):
    tb = await PeriphBench.create(dut, name, **options)
    await tb.load_random(0, SHORT)
    await tb.load_random(1, LONG)

    # an ABORT write of a tag that no job carries gives the wait states of the port
    async with tb.apb_lock:
        written = await tb.access(Reg.ABORT, UNUSED_TAG)
    tb.abort_wait = written.done - written.start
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


def accepted(tb, beat):
    return next((taken for taken in tb.taken_log if taken.beat is beat), None)


async def wait_taken(tb, beat, cycles=4000):
    for _ in range(cycles):
        if accepted(tb, beat) is not None:
            return accepted(tb, beat).cycle
        await RisingEdge(tb.dut.clk_i)
    raise Aim(f"beat {beat} not accepted within {cycles} cycles")


def predict(tb, stream, beat):
    # beats of a stream that flows without gaps are accepted one per cycle
    last = tb.taken_log[-1]
    ahead = next(index for index, item in enumerate(stream) if item is beat)
    done = next(index for index, item in enumerate(stream) if item is last.beat)
    return last.cycle + ahead - done


async def abort_at(tb, tag, cycle, decoding=False):
    # setup is driven after the rising edge two cycles and the wait states ahead of pready_o.
    # Each test starts its clock where the last one ended, so only rising edges count cycles.
    last = cycle - 2 - tb.abort_wait
    await RisingEdge(tb.dut.clk_i)
    while tb.cycle < last:
        await RisingEdge(tb.dut.clk_i)
    if tb.cycle != last:
        raise Aim(f"ABORT write aimed at cycle {cycle} started too late (cycle {tb.cycle})")
    states = await tb.abort(tag, decoding=decoding)
    written = tb.abort_writes[-1][0]
    if written != cycle:
        access = tb.abort_access
        raise Aim(
            f"ABORT write aimed at cycle {cycle} with {tb.abort_wait} wait states completed in {written} "
            f"(access from {access.start})"
        )
    return states


async def abort_then(tb, tag, steps):
    # the ABORT write and the accesses after it run back to back under one lock
    await tb.wait_abort()
    results = []
    async with tb.apb_lock:
        written = await tb.access(Reg.ABORT, tag)
        for step in steps:
            if step is None:
                await FallingEdge(tb.dut.clk_i)
                continue
            results.append(await tb.access(*step))
    tb.branch_abort(tag & 0xFF, written.done, written.tready)
    return written.done, results


async def abort_then_now(tb, tag, steps):
    # as abort_then, while the record of an earlier abort still waits for room
    results = []
    async with tb.apb_lock:
        written = await tb.access(Reg.ABORT, tag)
        for step in steps:
            results.append(await tb.access(*step))
    tb.branch_abort(tag & 0xFF, written.done, written.tready)
    return written.done, results


def counts(tb, job, beats):
    values = np.concatenate([unpack_lanes(item.tdata) for item in beats])[: llr_count(job)]
    _, saturated, erased = condition(values, job.rescale, tb.params.llr_width)
    return saturated, erased


def fields_of(record):
    return (record.result, record.halves, record.length_error, record.saturated, record.erased)


def records_in(status):
    return (status >> 5) & 0x1F


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_unrelated_tag(dut):
    tb = await bench(dut, "abort_unrelated_tag")
    job = short_job(tb)
    await tb.push(job)
    await ClockCycles(dut.clk_i, 40)
    watch = Watch(tb)
    stream = tb.block_of(job, 2.5)
    tb.send(stream)

    # the held buffer fills once, so ready is low in t+1 only and the packet is whole
    await wait_taken(tb, stream[2])
    written = predict(tb, stream, stream[6]) + 2
    assert await abort_at(tb, UNUSED_TAG, written) == {None}
    await ClockCycles(dut.clk_i, 8)
    assert watch.low(written - 4, written + 6) == [written + 1], (
        f"ready low in cycles {[cycle - written for cycle in watch.low(written - 4, written + 6)]} of the ABORT write"
    )
    record = await tb.wait_record(job.tag)
    assert record.result != ABORTED
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_queued(dut):
    tb = await bench(dut, "abort_queued")
    waiting, queued, behind = short_job(tb), long_job(tb), short_job(tb)
    for item in (waiting, queued, behind):
        await tb.push(item)
    await ClockCycles(dut.clk_i, 40)
    watch = Watch(tb)

    # the record enters in t+1, so table 1 is free for a TBL_OPEN whose access begins in t+2
    written, (opened, status) = await abort_then(tb, queued.tag, [(Reg.TBL_OPEN, 1 | LONG << 16), (Reg.STATUS,)])
    assert opened.start == written + 2
    assert not opened.error, f"TBL_OPEN of the aborted queued job's table refused in t+{opened.start - written}"
    tb.model_table_open(1)
    assert status.data & 0x1F == 1 and records_in(status.data) == 1, (
        f"STATUS {status.data:#x} in t+{status.done - written}, expected the job behind queued and one record"
    )
    await watch.check_record_at(written, QUEUED_RECORD, "queued abort")
    record = await tb.wait_record(queued.tag)
    assert fields_of(record) == (ABORTED, 0, False, 0, 0)
    await tb.load_random(1, LONG)

    # the tag stays reserved until its late packet is discarded
    await tb.push(long_job(tb).replace(tag=queued.tag), refused=True)
    for item in (waiting, queued, behind):
        tb.send(tb.block_of(item, ebn0_of(item)))
    await tb.wait_input()
    await tb.check_stray()

    # the new job reuses the tag and must decode its own packet
    await tb.submit_job(short_job(tb, terminated=False).replace(tag=queued.tag), 2.5)
    await clean_jobs(tb)
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_mid_packet(dut):
    tb = await bench(dut, "abort_mid_packet")
    victim, behind = short_job(tb, rescale=2), short_job(tb)
    await tb.push(victim)
    await tb.push(behind)
    await ClockCycles(dut.clk_i, 40)
    watch = Watch(tb)
    own, later = tb.block_of(victim, 2.5), tb.block_of(behind, 2.5)
    stream = own + later
    tb.send(stream)

    await wait_taken(tb, own[2])
    written = predict(tb, stream, own[9]) + 2
    await abort_at(tb, victim.tag, written)
    await watch.check_record_at(written, LOADING_RECORD, "loading abort")
    record = await tb.wait_record(victim.tag)
    await tb.wait_input()

    # beats accepted up to t-2 count, the rest of the packet is stray
    kept = [item for item in own if accepted(tb, item).cycle <= written - 2]
    if len(kept) != 10:
        raise Aim(f"{len(kept)} beats of the aborted packet accepted by t-2, aimed at 10")
    assert fields_of(record) == (ABORTED, 0, False, *counts(tb, victim, kept)), f"record {record}"
    assert await tb.read(Reg.STRAY_COUNT) == len(own) - len(kept)
    await tb.check_stray()
    assert not watch.ready[written + 1] and watch.ready[written + 2], (
        f"ready {[watch.ready[written + offset] for offset in range(4)]} in t to t+3"
    )

    # the held first beat of the next packet is read in t+25, so its third beat waits until t+26
    if accepted(tb, later[1]).cycle >= written + NEXT_JOB_READ - 1:
        raise Aim("the next packet's second beat arrived too late to fill the buffer")
    resumed = accepted(tb, later[2]).cycle
    assert resumed == written + NEXT_JOB_READ + 1, f"the next job's third beat accepted in t+{resumed - written}"
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_loading_table(dut):
    tb = await bench(dut, "abort_loading_table")
    opening = (Reg.TBL_OPEN, 1 | LONG << 16)

    # the record enters in t+3, so a TBL_OPEN whose access begins in t+2 is refused, one
    # that begins in t+4 is accepted, and STATUS, CPL0 and the table lock show the record
    # to reads that complete from t+4
    status, first, locks = (Reg.STATUS,), (Reg.CPL0,), (Reg.TBL_STATUS,)
    cases = [
        ([opening, status], 2),
        ([None, None, opening], 4),
        ([status, first], None),
        ([first, locks], None),
        ([locks, status], None),
    ]
    for steps, begins in cases:
        job = long_job(tb)
        await tb.push(job)
        stream = tb.block_of(job, 1.0)
        tb.send(stream[:5])
        await tb.wait_input()
        watch = Watch(tb)
        written, results = await abort_then(tb, job.tag, steps)
        entered = written + LOADING_RECORD
        opened = None
        for result, step in zip(results, [step for step in steps if step is not None]):
            shown = result.done > entered
            when = f"in t+{result.done - written}"
            if step[0] == Reg.TBL_OPEN:
                opened = result
            elif step[0] == Reg.STATUS:
                assert records_in(result.data) == int(shown), f"STATUS {result.data:#x} {when}"
            elif step[0] == Reg.CPL0:
                assert result.data == (job.tag | ABORTED << 8 if shown else 0), f"CPL0 {result.data:#x} {when}"
            else:
                assert bool(result.data & 1 << 5) != shown, f"TBL_STATUS {result.data:#x} {when}"
        if opened is not None:
            if opened.start != written + begins:
                raise Aim(f"TBL_OPEN access began in t+{opened.start - written}, aimed at t+{begins}")
            assert opened.error == (opened.start <= entered), (
                f"TBL_OPEN with access from t+{opened.start - written} {'refused' if opened.error else 'accepted'}"
            )
            if not opened.error:
                tb.model_table_open(1)

        await watch.check_record_at(written, LOADING_RECORD, "loading abort")
        record = await tb.wait_record(job.tag)
        assert fields_of(record) == (ABORTED, 0, False, *counts(tb, job, stream[:5]))
        await tb.push(long_job(tb).replace(tag=job.tag), refused=True)
        tb.send(stream[5:])
        await tb.wait_input()
        if opened is not None and not opened.error:
            await tb.load_random(1, LONG)
    await tb.submit_job(long_job(tb, iter_cap=2), 1.0)
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_loaded(dut):
    tb = await bench(dut, "abort_loaded")
    decoding, loaded, waiting = long_job(tb), short_job(tb, rescale=3), short_job(tb)
    await submit_all(tb, [decoding, loaded, waiting])

    # both channel buffers are taken, so the third packet's first beat is held
    await tb.wait_state(waiting.tag, {"waiting"})
    assert await tb.input_held(100), "a packet was taken while both channel buffers were in use"
    watch = Watch(tb)
    reuse = short_job(tb).replace(tag=loaded.tag)
    staging = [(Reg.DESC0 + 4 * index, word) for index, word in enumerate(reuse.desc_words())]
    async with tb.apb_lock:
        for step in staging:
            await tb.access(*step)
    written, (early, late) = await abort_then(tb, loaded.tag, [(Reg.PUSH, 1), (Reg.PUSH, 1)])
    entered = written + LOADING_RECORD

    # the tag is free from the cycle after the record
    assert (early.error, late.error) == (early.done <= entered, late.done <= entered), (
        f"PUSH of the aborted tag in t+{early.done - written} and t+{late.done - written} gave PSLVERR "
        f"{int(early.error)} and {int(late.error)}"
    )
    if early.error == late.error:
        raise Aim(f"both PUSH writes fell on one side of t+{LOADING_RECORD + 1}")

    # the freed buffer lets the waiting job read its held beat in t+2
    await watch.check_record_at(written, LOADING_RECORD, "loaded abort")
    read = written + WAITING_JOB_READ
    assert watch.low(written - 2, read + 1) == list(range(written - 2, read + 1)), (
        f"ready low in cycles {[cycle - written for cycle in watch.low(written - 2, read + 1)]} of the ABORT write"
    )
    record = await tb.wait_record(loaded.tag, cycles=2000)
    assert record.result == ABORTED and record.halves == 0 and record.saturated > 0
    assert tb.record_of(decoding.tag) is None, "the abort did not complete ahead of the decoding job"

    # the model frees the tag once the record shows that the job had not started decoding
    assert all(tb.each(lambda model: model.push(reuse)))
    tb.pushed.append(reuse)
    tb.send(tb.block_of(reuse, 2.5))
    await clean_jobs(tb)
    await tb.finish()


async def measure_halves(tb):
    # one undisturbed long job gives the length of a half, in cycles from its last beat
    reference = long_job(tb)
    stream = tb.block_of(reference, 1.0)
    await tb.push(reference)
    tb.send(stream)
    start = await wait_taken(tb, stream[-1], cycles=20000)
    record = await tb.wait_record(reference.tag, cycles=tb.budget([reference]))
    assert record.result == CAP and record.halves == 31
    return (tb.cycle - start) / 31


async def decode_behind(tb, victim):
    # a loaded job and one that waits for a channel buffer with two beats held
    jobs = [victim, short_job(tb), short_job(tb)]
    streams = [tb.block_of(item, ebn0_of(item)) for item in jobs]
    for item in jobs:
        await tb.push(item)
    for stream in streams:
        tb.send(stream)
    start = await wait_taken(tb, streams[0][-1], cycles=20000)
    await tb.wait_state(jobs[2].tag, {"waiting"})
    await wait_taken(tb, streams[2][1])
    return jobs, start


async def check_waiting_read(tb, watch, written, read):
    # the waiting job reads its held first beat, so ready rises in the cycle after
    await ClockCycles(tb.dut.clk_i, read + 4)
    low = watch.low(written - 2, written + read + 1)
    assert low == list(range(written - 2, written + read + 1)), (
        f"ready low in cycles {[cycle - written for cycle in low]} of the ABORT write, expected up to t+{read}"
    )


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_decoding(dut):
    tb = await bench(dut, "abort_decoding")
    half = await measure_halves(tb)
    tb.log.info("a half of K=%d takes about %.0f cycles", LONG, half)

    # aimed at the middle of the first half, of a D1 (half 4) and of a D2 (half 7). The job
    # waiting for a buffer begins to load in t+7 and reads its first beat in t+8.
    for target in (0.5, 4.5, 7.5):
        jobs, start = await decode_behind(tb, long_job(tb, soft_en=True))
        victim = jobs[0]
        await ClockCycles(dut.clk_i, start + int(target * half) - tb.cycle)
        watch = Watch(tb)
        await tb.abort(victim.tag, decoding=True)
        written = tb.abort_writes[-1][0]
        await watch.check_record_at(written, CUT_RECORD, f"abort {target} halves into a decode")
        await check_waiting_read(tb, watch, written, CUT_RECORD)
        record = await tb.wait_record(victim.tag, cycles=2000)
        assert fields_of(record)[:2] == (ABORTED, int(target)), (
            f"abort {target:.1f} halves into a 31-half job reported {record}"
        )
        for item in jobs[1:]:
            await tb.wait_record(item.tag, cycles=tb.budget(jobs[1:]))
    await clean_jobs(tb)
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_between_halves(dut):
    tb = await bench(dut, "abort_between_halves")
    tb.sink_stalled = True
    held = [short_job(tb, stab_en=False, iter_cap=1) for _ in range(2)]
    await submit_all(tb, held)
    for item in held:
        await tb.wait_record(item.tag)

    # both output buffer halves hold a packet, so the job waits before its third half. The
    # job waiting for a buffer begins to load in t+3 and reads its first beat in t+4.
    jobs, _ = await decode_behind(tb, long_job(tb, soft_en=True))
    await ClockCycles(dut.clk_i, 6000)
    watch = Watch(tb)
    await tb.abort(jobs[0].tag, decoding=True)
    written = tb.abort_writes[-1][0]
    await watch.check_record_at(written, BETWEEN_RECORD, "abort between halves")
    await check_waiting_read(tb, watch, written, BETWEEN_RECORD)
    record = await tb.wait_record(jobs[0].tag, cycles=2000)
    assert fields_of(record)[:2] == (ABORTED, 2), f"abort while waiting for the output buffer reported {record}"
    tb.sink_stalled = False
    await clean_jobs(tb)
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_queue_full(dut):
    tb = await PeriphBench.create(dut, "abort_queue_full", auto_pop=False)
    await tb.load_random(0, SHORT)
    fillers = [short_job(tb, ext_scale=0) for _ in range(16)]
    for item in fillers:
        await tb.push(item)
    for _ in range(200):
        if records_in(await tb.read(Reg.STATUS)) == 16:
            break
    else:
        raise AssertionError("sixteen jobs with a configuration error did not fill the completion queue")

    # the loading job's record waits for room, and the queued job's record goes ahead of it
    loading, queued = short_job(tb), short_job(tb)
    await tb.push(loading)
    await tb.push(queued)
    await ClockCycles(dut.clk_i, 40)
    await abort_then(tb, loading.tag, [])
    written, (status,) = await abort_then_now(tb, queued.tag, [(Reg.STATUS,)])
    await ClockCycles(dut.clk_i, 20)
    assert status.data & 0x1F == 1 and records_in(status.data) == 16, (
        f"STATUS {status.data:#x} in t+{status.done - written} with both records waiting"
    )
    order = [(await tb.pop_record()).tag for _ in range(18)]
    expected = [item.tag for item in fillers] + [queued.tag, loading.tag]
    assert order == expected, f"records in the order of tags {order}, expected {expected}"
    await tb.release(queued.tag)
    await tb.release(loading.tag)
    for item in fillers:
        await tb.release(item.tag)
    await clean_jobs(tb)
    await tb.settle()
    await tb.pop_all()
    await tb.finish()


async def cut_case(dut, name, offset):
    # the next packet's first beat is accepted offset cycles before the ABORT write
    tb = await bench(dut, name)
    victim, behind = short_job(tb), short_job(tb)
    await tb.push(victim)
    await tb.push(behind)
    await ClockCycles(dut.clk_i, 40)
    watch = Watch(tb)
    own, later = tb.block_of(victim, 2.5), tb.block_of(behind, 2.5)
    stream = own[:6] + later
    tb.send(stream)
    await wait_taken(tb, own[2])
    written = predict(tb, stream, later[0]) + offset
    await abort_at(tb, victim.tag, written)
    await tb.wait_input()
    first = accepted(tb, later[0])
    if first.cycle != written - offset or first.head != first.cycle + 1:
        raise Aim(f"first beat accepted in t{first.cycle - written} reached the head in t{first.head - written}")

    # reaching the head in t-1 ends the packet with its fill, later it leaves the job loading
    await watch.check_record_at(written, LOADING_RECORD, f"abort with the next first beat in t-{offset}")
    record = await tb.wait_record(victim.tag)
    saturated, erased = counts(tb, victim, own[:6])
    if offset >= 2:
        expected = (ABORTED, 0, True, saturated, erased + llr_count(victim) - 6 * 16)
    else:
        expected = (ABORTED, 0, False, saturated, erased)
    assert fields_of(record) == expected, f"record {record}, expected {expected}"
    await tb.finish()


async def lost_case(dut, name, offset):
    # the awaited packet's place is taken by the next job's first beat, accepted offset
    # cycles before the ABORT write
    tb = await bench(dut, name)
    victim, behind = short_job(tb), short_job(tb)
    await tb.push(victim)
    await tb.push(behind)
    await ClockCycles(dut.clk_i, 40)
    watch = Watch(tb)
    later = tb.block_of(behind, 2.5)
    await RisingEdge(dut.clk_i)
    sent = tb.cycle
    tb.send(later)
    written = sent + 2 + offset
    await abort_at(tb, victim.tag, written)
    await tb.wait_input()
    first = accepted(tb, later[0])
    if first.cycle != written - offset or first.head != first.cycle + 1:
        raise Aim(f"first beat accepted in t{first.cycle - written} reached the head in t{first.head - written}")

    # reaching the head in t-2 marks the packet as lost, later it leaves the job loading
    await watch.check_record_at(written, LOADING_RECORD, f"abort with the next first beat in t-{offset}")
    record = await tb.wait_record(victim.tag)
    if offset >= 3:
        expected = (ABORTED, 0, True, 0, llr_count(victim))
    else:
        expected = (ABORTED, 0, False, 0, 0)
    assert fields_of(record) == expected, f"record {record}, expected {expected}"
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_before_cut(dut):
    await cut_case(dut, "abort_before_cut", 1)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_after_cut(dut):
    await cut_case(dut, "abort_after_cut", 2)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_before_loss(dut):
    await lost_case(dut, "abort_before_loss", 2)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_after_loss(dut):
    await lost_case(dut, "abort_after_loss", 3)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_during_fill(dut):
    tb = await bench(dut, "abort_during_fill")
    victim = short_job(tb)
    await tb.push(victim)
    await ClockCycles(dut.clk_i, 40)
    watch = Watch(tb)
    own = tb.block_of(victim, 2.5)[:4]
    own[-1] = dataclasses.replace(own[-1], tlast=1)
    tb.send(own)

    # TLAST on the fourth beat ends the packet, and the abort comes while the rest is filled
    await wait_taken(tb, own[1])
    written = predict(tb, own, own[3]) + 4
    await abort_at(tb, victim.tag, written)
    await watch.check_record_at(written, LOADING_RECORD, "abort during the fill")
    record = await tb.wait_record(victim.tag)
    saturated, erased = counts(tb, victim, own)
    expected = (ABORTED, 0, True, saturated, erased + llr_count(victim) - 4 * 16)
    assert fields_of(record) == expected, f"record {record}, expected {expected}"
    await tb.submit_job(short_job(tb), 2.5)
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
    # the block takes the job only after the channel buffer load of the packet ahead, which
    # the model does not time, so the abort waits until the job is surely taken
    await tb.wait_state(failed.tag, {"failed", None})
    await ClockCycles(dut.clk_i, 100)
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

