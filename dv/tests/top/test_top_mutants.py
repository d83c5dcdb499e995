import dataclasses

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from dv.tests.top.tb import (
    IRQ_CPL,
    Bench,
    Block,
    JobRecord,
    Reg,
    build_id,
    channel_llrs,
    frame_of,
    run_top,
)
from atd_model.crc import crc_register  # noqa: E402
from atd_model.encoder import encode, transmitted_bits  # noqa: E402
from atd_model.stream import pack_beats  # noqa: E402

ABORTED = 2
CAP_REACHED = 1
POLYNOMIALS = {8: 0x07, 16: 0x1021, 24: 0x864CFB}
WATCHDOG_US = 1000


def crc_appended(message, degree, init):
    # the register is shifted out MSB first behind the message, so the whole block leaves 0
    remainder = crc_register(message, degree, POLYNOMIALS[degree], init)
    tail = [(remainder >> (degree - 1 - index)) & 1 for index in range(degree)]
    return np.concatenate([np.asarray(message, dtype=np.int64), np.asarray(tail, dtype=np.int64)])


def block_of_bits(tb, job, ebn0_db, u):
    tb.blocks_made += 1
    seed = tb.seed(tb.blocks_made)
    rng = np.random.default_rng(seed)
    codeword = encode(u, job, tb.tables[job.table_sel])
    llrs = channel_llrs(transmitted_bits(codeword, job), ebn0_db, rng)
    return Block(job, seed, ebn0_db, u, llrs, pack_beats(llrs, job.tag))


