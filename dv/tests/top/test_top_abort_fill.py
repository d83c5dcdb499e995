from dataclasses import replace

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from dv.tests.top.tb import Bench, Reg, build_id, describe, describe_status, mask_of, run_top
from dv.tests.top.tb_periph import ABORTED

from atd_model.stream import llr_count  # noqa: E402

LENGTHS = (64, 40)
GAPS = (1, 2, 3, 5)
LOST_GAPS = (1, 2, 3, 4, 6)
IDLE_CYCLES = 8
WATCHDOG_US = 2000

# one engine, and the two-engine build that the abort tests share
BUILDS = [
    {"NUM_ENGINES": 1},
    {"NUM_ENGINES": 2, "WINDOW_LEN": 16, "LLR_WIDTH": 5, "MAX_BLOCK_LEN": 1024},
]

# period 8 with 17 of every 24 LLRs kept, so the writer never holds the input back
KEEP_17_OF_24 = mask_of([7] + [3] * 7)

# the writer never holds these packets back, so the cycle of a beat decides whether the abort
# came before it
TIMED_JOBS = {
    "K=64 terminated": dict(block_len=64, terminated=True),
    "K=40 unterminated": dict(block_len=40, terminated=False, table_sel=1),
    "K=64 punctured": dict(block_len=64, terminated=False, punct_period=8, punct_mask=KEEP_17_OF_24),
}

# a lost packet leaves the writer idle, so any length and pattern gives exact timing
LOST_JOBS = {
    "K=64 terminated": dict(block_len=64, terminated=True),
    "K=40 terminated": dict(block_len=40, terminated=True, table_sel=1),
    "K=40 punctured": dict(block_len=40, terminated=True, table_sel=1, punct_period=3, punct_mask=mask_of([3, 5, 1])),
}


class FillBench(Bench):
    def __init__(self, dut, name):
        super().__init__(dut, name)
        # the input is driven cycle by cycle below, so the frame driver stays parked
        self.source.assert_reset(True)
        dut.s_axis_tvalid_i.value = 0

    def job(self, block_len, **fields):
        fields.setdefault("iter_cap", 1)
        return self.new_job(block_len, **fields)

    async def push(self, job):
        await self.push_job(job, ("abort fill", job.tag))

    def drive(self, beat):
        dut = self.dut
        dut.s_axis_tvalid_i.value = int(beat is not None)
        if beat is not None:
            dut.s_axis_tdata_i.value = int(beat.tdata)
            dut.s_axis_tid_i.value = int(beat.tid)
            dut.s_axis_tuser_i.value = int(beat.tuser)
            dut.s_axis_tlast_i.value = int(beat.tlast)

    async def send_free(self, beats, cycles=4000):
        # beats after the abort, each given to the model as the block accepts it
        dut = self.dut
        for beat in beats:
            await RisingEdge(dut.clk_i)
            self.drive(beat)
            for _ in range(cycles):
                await FallingEdge(dut.clk_i)
                if int(dut.s_axis_tready_o.value):
                    break
                await RisingEdge(dut.clk_i)
            else:
                raise AssertionError(f"input beat not accepted within {cycles} cycles")
            self.model.input_beats([beat])
        await RisingEdge(dut.clk_i)
        self.drive(None)

    async def timed_abort(self, victim, lead, last, gap, margin):
        # the lead beats go back to back, the last beat follows after an idle gap and is
        # accepted in cycle c, and pready is high for the write to ABORT in cycle t = c + gap
        dut = self.dut
        schedule = {index + 1: beat for index, beat in enumerate(lead)}
        accept = len(lead) + IDLE_CYCLES + 3
        schedule[accept] = last
        abort_at = accept + gap
        accepted = []
        irq_seen = []
        await self.apb_lock.acquire()
        for cycle in range(abort_at + 6):
            await RisingEdge(dut.clk_i)
            self.drive(schedule.get(cycle))
            if cycle <= abort_at + 1:
                write = abort_at - 2 <= cycle <= abort_at
                dut.psel_i.value = int(write)
                dut.penable_i.value = int(write and cycle >= abort_at - 1)
                dut.pwrite_i.value = int(write)
                dut.paddr_i.value = int(Reg.ABORT) if write else 0
                dut.pwdata_i.value = victim.tag if write else 0
            if cycle == abort_at + 1:
                self.apb_lock.release()
            await FallingEdge(dut.clk_i)

            if cycle in schedule:
                assert int(dut.s_axis_tready_o.value), f"beat of cycle c{cycle - accept:+d} not accepted"
                accepted.append((cycle, schedule[cycle]))
            if cycle <= abort_at:
                ready = int(dut.pready_o.value)
                assert ready == (cycle == abort_at), f"pready_o {ready} in cycle t{cycle - abort_at:+d}"
            if cycle >= abort_at:
                irq_seen.append(int(dut.irq_o.value))
            if cycle == abort_at:
                assert not int(dut.pslverr_o.value), "write to ABORT refused"
                self.abort_model(victim, accepted, abort_at - margin)

        # the completion queue was empty, so irq_o rises in X + 2 = t + 5
        assert irq_seen[:6] == [0, 0, 0, 0, 0, 1], f"irq_o {irq_seen} from cycle t"

    def abort_model(self, victim, accepted, handled_by):
        # a beat accepted by cycle t - margin has been handled before the abort
        *lead, (cycle, last) = accepted
        before = [beat for _, beat in lead] + ([last] if cycle <= handled_by else [])
        self.model.input_beats(before)
        self.model.abort(victim.tag)
        if cycle > handled_by:
            self.model.input_beats([last])
        self._take_expectations()
        self.record(victim).ready_at = self.cycle


