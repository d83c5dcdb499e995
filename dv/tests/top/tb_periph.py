import re
import zlib
from collections import deque
from dataclasses import dataclass

import numpy as np
from cocotb import start_soon
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge

from dv.tests.top.tb import (
    REPO,
    Bench,
    Beat,
    Reg,
    channel_llrs,
    compare_beats,
    describe,
    describe_status,
    random_gaps,
    random_table,
)
from dv.tests.top.tb_multi import run_shared, write_fast

from atd_model.crc import crc_register  # noqa: E402
from atd_model.encoder import encode, transmitted_bits  # noqa: E402
from atd_model.job import Status, config_error  # noqa: E402
from atd_model.stream import kept_steps, llr_count, pack_beats  # noqa: E402
from atd_model.top import AtdModel, _Table  # noqa: E402

HEADER = REPO / "sw" / "atd_regs.h"

IRQ_CPL = 1 << 0
IRQ_STRAY = 1 << 1
IRQ_TBL_DONE = 1 << 2

CONVERGED = Status.CONVERGED
CAP = Status.CAP
ABORTED = Status.ABORTED
CONFIG_ERROR = Status.CONFIG_ERROR
TABLE_ERROR = Status.TABLE_ERROR

# a cap of 15 without a stop rule runs 31 halves, the most a status can report
NO_EFFECT_HALVES = 31

# accepted beats kept with the model as it was before each, so an abort can be applied
# ahead of the beats still in the two-beat input buffer
ABORT_HISTORY_BEATS = 8
BEGIN_LOAD_CYCLES = 20
ABORT_RESOLVE_CYCLES = 400000


@dataclass
class World:
    model: AtdModel
    label: str = "nominal"
    decode_abort: int | None = None
    packet_cursor: int = 0
    effect: bool = False

    def fork(self, label=None):
        copy = World(self.model.fork(), self.label, self.decode_abort, self.packet_cursor, self.effect)
        if label is not None:
            copy.label = label
        return copy

    def signature(self):
        model = self.model
        loading = model.loading
        return (
            self.decode_abort,
            model.stray_count,
            model.irq_stray,
            model.draining,
            tuple(sorted(model.reserved)),
            tuple(job.tag for job in model.queue),
            None if loading is None else (loading.job.tag, len(loading.values), loading.has_buffer, loading.started),
            tuple((entry.job.tag, entry.status.words(), entry.aborted_halves) for entry in model.pending),
            tuple(model.backlog),
            tuple(sorted(model.expected_status)),
            sum(1 for packet in model.expected_packets[self.packet_cursor :] if packet),
        )


@dataclass
class Taken:
    cycle: int
    worlds: list
    beat: object
    hold_until: int
    head: int | None = None


@dataclass
class Access:
    start: int
    done: int
    data: int
    error: bool
    tready: int


def writer_may_hold(job):
    # the channel buffer writer keeps up when every group of eight steps brings 16 LLRs
    if job.block_len % 8:
        return True
    kept = kept_steps(job).sum(axis=1).reshape(-1, 8).sum(axis=1)
    return bool((kept < 16).any())


