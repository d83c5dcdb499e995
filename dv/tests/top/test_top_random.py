import math
import os
from collections import Counter, defaultdict, deque

import cocotb
import pytest
from cocotb import start_soon
from cocotb.triggers import ClockCycles, RisingEdge

from dv.tests.top.tb import ID_VALUE, Reg, build_id, config_value
from dv.tests.top.tb_periph import (
    ABORTED,
    CAP,
    CONFIG_ERROR,
    CONVERGED,
    IRQ_STRAY,
    IRQ_TBL_DONE,
    TABLE_ERROR,
    PeriphBench,
    crc_appended,
    run_periph,
)

from atd_model.job import config_error  # noqa: E402

# CI runs one seed of EPOCHS table loads; make regress sets more on other seeds
EPOCHS = int(os.environ.get("ATD_RANDOM_EPOCHS", "10"))
WATCHDOG_US = 4000 + 600 * EPOCHS

MAX_LENGTH = 16384
LARGE_CAP = 3

# channel quality above the fixed-point waterfall of the model (log-MAP, K = 1,024, rate 1/3,
# BER 1e-4 at 0.92 dB in make accuracy), raised for the rate that puncturing leaves and for a
# rescale, which saturates or coarsens the stored LLRs. Most jobs sit 1 to 3 dB above it and
# the rest near or below it. In the model this converges about half of the good jobs and a
# fifth to a quarter of those near the waterfall.
ACCURACY_DB = 0.92
RATE_EXTRA_DB = 1.5
RESCALE_DB = 0.7
HARD_SHARE = 0.3
HARD_MARGIN_DB = (-1.5, 0.5)
CLEAN_MARGIN_DB = (1.0, 3.0)

# an abort aimed at a decoding job waits at least the channel buffer load of the
# completion bound after the job's last input beat, so the job has left the input
# stage and the model can resolve it from the record
SETTLE_CYCLES = 64

BUILDS = [{"NUM_ENGINES": 8}]

# the first job of these epochs is of a fixed kind, so every run has each kind
FIRST_KIND = {1: "configuration error", 3: "table error", 4: "queued abort", 5: "decoding abort", 6: "loading abort"}


