import math

import cocotb
import numpy as np
import pytest
from cocotb import start_soon
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from dv.tests.top.tb import Bench, Block, Reg, build_id, build_params, channel_llrs, describe, random_table, run_top
from dv.tests.top.tb_multi import StreamWatch, completion_bound, fast_table_load, labelled_seed, segments
from dv.tests.top.tb_periph import IRQ_CPL, PeriphBench, crc_appended
from dv.tests.top.test_top_queues import DEPTH

from atd_model.encoder import encode, transmitted_bits  # noqa: E402
from atd_model.stream import pack_beats  # noqa: E402

CONVERGED = 0

# head states of the iteration controller
ST_IDLE = 0
ST_START = 1
ST_RUN = 2
ST_FINISH = 4

# the delayed checks need the longest final check, the other cases only a long one
LONG = min(16384, build_params().max_block_len)
MEDIUM = min(4096, build_params().max_block_len)
SHORT = 40
CLEAN_DB = 4.0

# one engine, and two and eight engines on the shipped builds that other modules share
BUILDS = [
    {"NUM_ENGINES": 1},
    {"NUM_ENGINES": 2, "WINDOW_LEN": 16, "LLR_WIDTH": 5, "MAX_BLOCK_LEN": 1024},
    {"NUM_ENGINES": 8},
]

# The completion bound leaves 64 - 18 cycles for the hand-over to the completion queue after
# the load and the final check. A record is counted from the cycle after it enters the queue
# and irq_o follows within two cycles, and an abort acts at most three cycles after its write.
HANDOVER_CYCLES = 46
IRQ_CYCLES = 3
ABORT_CYCLES = 3

CRC = dict(crc_en=True, crc_degree=24, crc_poly=0x864CFB, crc_init=0x5A5A5A)


def crc_message(tb, job, name):
    rng = np.random.default_rng(labelled_seed(tb, name))
    message = rng.integers(0, 2, job.block_len - job.crc_degree)
    return crc_appended(message, job.crc_degree, job.crc_poly, job.crc_init), rng


def crc_block(tb, job, name):
    # a message with its CRC appended, sent well above the waterfall so the first D1 is clean
    u, rng = crc_message(tb, job, name)
    llrs = channel_llrs(transmitted_bits(encode(u, job, tb.tables[job.table_sel]), job), CLEAN_DB, rng)
    return Block(job, name, CLEAN_DB, u, llrs, pack_beats(llrs, job.tag))


def delayed_check_cycles(params):
    # The job ahead ends its final check at most ceil(K / 16) + 18 cycles after its last
    # half, and the short job's first check follows it by at most ceil(40 / 16) + 18. The
    # short job starts after that last half, and each of its four halves up to the D2
    # barrier takes at least S + 3W cycles. A longer short job gains more on its halves
    # than on its check, and stalls lengthen neither check.
    window = params.window_len
    segment = window * math.ceil(SHORT / (params.num_engines * window))
    checks = math.ceil(LONG / 16) + 18 + math.ceil(SHORT / 16) + 18
    return checks, 4 * (segment + 3 * window)


CHECK_CYCLES, BARRIER_CYCLES = delayed_check_cycles(build_params())
DELAYED_CHECK_FITS = BARRIER_CYCLES < CHECK_CYCLES
DELAYED_CHECK_REASON = (
    f"both checks end within {CHECK_CYCLES} cycles of the short job's start, "
    f"and its D2 barrier comes at least {BARRIER_CYCLES} cycles after that start"
)


async def until(tb, cycle):
    while tb.cycle < cycle:
        await RisingEdge(tb.dut.clk_i)


# cycles in which irq_o rose and in which registers were written
class PortTimes:
    def __init__(self, tb):
        self.tb = tb
        self.irq_rises = []
        self.writes = []

    def rise_after(self, cycle):
        return next((rise for rise in self.irq_rises if rise > cycle), None)

    def write_after(self, address, cycle):
        return next((seen for seen, written in self.writes if written == address and seen > cycle), None)

    async def run(self):
        dut = self.tb.dut
        irq = 0
        while True:
            await RisingEdge(dut.clk_i)
            cycle = self.tb.cycle
            apb_write = int(dut.psel_i.value) and int(dut.penable_i.value) and int(dut.pwrite_i.value)
            if apb_write and int(dut.pready_o.value):
                self.writes.append((cycle, int(dut.paddr_i.value)))
            now = int(dut.irq_o.value)
            if now and not irq:
                self.irq_rises.append(cycle)
            irq = now