def load_cycles(job):
    # the channel buffer load after a packet ends, the longest a beat can wait for the writer
    return 3 * -(-job.block_len // 16)


def unique_worlds(worlds):
    unique = {}
    for world in worlds:
        unique.setdefault(world.signature(), world)
    return list(unique.values())


def run_periph(test_file, parameters):
    run_shared(test_file, parameters, "top-periph")


def read_header(path=HEADER):
    values = {}
    for line in path.read_text().splitlines():
        match = re.match(r"\s*#define\s+(ATD_\w+)\s+(.+?)\s*(/\*.*)?$", line)
        if not match:
            continue
        text = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", match.group(2))
        if not re.fullmatch(r"[\s0-9A-Fa-fx()<<|+]+", text):
            continue
        values[match.group(1)] = eval(text, {"__builtins__": {}})  # noqa: S307
    return values


def field(header, name, value):
    return (value >> header[f"{name}_SHIFT"]) & header[f"{name}_MASK"]


def prep(header, name, value):
    return (value & header[f"{name}_MASK"]) << header[f"{name}_SHIFT"]


def crc_appended(message, degree, poly, init):
    # the register is shifted out MSB first behind the message, so the full block leaves R = 0
    remainder = crc_register(message, degree, poly, init)
    tail = [(remainder >> (degree - 1 - index)) & 1 for index in range(degree)]
    return np.concatenate([np.asarray(message, dtype=np.int64), np.asarray(tail, dtype=np.int64)])


class PeriphBench(Bench):
    # every world is one reading of the block's timing that the ports have not yet ruled out
    @property
    def model(self):
        return self.worlds[0].model

    @model.setter
    def model(self, value):
        self.worlds = [World(value)]

    def __init__(self, dut, name, in_gaps=0.0, out_gaps=0.0, out_stalls=0.0, in_stalls=0.0):
        super().__init__(dut, name)

        # the frame drivers always close a frame with TLAST, so they are parked in reset and
        # the streams are driven beat by beat below
        self.source.assert_reset(True)
        self.sink.assert_reset(True)
        self.in_gap_rate = in_gaps
        self.in_stall_rate = in_stalls
        self.out_gap_rate = out_gaps
        self.out_stall_rate = out_stalls
        self.sink_stalled = False
        self.auto_pop = True
        self.collector = None

        # causes the collector enables besides CPL, each cleared as it is seen
        self.irq_causes = 0
        self.irq_seen = {IRQ_STRAY: 0, IRQ_TBL_DONE: 0}

        # the input driver sleeps on this while it has nothing to send
        self.input_wake = Event()
        self.clear_books()

    def clear_books(self):
        self.input_queue = deque()
        self.presented = None
        self.beats_taken = 0
        self.input_idle = Event()
        self.input_idle.set()
        self.partial = []
        self.received = deque()
        self.packets_matched = 0
        self.records = []
        self.pushed = []
        self.tables = {}
        self.recent = deque(maxlen=ABORT_HISTORY_BEATS)
        self.taken_log = deque(maxlen=4096)
        self.heading = None
        self.fill = None
        self.open_abort = None
        self.abort_writes = []
        self.landings = []

    @classmethod
    async def create(cls, dut, name, auto_pop=True, **gaps):
        tb = cls(dut, name, **gaps)
        tb.auto_pop = auto_pop
        tb.drive_idle()
        await tb.reset()
        tb.start_collectors()
        return tb

    def start_collectors(self):
        start_soon(self._drive_input())
        start_soon(self._monitor_output())
        start_soon(self._check_hold())
        if self.auto_pop:
            self.collector = start_soon(self._collect_records())

    def drive_idle(self):
        dut = self.dut
        dut.s_axis_tvalid_i.value = 0
        dut.s_axis_tdata_i.value = 0
        dut.s_axis_tid_i.value = 0
        dut.s_axis_tuser_i.value = 0
        dut.s_axis_tlast_i.value = 0
        dut.m_axis_tready_i.value = 0

    def rng(self, name):
        return np.random.default_rng([self.base_seed, self.test_seed, zlib.crc32(name.encode())])

    # input stream

    async def _drive_input(self):
        dut = self.dut
        gaps = random_gaps(self.in_gap_rate, self.seed("input gaps"), self.in_stall_rate)
        while True:
            await RisingEdge(dut.clk_i)
            ready = int(dut.s_axis_tready_o.value)

            # the newest beat is at the head of the input buffer once ready is high again
            if self.heading is not None and ready:
                self.heading.head = self.cycle
                self.heading = None
            if self.presented is not None and int(dut.s_axis_tvalid_i.value) and ready:
                self.beats_taken += 1
                taken, to_model = self.presented
                self.presented = None
                if to_model:
                    self.accept(taken)
            if self.presented is None and self.input_queue and not next(gaps):
                self.presented = self.input_queue.popleft()
            beat = self.presented[0] if self.presented is not None else None
            if beat is None:
                dut.s_axis_tvalid_i.value = 0
                dut.s_axis_tlast_i.value = 0
                if not self.input_queue and self.heading is None:
                    self.input_idle.set()
                    self.input_wake.clear()
                    await self.input_wake.wait()
                continue
            dut.s_axis_tdata_i.value = int(beat.tdata)
            dut.s_axis_tid_i.value = int(beat.tid)
            dut.s_axis_tuser_i.value = int(beat.tuser)
            dut.s_axis_tlast_i.value = int(beat.tlast)
            dut.s_axis_tvalid_i.value = 1

    def send(self, beats, model=True):
        # the model sees each beat when the block accepts it, so tests queue beats freely
        beats = list(beats)
        if beats:
            self.input_idle.clear()
            self.input_queue.extend((beat, model) for beat in beats)
            self.input_wake.set()

    def accept(self, beat):
        # a first beat may also wait while the job taken for it begins to load
        loads = [world.model.loading for world in self.worlds]
        holds = [BEGIN_LOAD_CYCLES if beat.tuser else 0]
        holds += [load_cycles(load.job) for load in loads if load and load.has_buffer and writer_may_hold(load.job)]
        hold_until = self.cycle + max(holds) + 2
        taken = Taken(self.cycle, [world.fork() for world in self.worlds], beat, hold_until)
        self.recent.append(taken)
        self.taken_log.append(taken)
        self.heading = taken
        for world in self.worlds:
            self.give(world, beat)

        # a packet that ended early is filled while the beats behind it wait in the buffer
        for load, world in zip(loads, self.worlds):
            model = world.model
            if load is None or not load.has_buffer or model.loading is not None and model.loading.job is load.job:
                continue
            entry = next((entry for entry in model.pending if entry.job is load.job), None)
            if entry is not None and entry.status.length_error:
                self.fill = (self.cycle, self.cycle + load_cycles(load.job) + 2)

    def give(self, world, beat):
        world.model.input_beats([beat])

    def send_idle_strays(self, beats):
        # with no job awaiting a packet these are discarded as they arrive
        assert all(not beat.tuser for beat in beats)
        assert not self.model.backlog and self.model.loading is None
        self.send(beats)

    async def wait_input(self, cycles=20000):
        for _ in range(cycles // 16):
            if self.input_idle.is_set() and self.presented is None:
                return
            await ClockCycles(self.dut.clk_i, 16)
        raise AssertionError(
            f"{len(self.input_queue) + (self.presented is not None)} input beats still not taken after {cycles} cycles"
        )

    async def input_held(self, cycles=200):
        # true when the presented beat stays refused for the given cycles. A driver woken by
        # send() may not have presented its first beat yet at the first edge.
        for _ in range(cycles):
            await RisingEdge(self.dut.clk_i)
            if self.presented is None and not self.input_queue:
                return False
        return True

    # output stream

    async def _monitor_output(self):
        dut = self.dut
        gaps = random_gaps(self.out_gap_rate, self.seed("output gaps"), self.out_stall_rate)
        while True:
            await RisingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                self.partial = []
            elif int(dut.m_axis_tvalid_o.value) and int(dut.m_axis_tready_i.value):
                beat = Beat(
                    int(dut.m_axis_tdata_o.value),
                    int(dut.m_axis_tid_o.value),
                    int(dut.m_axis_tuser_o.value),
                    int(dut.m_axis_tlast_o.value),
                )
                self.partial.append(beat)
                if beat.tlast:
                    self.received.append(self.partial)
                    self.partial = []
                    self.match_packets()
            dut.m_axis_tready_i.value = int(not self.sink_stalled and not next(gaps))

    async def _check_hold(self):
        dut = self.dut
        fields = (dut.m_axis_tdata_o, dut.m_axis_tid_o, dut.m_axis_tuser_o, dut.m_axis_tlast_o)
        held = None
        while True:
            if held is None and not int(dut.m_axis_tvalid_o.value):
                await RisingEdge(dut.m_axis_tvalid_o)
            await RisingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                held = None
                continue
            valid = int(dut.m_axis_tvalid_o.value)
            if held is not None:
                now = tuple(int(signal.value) for signal in fields)
                if not valid or now != held:
                    self._fail(f"output beat changed or dropped before it was taken (held {held}, now valid {valid} {now})")
            if valid and not int(dut.m_axis_tready_i.value):
                held = tuple(int(signal.value) for signal in fields)
            else:
                held = None

    # model bookkeeping

    def each(self, action):
        # a beat still unread in the input buffer was read after the action, so the readings
        # kept from before it take the action as well
        for taken in self.recent:
            for world in taken.worlds:
                action(world.model)
        return [action(world.model) for world in self.worlds]

    def keep(self, survivors, explain=None):
        self.worlds = unique_worlds(survivors)
        if explain is None:
            return

        # the readings from before a recent beat must explain the same record or packet, and
        # a beat before one whose readings cannot is no longer needed
        kept = deque(maxlen=ABORT_HISTORY_BEATS)
        for taken in self.recent:
            taken.worlds = unique_worlds([world for world in taken.worlds if explain(world)])
            if taken.worlds:
                kept.append(taken)
            else:
                kept.clear()
        self.recent = kept

    def land(self, world, tag, ahead):
        # the loaded jobs ahead may already have ended in the block without the ports showing it
        model = world.model
        for _ in range(ahead):
            loaded = [entry for entry in model.pending if entry.llrs is not None]
            if not loaded or loaded[0].job.tag == tag:
                break
            model.run(until=loaded[0].job.tag)

        # a loaded job may be decoding, so its record tells how many halves the abort left
        state = model.state_of(tag)
        world.effect = state not in (None, "failed")
        if state == "loaded":
            world.decode_abort = tag
        else:
            model.abort(tag)

    def buffered_options(self, written, ready):
        # the input buffer is full exactly when ready is low and holds the beat accepted in
        # the cycle before the write. An older beat is left only while the writer, a fill or
        # a waiting first beat keeps it there.
        if not ready:
            return [2]
        newest = next((taken for taken in reversed(self.taken_log) if taken.cycle < written), None)
        if newest is None:
            return [0]
        if newest.cycle == written - 1:
            return [1]
        filling = self.fill is not None and self.fill[0] < newest.cycle and written <= self.fill[1]
        unread = newest.beat.tuser and all(
            world.model.backlog and world.model.backlog[-1] is newest.beat for world in self.worlds
        )
        if written <= newest.hold_until or filling or unread:
            return [0, 1]
        return [0]

    def branch_abort(self, tag, written, ready):
        self.abort_writes.append((written, tag))
        candidates = []
        snapshots = {}
        for held in self.buffered_options(written, ready):
            later = [taken for taken in self.recent if taken.cycle >= written]
            count = held + len(later)
            replay = list(self.recent)[len(self.recent) - count :] if count else []
            if count > len(self.recent):
                # beats the history has dropped must still be unread in the model as well
                assert all(len(world.model.backlog) >= count for world in self.worlds), (
                    f"abort at cycle {written} finds {held} beats in the input buffer that the model has already taken"
                )
                bases = self.worlds
                replay = []
            else:
                bases = replay[0].worlds if replay else self.worlds
            for world in bases:
                for ahead in range(3):
                    candidate = world.fork(f"{held} beats in the buffer, {ahead} jobs ended")
                    self.land_at(candidate, tag, ahead, written, replay, snapshots)
                    candidates.append(candidate)

        # an abort without effect in every reading leaves the readings as they were
        if not any(world.effect for world in candidates):
            return
        self.keep(candidates)
        self.recent = deque(
            (taken for taken in self.recent if id(taken) in snapshots), maxlen=ABORT_HISTORY_BEATS
        )
        for taken in self.recent:
            taken.worlds = unique_worlds(snapshots[id(taken)])
        self.open_abort = (tag, written)

    def land_at(self, world, tag, ahead, written, replay, snapshots):
        # a first beat at the head ends a started packet one cycle before the write and
        # marks an awaited packet as lost two cycles before it
        model = world.model
        load = model.loading
        if replay and replay[0].beat.tuser and replay[0].head is not None and load is not None:
            first = replay[0]
            started = load.started and load.has_buffer and load.job.tag == tag
            awaited = not load.started and load.has_buffer and load.job.tag == tag
            named = any(job.tag == first.beat.tid for job in model.queue)
            if started and first.head <= written - 1 or awaited and named and first.head <= written - 2:
                self.give(world, first.beat)
                replay = replay[1:]
        self.land(world, tag, ahead)
        for taken in replay:
            snapshots.setdefault(id(taken), []).append(world.fork())
            self.give(world, taken.beat)

    def expire(self):
        # an abort is settled at its write when no reading finds its job, and otherwise by its record
        if self.open_abort is not None and not any(world.effect for world in self.worlds):
            self.open_abort = None

    def run_for_record(self, world, tag):
        model = world.model
        while not model.unclaimed.get(tag) and model.state_of(tag) is not None and model.pending:
            first = model.pending[0]
            if first.job.tag == world.decode_abort:
                return False
            model.run(until=first.job.tag)
        return True

    def run_for_packet(self, world):
        model = world.model
        while not any(model.expected_packets[world.packet_cursor :]) and model.pending:
            first = model.pending[0]
            if first.job.tag == world.decode_abort:
                return False
            model.run(until=first.job.tag)
        return True

    def resolve(self, world, tag, halves):
        if world.decode_abort != tag:
            return
        world.decode_abort = None

        # with no half completed the job may still have waited behind the decoding job, so it
        # completes at once and the jobs ahead of it end only when their own records show it
        if halves == 0:
            world.model.abort(tag)
        else:
            world.model.abort(tag, NO_EFFECT_HALVES if halves is None else halves)

    def match_packets(self):
        while self.received:
            beats = self.received[0]
            tag = beats[0].tid
            for world in self.worlds:
                if world.decode_abort == tag:
                    self.resolve(world, tag, None)
            if not all(self.run_for_packet(world) for world in self.worlds):
                return
            self.received.popleft()

            survivors = []
            problems = []
            for world in self.worlds:
                if self.explain_packet(world, beats, problems):
                    survivors.append(world)
            if not survivors:
                self._fail(problems[0] + "; ".join(problems[1:]))
            self.keep(survivors, lambda world: self.explain_packet(world, beats, [], catch_up=True))
            self.packets_matched += 1

    def explain_packet(self, world, beats, problems, catch_up=False):
        tag = beats[0].tid
        if catch_up:
            if world.decode_abort == tag:
                self.resolve(world, tag, None)
            if not self.run_for_packet(world):
                return False
        packets = world.model.expected_packets
        while world.packet_cursor < len(packets) and not packets[world.packet_cursor]:
            world.packet_cursor += 1
        if world.packet_cursor >= len(packets):
            problems[:] = problems or [f"unexpected output packet of {len(beats)} beats with TID {tag}"]
            return False
        expected = packets[world.packet_cursor]
        world.packet_cursor += 1
        found = compare_beats(expected, beats)
        if found:
            problems[:] = problems or [f"packet with TID {tag} (expected TID {expected[0].tid}): "] + found
            return False
        return True

    def explain_record(self, world, cpl0, cpl1):
        tag = cpl0 & 0xFF
        aborted = (cpl0 >> 8) & 0x7 == ABORTED
        self.resolve(world, tag, (cpl0 >> 12) & 0x1F if aborted else None)
        if not self.run_for_record(world, tag):
            return None
        completion = world.model.claim(tag)
        return None if completion is None else completion.words

    def check_record(self, cpl0, cpl1):
        tag = cpl0 & 0xFF
        survivors = []
        expected = None
        readings = {}
        for world in self.worlds:
            words = self.explain_record(world, cpl0, cpl1)
            if words is None:
                continue
            if words == (cpl0, cpl1):
                survivors.append(world)
            elif expected is None:
                expected = words
            readings.setdefault(words, world.label)
        if not survivors and len(readings) > 1:
            self.log.error(
                "readings of the model for tag %d: %s",
                tag,
                "; ".join(f"{label}: {describe_status(*words)}" for words, label in readings.items()),
            )

        job = next((job for job in reversed(self.pushed) if job.tag == tag), None)
        name = describe(job) if job else f"tag {tag}"
        if expected is None and not survivors:
            self._fail(f"unexpected status record {describe_status(cpl0, cpl1)}")
        if not survivors:
            self._fail(f"status of {name}: expected {describe_status(*expected)}, seen {describe_status(cpl0, cpl1)}")
        self.keep(survivors, lambda world: self.explain_record(world, cpl0, cpl1) == (cpl0, cpl1))
        if self.open_abort is not None and self.open_abort[0] == tag:
            self.landings.append(sorted({world.label for world in self.worlds}))
            self.log.info("abort of tag %d explained by: %s", tag, "; ".join(self.landings[-1]))
            self.open_abort = None
        self.records.append(Status.from_words(cpl0, cpl1))
        self.match_packets()
        return self.records[-1]

    async def pop_record(self):
        async with self.apb_lock:
            cpl0 = await self.apb.read(int(Reg.CPL0))
            cpl1 = await self.apb.read(int(Reg.CPL1))
            await self.apb.write(int(Reg.CPL_POP), 1)
        return self.check_record(cpl0, cpl1)

    async def pop_all(self):
        count = (await self.read(Reg.STATUS) >> 5) & 0x1F
        return [await self.pop_record() for _ in range(count)]

    async def _collect_records(self):
        await self.write(Reg.IRQ_ENABLE, IRQ_CPL | self.irq_causes)
        while True:
            if not int(self.dut.irq_o.value):
                await RisingEdge(self.dut.irq_o)
            if self.irq_causes:
                await self._clear_causes()
            count = (await self.read(Reg.STATUS) >> 5) & 0x1F
            if count == 0:
                await ClockCycles(self.dut.clk_i, 8)
                continue
            for _ in range(count):
                await self.pop_record()

    async def _clear_causes(self):
        # STRAY_COUNT is read but left alone, so it can still be compared with the model
        raised = await self.read(Reg.IRQ_STATUS) & self.irq_causes
        if raised & IRQ_STRAY:
            await self.read(Reg.STRAY_COUNT)
        for cause in (IRQ_STRAY, IRQ_TBL_DONE):
            if raised & cause:
                self.irq_seen[cause] += 1
        if raised:
            await self.write(Reg.IRQ_STATUS, raised)

    async def set_irq_causes(self, causes):
        self.irq_causes = causes & (IRQ_STRAY | IRQ_TBL_DONE)
        await self.write(Reg.IRQ_ENABLE, IRQ_CPL | self.irq_causes)

    def record_of(self, tag):
        return next((record for record in reversed(self.records) if record.tag == tag), None)

    async def wait_record(self, tag, cycles=200000):
        for _ in range(cycles // 32):
            record = self.record_of(tag)
            if record is not None:
                return record
            if not self.auto_pop and (await self.read(Reg.STATUS) >> 5) & 0x1F:
                await self.pop_record()
                continue
            await ClockCycles(self.dut.clk_i, 32)
        raise AssertionError(f"no status record of tag {tag} within {cycles} cycles")

    # jobs and tables

    def job(self, block_len, **fields):
        return self.new_job(block_len, **fields)

    def block_of(self, job, ebn0_db=2.0, u=None, llrs=None):
        pi = self.tables.get(job.table_sel)
        self.blocks_made += 1
        rng = np.random.default_rng(self.seed(self.blocks_made))
        if llrs is None:
            if u is None:
                u = rng.integers(0, 2, job.block_len, dtype=np.int64)
            if pi is None or len(pi) != job.block_len:
                pi = np.arange(job.block_len)
            llrs = channel_llrs(transmitted_bits(encode(u, job, pi), job), ebn0_db, rng)
        return pack_beats(np.asarray(llrs, dtype=np.int64), job.tag)

    async def push(self, job, refused=False):
        accepted = self.each(lambda model: model.push(job))
        assert all(answer != refused for answer in accepted), (
            f"model {'accepted' if refused else 'refused'} the push of {describe(job)}"
        )
        await self.push_descriptor(job, error=refused)
        if not refused:
            self.pushed.append(job)

    async def submit_job(self, job, ebn0_db=2.0, **block):
        await self.push(job)
        self.send(self.block_of(job, ebn0_db, **block))
        return job

    async def abort(self, tag, decoding=False):
        # one abort is followed at a time, so the earlier one must be explained by a record first
        await self.wait_abort()
        states = self.states_of(tag)
        if decoding:
            assert states <= {"loaded", None}, f"tag {tag} is {states} in the model, not loaded or ended"
        async with self.apb_lock:
            written = await self.access(Reg.ABORT, tag)
        assert not written.error, f"write of tag {tag} to ABORT completed with PSLVERR"
        self.abort_access = written
        self.branch_abort(tag & 0xFF, written.done, written.tready)
        return states

    async def access(self, address, value=None):
        # one APB access driven edge by edge, for callers that hold the APB lock and need the
        # cycle in which pready_o is high. Setup starts at the next falling edge, so calls
        # in a row give back-to-back accesses.
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.paddr_i.value = int(address)
        dut.pwrite_i.value = int(value is not None)
        dut.pwdata_i.value = 0 if value is None else int(value) & 0xFFFFFFFF
        dut.penable_i.value = 0
        dut.psel_i.value = 1
        await RisingEdge(dut.clk_i)
        dut.penable_i.value = 1
        start = self.cycle + 1
        while True:
            await RisingEdge(dut.clk_i)
            if int(dut.pready_o.value):
                break
        result = Access(
            start,
            self.cycle,
            int(dut.prdata_o.value),
            bool(int(dut.pslverr_o.value)),
            int(dut.s_axis_tready_o.value),
        )
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        dut.pwrite_i.value = 0
        return result

    def states_of(self, tag):
        return {world.model.state_of(tag) for world in self.worlds}

    async def wait_state(self, tag, states, cycles=20000):
        for _ in range(cycles // 4):
            if self.states_of(tag) <= set(states):
                return
            await ClockCycles(self.dut.clk_i, 4)
        raise AssertionError(f"tag {tag} is {self.states_of(tag)} in the model after {cycles} cycles, not {states}")

    async def wait_abort(self, cycles=ABORT_RESOLVE_CYCLES):
        for _ in range(cycles // 16):
            if self.open_abort is None:
                return
            if not self.auto_pop and (await self.read(Reg.STATUS) >> 5) & 0x1F:
                await self.pop_record()
                continue
            await ClockCycles(self.dut.clk_i, 16)
        raise AssertionError(f"abort of tag {self.open_abort[0]} not resolved by a record within {cycles} cycles")

    async def release(self, tag):
        await self.write(Reg.TAG_RELEASE, tag)
        self.each(lambda model: model.release(tag))

    def model_table(self, sel, pi):
        # table state is set directly because a job may lock the table in the model
        entries = np.asarray(pi, dtype=np.int64) & 0xFFFF
        valid = bool(np.all(entries < len(entries))) and len(np.unique(entries)) == len(entries)
        table = _Table(valid=valid, error=not valid, length=len(entries), pi=entries.copy())

        def update(model):
            model.tables[sel] = table
            model.irq_table_done = True

        self.each(update)
        if valid:
            self.tables[sel] = entries.copy()
        else:
            self.tables.pop(sel, None)

    def model_table_open(self, sel):
        self.each(lambda model: model.tables.__setitem__(sel, _Table()))
        self.tables.pop(sel, None)

    async def open_table(self, sel, length):
        await self.write(Reg.TBL_OPEN, sel | length << 16)
        self.model_table_open(sel)

    async def table_data(self, entries, junk=0xBEEF, fast=False):
        entries = [int(value) for value in entries]
        padded = entries + [junk] * (len(entries) % 2)
        words = [padded[i] | padded[i + 1] << 16 for i in range(0, len(entries), 2)]
        if fast:
            await write_fast(self, Reg.TBL_DATA, words)
        else:
            await self.write_burst(Reg.TBL_DATA, words)

    async def wait_table(self, sel):
        loading = 1 << (2 + sel)
        for _ in range(1000):
            status = await self.read(Reg.TBL_STATUS)
            if not status & loading:
                return status
        raise AssertionError(f"table {sel} still loading 1000 reads after its last entry")

    async def load(self, sel, pi, fast=False):
        await self.open_table(sel, len(pi))
        await self.table_data(pi, fast=fast)
        status = await self.wait_table(sel)
        self.model_table(sel, pi)
        expected = self.model.tbl_status()
        assert status == expected, f"TBL_STATUS {status:#x} after loading table {sel}, expected {expected:#x}"
        return status

    async def load_random(self, sel, length, fast=False):
        pi = random_table(length, self.seed(0x7AB0000 + 2 * self.blocks_made + sel))
        self.blocks_made += 1
        await self.load(sel, pi, fast=fast)
        return pi

    # register checks against the model

    async def check_stray(self):
        count = await self.read(Reg.STRAY_COUNT)
        stray = bool(await self.read(Reg.IRQ_STATUS) & IRQ_STRAY)
        survivors = [world for world in self.worlds if (world.model.stray_count, world.model.irq_stray) == (count, stray)]
        assert survivors, (
            f"STRAY_COUNT {count} and STRAY {int(stray)}, model expects "
            f"{sorted({(world.model.stray_count, int(world.model.irq_stray)) for world in self.worlds})}"
        )
        self.keep(survivors)

    async def clear_stray(self):
        await self.write(Reg.STRAY_COUNT, 0)
        await self.write(Reg.IRQ_STATUS, IRQ_STRAY)

        def clear(model):
            model.stray_count = 0
            model.irq_stray = False

        self.each(clear)

    # completion

    def budget(self, jobs=None):
        jobs = self.pushed if jobs is None else jobs
        return sum(self.bound(job) for job in jobs) + 20000

    async def settle(self, cycles=None):
        cycles = self.budget() if cycles is None else cycles
        await self.wait_abort(cycles)
        unresolved = {world.decode_abort for world in self.worlds} - {None}
        assert not unresolved, f"aborts of tags {sorted(unresolved)} never resolved"
        waited = 0
        while True:
            # beats still on their way reach the model only when the block takes them
            self.each(lambda model: model.run())
            expected_packets = min(sum(1 for packet in world.model.expected_packets if packet) for world in self.worlds)
            input_done = not self.input_queue and self.presented is None
            model_done = all(world.model.loading is None and not world.model.queue for world in self.worlds)
            if (
                input_done
                and model_done
                and len(self.records) >= len(self.model.expected_status)
                and self.packets_matched >= expected_packets
            ):
                break
            if waited >= cycles:
                status = await self.read(Reg.STATUS)
                raise AssertionError(
                    f"{len(self.records)} of {len(self.model.expected_status)} records and {self.packets_matched} "
                    f"of {expected_packets} packets seen after {cycles} cycles (STATUS {status:#x}, "
                    f"model unclaimed {self.model.unclaimed_count()})"
                )
            if not self.auto_pop and (await self.read(Reg.STATUS) >> 5) & 0x1F:
                await self.pop_all()
                continue
            await ClockCycles(self.dut.clk_i, 64)
            waited += 64
            assert not self.errors, self.errors[0]
        assert not self.errors, self.errors[0]

    async def finish(self, quiet_cycles=500):
        await self.settle()
        await ClockCycles(self.dut.clk_i, quiet_cycles)
        assert not self.errors, self.errors[0]
        complete = [
            world
            for world in self.worlds
            if sum(1 for packet in world.model.expected_packets if packet) == self.packets_matched
        ]
        assert complete, f"{self.packets_matched} packets seen, fewer than the model expects"
        self.keep(complete)
        if len(self.worlds) > 1:
            await self.check_stray()
        assert self.model.unclaimed_count() == 0, f"{self.model.unclaimed_count()} expected records never seen"
        assert not self.received and not self.partial, "output beats left over after the last packet"
        await self.expect_reg(Reg.STATUS, 0)
        self.log.info("%d records and %d packets checked", len(self.records), self.packets_matched)

    # reset in traffic

    async def reset_now(self, cycles=4, before_release=None):
        async with self.apb_lock:
            if self.collector is not None:
                self.collector.cancel()
                self.collector = None
            dut = self.dut
            dut.rst_ni.value = 0
            self.input_queue.clear()
            self.presented = None
            await RisingEdge(dut.clk_i)
            dut.s_axis_tvalid_i.value = 0
            for _ in range(cycles):
                await RisingEdge(dut.clk_i)
                for name in ("s_axis_tready_o", "m_axis_tvalid_o", "pready_o", "irq_o"):
                    assert int(getattr(dut, name).value) == 0, f"{name} is high during reset"

            self.model.reset()
            self.model = self.model
            self.clear_books()
            if before_release is not None:
                before_release()
            dut.rst_ni.value = 1
        if self.auto_pop:
            self.collector = start_soon(self._collect_records())

    async def check_after_reset(self):
        for address, value in [
            (Reg.STATUS, 0),
            (Reg.IRQ_STATUS, 0),
            (Reg.STRAY_COUNT, 0),
            (Reg.TBL_STATUS, 0),
            (Reg.CPL0, 0),
            (Reg.CPL1, 0),
        ]:
            await self.expect_reg(address, value)
        for index in range(6):
            await self.expect_reg(Reg.DESC0 + 4 * index, 0)


def erased_block(job, tag=None):
    return pack_beats(np.zeros(llr_count(job), dtype=np.int64), job.tag if tag is None else tag)


def beat(tid, tuser=0, tlast=0, data=0):
    return Beat(int(data), tid, tuser, tlast)


__all__ = [
    "ABORTED",
    "CAP",
    "CONFIG_ERROR",
    "CONVERGED",
    "IRQ_CPL",
    "IRQ_STRAY",
    "IRQ_TBL_DONE",
    "PeriphBench",
    "Reg",
    "Status",
    "TABLE_ERROR",
    "beat",
    "config_error",
    "crc_appended",
    "erased_block",
    "field",
    "prep",
    "read_header",
    "run_periph",
]
