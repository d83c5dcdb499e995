import cocotb
import numpy as np
import pytest
from cocotb import start_soon
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from dv.tests.top.tb import Bench, Block, build_id, channel_llrs, describe, random_table, run_top
from dv.tests.top.tb_multi import fast_table_load, labelled_seed
from dv.tests.top.tb_periph import PeriphBench, crc_appended
from dv.tests.top.test_top_queues import DEPTH

from atd_model.encoder import encode, transmitted_bits  # noqa: E402
from atd_model.stream import pack_beats  # noqa: E402

CONVERGED = 0

# head states of the iteration controller
ST_IDLE = 0
ST_START = 1
ST_RUN = 2
ST_FINISH = 4

LONG = 16384
SHORT = 40
CLEAN_DB = 4.0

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


# cycles of check starts, check results and barriers in the iteration controller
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
            barrier = bool(int(ctrl.armed.value) and int(ctrl.barrier_q.value))
            if int(ctrl.check_go.value):
                self.events.append(("check", cycle, state, half))
            if int(ctrl.done_to_tail.value):
                self.events.append(("tail_done", cycle, state, half))
            if int(ctrl.crc_converged.value):
                self.events.append(("converged", cycle, state, half, barrier))
            if state == ST_RUN and barrier:
                self.events.append(("barrier", cycle, state, half))


async def bench(dut, name):
    tb = await Bench.create(dut, name)
    watch = CheckWatch(tb)
    start_soon(watch.run())
    await fast_table_load(tb, 0, random_table(LONG, labelled_seed(tb, "long table")))
    await tb.load_random_table(1, SHORT)
    return tb, watch


def long_job(tb):
    return tb.new_job(LONG, iter_cap=1, soft_en=True, **CRC)


def short_job(tb):
    return tb.new_job(SHORT, table_sel=1, iter_cap=4, **CRC)


def expect_converged(tb, record, halves):
    status = record.expected_status[0]
    assert (status >> 8) & 0x7 == CONVERGED and (status >> 12) & 0x1F == halves, (
        f"model gave {status:#x} for {describe(record.job)}, the case needs a clean block"
    )


async def run_long_then_short(tb, watch, lead):
    # the short job's packet follows the long job's final check start by lead cycles, which
    # sets where the short job's decoding stands when its own first check may run
    first = await tb.submit(crc_block(tb, long_job(tb), f"long {lead}"))
    second_block = crc_block(tb, short_job(tb), f"short {lead}")
    second = await tb.submit(second_block, send=False)
    expect_converged(tb, first, 3)
    expect_converged(tb, second, 3)

    while not any(event[3] == 2 for event in watch.of("check")):
        await RisingEdge(tb.dut.clk_i)
    await ClockCycles(tb.dut.clk_i, lead)
    await tb.send(second, second_block)
    await tb.wait_jobs()
    await ClockCycles(tb.dut.clk_i, 50)


@cocotb.test()
async def capped_check_after_stop(dut):
    tb, watch = await bench(dut, "capped_check_after_stop")

    # the only check of a cap of 1 ends after the hand-over, and no job follows
    record = await tb.submit(crc_block(tb, long_job(tb), "alone"))
    expect_converged(tb, record, 3)
    await tb.finish()

    done = watch.of("tail_done")
    assert len(done) == 1 and done[0][2] == ST_IDLE, f"final check results {done}, expected one while idle"
    assert not watch.of("converged"), "the final check was taken by the head"


@cocotb.test()
async def delayed_check_passes_at_start(dut):
    tb, watch = await bench(dut, "delayed_check_passes_at_start")

    # the short job's D2 ends long before the long job's final check, so its D1 waits at start
    await run_long_then_short(tb, watch, 0)
    await tb.finish()

    done = watch.of("tail_done")
    assert len(done) == 1 and done[0][2] != ST_IDLE, f"final check results {done}, expected one under the next job"
    converged = watch.of("converged")
    assert [event[2:4] for event in converged] == [(ST_START, 4)], f"passing checks {converged}, expected one at start"


@cocotb.test()
async def delayed_check_passes_at_barrier(dut):
    tb, watch = await bench(dut, "delayed_check_passes_at_barrier")

    # a reference run gives the gap between the short job's passing check and its D2 barrier,
    # and the packet is then held back by that gap so that both fall in one cycle
    await run_long_then_short(tb, watch, 0)
    converged = watch.of("converged")[0][1]
    barrier = [event[1] for event in watch.of("barrier") if event[3] == 3][0]
    lead = converged - barrier
    assert lead > 0, f"the reference check passed {barrier - converged} cycles before the D2 barrier"

    watch.clear()
    await run_long_then_short(tb, watch, lead)
    await tb.finish()
    converged = watch.of("converged")
    assert [event[2:] for event in converged] == [(ST_RUN, 3, True)], (
        f"passing checks {converged} with the packet {lead} cycles later, expected one at the D2 barrier"
    )


@cocotb.test()
async def check_ends_before_handover(dut):
    tb = await PeriphBench.create(dut, "check_ends_before_handover", auto_pop=False)
    watch = CheckWatch(tb)
    start_soon(watch.run())
    await tb.load_random(1, SHORT)

    # nothing is popped, so the record after a full completion queue holds the tail and the
    # next job finishes its check before it can hand over
    for _ in range(DEPTH + 1):
        await tb.submit_job(short_job(tb).replace(iter_cap=1, crc_en=False), CLEAN_DB)
    job = short_job(tb).replace(iter_cap=1)
    await tb.submit_job(job, CLEAN_DB, u=crc_message(tb, job, "held")[0])
    for _ in range(200000 // 64):
        if watch.of("converged"):
            break
        await ClockCycles(dut.clk_i, 64)
    await tb.finish()

    converged = watch.of("converged")
    assert [event[2:4] for event in converged] == [(ST_FINISH, 2)], (
        f"passing checks {converged}, expected one before the hand-over"
    )
    record = tb.record_of(job.tag)
    assert record.result == CONVERGED and record.halves == 3 and record.crc_pass, f"model gave {record}"


@cocotb.test()
async def aborted_check_after_handover(dut):
    tb = await PeriphBench.create(dut, "aborted_check_after_handover")
    watch = CheckWatch(tb)
    start_soon(watch.run())
    await tb.load_random(0, LONG, fast=True)

    # the abort cuts the D2 after the first writing D1 while that D1's check still runs, so
    # the job reaches the tail as aborted and the passing check turns it into converged
    job = tb.new_job(LONG, iter_cap=4, **CRC)
    await tb.submit_job(job, CLEAN_DB, u=crc_message(tb, job, "aborted")[0])
    for _ in range(LONG * 4):
        if watch.of("check"):
            break
        await RisingEdge(dut.clk_i)
    assert watch.of("check"), "the first writing D1 started no check"
    await ClockCycles(dut.clk_i, 50)
    await tb.abort(job.tag, decoding=True)
    record = await tb.wait_record(job.tag)
    await tb.finish()

    done = watch.of("tail_done")
    assert len(done) == 1, f"final check results {done}, expected one in the tail"
    assert not watch.of("converged"), "the check of the cut job was taken by the head"
    assert record.result == CONVERGED and record.halves == 3 and record.crc_pass, f"model gave {record}"


# the cases are timed for one engine, so the sweep builds do not run this file
@pytest.mark.parametrize("parameters", [{"NUM_ENGINES": 1}], ids=build_id)
def test_top_crc_final(parameters):
    run_top(__file__, parameters)