# Where a check fell relative to a D2 barrier or to the hand-over of the iteration controller
# shows at no port, so these cases still read the controller's state.
class CheckWatch:
    def __init__(self, tb):
        self.tb = tb
        self.ctrl = tb.dut.u_iter_ctrl
        self.events = []

    def of(self, kind):
        return [event for event in self.events if event[0] == kind]

    def clear(self):
        self.events.clear()

    async def run(self):
        ctrl = self.ctrl
        while True:
            await RisingEdge(self.tb.dut.clk_i)
            await ReadOnly()
            cycle = self.tb.cycle
            state = int(ctrl.state_q.value)
            half = int(ctrl.half_q.value)
            if int(ctrl.done_to_tail.value):
                self.events.append(("tail_done", cycle, state, half))
            if int(ctrl.crc_converged.value):
                barrier = bool(int(ctrl.armed.value) and int(ctrl.barrier_q.value))
                self.events.append(("converged", cycle, state, half, barrier))


async def bench(dut, name, length=LONG):
    tb = await Bench.create(dut, name)
    watch = CheckWatch(tb)
    start_soon(watch.run())
    tb.ports = StreamWatch(tb)
    start_soon(tb.ports.run())
    tb.times = PortTimes(tb)
    start_soon(tb.times.run())
    await fast_table_load(tb, 0, random_table(length, labelled_seed(tb, "long table")))
    await tb.load_random_table(1, SHORT)
    return tb, watch


def long_job(tb, length=LONG):
    return tb.new_job(length, iter_cap=1, soft_en=True, **CRC)


def short_job(tb):
    return tb.new_job(SHORT, table_sel=1, iter_cap=4, **CRC)


def expect_converged(tb, record, halves):
    status = record.expected_status[0]
    assert (status >> 8) & 0x7 == CONVERGED and (status >> 12) & 0x1F == halves, (
        f"model gave {status:#x} for {describe(record.job)}, the case needs a clean block"
    )


def started_by(tb, job, entered_by):
    # a job that converged at half 2 started its passing check after three halves of at
    # least S + 3W cycles each
    segment, _ = segments(job.block_len, tb.params)
    return entered_by - 3 * (segment + 3 * tb.params.window_len)


def expect_check_under_next_job(tb, origin, long_record, short_record):
    # The long job's record entered the completion queue at most three cycles before irq_o
    # rose, and its final check ended at most the hand-over before that. The short job
    # decodes after the long job's last half, so a check that ends after the short job
    # has started ends under it.
    entered = tb.times.rise_after(origin) - IRQ_CYCLES
    check_end = entered - HANDOVER_CYCLES
    start = started_by(tb, short_record.job, short_record.status_at)
    tb.log.info("long check ended by cycle %d or later, short job started by cycle %d", check_end, start)
    assert check_end > start, (
        f"final check of {describe(long_record.job)} ended by cycle {check_end} or later, and "
        f"{describe(short_record.job)} started decoding by cycle {start}, "
        "so the ports do not show the check ending under that job"
    )


async def run_long_then_short(tb, crc_init=None, delay=None):
    # the same blocks every time, with the short job's packet sent at once or delay cycles
    # after the long job's last input beat. A changed CRC init makes its checks fail.
    long_record = await tb.submit(crc_block(tb, long_job(tb), "long"))
    expect_converged(tb, long_record, 3)
    block = crc_block(tb, short_job(tb), "short")
    if crc_init is not None:
        block.job = block.job.replace(crc_init=crc_init)
    short_record = await tb.submit(block, send=delay is None)

    while long_record.job.tag not in tb.ports.last_in:
        await RisingEdge(tb.dut.clk_i)
    origin = tb.ports.last_in[long_record.job.tag]
    if delay is not None:
        await until(tb, origin + delay)
        await tb.send(short_record, block)
    await tb.wait_jobs()
    await ClockCycles(tb.dut.clk_i, 50)
    return long_record, short_record, origin


