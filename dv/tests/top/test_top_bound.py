from pathlib import Path

import cocotb
from cocotb import start_soon
from cocotb.triggers import ClockCycles, RisingEdge

from dv.tests.top.tb import IRQ_CPL, Bench, Reg, describe, random_table
from dv.tests.top.tb_multi import (
    StreamWatch,
    completion_bound,
    fast_table_load,
    labelled_seed,
    one_bank_table,
    run_multi,
)

LOG_MAP = 0
MAX_LOG = 1

SHORT = 2048
LONG = 16384


async def collect_status(tb, watch, entered):
    # records are popped as soon as they arrive, so the completion queue always has room
    # and irq_o rises two cycles after a record entered. The cycle after the entry, from
    # which STATUS counts the record, is taken as its end.
    dut = tb.dut
    await tb.enable_irq(IRQ_CPL)
    while True:
        if not int(dut.irq_o.value):
            await RisingEdge(dut.irq_o)
        rise = watch.irq_rise
        count = (await tb.read(Reg.STATUS) >> 5) & 0x1F
        seen_at = tb.cycle
        if count == 0:
            await ClockCycles(dut.clk_i, 8)
            continue
        for index in range(count):
            cpl0, cpl1 = await tb.pop_completion()
            tb.check_status(cpl0, cpl1)
            entered.append(rise - 1 if index == 0 and rise is not None else seen_at)
            watch.irq_rise = None


def check_bounds(tb, watch, entered):
    records = tb.status_order
    assert len(watch.pushes) == len(records) == len(entered)
    lines = []
    failures = []
    previous_end = 0
    for index, record in enumerate(records):
        job = record.job
        start = max(watch.pushes[index], watch.last_in[job.tag], previous_end)
        held = [
            earlier.job
            for earlier in records[:index]
            if earlier in tb.packet_order and watch.last_out[earlier.job.tag] > start
        ]
        bound = completion_bound(job, tb.params, held)
        taken = entered[index] - start
        halves = tb.halves_of([record])[0]
        lines.append(f"K={job.block_len} cap={job.iter_cap} halves={halves} held={len(held)}: {taken} of {bound} cycles")
        if taken > bound:
            failures.append(f"{describe(job)}: {taken} cycles from start at {start} to its record, bound {bound}")
        previous_end = entered[index]
    # the simulation runs in its build folder, which keeps the figures
    Path("completion_times.txt").write_text("\n".join(lines) + "\n")
    tb.log.info("completion times\n%s", "\n".join(lines))
    assert not failures, "; ".join(failures)


@cocotb.test()
async def completion_within_bound(dut):
    tb = await Bench.create(dut, "completion_within_bound", collect=False, in_gaps=0.1)
    watch = StreamWatch(tb)
    entered = []
    start_soon(watch.run())
    start_soon(collect_status(tb, watch, entered))
    tb.start_packet_checks()

    await fast_table_load(tb, 0, one_bank_table(SHORT, labelled_seed(tb, "short"), whole_half=True, params=tb.params))
    await fast_table_load(tb, 1, random_table(LONG, labelled_seed(tb, "long")))

    # never converging: the stability and crc checks run after every D1 and fail
    stubborn = dict(iter_cap=15, soft_en=True, stab_en=True, crc_en=True, crc_poly=0x864CFB, crc_init=0xB704CE)
    records = [
        await tb.run_job(-1.5, SHORT, terminated=True, algorithm=LOG_MAP, **stubborn),
        await tb.run_job(-1.5, SHORT, terminated=False, algorithm=MAX_LOG, **stubborn),
    ]

    # long soft packets, then short jobs that finish while they drain
    records += [await tb.run_job(2.0, LONG, table_sel=1, iter_cap=1, soft_en=True) for _ in range(2)]
    records += [await tb.run_job(3.0, SHORT, iter_cap=1, soft_en=index == 1) for index in range(3)]
    records.append(await tb.run_job(-1.5, SHORT, algorithm=MAX_LOG, **stubborn))

    await tb.finish()
    halves = tb.halves_of(records)
    assert halves[:2] == [31, 31] and halves[-1] == 31, f"halves {halves}: a low-SNR job stopped early"
    check_bounds(tb, watch, entered)


def test_top_bound():
    run_multi(__file__, {"NUM_ENGINES": 8})
