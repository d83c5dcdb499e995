import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from dv.tests.ldpc.tb_ldpc import (
    ABORTED,
    BUILDS,
    INVALID,
    VALID,
    Bench,
    Reg,
    build_id,
    run_ldpc,
)
from atd_ldpc_model import entry_word, header_words, random_profile, run_job, staircase_profile, validate


# every transfer takes a setup cycle, an access cycle and one wait state, so placed transfers
# complete at least three cycles apart
SPAN = 3


async def access_at(tb, cycle, address, value=None):
    # the setup phase starts so that the transfer completes in the given cycle, and the cycle
    # returned is the one in which it did. The caller must hold the APB lock.
    dut = tb.dut
    # the host's own transfer completes on the edge after it returns, and a test's clock need
    # not start on a whole cycle, so a placed transfer starts from a rising edge
    if not int(dut.clk_i.value):
        await RisingEdge(dut.clk_i)
    while tb.cycle < cycle - SPAN:
        await RisingEdge(dut.clk_i)
    if tb.cycle != cycle - SPAN:
        tb._fail(f"an access to {int(address):#05x} meant for cycle {cycle} could not start in time (now {tb.cycle})")
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = int(value is not None)
    dut.paddr_i.value = int(address)
    if value is not None:
        dut.pwdata_i.value = int(value) & 0xFFFFFFFF
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1
    await FallingEdge(dut.clk_i)
    while not int(dut.pready_o.value):
        await FallingEdge(dut.clk_i)
    data, error = int(dut.prdata_o.value), int(dut.pslverr_o.value)
    await RisingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    dut.pwrite_i.value = 0
    if tb.cycle != cycle:
        tb._fail(f"an access to {int(address):#05x} meant for cycle {cycle} completed in cycle {tb.cycle}")
    return tb.cycle, data, error


def register(tb, job, cycle):
    job.pushed_at = cycle
    job.profile = tb.profiles[job.desc.profile]
    job.profile_valid = tb.profile_state[job.desc.profile] == VALID
    job.index = len(tb.jobs)
    tb.jobs.append(job)


async def placed_push(tb, job, cycle):
    done, _, error = await access_at(tb, cycle, Reg.PUSH, 1)
    if error:
        tb._fail(f"PUSH of {job.name()} refused")
    register(tb, job, done)
    return done


async def placed_abort(tb, job, cycle, kind):
    done, _, error = await access_at(tb, cycle, Reg.ABORT, job.tag)
    if error:
        tb._fail(f"ABORT of tag {job.tag} refused")
    job.abort_kind = kind
    job.aborted_at = done
    return done


async def stage(tb, job):
    for index, word in enumerate(job.desc.words()):
        await tb.write(Reg.DESC0 + 4 * index, word)


async def queued_count(tb):
    return (await tb.read(Reg.STATUS)) & 0x1F


