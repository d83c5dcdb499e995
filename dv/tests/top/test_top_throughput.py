import os
import statistics

import cocotb
import pytest
from cocotb import start_soon

from dv.tests.top.tb import REPO, Bench, random_table
from dv.tests.top.tb_multi import StreamWatch, fast_table_load, labelled_seed, run_multi

ENABLED = os.environ.get("ATD_THROUGHPUT", "0") == "1"
REPORT = REPO / "build" / "throughput" / "report.txt"

BLOCK_LEN = 16384
JOBS = 6
CLOCK_MHZ = 533
REQUIRED_MBPS = 230


@cocotb.test()
async def longest_blocks_back_to_back(dut):
    tb = await Bench.create(dut, "throughput")
    assert tb.params.num_engines == 8 and tb.params.max_block_len == BLOCK_LEN

    await fast_table_load(tb, 0, random_table(BLOCK_LEN, labelled_seed(tb, "table")))
    watch = StreamWatch(tb)
    start_soon(watch.run())

    records = [await tb.run_job(0.8, BLOCK_LEN, iter_cap=6) for _ in range(JOBS)]
    await tb.finish()

    tags = [record.job.tag for record in records]
    first_in = watch.first_in
    last_out = watch.last_out
    assert all(tag in first_in and tag in last_out for tag in tags), "a job's first or last beat was not seen"
    assert tb.halves_of(records) == [13] * JOBS

    # jobs 2 to 6 are counted, although the window also holds most of the
    # decoding of job 1, so the figure is a little below the steady state
    window = last_out[tags[-1]] - first_in[tags[1]]
    per_block = window / (JOBS - 1)
    mbps = BLOCK_LEN * CLOCK_MHZ / per_block
    spacing = [last_out[b] - last_out[a] for a, b in zip(tags, tags[1:])]
    period = statistics.median(spacing)

    REPORT.parent.mkdir(parents=True, exist_ok=True)
    REPORT.write_text(
        f"Athos-TDEC throughput (make throughput)\n"
        f"build: NUM_ENGINES=8 WINDOW_LEN=32 LLR_WIDTH=8 MAX_BLOCK_LEN={BLOCK_LEN}\n"
        f"jobs: {JOBS} back to back, K={BLOCK_LEN}, rate 1/3, terminated, random table, cap 6, no stopping "
        f"(13 halves), log-MAP, hard output only, no stream pauses\n"
        f"window: first input beat of job 2 to last output beat of job {JOBS}, {window} cycles\n"
        f"cycles per block: {per_block:.0f} ({window} / {JOBS - 1} blocks)\n"
        f"throughput: {mbps:.1f} Mb/s at {CLOCK_MHZ} MHz, required {REQUIRED_MBPS} Mb/s\n"
        f"steady state: last output beats {period:.0f} cycles apart ({spacing}), "
        f"{BLOCK_LEN * CLOCK_MHZ / period:.1f} Mb/s\n"
    )
    tb.log.info("\n%s", REPORT.read_text())
    assert mbps >= REQUIRED_MBPS, f"{mbps:.1f} Mb/s is below {REQUIRED_MBPS} Mb/s"


@pytest.mark.skipif(not ENABLED, reason="long run, started by make throughput (ATD_THROUGHPUT=1)")
def test_top_throughput():
    run_multi(__file__, {"NUM_ENGINES": 8})