async def bench(dut, name):
    tb = FillBench(dut, name)
    await tb.reset()
    tb.start_collectors()
    for sel, length in enumerate(LENGTHS):
        await tb.load_random_table(sel, length)
    return tb


async def abort_case(tb, victim, follower, lead, last, gap, margin, rest):
    await tb.push(victim)
    await tb.push(follower)
    await ClockCycles(tb.dut.clk_i, 100)
    await tb.timed_abort(victim, lead, last, gap, margin)
    await tb.send_free(rest)
    tb.model.run()
    tb._take_expectations()
    tb.record(follower).ready_at = tb.cycle

    want0, want1 = tb.record(victim).expected_status
    tb.log.info("gap %d: %s expects %s", gap, describe(victim), describe_status(want0, want1))
    assert (want0 >> 8) & 0x7 == ABORTED
    await tb.wait_jobs()
    return bool(want0 >> 11 & 1), want1 >> 16


def check_fill(tb, victim, outcome, taken, filled):
    # the model must have filled the packet when the abort came late enough
    length_error, erased = outcome
    block = tb.record(victim)
    assert length_error == filled, f"{block.name}: length_error {length_error}, expected {filled}"
    if filled:
        assert erased >= llr_count(victim) - 16 * taken, f"{block.name}: {erased} erased LLRs, the fill is missing"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def lost_packet(dut):
    tb = await bench(dut, "lost_packet")
    for name, fields in LOST_JOBS.items():
        for gap in LOST_GAPS:
            victim, follower = tb.job(**fields), tb.job(40, table_sel=1)
            beats = tb.block(follower, 2.5).beats

            # the first beat of the next packet finds the victim waiting
            tb.log.info("%s, lost packet, abort %d cycles after the next first beat", name, gap)
            outcome = await abort_case(tb, victim, follower, [], beats[0], gap, 3, beats[1:])
            check_fill(tb, victim, outcome, 0, gap >= 3)
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def cut_packet(dut):
    tb = await bench(dut, "cut_packet")
    for name, fields in TIMED_JOBS.items():
        for gap in GAPS:
            victim, follower = tb.job(**fields), tb.job(40, table_sel=1)
            lead = tb.block(victim, 2.5).beats[:3]
            beats = tb.block(follower, 2.5).beats

            # three beats, then the first beat of the next packet ends the victim's early
            tb.log.info("%s, cut after 3 beats, abort %d cycles after the next first beat", name, gap)
            outcome = await abort_case(tb, victim, follower, lead, beats[0], gap, 2, beats[1:])
            check_fill(tb, victim, outcome, 3, gap >= 2)
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def short_tlast(dut):
    tb = await bench(dut, "short_tlast")
    for name, fields in TIMED_JOBS.items():
        for gap in GAPS:
            victim, follower = tb.job(**fields), tb.job(40, table_sel=1)
            lead = tb.block(victim, 2.5).beats[:3]
            last = replace(lead.pop(), tlast=1)

            # the third beat carries TLAST, so the victim's packet ends early
            tb.log.info("%s, TLAST on beat 3, abort %d cycles after it", name, gap)
            outcome = await abort_case(tb, victim, follower, lead, last, gap, 2, tb.block(follower, 2.5).beats)
            check_fill(tb, victim, outcome, 3, gap >= 2)
    await tb.finish()


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_abort_fill(parameters):
    run_top(__file__, parameters)
