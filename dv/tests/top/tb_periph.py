import re
import zlib
from collections import deque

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
from dv.tests.top.tb_multi import run_shared

from atd_model.crc import crc_register  # noqa: E402
from atd_model.encoder import encode, transmitted_bits  # noqa: E402
from atd_model.job import Status, config_error  # noqa: E402
from atd_model.stream import llr_count, pack_beats  # noqa: E402
from atd_model.top import _Table  # noqa: E402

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
        self.packet_cursor = 0
        self.records = []
        self.decode_aborts = set()
        self.pushed = []
        self.tables = {}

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
            if self.presented is not None and int(dut.s_axis_tvalid_i.value) and int(dut.s_axis_tready_o.value):
                self.beats_taken += 1
                self.presented = None
            if self.presented is None and self.input_queue and not next(gaps):
                self.presented = self.input_queue.popleft()
            beat = self.presented
            if beat is None:
                dut.s_axis_tvalid_i.value = 0
                dut.s_axis_tlast_i.value = 0
                if not self.input_queue:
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
        beats = list(beats)
        if model:
            self.model.input_beats(beats)
        if beats:
            self.input_idle.clear()
            self.input_queue.extend(beats)
            self.input_wake.set()

    def send_idle_strays(self, beats):
        # with no job awaiting a packet the block drops a beat with TUSER low, while the model
        # would hold it, so the model is told to discard these
        assert all(not beat.tuser for beat in beats)
        assert not self.model.backlog and self.model.loading is None
        self.model.hold_when_idle = False
        self.model.input_beats(list(beats))
        self.model.hold_when_idle = True
        self.send(beats, model=False)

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

    def run_model_through(self, tag):
        # the model decodes lazily, so a job aborted while decoding is not completed before its
        # record shows how many halves it ran
        pending = self.model.pending
        index = next((i for i, entry in enumerate(pending) if entry.job.tag == tag), None)
        if index is None:
            return True
        if any(entry.job.tag in self.decode_aborts for entry in pending[:index]):
            return False
        rest = pending[index + 1 :]
        self.model.pending = pending[: index + 1]
        self.model.run()
        self.model.pending = rest
        return True

    def resolve_abort(self, tag, halves=None):
        self.decode_aborts.discard(tag)
        self.model.abort(tag, NO_EFFECT_HALVES if halves is None else halves)

    def match_packets(self):
        while self.received:
            beats = self.received[0]
            tag = beats[0].tid
            if tag in self.decode_aborts:
                self.resolve_abort(tag)
            if not self.run_model_through(tag):
                return
            self.received.popleft()
            packets = self.model.expected_packets
            while self.packet_cursor < len(packets) and not packets[self.packet_cursor]:
                self.packet_cursor += 1
            if self.packet_cursor >= len(packets):
                self._fail(f"unexpected output packet of {len(beats)} beats with TID {tag}")
            expected = packets[self.packet_cursor]
            self.packet_cursor += 1
            problems = compare_beats(expected, beats)
            if problems:
                self._fail(f"packet with TID {tag} (expected TID {expected[0].tid}): " + "; ".join(problems))
            self.packets_matched += 1

    def check_record(self, cpl0, cpl1):
        tag = cpl0 & 0xFF
        result = (cpl0 >> 8) & 0x7
        if tag in self.decode_aborts:
            self.resolve_abort(tag, (cpl0 >> 12) & 0x1F if result == ABORTED else None)
        assert self.run_model_through(tag)
        completion = self.model.claim(tag)
        if completion is None:
            self._fail(f"unexpected status record {describe_status(cpl0, cpl1)}")
        want0, want1 = completion.words
        job = next((job for job in reversed(self.pushed) if job.tag == tag), None)
        name = describe(job) if job else f"tag {tag}"
        if (cpl0, cpl1) != (want0, want1):
            self._fail(f"status of {name}: expected {describe_status(want0, want1)}, seen {describe_status(cpl0, cpl1)}")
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
        accepted = self.model.push(job)
        assert accepted != refused, f"model {'accepted' if accepted else 'refused'} the push of {describe(job)}"
        await self.push_descriptor(job, error=refused)
        if not refused:
            self.pushed.append(job)

    async def submit_job(self, job, ebn0_db=2.0, **block):
        await self.push(job)
        self.send(self.block_of(job, ebn0_db, **block))
        return job

    async def abort(self, tag, decoding=False):
        await self.write(Reg.ABORT, tag)
        if not decoding:
            self.model.abort(tag)
        elif any(entry.job.tag == tag for entry in self.model.pending) or self.model.unclaimed.get(tag):
            # a record taken before the write completed leaves nothing to resolve
            self.decode_aborts.add(tag)

    async def release(self, tag):
        await self.write(Reg.TAG_RELEASE, tag)
        self.model.release(tag)

    def model_table(self, sel, pi):
        # table state is set directly because a job may lock the table in the model
        entries = np.asarray(pi, dtype=np.int64) & 0xFFFF
        valid = bool(np.all(entries < len(entries))) and len(np.unique(entries)) == len(entries)
        self.model.tables[sel] = _Table(valid=valid, error=not valid, length=len(entries), pi=entries.copy())
        self.model.irq_table_done = True
        if valid:
            self.tables[sel] = entries.copy()
        else:
            self.tables.pop(sel, None)

    def model_table_open(self, sel):
        self.model.tables[sel] = _Table()
        self.tables.pop(sel, None)

    async def open_table(self, sel, length):
        await self.write(Reg.TBL_OPEN, sel | length << 16)
        self.model_table_open(sel)

    async def table_data(self, entries, junk=0xBEEF, fast=False):
        entries = [int(value) for value in entries]
        padded = entries + [junk] * (len(entries) % 2)
        words = [padded[i] | padded[i + 1] << 16 for i in range(0, len(entries), 2)]
        if fast:
            await self.write_fast(Reg.TBL_DATA, words)
        else:
            await self.write_burst(Reg.TBL_DATA, words)

    async def write_fast(self, address, words):
        # back-to-back transfers of two cycles each, for long tables
        dut = self.dut
        async with self.apb_lock:
            await RisingEdge(dut.clk_i)
            for word in words:
                dut.psel_i.value = 1
                dut.penable_i.value = 0
                dut.pwrite_i.value = 1
                dut.paddr_i.value = int(address)
                dut.pwdata_i.value = int(word)
                await RisingEdge(dut.clk_i)
                dut.penable_i.value = 1
                await FallingEdge(dut.clk_i)
                while not int(dut.pready_o.value):
                    await FallingEdge(dut.clk_i)
                assert not int(dut.pslverr_o.value), f"write of {int(word):#010x} to {int(address):#05x} refused"
                await RisingEdge(dut.clk_i)
            dut.psel_i.value = 0
            dut.penable_i.value = 0
            dut.pwrite_i.value = 0
            dut.paddr_i.value = 0
            dut.pwdata_i.value = 0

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
        await self.expect_reg(Reg.STRAY_COUNT, self.model.stray_count)
        irq = await self.read(Reg.IRQ_STATUS)
        assert bool(irq & IRQ_STRAY) == self.model.irq_stray, f"IRQ_STATUS {irq:#x}, model STRAY {self.model.irq_stray}"

    async def clear_stray(self):
        await self.write(Reg.STRAY_COUNT, 0)
        await self.write(Reg.IRQ_STATUS, IRQ_STRAY)
        self.model.stray_count = 0
        self.model.irq_stray = False

    # completion

    def budget(self, jobs=None):
        jobs = self.pushed if jobs is None else jobs
        return sum(self.bound(job) for job in jobs) + 20000

    async def settle(self, cycles=None):
        cycles = self.budget() if cycles is None else cycles
        assert not self.decode_aborts, f"aborts of tags {sorted(self.decode_aborts)} never resolved"
        self.model.run()
        expected_packets = sum(1 for packet in self.model.expected_packets if packet)
        waited = 0
        while len(self.records) < len(self.model.expected_status) or self.packets_matched < expected_packets:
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