class Traffic:
    def __init__(self, tb):
        self.tb = tb
        self.rng = tb.rng("traffic")
        self.users = {0: [], 1: []}
        self.lengths = {}
        self.failed = []
        self.unsure_tags = set()
        self.stall_task = None
        self.resets = 0
        self.jobs_after_reset = 0
        self.kinds = Counter()
        self.results = Counter()
        self.records_checked = 0
        self.lengths_run = []

        # the channel of each pushed job by tag, and the outcomes of good jobs by channel
        self.channels = defaultdict(deque)
        self.outcomes = Counter()

    # tags

    def blocked_tags(self):
        # a tag is blocked while any reading of the model that the ports allow still uses it
        tb = self.tb
        blocked = set(self.unsure_tags)
        for world in tb.worlds:
            model = world.model
            unclaimed = {tag for tag, waiting in model.unclaimed.items() if waiting}
            blocked |= model.unfinished_tags() | model.reserved | unclaimed
        if tb.open_abort is not None:
            blocked.add(tb.open_abort[0])
        return blocked

    def fresh_tag(self):
        tb = self.tb
        blocked = self.blocked_tags()
        for _ in range(255):
            tag = tb.next_tag
            tb.next_tag = tb.next_tag % 255 + 1
            if tag not in blocked:
                return tag
        raise AssertionError("every tag is in use or reserved")

    # descriptors

    def length(self, epoch):
        # the extremes come early on every seed, the rest leans to short blocks
        if epoch == 0:
            return 40
        if epoch == 2:
            return MAX_LENGTH
        draw = self.rng.random()
        if draw < 0.05:
            return int(self.rng.integers(8192, MAX_LENGTH + 1))
        if draw < 0.2:
            return int(self.rng.integers(1000, 4097))
        if draw < 0.5:
            return int(self.rng.integers(256, 1000))
        return int(self.rng.integers(40, 256))

    def puncturing(self):
        rng = self.rng
        if rng.random() < 0.5:
            return 1, 0b111
        period = int(rng.integers(1, 17))
        keep = (rng.random(3 * period) < 0.7).astype(int)
        if not keep.any():
            keep[int(rng.integers(0, 3 * period))] = 1
        mask = sum(int(bit) << index for index, bit in enumerate(keep))
        # bits past the period are ignored
        if rng.random() < 0.3:
            mask |= int(rng.integers(0, 1 << 16)) << (3 * period) & ((1 << 48) - 1)
        return period, mask

    def fields(self, length, sel):
        rng = self.rng
        period, mask = self.puncturing()
        standard = rng.random() < 0.5
        fields = dict(
            terminated=bool(rng.random() < 0.6),
            g0=0b10011 if standard else 0b10001 | int(rng.integers(0, 8)) << 1,
            g1=0b11101 if standard else int(rng.integers(0, 32)),
            table_sel=sel,
            iter_cap=int(rng.choice([1, 2, 3, 4, 6, 8, 15], p=[0.1, 0.2, 0.2, 0.2, 0.15, 0.1, 0.05])),
            algorithm=int(rng.integers(0, 2)),
            ext_scale=16 if rng.random() < 0.4 else int(rng.integers(1, 17)),
            rescale=int(rng.integers(-3, 4)) if rng.random() < 0.5 else 0,
            soft_en=bool(rng.random() < 0.5),
            stab_en=bool(rng.random() < 0.6),
            punct_period=period,
            punct_mask=mask,
        )
        if rng.random() < 0.4:
            degree = int(rng.integers(8, 33))
            fields.update(
                crc_en=True,
                crc_degree=degree,
                crc_poly=int(rng.integers(0, 1 << 32)) | 1,
                crc_init=int(rng.integers(0, 1 << 32)),
            )
        if length > 4096:
            fields["iter_cap"] = min(fields["iter_cap"], LARGE_CAP)
        return fields

    def message(self, job):
        # most CRC jobs carry a message whose CRC passes
        if not job.crc_en or self.rng.random() < 0.3:
            return None
        degree = job.crc_degree
        poly = job.crc_poly & ((1 << degree) - 1)
        init = job.crc_init & ((1 << degree) - 1)
        bits = self.rng.integers(0, 2, job.block_len - degree)
        return crc_appended(bits, degree, poly, init)

    def channel(self, job):
        kept = bin(job.punct_mask & ((1 << 3 * job.punct_period) - 1)).count("1") / (3.0 * job.punct_period)
        waterfall = ACCURACY_DB - 10.0 * math.log10(kept) + RATE_EXTRA_DB * (1.0 - kept)
        waterfall += RESCALE_DB * abs(job.rescale)
        if self.rng.random() < HARD_SHARE:
            return waterfall + float(self.rng.uniform(*HARD_MARGIN_DB)), "hard"
        return waterfall + float(self.rng.uniform(*CLEAN_MARGIN_DB)), "clean"

    async def push(self, job, channel=None):
        tb = self.tb
        rng = self.rng
        self.channels[job.tag].append((channel, job.iter_cap))
        accepted = tb.each(lambda model: model.push(job))
        assert all(accepted), f"model refused the push of tag {job.tag}"

        # reserved bits carry junk, and read back as 0
        fields = job.desc_words()
        words = list(fields)
        words[1] |= int(rng.integers(0, 8)) << 21
        words[3] |= int(rng.integers(0, 1 << 16)) << 16
        for index, word in enumerate(words):
            await tb.write(Reg.DESC0 + 4 * index, word)
        if rng.random() < 0.3:
            for index, word in enumerate(fields):
                await tb.expect_reg(Reg.DESC0 + 4 * index, word)
        await tb.write(Reg.PUSH, 1)
        tb.pushed.append(job)

    def beats_queued(self):
        tb = self.tb
        return tb.beats_taken + len(tb.input_queue) + int(tb.presented is not None)

    async def send(self, job, beats):
        tb = self.tb
        if self.rng.random() < 0.15:
            await ClockCycles(tb.dut.clk_i, int(self.rng.integers(1, 2000)))
        tb.send(beats)
        return self.beats_queued()

    # job kinds

    async def good_job(self, sel):
        tb = self.tb
        length = self.lengths[sel]
        tb.next_tag = self.fresh_tag()
        job = tb.job(length, **self.fields(length, sel))
        ebn0, channel = self.channel(job)
        await self.push(job, channel)
        beats = tb.block_of(job, ebn0, u=self.message(job))
        last = await self.send(job, beats)
        self.users[sel].append(job.tag)
        self.lengths_run.append(length)
        if self.resets:
            self.jobs_after_reset += 1
        return job, beats, last

    async def failed_job(self, sel, kind=None):
        tb = self.tb
        length = self.lengths[sel]
        tb.next_tag = self.fresh_tag()
        fields = self.fields(length, sel)
        if kind is None:
            kind = "table error" if self.rng.random() < 0.5 else "configuration error"
        if kind == "table error":
            # a table error: the other table's length, or no table of that length
            other = self.lengths.get(1 - sel, length)
            length = other if other != length else length + 1 if length < MAX_LENGTH else length - 1
        else:
            bad = self.rng.choice(["block_len", "g0", "mask", "scale", "cap", "rescale", "degree"])
            if bad == "block_len":
                length = int(self.rng.choice([39, MAX_LENGTH + 1, 0]))
            elif bad == "g0":
                fields["g0"] &= int(self.rng.choice([0b11110, 0b01111]))
            elif bad == "mask":
                fields["punct_mask"] &= ~((1 << 3 * fields["punct_period"]) - 1)
            elif bad == "scale":
                fields["ext_scale"] = int(self.rng.choice([0, 17, 31]))
            elif bad == "cap":
                fields["iter_cap"] = 0
            elif bad == "rescale":
                fields["rescale"] = -4
            else:
                fields.update(crc_en=True, crc_degree=int(self.rng.choice([0, 7, 33, 63])))
        job = tb.job(length, **fields)
        assert (kind == "configuration error") == config_error(job, tb.params), f"{kind} job {job} is not one"
        await self.push(job)
        self.users[sel].append(job.tag)
        self.failed.append(job.tag)
        self.kinds[kind] += 1

    async def queued_abort(self, sel):
        # aborted before any of its beats is sent, so queued and awaited jobs give one record
        tb = self.tb
        length = self.lengths[sel]
        tb.next_tag = self.fresh_tag()
        job = tb.job(length, **self.fields(length, sel))
        await self.push(job)
        await tb.abort(job.tag)
        record = await tb.wait_record(job.tag, cycles=2000)
        assert record.result == ABORTED and record.halves == 0
        self.kinds["queued abort"] += 1

        # the late packet is discarded and ends the reservation, or the host releases it.
        # Its first beat is held while no job awaits a packet, so a good job follows it.
        if self.rng.random() < 0.5:
            tb.send(tb.block_of(job, 2.0))
            self.unsure_tags.add(job.tag)
            await self.good_job(sel)
        else:
            await tb.release(job.tag)

    async def decoding_abort(self, sel):
        tb = self.tb
        job, beats, last = await self.good_job(sel)
        if len(beats) < 3:
            # a packet of two beats may sit in the input buffer while the job waits for
            # a channel buffer, which the model cannot tell from loading
            return
        while tb.beats_taken < last:
            await RisingEdge(tb.dut.clk_i)
        settle = SETTLE_CYCLES + 4 * -(-job.block_len // 16)
        await ClockCycles(tb.dut.clk_i, settle + int(self.rng.integers(0, 4000)))
        await tb.abort(job.tag, decoding=True)
        self.kinds["decoding abort"] += 1

    async def loading_abort(self, sel):
        # only when the block is idle, so the job is sure to have a channel buffer
        tb = self.tb
        await self.drain()
        length = self.lengths[sel]
        tb.next_tag = self.fresh_tag()
        job = tb.job(length, **self.fields(length, sel))
        await self.push(job)
        beats = tb.block_of(job, 2.0)
        if len(beats) < 3:
            tb.send(beats)
            self.users[sel].append(job.tag)
            return
        cut = int(self.rng.integers(1, len(beats) - 1))
        tb.send(beats[:cut])
        await tb.wait_input()
        await ClockCycles(tb.dut.clk_i, int(self.rng.integers(20, 200)))
        await tb.abort(job.tag)
        record = await tb.wait_record(job.tag, cycles=2000)
        assert record.result == ABORTED and not record.length_error
        tb.send(beats[cut:])
        self.unsure_tags.add(job.tag)
        self.kinds["loading abort"] += 1

    # tables

    async def wait_users(self, sel):
        tb = self.tb
        for tag in self.users[sel]:
            await tb.wait_record(tag, cycles=self.budget())
        self.users[sel] = []

    def budget(self):
        return self.tb.budget(self.tb.pushed[-16:])

    async def reload(self, sel, length):
        tb = self.tb
        await self.wait_users(sel)
        pi = tb.rng(f"table {len(self.lengths_run)} {sel}").permutation(length)
        await tb.open_table(sel, length)
        await tb.table_data(pi, fast=length > 2048)
        status = await tb.wait_table(sel)
        tb.model_table(sel, pi)

        # lock bits follow the jobs in flight, so only valid, loading and error are compared
        expected = tb.model.tbl_status()
        assert status & 0xCF == expected & 0xCF, f"TBL_STATUS {status:#x} after a load, model {expected:#x}"
        await tb.expect_reg(Reg.TBL_LEN0 + 4 * sel, length)
        self.lengths[sel] = length

    # apb and stream traffic

    async def release_failed(self):
        tb = self.tb
        for tag in list(self.failed):
            if tb.record_of(tag) is not None and self.rng.random() < 0.7:
                await tb.release(tag)
                self.failed.remove(tag)

    def ended_ahead(self, world):
        # readings in which the first one or two loaded jobs have ended, as in the abort readings
        readings = [world]
        for count in (1, 2):
            candidate = readings[-1].fork(f"{world.label}, {count} loaded jobs ended at a check point")
            model = candidate.model
            loaded = [entry for entry in model.pending if entry.llrs is not None]
            if not loaded or loaded[0].job.tag == candidate.decode_abort:
                break
            model.run(until=loaded[0].job.tag)
            readings.append(candidate)
        return readings

    async def check_point(self):
        tb = self.tb
        await tb.wait_input(cycles=200000)
        self.unsure_tags.clear()
        await tb.expect_reg(Reg.ID, ID_VALUE)
        await tb.expect_reg(Reg.CONFIG, config_value(tb.params))

        # a loaded job can end in the block before its record is seen. Its channel buffer is then
        # free, so the job behind it may already have taken held beats and counted them as strays.
        tb.expire()
        tb.keep([reading for world in tb.worlds for reading in self.ended_ahead(world)])
        if not tb.irq_causes & IRQ_STRAY:
            await tb.check_stray()
        else:
            count = await tb.read(Reg.STRAY_COUNT)
            tb.expire()
            survivors = [world for world in tb.worlds if world.model.stray_count == count]
            assert survivors, f"STRAY_COUNT {count}, model expects {sorted({world.model.stray_count for world in tb.worlds})}"
            tb.keep(survivors)
        status = await tb.read(Reg.STATUS)
        assert status & 0x1F <= 16 and (status >> 5) & 0x1F <= 16, f"STATUS {status:#x}"

    async def change_irq(self):
        # STRAY is cleared with the model's copy before its handling changes
        tb = self.tb
        await tb.wait_input(cycles=200000)
        self.unsure_tags.clear()
        await tb.clear_stray()
        await tb.set_irq_causes(int(self.rng.choice([0, IRQ_STRAY, IRQ_TBL_DONE, IRQ_STRAY | IRQ_TBL_DONE])))

    async def stall_sink(self, cycles):
        tb = self.tb
        tb.sink_stalled = True
        await ClockCycles(tb.dut.clk_i, cycles)
        tb.sink_stalled = False

    def start_stall(self):
        if self.stall_task is None or self.stall_task.done():
            self.stall_task = start_soon(self.stall_sink(int(self.rng.integers(200, 4000))))
            self.kinds["sink stall"] += 1

    async def drain(self):
        tb = self.tb
        await tb.wait_input(cycles=200000)
        self.unsure_tags.clear()
        for sel in (0, 1):
            await self.wait_users(sel)
        await tb.settle(self.budget())

    async def reset(self):
        tb = self.tb
        await ClockCycles(tb.dut.clk_i, int(self.rng.integers(0, 6000)))
        if self.stall_task is not None:
            self.stall_task.cancel()
            tb.sink_stalled = False
        self.count_results()
        await tb.reset_now(cycles=int(self.rng.integers(1, 6)))
        self.users = {0: [], 1: []}
        self.lengths = {}
        self.failed = []
        self.unsure_tags.clear()
        self.resets += 1
        await tb.check_after_reset()

    def count_results(self):
        # reset clears the bench's records, so they are counted first. Tags are unique among
        # unfinished jobs, so the records of one tag come in push order.
        for record in self.tb.records:
            self.results[record.result] += 1
            channel, cap = self.channels[record.tag].popleft() if self.channels[record.tag] else (None, 0)
            if channel is None:
                continue
            self.outcomes[channel, "jobs"] += 1
            if record.result == CONVERGED:
                self.outcomes[channel, "converged"] += 1
                if record.halves < 2 * cap + 1:
                    self.outcomes[channel, "early"] += 1
            elif record.result == CAP:
                self.outcomes[channel, "capped"] += 1
        self.records_checked += len(self.tb.records)
        self.channels.clear()

    def shares(self):
        parts = []
        for channel in ("clean", "hard"):
            jobs = self.outcomes[channel, "jobs"]
            counts = {name: self.outcomes[channel, name] for name in ("converged", "early", "capped")}
            text = ", ".join(f"{name} {count} ({count / max(jobs, 1):.0%})" for name, count in counts.items())
            parts.append(f"{channel} {jobs} jobs: {text}")
        total = sum(self.outcomes[channel, "jobs"] for channel in ("clean", "hard"))
        converged = sum(self.outcomes[channel, "converged"] for channel in ("clean", "hard"))
        return f"good jobs {total}, converged {converged} ({converged / max(total, 1):.0%}); " + "; ".join(parts)

    # one table load and the jobs that follow it

    async def epoch(self, index, reset_epoch):
        rng = self.rng
        sel = index % 2
        if not self.lengths:
            await self.reload(1 - sel, self.length(index) if index else 1000)
        await self.reload(sel, self.length(index))
        await self.release_failed()

        if rng.random() < 0.25:
            await self.change_irq()
        if rng.random() < 0.25:
            self.start_stall()

        # long blocks take most of a run's time, so they get fewer jobs
        for slot in range(int(rng.integers(2, 6))):
            table = sel if rng.random() < 0.7 else 1 - sel
            if self.lengths[table] > 4096 and rng.random() < 0.6:
                table = 1 - table
            draw = rng.random()
            kind = FIRST_KIND.get(index) if slot == 0 else None
            if kind in ("configuration error", "table error"):
                await self.failed_job(table, kind)
            elif kind == "queued abort":
                await self.queued_abort(table)
            elif kind == "decoding abort":
                await self.decoding_abort(table)
            elif kind == "loading abort":
                await self.loading_abort(table)
            elif draw < 0.07:
                await self.failed_job(table)
            elif draw < 0.13:
                await self.queued_abort(table)
            elif draw < 0.21:
                await self.decoding_abort(table)
            elif draw < 0.24:
                await self.loading_abort(table)
            else:
                await self.good_job(table)

        if rng.random() < 0.3:
            await self.check_point()
        if index == reset_epoch or (index > reset_epoch and rng.random() < 0.05):
            await self.reset()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def mixed_traffic(dut):
    tb = await PeriphBench.create(dut, "mixed_traffic", in_gaps=0.15, out_gaps=0.15, out_stalls=0.002, in_stalls=0.002)
    assert tb.params.num_engines == 8
    traffic = Traffic(tb)

    # every seed resets once in mid-traffic, with epochs after it to check
    first = max(1, EPOCHS // 3)
    reset_epoch = int(traffic.rng.integers(first, max(first + 1, EPOCHS - 1)))
    for index in range(EPOCHS):
        await traffic.epoch(index, reset_epoch)
        tb.log.info("epoch %d done at cycle %d, tables %s, %d records", index, tb.cycle, traffic.lengths, len(tb.records))
    await traffic.check_point()
    for sel in (0, 1):
        await traffic.wait_users(sel)
    await tb.finish()

    traffic.count_results()
    tb.log.info(
        "%d records, results %s, kinds %s, %d resets, %d jobs after a reset, lengths %s",
        traffic.records_checked,
        dict(traffic.results),
        dict(traffic.kinds),
        traffic.resets,
        traffic.jobs_after_reset,
        sorted(traffic.lengths_run),
    )
    tb.log.info("channel shares: %s", traffic.shares())
    assert traffic.resets and traffic.jobs_after_reset, "no job decoded after a reset"
    for result in (CONVERGED, CAP, ABORTED, CONFIG_ERROR, TABLE_ERROR):
        if EPOCHS > max(FIRST_KIND):
            assert traffic.results[result], f"no record with result {result} in {dict(traffic.results)}"


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_random(parameters):
    run_periph(__file__, parameters)