@cocotb.test()
async def capped_check_after_stop(dut):
    tb, watch = await bench(dut, "capped_check_after_stop", MEDIUM)

    # the only check of a cap of 1 is the one of its last half, and no job follows
    record = await tb.submit(crc_block(tb, long_job(tb, MEDIUM), "alone"))
    expect_converged(tb, record, 3)
    await tb.finish()

    done = watch.of("tail_done")
    assert len(done) == 1 and done[0][2] == ST_IDLE, f"final check results {done}, expected one while idle"
    assert not watch.of("converged"), "the final check was taken by the head"


@cocotb.skipif(not DELAYED_CHECK_FITS, reason=DELAYED_CHECK_REASON)
@cocotb.test()
async def delayed_check_passes_at_start(dut):
    tb, watch = await bench(dut, "delayed_check_passes_at_start")

    # both packets go at once, so the short job starts when the long job hands over, and its
    # D2 ends long before the long job's final check, so its D1 waits at start
    long_record, record, origin = await run_long_then_short(tb)
    expect_converged(tb, record, 3)
    await tb.finish()

    expect_check_under_next_job(tb, origin, long_record, record)
    converged = watch.of("converged")
    assert [event[2:4] for event in converged] == [(ST_START, 4)], f"passing checks {converged}, expected one at start"


@cocotb.skipif(not DELAYED_CHECK_FITS, reason=DELAYED_CHECK_REASON)
@cocotb.test()
async def delayed_check_passes_at_barrier(dut):
    tb, watch = await bench(dut, "delayed_check_passes_at_barrier")

    # with failing checks the short job's half 4 starts at the later of its D2 barrier and
    # the end of its delayed check, and its record follows by a fixed time. Sent at once
    # it waits for the check, and sent alone it waits for nothing, which gives the delay
    # at which the barrier meets the check.
    failing = CRC["crc_init"] ^ 1
    alone = crc_block(tb, short_job(tb), "short")
    alone.job = alone.job.replace(crc_init=failing)
    record = await tb.submit(alone, send=False)

    # the packet waits until the input stage has taken the job, as it has behind the long job
    await ClockCycles(dut.clk_i, 100)
    sent = tb.cycle
    await tb.send(record, alone)
    await tb.wait_jobs()
    await ClockCycles(dut.clk_i, 50)
    own = tb.ports.irq_rise - sent

    _, _, origin = await run_long_then_short(tb, crc_init=failing)
    waited = tb.ports.irq_rise - origin
    delay = waited - own
    tb.log.info("short job record %d cycles after its packet alone, %d after the long packet waiting", own, waited)
    assert delay > 0, f"the short job's record came {own} cycles after its packet alone and {waited} when it waited"

    watch.clear()
    long_record, record, origin = await run_long_then_short(tb, delay=delay)
    expect_converged(tb, record, 3)
    await tb.finish()

    expect_check_under_next_job(tb, origin, long_record, record)
    converged = watch.of("converged")
    assert [event[2:] for event in converged] == [(ST_RUN, 3, True)], (
        f"passing checks {converged} with the packet {delay} cycles after the long packet, "
        "expected one at the D2 barrier"
    )


