from dataclasses import replace

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles

from dv.tests.ldpc.tb_ldpc import (
    BUILDS,
    INVALID,
    VALID,
    Bench,
    Reg,
    build_id,
    random_fields,
    run_ldpc,
)
from atd_ldpc_model import Beat, Entry, Profile, entry_word, header_words, staircase_profile, validate

RESERVED_HDR0 = 0x80808000
RESERVED_HDR1 = 0xFFFFFC00


def smallest_profile(lift):
    return Profile(lift, 2, 1, 1, [Entry(0, 0), Entry(1, lift - 1, True)])


async def wait_records(tb, count, timeout=20_000):
    for _ in range(timeout // 20):
        if await tb.status_count() >= count:
            return
        await ClockCycles(tb.dut.clk_i, 20)
    tb._fail(f"fewer than {count} records in the completion queue after {timeout} cycles")


async def wait_taken(tb, job, timeout=2_000):
    # the input stage has taken the job once the descriptor queue is empty
    for _ in range(timeout // 4):
        if not (await tb.read(Reg.STATUS)) & 0x1F:
            return
        await ClockCycles(tb.dut.clk_i, 4)
    tb._fail(f"{job.name()} was not taken from the descriptor queue")


@cocotb.test()
async def smallest_code(dut):
    tb = await Bench.create(dut, "smallest_code", cycles=60_000)
    lifts = sorted({2, 3, tb.params.lanes})
    rng = tb.rng("jobs")
    for index, lift in enumerate(lifts):
        profile = smallest_profile(lift)
        assert validate(profile, tb.params.lanes) == 0, f"the model refuses {profile}"
        await tb.load_profile(index, profile)

    for count in range(12):
        index = count % len(lifts)
        fields = random_fields(rng, tb.profiles[index], cap=(1, 8))
        label = f"nb 2, Z={lifts[index]} {count}"
        await tb.submit(tb.job(index, ebn0_db=float(rng.uniform(-1, 4)), label=label, **fields))
    for index, lift in enumerate(lifts):
        label = f"nb 2, Z={lift}, whole soft word"
        await tb.submit(tb.job(index, ebn0_db=0.0, label=label, iter_cap=6, stop_en=False, out_all=True, soft_en=True))
    await tb.finish()


@cocotb.test()
async def entry_and_header_ignored_bits(dut):
    tb = await Bench.create(dut, "entry_and_header_ignored_bits", cycles=60_000)
    rng = tb.rng("junk")
    good = staircase_profile(np.random.default_rng(91), min(tb.params.lanes, 12), 5, [4, 5, 4, 5])
    entries = list(good.entries)

    def changed(index, **fields):
        changed_entries = list(entries)
        changed_entries[index] = replace(entries[index], **fields)
        return good.replace_entries(changed_entries)

    cases = [
        ("valid", good),
        ("shift Z", changed(3, shift=good.lift)),
        ("column nb", changed(5, column=good.columns)),
        ("final entry without last", changed(len(entries) - 1, last=False)),
    ]

    # bit 7 and bits 31:16 of every entry word and the reserved header bits are set
    for index, (name, profile) in enumerate(cases):
        await tb.write(Reg.PROF_ADDR, index << 16)
        hdr0, hdr1 = header_words(profile)
        await tb.write(Reg.PROF_HDR0, hdr0 | RESERVED_HDR0)
        await tb.write(Reg.PROF_HDR1, hdr1 | RESERVED_HDR1)
        words = [entry_word(entry) | 0x80 | int(rng.integers(1, 1 << 16)) << 16 for entry in profile.entries]
        await tb.write_burst(Reg.PROF_DATA, words)
        tb.profiles[index] = profile
        tb.profile_state[index] = INVALID
        rule = await tb.wait_verdict(index, await tb.start_validation(index))
        tb.log.info("%s: rule %d", name, rule)

    # each header reads back through its own PROF_ADDR[17:16]
    for index, (name, profile) in enumerate(cases):
        await tb.write(Reg.PROF_ADDR, index << 16)
        hdr0, hdr1 = header_words(profile)
        await tb.expect_reg(Reg.PROF_HDR0, hdr0)
        await tb.expect_reg(Reg.PROF_HDR1, hdr1)

    rng = tb.rng("jobs")
    for count in range(4):
        fields = random_fields(rng, good, cap=(2, 8))
        label = f"entries with ignored bits {count}"
        await tb.submit(tb.job(0, ebn0_db=float(rng.uniform(0.5, 3)), label=label, **fields))
    await tb.finish()


@cocotb.test()
async def unfinished_until_record_enters(dut):
    tb = await Bench.create(dut, "unfinished_until_record_enters", collect=False, cycles=40_000)
    profile = staircase_profile(np.random.default_rng(92), min(tb.params.lanes, 10), 4, [4, 5, 4])
    other = staircase_profile(np.random.default_rng(93), min(tb.params.lanes, 8), 4, [4, 4, 5])
    await tb.load_profile(1, profile)

    first = tb.job(1, ebn0_db=2.0, label="first", iter_cap=4)
    await tb.submit(first)
    await wait_records(tb, 1)

    # the record waits unpopped: the job is finished, its profile unlocked and its tag free
    await tb.expect_reg(Reg.STATUS, 1 << 5)
    state = await tb.read(Reg.PROF_STATE)
    if (state >> 9) & 1 or (state >> 2) & 3 != VALID:
        tb._fail(f"profile 1 still locked or not valid with the record unpopped (PROF_STATE {state:#x})")
    await tb.load_profile(1, other)
    await tb.write(Reg.ABORT, first.tag)
    second = tb.job(1, ebn0_db=2.0, label="same tag, first record unpopped", iter_cap=4, tag=first.tag)
    await tb.submit(second)
    await wait_records(tb, 2)
    await tb.expect_reg(Reg.STATUS, 2 << 5)

    for _ in range(2):
        tb.check_status(await tb.pop_record())
    await tb.finish()


@cocotb.test()
async def tag_release_rules(dut):
    tb = await Bench.create(dut, "tag_release_rules", cycles=60_000)
    profile = staircase_profile(np.random.default_rng(94), min(tb.params.lanes, 12), 5, [4, 5, 4])
    await tb.load_profile(0, profile)

    def clean(label, **fields):
        return tb.job(0, ebn0_db=2.5, label=label, **{"iter_cap": 4, **fields})

    # a release of the tag of an unfinished job, waiting and then decoding, changes nothing
    tb.hold_input()
    running = clean("released while unfinished", iter_cap=12, stop_en=False)
    await tb.push(running)
    await tb.write(Reg.TAG_RELEASE, running.tag)
    await tb.push(clean("same tag, waiting", tag=running.tag), refused=True)
    tb.send(running)
    tb.hold_input(False)
    await tb.wait_input_end(running)
    await ClockCycles(dut.clk_i, 20)
    await tb.write(Reg.TAG_RELEASE, running.tag)
    await tb.push(clean("same tag, decoding", tag=running.tag), refused=True)
    await tb.wait_jobs([running])

    # a release before the input stage takes a job with an error does not stop its reservation
    tb.hold_input()
    holder = clean("holds the input stage")
    error = tb.job(0, label="error behind", iter_cap=0)
    await tb.push(holder)
    await tb.push(error)
    await tb.write(Reg.TAG_RELEASE, error.tag)
    tb.send(holder)
    tb.hold_input(False)
    await tb.wait_jobs([holder, error])
    await tb.push(clean("reserved after the early release", tag=error.tag), refused=True)
    await tb.write(Reg.TAG_RELEASE, error.tag)
    await tb.submit(clean("released", tag=error.tag))

    # a release of a tag that is neither reserved nor in use has no effect
    idle = tb.new_tag()
    await tb.write(Reg.TAG_RELEASE, idle)
    await tb.submit(clean("after an idle release", tag=idle))
    await tb.finish()


@cocotb.test()
async def discard_ended_by_first_beat(dut):
    tb = await Bench.create(dut, "discard_ended_by_first_beat", cycles=80_000, in_gaps=0.1)
    profile = staircase_profile(np.random.default_rng(95), min(tb.params.lanes, 12), 5, [4, 5, 4, 5])
    await tb.load_profile(0, profile)

    def clean(label):
        return tb.job(0, ebn0_db=2.5, label=label, iter_cap=4)

    def stray(tid):
        return Beat(0x00FF00FF00FF00FF00FF00FF00FF00FF, tid, 0, 0)

    def untied(job):
        beats = list(job.beats)
        beats[-1] = replace(beats[-1], tlast=0)
        return beats

    # the job's last beat lacks TLAST, and the discard that follows ends at a first beat
    # rather than a TLAST beat
    cases = {
        "next packet at once": lambda job, nxt, third: [untied(job), nxt.beats, third.beats],
        "strays, then the next packet": lambda job, nxt, third: [
            untied(job),
            [stray(job.tag), stray(nxt.tag), stray(7)],
            nxt.beats,
            third.beats,
        ],
        "own first beat again": lambda job, nxt, third: [untied(job), untied(job)[:2], nxt.beats, third.beats],
        "packet after next, so the next is lost": lambda job, nxt, third: [untied(job), third.beats],
    }
    flags = {
        "next packet at once": (True, False),
        "strays, then the next packet": (True, False),
        "own first beat again": (True, False),
        "packet after next, so the next is lost": (True, True),
    }
    for name, build in cases.items():
        job, nxt, third = clean(name), clean(f"after {name}"), clean(f"third after {name}")
        for each in (job, nxt, third):
            await tb.push(each)
        for beats in build(job, nxt, third):
            tb.send(beats)
        await tb.wait_jobs([job, nxt, third])
        seen = (job.final.status.length_error, nxt.final.status.length_error)
        if seen != flags[name] or third.final.status.length_error:
            tb.error(f"{name}: length errors {seen + (third.final.status.length_error,)}, expected {flags[name] + (False,)}")
    await tb.finish()


@cocotb.test()
async def foreign_first_beats_while_waiting(dut):
    tb = await Bench.create(dut, "foreign_first_beats_while_waiting", cycles=40_000)
    profile = staircase_profile(np.random.default_rng(98), min(tb.params.lanes, 12), 5, [4, 5, 4, 5])
    await tb.load_profile(0, profile)
    earlier = await tb.submit(tb.job(0, ebn0_db=2.5, label="earlier", iter_cap=4))
    await tb.wait_jobs()

    # first beats whose TID names no queued job, the finished job's and an unused one, are
    # strays and leave the waiting job's packet whole
    unused = tb.new_tag()
    foreign = [
        Beat(0x11, earlier.tag, 1, 1),
        Beat(0x22, unused, 1, 0),
        Beat(0x33, unused, 0, 1),
    ]
    for held in (True, False):
        label = "foreign beats " + ("before the push" if held else "while the job waits")
        job = tb.job(0, ebn0_db=2.5, label=label, iter_cap=4)
        nxt = tb.job(0, ebn0_db=2.5, label="behind", iter_cap=4)
        if held:
            tb.send(foreign)
            await ClockCycles(dut.clk_i, 20)
            await tb.push(job)
        else:
            await tb.push(job)
            await wait_taken(tb, job)
            tb.send(foreign)
        await tb.push(nxt)
        tb.send(job)
        tb.send(nxt)
        await tb.wait_jobs([job, nxt])
        flags = (job.final.status.length_error, nxt.final.status.length_error)
        if any(flags):
            tb.error(f"{label}: length errors {flags}, expected none")
    await tb.finish()


@cocotb.test()
async def input_rate_at_wide_lift(dut):
    tb = await Bench.create(dut, "input_rate_at_wide_lift", cycles=60_000)
    lanes = tb.params.lanes
    lifts = sorted({16, 17, lanes - 1, lanes})
    for index, lift in enumerate(lifts):
        await tb.load_profile(index, staircase_profile(np.random.default_rng(96 + index), lift, 10, [6, 7, 6, 7]))

    # whole packets without puncturing or fillers, each into a free buffer, from a source
    # that never pauses
    for index, lift in enumerate(lifts):
        for soft in (False, True):
            await tb.wait_jobs()
            job = tb.job(index, ebn0_db=1.5, label=f"Z={lift}", iter_cap=3, soft_en=soft)
            await tb.push(job)
            await wait_taken(tb, job)
            start = len(tb.accepted)
            tb.send(job)
            end = await tb.wait_input_end(job)
            cycles = tb.accepted_cycles[start:]
            cycles = cycles[: next(k for k, cycle in enumerate(cycles) if cycle == end) + 1]
            gaps = [(earlier, later) for earlier, later in zip(cycles, cycles[1:]) if later != earlier + 1]
            if len(cycles) != len(job.beats) or gaps:
                tb.error(f"{job.name()}: {len(cycles)} of {len(job.beats)} beats taken, with gaps between cycles {gaps[:6]}")
    await tb.finish()


@cocotb.test()
async def aborted_queued_job_not_counted(dut):
    tb = await Bench.create(dut, "aborted_queued_job_not_counted", collect=False, cycles=40_000)
    profile = staircase_profile(np.random.default_rng(97), min(tb.params.lanes, 12), 5, [4, 5, 4])
    await tb.load_profile(0, profile)

    # sixteen records of jobs with errors fill the completion queue
    errors = [tb.job(0, label=f"error {count}", iter_cap=0) for count in range(16)]
    for job in errors:
        await tb.push(job)
    await wait_records(tb, 16)

    # one job waits for its packet in the input stage, three more are queued
    tb.hold_input()
    holder = tb.job(0, ebn0_db=2.5, label="holder", iter_cap=4)
    await tb.push(holder)
    await wait_taken(tb, holder)
    queued = [tb.job(0, ebn0_db=2.5, label=f"queued {count}", iter_cap=4) for count in range(3)]
    for job in queued:
        await tb.push(job)
    await tb.expect_reg(Reg.STATUS, 1 << 10 | 16 << 5 | 3)

    # the aborted job leaves the count at once, while its record waits for room
    await tb.abort(queued[1], "queued")
    await ClockCycles(dut.clk_i, 8)
    await tb.expect_reg(Reg.STATUS, 1 << 10 | 16 << 5 | 2)
    tb.check_status(await tb.pop_record())
    await ClockCycles(dut.clk_i, 8)
    await tb.expect_reg(Reg.STATUS, 1 << 10 | 16 << 5 | 2)

    for _ in range(16):
        tb.check_status(await tb.pop_record())
    order = [job.tag for job in tb.status_order]
    expected = [job.tag for job in errors] + [queued[1].tag]
    assert order == expected, f"records popped in order {order}, expected {expected}"

    tb.start_status_collector()
    tb.hold_input(False)
    for job in (holder, queued[0], queued[2]):
        tb.send(job)
    await tb.finish()


@cocotb.test()
async def aborted_loading_record_first(dut):
    tb = await Bench.create(dut, "aborted_loading_record_first", collect=False, cycles=40_000)
    profile = staircase_profile(np.random.default_rng(99), min(tb.params.lanes, 12), 5, [4, 5, 4])
    await tb.load_profile(0, profile)
    errors = [tb.job(0, label=f"error {count}", iter_cap=0) for count in range(16)]
    for job in errors:
        await tb.push(job)
    await wait_records(tb, 16)

    # a job loads two beats, and jobs with errors are queued behind it
    loading = tb.job(0, ebn0_db=2.5, label="aborted while loading", iter_cap=4)
    await tb.push(loading)
    await wait_taken(tb, loading)
    tb.send(loading.beats[:2])
    await tb.input_idle()
    behind = [tb.job(0, label=f"error behind {count}", iter_cap=0) for count in range(3)]
    for job in behind:
        await tb.push(job)
    await ClockCycles(dut.clk_i, 12)
    await tb.abort(loading, "loading")

    # its record and the first record behind it both wait for room, and the pop lets the
    # aborted one in first
    await ClockCycles(dut.clk_i, 40)
    await tb.expect_reg(Reg.STATUS, 1 << 10 | 16 << 5, 1 << 10 | 0x1F << 5)
    for _ in range(16 + 1 + len(behind)):
        await wait_records(tb, 1)
        tb.check_status(await tb.pop_record())
    order = [job.label for job in tb.status_order]
    expected = [job.label for job in (*errors, loading, *behind)]
    assert order == expected, f"records popped in order {order[15:]}, expected {expected[15:]} after the first 15"
    await tb.finish()


@cocotb.test()
async def locks_whatever_the_outcome(dut):
    tb = await Bench.create(dut, "locks_whatever_the_outcome", collect=False, cycles=40_000)
    profile = staircase_profile(np.random.default_rng(100), min(tb.params.lanes, 12), 5, [4, 5, 4])
    await tb.load_profile(0, profile)
    await tb.load_profile(1, profile)

    # a profile never written since reset fails on its cleared header
    tb.profiles[3] = Profile(0, 0, 0, 0, [], 0)
    await tb.wait_verdict(3, await tb.start_validation(3))

    async def locked(expected, when):
        state = await tb.read(Reg.PROF_STATE)
        if bool((state >> 9) & 1) != expected:
            tb._fail(f"profile 1 {'not ' if expected else ''}locked {when} (PROF_STATE {state:#x})")
        await tb.write(Reg.PROF_ADDR, 1 << 16)
        await tb.write(Reg.PROF_HDR1, profile.entry_count, error=expected)
        if not expected:
            await tb.wait_verdict(1, await tb.start_validation(1))

    # a job with a configuration error on a valid profile locks it until its record enters
    tb.hold_input()
    holder = tb.job(0, ebn0_db=2.5, label="holder", iter_cap=4)
    error = tb.job(1, label="configuration error", iter_cap=0)
    await tb.push(holder)
    await tb.push(error)
    await locked(True, "while its job with an error is queued")
    await tb.write(Reg.PROF_VALIDATE, 1, error=True)
    tb.send(holder)
    tb.hold_input(False)
    await wait_records(tb, 2)
    await locked(False, "once the record of its job with an error entered")

    # so does a job aborted while queued, while its record waits for room
    fillers = [tb.job(0, label=f"error {count}", iter_cap=0) for count in range(14)]
    for job in fillers:
        await tb.push(job)
    await wait_records(tb, 16)
    tb.hold_input()
    waiting = tb.job(0, ebn0_db=2.5, label="waiting", iter_cap=4)
    aborted = tb.job(1, ebn0_db=2.5, label="aborted while queued", iter_cap=4)
    await tb.push(waiting)
    await tb.push(aborted)
    await tb.abort(aborted, "queued")
    await ClockCycles(dut.clk_i, 8)
    await locked(True, "while the record of its aborted job waits for room")
    tb.check_status(await tb.pop_record())
    await ClockCycles(dut.clk_i, 8)
    await locked(False, "once the record of its aborted job entered")

    for _ in range(16):
        await wait_records(tb, 1)
        tb.check_status(await tb.pop_record())
    order = [job.label for job in tb.status_order]
    expected = [job.label for job in (holder, error, *fillers, aborted)]
    assert order == expected, f"records popped in order {order}, expected {expected}"
    tb.start_status_collector()
    tb.hold_input(False)
    tb.send(waiting)
    await tb.finish()


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_ldpc_rules(parameters):
    run_ldpc(__file__, parameters)