async def wait_queued(tb, count, timeout=2_000):
    for _ in range(timeout // 4):
        if await queued_count(tb) == count:
            return
        await ClockCycles(tb.dut.clk_i, 4)
    tb._fail(f"the descriptor queue never held {count} jobs")


async def quiet(tb):
    await tb.wait_jobs()
    await tb.input_idle()


def small_profile(tb, seed):
    return staircase_profile(np.random.default_rng(seed), min(tb.params.lanes, 16), 4, [4, 5, 4])


def zero_fields(status):
    return not any((status.iterations, status.saturated, status.erased, status.failed_checks, status.length_error))


@cocotb.test()
async def abort_as_job_is_taken(dut):
    tb = await Bench.create(dut, "abort_as_job_is_taken", cycles=60_000)
    await tb.load_profile(0, small_profile(tb, 120))

    def job(label, **fields):
        return tb.job(0, ebn0_db=2.0, label=label, iter_cap=2, **fields)

    # a STATUS read placed 3 to 7 cycles after the push dates the take from the queue
    taken = None
    for offset in range(SPAN, 8):
        await quiet(tb)
        probe = job(f"STATUS read {offset} after the push")
        await stage(tb, probe)
        async with tb.apb_lock:
            pushed = await placed_push(tb, probe, tb.cycle + SPAN + 1)
            _, status, _ = await access_at(tb, pushed + offset, Reg.STATUS)
        if taken is None and not status & 0x1F:
            taken = offset
        tb.send(probe)
    tb.log.info("descriptor queue empty from %s cycles after the push", taken)
    if taken is None:
        tb._fail("the input stage did not take a job within 7 cycles of its push into an idle stage")

    # the abort follows the push at 3 to 8 cycles, from the least gap that APB allows
    for offset in range(SPAN, 9):
        await quiet(tb)
        victim = job(f"aborted {offset} after its push")
        await stage(tb, victim)
        kind = "queued" if offset <= taken - 3 else "loading"
        async with tb.apb_lock:
            pushed = await placed_push(tb, victim, tb.cycle + SPAN + 1)
            await placed_abort(tb, victim, pushed + offset, kind)
        await tb.wait_jobs([victim])
        if victim.result != ABORTED or not zero_fields(victim.final.status):
            tb.error(f"{victim.name()}: {victim.final.kind}, expected aborted with every field 0")
        lag = victim.noticed_at - victim.aborted_at
        if lag > 8 + victim.notice_lag:
            tb.error(f"{victim.name()}: record seen {lag} cycles after the abort")

        # the tag stays reserved until a discarded TLAST beat of it or TAG_RELEASE
        await tb.push(job(f"tag of the job aborted at +{offset}", tag=victim.tag), refused=True)
        if offset % 2:
            follower = job(f"behind the strays of +{offset}")
            await tb.push(follower)
            tb.send(victim)
            tb.send(follower)
            await tb.wait_jobs([follower])
        else:
            await tb.write(Reg.TAG_RELEASE, victim.tag)
        await tb.submit(job(f"tag of +{offset} again", tag=victim.tag))
    await tb.finish()


@cocotb.test()
async def abort_behind_taken_head(dut):
    tb = await Bench.create(dut, "abort_behind_taken_head", cycles=150_000)
    await tb.load_profile(0, small_profile(tb, 121))

    async def three_jobs(label):
        # A takes one beat and writes its other words after the packet end, while B and C wait
        await quiet(tb)
        tb.hold_input()
        first = tb.job(0, ebn0_db=1.0, label=f"A {label}", iter_cap=1, stop_en=False, n_in=16)
        head = tb.job(0, ebn0_db=2.0, label=f"B {label}", iter_cap=1)
        middle = tb.job(0, ebn0_db=2.0, label=f"C {label}", iter_cap=1)
        for job in (first, head, middle):
            await tb.push(job)
        await wait_queued(tb, 2)
        tb.send(first)
        tb.hold_input(False)
        ended = await tb.wait_input_end(first)
        return first, head, middle, ended

    # three probes read STATUS back to back, each a cycle later than the one before, for the
    # cycle in which B leaves the queue
    drop = None
    for phase in range(SPAN):
        first, head, middle, ended = await three_jobs(f"probe {phase}")
        counts = []
        async with tb.apb_lock:
            for step in range(16):
                cycle, status, _ = await access_at(tb, ended + 6 + phase + SPAN * step, Reg.STATUS)
                counts.append((cycle - ended, status & 0x1F))
        later = [offset for offset, count in counts if count < 2]
        if later and (drop is None or later[0] < drop):
            drop = later[0]
        tb.log.info("queued jobs after the end of A's packet: %s", counts)
        tb.send(head)
        tb.send(middle)
        await tb.wait_jobs()
    if drop is None or drop < 8:
        tb._fail(f"B left the queue {drop} cycles after A's packet end, outside the reach of a placed abort")

    # C is still queued throughout. B is queued before the drop and loading from it.
    offsets = range(max(6, drop - 5), drop + 4)
    for offset in offsets:
        first, head, middle, ended = await three_jobs(f"C aborted +{offset}")
        async with tb.apb_lock:
            await placed_abort(tb, middle, ended + offset, "queued")
        tb.send(head)
        await tb.wait_jobs()
        if middle.result != ABORTED or not zero_fields(middle.final.status):
            tb.error(f"{middle.name()}: {middle.final.kind}, expected aborted while queued")
        if head.result == ABORTED:
            tb.error(f"{head.name()} aborted by the abort of C")

    for offset in offsets:
        first, head, middle, ended = await three_jobs(f"B aborted +{offset}")
        async with tb.apb_lock:
            await placed_abort(tb, head, ended + offset, "queued" if offset <= drop - 3 else "loading")
        tb.send(middle)
        await tb.wait_jobs()
        if head.result != ABORTED or not zero_fields(head.final.status):
            tb.error(f"{head.name()}: {head.final.kind}, expected aborted with every field 0")
        if middle.result == ABORTED:
            tb.error(f"{middle.name()} aborted by the abort of B")
    await tb.finish()


@cocotb.test()
async def lock_and_unlock_together(dut):
    tb = await Bench.create(dut, "lock_and_unlock_together", cycles=150_000)
    shared = small_profile(tb, 122)
    await tb.load_profile(0, small_profile(tb, 123))
    await tb.load_profile(1, shared)
    hdr0 = header_words(shared)[0]
    entry = entry_word(shared.entries[3])

    async def expect_locked(when):
        state = await tb.read(Reg.PROF_STATE)
        if not (state >> 9) & 1 or (state >> 2) & 3 != VALID:
            tb._fail(f"profile 1 not valid and locked {when} (PROF_STATE {state:#x})")
        await tb.write(Reg.PROF_ADDR, 1 << 16 | 3)
        await tb.write(Reg.PROF_HDR0, hdr0 ^ 0x100, error=True)
        await tb.write(Reg.PROF_DATA, entry ^ 0x1, error=True)
        await tb.write(Reg.PROF_VALIDATE, 1, error=True)
        await tb.expect_reg(Reg.PROF_HDR0, hdr0)
        await tb.expect_reg(Reg.PROF_ADDR, 1 << 16 | 3)

    async def expect_unlocked(when):
        state = await tb.read(Reg.PROF_STATE)
        if (state >> 9) & 1:
            tb._fail(f"profile 1 still locked {when} (PROF_STATE {state:#x})")
        await tb.write(Reg.PROF_ADDR, 1 << 16 | 3)
        await tb.write(Reg.PROF_HDR0, hdr0)
        await tb.write(Reg.PROF_DATA, entry)
        tb.profile_state[1] = INVALID
        await tb.wait_verdict(1, await tb.start_validation(1))

    async def check_second(second, label):
        await tb.wait_jobs([job for job in tb.jobs if job is not second])
        await expect_locked(f"while J2 ({label}) waits for its packet")
        tb.send(second)
        tb.hold_input(False)
        await tb.wait_jobs([second])
        await expect_unlocked(f"after the record of J2 ({label}) entered")

    # J1 with a configuration error is taken by an idle stage, and J2 is pushed 6 to 20
    # cycles after it. J2 shares DESC1 and DESC2 with J1, so only DESC0 is written between.
    for offset in range(2 * SPAN, 21):
        await quiet(tb)
        tb.hold_input()
        first = tb.job(1, label=f"J1, J2 at +{offset}", iter_cap=0)
        second = tb.job(1, ebn0_db=2.0, label=f"J2 at +{offset}", iter_cap=2)
        assert first.desc.words()[1:] == second.desc.words()[1:]
        await stage(tb, first)
        async with tb.apb_lock:
            pushed = await placed_push(tb, first, tb.cycle + SPAN + 1)
            await access_at(tb, pushed + SPAN, Reg.DESC0, second.desc.words()[0])
            await placed_push(tb, second, pushed + offset)
        await check_second(second, f"+{offset} after J1")

    # J1 waits behind a loading job on profile 0, whose abort sets when J1 is taken. J2 is
    # pushed 3 to 20 cycles after that abort.
    for offset in range(SPAN, 21):
        await quiet(tb)
        tb.hold_input()
        holder = tb.job(0, ebn0_db=2.0, label=f"holder, J2 at +{offset}", iter_cap=1)
        first = tb.job(1, label=f"J1 behind the holder, J2 at +{offset}", iter_cap=0)
        second = tb.job(1, ebn0_db=2.0, label=f"J2 at +{offset} after the holder's abort", iter_cap=2)
        await tb.push(holder)
        await wait_queued(tb, 0)
        await tb.push(first)
        await stage(tb, second)
        async with tb.apb_lock:
            aborted = await placed_abort(tb, holder, tb.cycle + SPAN + 1, "loading")
            await placed_push(tb, second, aborted + offset)
        await check_second(second, f"+{offset} after the holder's abort")
    await tb.finish()


@cocotb.test()
async def abort_at_final_decision(dut):
    tb = await Bench.create(dut, "abort_at_final_decision", cycles=300_000)
    profile = small_profile(tb, 124)
    await tb.load_profile(0, profile)
    info = tb.rng("info").integers(0, 2, profile.info_bits)
    clean = np.where(tb.encoder(profile).encode(info) == 1, -40, 40)

    variants = {
        "cap 1, stop off": dict(ebn0_db=0.5, iter_cap=1, stop_en=False),
        "clean, stop on": dict(llrs=clean, iter_cap=3, stop_en=True),
    }
    for name, fields in variants.items():
        # an unaborted run dates the decode from the packet end to the first output beat
        await quiet(tb)
        probe = await tb.submit(tb.job(0, label=f"{name} probe", **fields))
        ended = await tb.wait_input_end(probe)
        span = await tb.wait_output_valid(probe) - ended
        await tb.wait_jobs([probe])
        decoded = probe.words[3] & 0xFFFFFF
        if probe.result == ABORTED or probe.final.status.iterations != 1:
            tb._fail(f"{probe.name()} did not end after one iteration")

        # the abort steps cycle by cycle over the whole decode up to the first output beat
        seen = []
        for offset in range(max(6, span - decoded - 8), span + 3):
            await quiet(tb)
            tb.hold_input()
            victim = await tb.submit(tb.job(0, label=f"{name}, aborted +{offset}", **fields))
            tb.hold_input(False)
            ended = await tb.wait_input_end(victim)
            async with tb.apb_lock:
                await placed_abort(tb, victim, ended + offset, "decoding")
            await tb.wait_jobs([victim])
            seen.append((offset, victim.final.kind))

        # aborted after 0 iterations up to the decision, and not affected from it on
        kinds = [kind for _, kind in seen]
        switch = kinds.index("decoded") if "decoded" in kinds else len(kinds)
        tb.log.info("%s: aborted up to +%s of %d offsets", name, seen[switch - 1][0] if switch else None, len(seen))
        if not switch or switch == len(kinds):
            tb.error(f"{name}: the sweep did not cross the final decision ({seen[0]} to {seen[-1]})")
        if kinds[:switch] != ["aborted after 0 iterations"] * switch or kinds[switch:] != ["decoded"] * (len(kinds) - switch):
            tb.error(f"{name}: outcomes by abort offset {seen}, expected aborted after 0 iterations and then unaffected")
    await tb.finish()


@cocotb.test()
async def app_and_q_saturation(dut):
    tb = await Bench.create(dut, "app_and_q_saturation", cycles=60_000)
    dense = random_profile(np.random.default_rng(7), tb.params.lanes, lift=4, columns=8, layers=8, info_columns=4, degrees=[5] * 8)
    assert validate(dense, tb.params.lanes) == 0
    await tb.load_profile(0, dense)
    limit = (1 << (tb.params.llr_width + 1)) - 1
    rng = tb.rng("signs")

    # full-scale LLRs of random sign with about one in ten zero. The model's trace keeps the
    # blocks whose Q and APP sums both reach both limits.
    chosen = []
    for draw in range(12):
        llrs = np.where(rng.integers(0, 2, dense.code_bits) == 1, -127, 127)
        llrs[rng.random(dense.code_bits) < 0.1] = 0
        job = tb.job(0, llrs, label=f"draw {draw}", iter_cap=10, stop_en=False, scale=8, soft_en=True, out_all=True)
        traces = run_job(job.desc, dense, job.beats, tb.params.llr_width, trace=True).decoded.trace
        sums = [np.concatenate([getattr(layer, name).ravel() for layer in traces]) for name in ("q", "written")]
        if all(values.max() == limit and values.min() == -limit for values in sums):
            chosen.append(job)
        if len(chosen) == 3:
            break
    if len(chosen) < 3:
        tb._fail(f"only {len(chosen)} of 12 blocks saturate Q and APP at both limits in the model")

    for job in chosen:
        await tb.submit(job)
    await tb.finish()


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_ldpc_races(parameters):
    run_ldpc(__file__, parameters)