@cocotb.test()
async def check_ends_before_handover(dut):
    tb = await PeriphBench.create(dut, "check_ends_before_handover", auto_pop=False)
    watch = CheckWatch(tb)
    start_soon(watch.run())
    ports = StreamWatch(tb)
    start_soon(ports.run())
    await tb.load_random(1, SHORT)

    # nothing is popped, so the record after a full completion queue waits, and the next
    # job runs its last half and the check of it behind that record
    for _ in range(DEPTH + 1):
        await tb.submit_job(short_job(tb).replace(iter_cap=1, crc_en=False), CLEAN_DB)
    job = short_job(tb).replace(iter_cap=1)
    await tb.submit_job(job, CLEAN_DB, u=crc_message(tb, job, "held")[0])

    # The job's input packet ends when at most two jobs ahead still decode. The specification
    # does not say whether a job decodes while the queue is full, so the wait is the time
    # the three jobs would take with room.
    for _ in range(tb.budget() // 16):
        if job.tag in ports.last_in:
            break
        await ClockCycles(dut.clk_i, 16)
    assert job.tag in ports.last_in, f"packet of {describe(job)} not taken within {tb.budget()} cycles"
    await ClockCycles(dut.clk_i, 3 * completion_bound(job, tb.params))
    status = await tb.read(Reg.STATUS)
    assert (status >> 5) & 0x1F == DEPTH and (status >> 10) & 1 and not status & 0x1F, (
        f"STATUS reads {status:#x} after the last packet, expected a full completion queue, "
        "no queued job and jobs unfinished"
    )
    await tb.finish()

    record = tb.record_of(job.tag)
    assert record.result == CONVERGED and record.halves == 3 and record.crc_pass, f"model gave {record}"
    converged = watch.of("converged")
    assert [event[2:4] for event in converged] == [(ST_FINISH, 2)], (
        f"passing checks {converged}, expected one before the hand-over"
    )


@cocotb.test()
async def aborted_check_after_handover(dut):
    tb = await PeriphBench.create(dut, "aborted_check_after_handover")
    ports = StreamWatch(tb)
    start_soon(ports.run())
    times = PortTimes(tb)
    start_soon(times.run())
    await tb.load_random(0, MEDIUM, fast=True)

    # A twin with a cap of 1 runs the same block first. Its only check follows the same
    # three halves with no D2 after it, as the check of the aborted job will, so its record
    # marks the end of that check, which takes at least ceil(K / 16) cycles.
    twin = tb.new_job(MEDIUM, iter_cap=1, **CRC)
    u = crc_message(tb, twin, "aborted")[0]
    rng = np.random.default_rng(labelled_seed(tb, "aborted channel"))
    llrs = channel_llrs(transmitted_bits(encode(u, twin, tb.tables[0]), twin), CLEAN_DB, rng)
    await tb.submit_job(twin, llrs=llrs)
    reference = await tb.wait_record(twin.tag)
    assert reference.result == CONVERGED and reference.halves == 3, f"model gave {reference}"
    passed = ports.irq_rise - ports.last_in[twin.tag]
    await ClockCycles(dut.clk_i, 200)

    # the host takes some cycles to write, timed here by rewriting the interrupt enable
    called = tb.cycle
    await tb.write(Reg.IRQ_ENABLE, IRQ_CPL)
    await ClockCycles(dut.clk_i, 2)
    latency = times.write_after(Reg.IRQ_ENABLE, called) - called

    # the abort then cuts the D2 after half 2 while that check still runs, and the passing
    # check turns the job converged. The write falls before the pass for the longest
    # hand-over and after half 2 for the shortest check.
    lead = (HANDOVER_CYCLES + IRQ_CYCLES + ABORT_CYCLES + math.ceil(MEDIUM / 16)) // 2
    job = tb.new_job(MEDIUM, iter_cap=4, **CRC)
    await tb.submit_job(job, llrs=llrs)
    while job.tag not in ports.last_in:
        await RisingEdge(dut.clk_i)
    origin = ports.last_in[job.tag]
    aim = origin + passed - lead - latency
    await until(tb, aim)
    await tb.abort(job.tag, decoding=True)
    record = await tb.wait_record(job.tag)
    await tb.finish()

    # A converged record of 3 halves shows that half 2 had ended when the abort acted. The
    # pass came at most the hand-over before the record, so an abort acting before that
    # found the check still running.
    assert record.result == CONVERGED and record.halves == 3 and record.crc_pass, f"model gave {record}"
    acted = times.write_after(Reg.ABORT, aim) + ABORT_CYCLES
    check_end = times.rise_after(origin) - IRQ_CYCLES - HANDOVER_CYCLES
    tb.log.info("abort acted by cycle %d, check ended by cycle %d or later", acted, check_end)
    assert acted < check_end, (
        f"abort of {describe(job)} acted by cycle {acted}, and its check may have ended by cycle {check_end}"
    )


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_crc_final(parameters):
    run_top(__file__, parameters)