async def submit_undecoded(tb, block):
    # the job is queued in the model without running it, so a later abort finds it waiting
    job = block.job
    assert tb.model.push(job), f"model refused the push of tag {job.tag}"
    record = JobRecord(job, block.seed, tb.bound(job))
    tb.records.append(record)
    tb.model.input_beats(block.beats)
    await tb.push_descriptor(job)
    await tb.send(record, block)
    return record


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def crc_with_short_last_unit(dut):
    tb = await Bench.create(dut, "crc_with_short_last_unit", out_gaps=0.2)
    await tb.load_random_table(0, 100)
    await tb.load_random_table(1, 41)
    rng = np.random.default_rng(tb.seed(0xC2C))

    # block lengths that are not a multiple of sixteen end in a short CRC unit and a part beat
    cases = [
        (0, 100, 16, 0, dict(soft_en=True), 2.5),
        (0, 100, 24, int(rng.integers(1 << 24)), dict(stab_en=True), 2.0),
        (1, 41, 8, int(rng.integers(1 << 8)), dict(soft_en=True, terminated=False), 3.0),
    ]
    for sel, length, degree, init, fields, ebn0_db in cases:
        u = crc_appended(rng.integers(0, 2, length - degree), degree, init)
        job = tb.new_job(length, table_sel=sel, crc_en=True, crc_degree=degree, crc_poly=POLYNOMIALS[degree], crc_init=init, **fields)
        await tb.submit(block_of_bits(tb, job, ebn0_db, u))

    # a CRC that never matches runs to the cap
    job = tb.new_job(100, iter_cap=3, soft_en=True, crc_en=True, crc_degree=16, crc_poly=POLYNOMIALS[16], crc_init=0xFFFF)
    await tb.submit(block_of_bits(tb, job, 3.0, rng.integers(0, 2, 100)))

    # the stability case may stop before its check, the others must end on the CRC
    passes = [(record.expected_status[0] >> 18) & 1 for record in tb.status_order]
    assert passes[0] and passes[2] and not passes[3], f"model CRC results {passes}"
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_waiting_jobs(dut):
    tb = await Bench.create(dut, "abort_waiting_jobs")
    await tb.load_random_table(0, 1000)
    await tb.load_random_table(1, 40)

    # a long decode and a loaded job hold both channel buffers, so the input stage waits with
    # the third job and the fourth stays in the descriptor queue
    busy = await submit_undecoded(tb, tb.block(tb.new_job(1000, iter_cap=15), 0.5))
    loaded = await submit_undecoded(tb, tb.block(tb.new_job(40, table_sel=1), 2.0))
    waiting = []
    for _ in range(2):
        job = tb.new_job(40, table_sel=1)
        assert tb.model.push(job)
        tb.records.append(JobRecord(job, (), tb.bound(job)))
        await tb.push_descriptor(job)
        waiting.append(job)
    await tb.source.wait()
    await ClockCycles(dut.clk_i, 500)

    # the queued job is aborted first, then the one the input stage holds
    for job in reversed(waiting):
        tb.model.abort(job.tag)
        tb._take_expectations()
        await tb.write(Reg.ABORT, job.tag)
    tb.model.run()
    tb._take_expectations()
    await tb.finish()
    order = [record.job.tag for record in tb.status_order]
    assert order == [waiting[1].tag, waiting[0].tag, busy.job.tag, loaded.job.tag], f"completion order {order}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_after_last_beat(dut):
    tb = await Bench.create(dut, "abort_after_last_beat", collect=False)
    await tb.load_random_table(0, 200)
    await tb.enable_irq(IRQ_CPL)
    source = dut.s_axis_tvalid_i, dut.s_axis_tready_o, dut.s_axis_tlast_i

    # each abort is written once the last beat is taken, so the tag must stay free
    for delay in range(4):
        job = tb.new_job(200)
        await tb.push_descriptor(job)
        await tb.source.send(frame_of(tb.block(job, 2.0).beats))
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if all(int(signal.value) for signal in source):
                break
        await ClockCycles(dut.clk_i, 1 + delay)
        await tb.write(Reg.ABORT, job.tag)
        while not int(dut.irq_o.value):
            await RisingEdge(dut.clk_i)
        cpl0, _ = await tb.pop_completion()
        assert (cpl0 & 0xFF, (cpl0 >> 8) & 0x7) == (job.tag, ABORTED), f"abort {delay} cycles after the last beat gave {cpl0:#x}"
        await ClockCycles(dut.clk_i, 200)

        # a push with the same tag is refused if the tag was reserved
        again = dataclasses.replace(tb.new_job(200), tag=job.tag)
        await tb.push_descriptor(again)
        await tb.write(Reg.ABORT, again.tag)
        while not int(dut.irq_o.value):
            await RisingEdge(dut.clk_i)
        cpl0, _ = await tb.pop_completion()
        assert cpl0 & 0xFF == job.tag
        await ClockCycles(dut.clk_i, 200)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def abort_at_half_end(dut):
    tb = await Bench.create(dut, "abort_at_half_end", collect=False)
    await tb.load_random_table(0, 40)
    await tb.enable_irq(IRQ_CPL)
    # the half starts of the iteration controller are only watched, to time the aborts
    ctrl = dut.u_iter_ctrl
    target = 3

    async def trial(lead):
        job = tb.new_job(40, iter_cap=15)
        await tb.push_descriptor(job)
        await tb.source.send(frame_of(tb.block(job, 1.0).beats))
        origin = tb.cycle
        starts = []
        while not int(dut.irq_o.value):
            await RisingEdge(dut.clk_i)
            if int(ctrl.half_start_o.value):
                starts.append(tb.cycle - origin)
            if lead is not None and tb.cycle - origin == reference[target] - lead:
                cocotb.start_soon(tb.write(Reg.ABORT, job.tag))
        cpl0, _ = await tb.pop_completion()
        assert cpl0 & 0xFF == job.tag
        await ClockCycles(dut.clk_i, 200)
        return (cpl0 >> 8) & 0x7, (cpl0 >> 12) & 0x1F, starts

    # an undisturbed job gives the cycle at which each half starts
    reference = []
    result, halves, starts = await trial(None)
    reference += starts
    assert (result, halves, len(reference)) == (CAP_REACHED, 31, 31)

    # aborts stepped one cycle at a time across the end of the half before the target
    seen = []
    for lead in range(24, -1, -1):
        result, halves, starts = await trial(lead)
        assert starts[:target] == reference[:target], f"half starts {starts} differ from the reference {reference}"
        assert result == ABORTED, f"abort {lead} cycles ahead of half {target} gave result {result}"
        seen.append(halves)
    tb.log.info("halves reported for leads 24 to 0: %s", seen)

    # a later abort never reports fewer halves, and the count moves once from the cut half to the next
    assert seen == sorted(seen), f"halves {seen} fall as the abort comes later"
    assert set(seen) == {target - 1, target}, f"halves {seen}, expected {target - 1} then {target}"


# the abort timings are set for one engine, so the sweep builds do not run this file
@pytest.mark.parametrize("parameters", [{"NUM_ENGINES": 1}], ids=build_id)
def test_top_mutants(parameters):
    run_top(__file__, parameters)
