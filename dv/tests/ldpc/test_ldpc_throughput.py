from collections import Counter

import cocotb
import pytest
from cocotb import start_soon
from cocotb.triggers import ReadOnly, RisingEdge

from dv.common import runner
from dv.tests.ldpc.tb_ldpc import DEFAULT, THROUGHPUT, Bench, build_id, reference_code, run_ldpc

CLOCK_MHZ = 533
TARGET_MBPS = 300
ITERATIONS = 10
REPORT = runner.BUILD / "ldpc-throughput" / "report.txt"

# controller states in which the decoding cycles are counted
ST_RUN = 2
ST_DRAIN = 3

WAITS = ["hazard", "fifo", "final", "drain", "prefetch"]
WAIT_NAMES = {
    "fifo": "Q FIFO full",
    "final": "finalize queue full",
    "drain": "iteration drain",
    "prefetch": "prefetch FIFO empty",
}


async def count_read_side(dut, counts):
    # one Counter a job in the order the controller takes them, over the cycles that its
    # cycle count covers. A cycle without an issue is put down to the first cause that holds,
    # with the scoreboard first.
    ctrl = dut.u_ctrl
    names = [
        "accept",
        "started_q",
        "state_q",
        "pass",
        "hazard_wait",
        "issue_window",
        "head_valid",
        "inflight_room",
        "head_first",
        "pending_room",
    ]
    signals = {name: getattr(ctrl, name) for name in names}
    while True:
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        now = {name: int(signal.value) for name, signal in signals.items()}
        if now["accept"]:
            counts.append(Counter())
        if not now["started_q"] or now["state_q"] not in (ST_RUN, ST_DRAIN):
            continue
        count = counts[-1]
        count["cycles"] += 1
        if now["pass"]:
            count["issue"] += 1
        elif now["hazard_wait"]:
            count["hazard"] += 1
        elif not now["issue_window"]:
            count["drain"] += 1
        elif not now["head_valid"]:
            count["prefetch"] += 1
        elif not now["inflight_room"]:
            count["fifo"] += 1
        elif now["head_first"] and not now["pending_room"]:
            count["final"] += 1
        else:
            count["unexplained"] += 1


@cocotb.test()
async def reference_code_throughput(dut):
    # back-to-back jobs of the reference code, 10 iterations without stopping, measured from
    # the last output beat of one job to that of the next
    jobs = 24 if THROUGHPUT else 5
    tb = await Bench.create(dut, "reference_code_throughput", cycles=30_000 + 2_500 * jobs)
    counts = []
    start_soon(count_read_side(dut, counts))
    profile = reference_code()
    await tb.load_profile(0, profile)
    for count in range(jobs):
        await tb.submit(tb.job(0, ebn0_db=2.0, label=f"throughput {count}", iter_cap=ITERATIONS, stop_en=False))
    await tb.finish()

    ends = [tb.last_out[job.tag] for job in tb.jobs]
    gaps = [later - earlier for earlier, later in zip(ends, ends[1:])]
    steady = gaps[1:] if len(gaps) > 1 else gaps
    cycles = sum(steady) / len(steady)
    decoding = [job.words[3] & 0xFFFFFF for job in tb.jobs]
    rate = profile.info_bits * CLOCK_MHZ / cycles
    layers = profile.layers * ITERATIONS

    # the sampled cycles must cover the job's own count, with one issue an entry after the first
    assert len(counts) == jobs, f"the controller took {len(counts)} jobs, expected {jobs}"
    for job, count, reported in zip(tb.jobs, counts, decoding):
        assert count["cycles"] == reported, f"{job.name()}: {count['cycles']} cycles sampled, {reported} reported"
        assert count["issue"] == profile.entry_count * ITERATIONS - 1, f"{job.name()}: {count['issue']} issues sampled"
        assert count["unexplained"] == 0, f"{job.name()}: {count['unexplained']} cycles without an issue or a cause"

    def per_layer(count, *kinds):
        return sum(count[kind] for kind in kinds) / layers

    others = WAITS[1:]
    total = sum(counts, Counter())
    lines = [
        f"reference code Z={profile.lift} K={profile.info_bits} E={profile.entry_count} mb={profile.layers}, "
        f"{ITERATIONS} iterations, stop off, {jobs} jobs",
        f"cycles a job at the ports {cycles:.1f} (from {min(steady)} to {max(steady)})",
        f"decoding cycles a job {sum(decoding) / len(decoding):.1f}",
        f"{rate:.1f} Mb/s of information bits at {CLOCK_MHZ} MHz",
        f"read-side waits a layer over {jobs} jobs of {layers} layers: "
        f"{total['hazard'] / (layers * jobs):.2f} on the scoreboard, {sum(total[kind] for kind in others) / (layers * jobs):.2f} other",
        "other waits a layer: " + ", ".join(f"{WAIT_NAMES[kind]} {total[kind] / (layers * jobs):.2f}" for kind in others),
        "",
        f"{'job':>4} {'cycles':>7} {'layers':>7} {'hazard waits a layer':>21} {'other waits a layer':>20}",
    ]
    for index, count in enumerate(counts):
        lines.append(
            f"{index:>4} {count['cycles']:>7} {layers:>7} {per_layer(count, 'hazard'):>21.2f} {per_layer(count, *others):>20.2f}"
        )
    for line in lines:
        tb.log.info(line)
    REPORT.parent.mkdir(parents=True, exist_ok=True)
    REPORT.write_text("\n".join(lines) + "\n")
    if THROUGHPUT:
        assert rate >= TARGET_MBPS, f"{rate:.1f} Mb/s is below the target of {TARGET_MBPS} Mb/s"


@pytest.mark.parametrize("parameters", [DEFAULT], ids=build_id)
def test_ldpc_throughput(parameters):
    run_ldpc(__file__, parameters)
