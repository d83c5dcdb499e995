import enum
import logging
import math
import os
import random
import sys
import zlib
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
from cocotb import start_soon
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, Event, First, Lock, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from dv.common import runner

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from atd_model.encoder import encode, interleaver_random, transmitted_bits  # noqa: E402
from atd_model.job import Job, Params  # noqa: E402
from atd_model.stream import llr_count, pack_beats  # noqa: E402
from atd_model.top import AtdModel  # noqa: E402

SWEEP = os.environ.get("ATD_SWEEP", "0") == "1"

BUILDS = [{"NUM_ENGINES": 1}]
if SWEEP:
    BUILDS += [{"NUM_ENGINES": 8}, {"NUM_ENGINES": 2, "WINDOW_LEN": 16, "LLR_WIDTH": 6}]

CLOCK_PS = 1876
QUEUE_DEPTH = 16
LANES = 16
HARD_BITS = 128

RESULT_NAMES = ["converged", "cap reached", "aborted", "configuration error", "table error"]


class Reg(enum.IntEnum):
    ID = 0x000
    CONFIG = 0x004
    STATUS = 0x008
    IRQ_STATUS = 0x00C
    IRQ_ENABLE = 0x010
    ABORT = 0x014
    STRAY_COUNT = 0x018
    TAG_RELEASE = 0x01C
    DESC0 = 0x020
    DESC1 = 0x024
    DESC2 = 0x028
    DESC3 = 0x02C
    DESC4 = 0x030
    DESC5 = 0x034
    PUSH = 0x040
    CPL0 = 0x050
    CPL1 = 0x054
    CPL_POP = 0x058
    TBL_OPEN = 0x060
    TBL_DATA = 0x064
    TBL_STATUS = 0x068
    TBL_LEN0 = 0x06C
    TBL_LEN1 = 0x070
    VERSION = 0x074


ID_VALUE = 0x41544443
IRQ_CPL = 1 << 0
IRQ_TBL_DONE = 1 << 2


def run_top(test_file, parameters):
    # every module runs on the one build of its parameter set, imported here because
    # tb_multi imports this module
    from dv.tests.top.tb_multi import run_shared

    run_shared(test_file, parameters, "top")


def build_id(parameters):
    return "-".join(f"{name}{value}" for name, value in parameters.items())


def build_params():
    given = runner.sim_parameters()
    return Params(
        num_engines=given.get("NUM_ENGINES", 8),
        window_len=given.get("WINDOW_LEN", 32),
        llr_width=given.get("LLR_WIDTH", 8),
        max_block_len=given.get("MAX_BLOCK_LEN", 16384),
    )


def config_value(params):
    return (
        params.num_engines
        | params.window_len << 4
        | params.llr_width << 11
        | int(math.log2(params.max_block_len)) << 15
    )


# stimulus


def channel_llrs(bits, ebn0_db, rng):
    # noise is set for rate 1/3 whatever the puncturing, so sigma^2 = 3 / (2 Eb/N0)
    sigma2 = 1.5 / 10 ** (ebn0_db / 10)
    y = 1.0 - 2.0 * np.asarray(bits, dtype=np.float64)
    y += rng.normal(0.0, math.sqrt(sigma2), y.size)
    llr = 2.0 * y / sigma2
    return np.clip(np.rint(4.0 * llr), -128, 127).astype(np.int64)


@dataclass
class Block:
    job: Job
    seed: tuple
    ebn0_db: float
    u: np.ndarray
    llrs: np.ndarray
    beats: list


def make_block(job, pi, ebn0_db, seed):
    rng = np.random.default_rng(seed)
    u = rng.integers(0, 2, job.block_len, dtype=np.int64)
    codeword = encode(u, job, pi)
    llrs = channel_llrs(transmitted_bits(codeword, job), ebn0_db, rng)
    return Block(job, seed, ebn0_db, u, llrs, pack_beats(llrs, job.tag))


def random_table(length, seed):
    return np.asarray(interleaver_random(length, np.random.default_rng(seed)), dtype=np.int64)


def random_gaps(probability, seed, stall_probability=0.0, stall_len=64):
    rng = random.Random(repr(seed))
    while True:
        if rng.random() < stall_probability:
            yield from [True] * rng.randint(1, stall_len)
        yield rng.random() < probability


def mask_of(entries):
    mask = 0
    for index, keep in enumerate(entries):
        mask |= keep << (3 * index)
    return mask


# reporting


def describe(job):
    words = " ".join(f"{word:08x}" for word in job.desc_words())
    return (
        f"tag {job.tag} K={job.block_len} term={int(job.terminated)} table={job.table_sel} "
        f"cap={job.iter_cap} alg={'maxlog' if job.algorithm else 'logmap'} scale={job.ext_scale} "
        f"rescale={job.rescale} soft={int(job.soft_en)} stab={int(job.stab_en)} crc={int(job.crc_en)} "
        f"period={job.punct_period} mask={job.punct_mask:#x} desc=[{words}]"
    )


def describe_status(cpl0, cpl1):
    result = (cpl0 >> 8) & 0x7
    name = RESULT_NAMES[result] if result < len(RESULT_NAMES) else f"result {result}"
    return (
        f"CPL0={cpl0:#010x} (tag {cpl0 & 0xFF}, {name}, halves {(cpl0 >> 12) & 0x1F}, "
        f"length_error {(cpl0 >> 11) & 1}, converged {(cpl0 >> 17) & 1}, crc_pass {(cpl0 >> 18) & 1}) "
        f"CPL1={cpl1:#010x} (saturated {cpl1 & 0xFFFF}, erased {cpl1 >> 16})"
    )


def compare_beats(expected, seen):
    problems = []
    if len(seen) != len(expected):
        problems.append(f"{len(seen)} beats, expected {len(expected)}")

    hard_errors = []
    soft_errors = []
    for index, (want, got) in enumerate(zip(expected, seen)):
        for name in ("tid", "tuser", "tlast"):
            if int(getattr(want, name)) != int(getattr(got, name)):
                problems.append(
                    f"beat {index} {name} {int(getattr(got, name))}, expected {int(getattr(want, name))}"
                )
        if want.tdata == got.tdata:
            continue
        if want.tuser:
            for lane in range(LANES):
                if (want.tdata >> 8 * lane) & 0xFF != (got.tdata >> 8 * lane) & 0xFF:
                    soft_errors.append((index, lane, signed8(got.tdata >> 8 * lane), signed8(want.tdata >> 8 * lane)))
        else:
            diff = want.tdata ^ got.tdata
            hard_errors += [index * HARD_BITS + bit for bit in range(HARD_BITS) if diff >> bit & 1]

    if hard_errors:
        problems.append(f"{len(hard_errors)} decisions differ (first k {hard_errors[:8]})")
    if soft_errors:
        first = ", ".join(f"beat {b} lane {lane} {got} != {want}" for b, lane, got, want in soft_errors[:4])
        problems.append(f"{len(soft_errors)} soft lanes differ ({first})")
    return problems


def signed8(value):
    value &= 0xFF
    return value - 256 if value & 0x80 else value


@dataclass
class Beat:
    tdata: int
    tid: int
    tuser: int
    tlast: int


def frame_of(beats):
    data = bytearray()
    tid = []
    tuser = []
    for beat in beats:
        data += int(beat.tdata).to_bytes(LANES, "little")
        tid += [int(beat.tid)] * LANES
        tuser += [int(beat.tuser)] * LANES
    return AxiStreamFrame(data, tid=tid, tuser=tuser)


def beats_of(frame):
    count = len(frame.tdata) // LANES
    tid = frame.tid if isinstance(frame.tid, list) else [frame.tid] * len(frame.tdata)
    tuser = frame.tuser if isinstance(frame.tuser, list) else [frame.tuser] * len(frame.tdata)
    return [
        Beat(
            int.from_bytes(bytes(frame.tdata[LANES * index : LANES * (index + 1)]), "little"),
            tid[LANES * index],
            tuser[LANES * index],
            int(index == count - 1),
        )
        for index in range(count)
    ]


class InputBus(AxiStreamBus):
    _signals = {"tdata": "tdata_i"}
    _optional_signals = {
        "tvalid": "tvalid_i",
        "tready": "tready_o",
        "tlast": "tlast_i",
        "tid": "tid_i",
        "tuser": "tuser_i",
    }


class OutputBus(AxiStreamBus):
    _signals = {"tdata": "tdata_o"}
    _optional_signals = {
        "tvalid": "tvalid_o",
        "tready": "tready_i",
        "tlast": "tlast_o",
        "tid": "tid_o",
        "tuser": "tuser_o",
    }


# job tracking


@dataclass
class JobRecord:
    job: Job
    seed: tuple
    bound: int
    ready_at: int = 0
    expected_status: tuple | None = None
    expected_packet: list | None = None
    status_at: int | None = None
    packet_at: int | None = None
    done_at: int | None = None
    done: Event = field(default_factory=Event)

    @property
    def name(self):
        return f"{describe(self.job)} seed {self.seed}"


class Bench:
    def __init__(self, dut, name, in_gaps=0.0, out_gaps=0.0, in_stalls=0.0, out_stalls=0.0):
        self.dut = dut
        self.name = name
        self.params = build_params()
        self.base_seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        self.test_seed = zlib.crc32(name.encode()) & 0xFFFF
        self.in_gaps = in_gaps + in_stalls * 32
        self.out_gaps = out_gaps + out_stalls * 32
        self.log = logging.getLogger(f"cocotb.tb.{name}")
        self.errors = []

        self.model = AtdModel(self.params)
        self.records = []
        self.status_order = []
        self.packet_order = []
        self.status_seen = 0
        self.packets_seen = 0
        self.model_packets = 0
        self.tables = {}
        self.next_tag = 1
        self.blocks_made = 0

        dut.rst_ni.value = 0
        dut.pstrb_i.value = 0
        dut.pprot_i.value = 0
        Clock(dut.clk_i, CLOCK_PS, unit="ps").start()

        apb_bus = Apb4Bus(
            dut,
            None,
            signals={
                "psel": "psel_i",
                "pwrite": "pwrite_i",
                "paddr": "paddr_i",
                "pwdata": "pwdata_i",
                "pready": "pready_o",
                "prdata": "prdata_o",
            },
            optional_signals={
                "penable": "penable_i",
                "pstrb": "pstrb_i",
                "pprot": "pprot_i",
                "pslverr": "pslverr_o",
            },
        )
        # the apb host reseeds the global random module, so it gets a fixed seed
        self.apb = ApbMaster(apb_bus, dut.clk_i, seednum=self.base_seed)
        self.apb.return_int = True
        self.apb_lock = Lock()

        self.source = AxiStreamSource(InputBus(dut, "s_axis"), dut.clk_i, dut.rst_ni, reset_active_level=False)
        self.sink = AxiStreamSink(OutputBus(dut, "m_axis"), dut.clk_i, dut.rst_ni, reset_active_level=False)
        self.source.log.setLevel(logging.WARNING)
        self.sink.log.setLevel(logging.WARNING)
        if in_gaps or in_stalls:
            self.source.set_pause_generator(random_gaps(in_gaps, self.seed("input gaps"), in_stalls))
        if out_gaps or out_stalls:
            self.sink.set_pause_generator(random_gaps(out_gaps, self.seed("output gaps"), out_stalls))

    def seed(self, index):
        return (self.base_seed, self.test_seed, index)

    @property
    def cycle(self):
        return int(get_sim_time("ps")) // CLOCK_PS

    @classmethod
    async def create(cls, dut, name, collect=True, **gaps):
        tb = cls(dut, name, **gaps)
        await tb.reset()
        if collect:
            tb.start_collectors()
        return tb

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        await ClockCycles(dut.clk_i, 4)

        quiet = {
            "s_axis_tready_o": dut.s_axis_tready_o,
            "m_axis_tvalid_o": dut.m_axis_tvalid_o,
            "pready_o": dut.pready_o,
            "irq_o": dut.irq_o,
        }
        for name, signal in quiet.items():
            assert int(signal.value) == 0, f"{name} is high during reset"

        dut.rst_ni.value = 1
        await ClockCycles(dut.clk_i, 8)

    def start_collectors(self):
        start_soon(self._collect_status())
        self.start_packet_checks()

    def start_packet_checks(self):
        start_soon(self._collect_packets())
        start_soon(self._check_output_hold())

    # register access

    async def read(self, address, error=False):
        async with self.apb_lock:
            return await self.apb.read(int(address), error_expected=error)

    async def write(self, address, value, error=False):
        async with self.apb_lock:
            await self.apb.write(int(address), int(value) & 0xFFFFFFFF, error_expected=error)

    async def write_burst(self, address, values):
        async with self.apb_lock:
            self.apb.log.setLevel(logging.WARNING)
            for value in values:
                self.apb.write_nowait(int(address), int(value) & 0xFFFFFFFF)
            await self.apb.wait()
            self.apb.log.setLevel(logging.INFO)

    async def expect_reg(self, address, value, mask=0xFFFFFFFF):
        seen = await self.read(address)
        name = Reg(address).name if address in Reg._value2member_map_ else f"{int(address):#05x}"
        assert seen & mask == value & mask, f"{name} reads {seen:#010x}, expected {value & mask:#010x} (mask {mask:#x})"

    async def push_descriptor(self, job, error=False):
        for index, word in enumerate(job.desc_words()):
            await self.write(Reg.DESC0 + 4 * index, word)
        await self.write(Reg.PUSH, 1, error=error)

    async def pop_completion(self):
        cpl0 = await self.read(Reg.CPL0)
        cpl1 = await self.read(Reg.CPL1)
        await self.write(Reg.CPL_POP, 1)
        return cpl0, cpl1

    async def enable_irq(self, mask):
        await self.write(Reg.IRQ_ENABLE, mask)

    async def load_table(self, sel, pi, junk=0xBEEF):
        pi = [int(value) for value in pi]
        length = len(pi)
        await self.write(Reg.TBL_OPEN, sel | length << 16)

        # the odd half-word of the last write must be ignored, so it carries junk
        padded = pi + [junk] * (length % 2)
        await self.write_burst(Reg.TBL_DATA, [padded[i] | padded[i + 1] << 16 for i in range(0, length, 2)])

        loading = 1 << (2 + sel)
        for _ in range(1000):
            status = await self.read(Reg.TBL_STATUS)
            if not status & loading:
                break
        else:
            raise AssertionError(f"table {sel} still loading 1000 reads after its last entry")

        assert self.model.load_table(sel, np.asarray(pi, dtype=np.int64)), f"model refused the load of table {sel}"
        self.tables[sel] = np.asarray(pi, dtype=np.int64)
        return status

    async def load_random_table(self, sel, length):
        pi = random_table(length, self.seed(0x7AB0000 + 2 * self.blocks_made + sel))
        status = await self.load_table(sel, pi)
        assert (status >> sel) & 1, f"table {sel} of length {length} not valid after its load (TBL_STATUS {status:#x})"
        assert not (status >> (6 + sel)) & 1, f"table {sel} error flag set after a valid load (TBL_STATUS {status:#x})"
        await self.expect_reg(Reg.TBL_LEN0 + 4 * sel, length)
        return pi

    # jobs

    def new_job(self, block_len, **fields):
        job = Job(block_len=block_len, tag=self.next_tag, **fields)
        self.next_tag = self.next_tag % 255 + 1
        return job

    def block(self, job, ebn0_db):
        pi = self.tables[job.table_sel]
        assert len(pi) == job.block_len, f"table {job.table_sel} has {len(pi)} entries, the job needs {job.block_len}"
        self.blocks_made += 1
        return make_block(job, pi, ebn0_db, self.seed(self.blocks_made))

    async def run_job(self, ebn0_db, block_len, **fields):
        job = self.new_job(block_len, **fields)
        return await self.submit(self.block(job, ebn0_db))

    def bound(self, job):
        params = self.params
        steps = math.ceil(job.block_len / params.num_engines)
        halves = 2 * job.iter_cap + 1
        beats_in = math.ceil(llr_count(job) / LANES)
        beats_out = math.ceil(job.block_len / HARD_BITS) + job.soft_en * math.ceil(job.block_len / LANES)
        stream = beats_in / (1.0 - min(self.in_gaps, 0.95)) + beats_out / (1.0 - min(self.out_gaps, 0.95))
        return int(8 * (halves * (steps + 4 * params.window_len + 64) + stream)) + 20000

    async def push_job(self, job, seed):
        # queues a job whose input the test drives itself
        assert self.model.push(job), f"model refused the push of {describe(job)}"
        self.records.append(JobRecord(job, seed, self.bound(job)))
        await self.push_descriptor(job)

    def record(self, job):
        return next(record for record in self.records if record.job.tag == job.tag)

    async def submit(self, block, send=True):
        # the model decodes at once, so only the testbench knows when the descriptor queue is full
        while len(self.records) - self.status_seen >= QUEUE_DEPTH:
            await self.wait_jobs([self.status_order[self.status_seen]])

        job = block.job
        accepted = self.model.push(job)
        assert accepted, f"model refused the push of {describe(job)}"
        record = JobRecord(job, block.seed, self.bound(job))
        self.records.append(record)

        self.model.input_beats(block.beats)
        self.model.run()
        self._take_expectations()

        await self.push_descriptor(job)
        if send:
            await self.send(record, block)
        return record

    async def send(self, record, block):
        beats = list(block.beats)
        assert all(int(beat.tlast) == (index == len(beats) - 1) for index, beat in enumerate(beats)), (
            "packet framing other than one TLAST on the last beat needs a beat-level driver"
        )
        await self.source.send(frame_of(beats))
        record.ready_at = self.cycle

    def _take_expectations(self):
        for status in self.model.expected_status[len(self.status_order) :]:
            tag = status[0] & 0xFF
            waiting = [record for record in self.records if record.expected_status is None]
            match = next((record for record in waiting if record.job.tag == tag), None)
            assert match is not None, f"model completed tag {tag}, which no pending job carries"
            match.expected_status = tuple(int(word) for word in status)
            self.status_order.append(match)
            if (status[0] >> 8) & 0x7 in (0, 1):
                self.packet_order.append(match)

        packets = [packet for packet in self.model.expected_packets[self.model_packets :] if len(packet)]
        self.model_packets = len(self.model.expected_packets)
        pending = [record for record in self.packet_order if record.expected_packet is None]
        assert len(packets) == len(pending), (
            f"model gave {len(packets)} packets for {len(pending)} jobs that should send one"
        )
        for record, packet in zip(pending, packets):
            record.expected_packet = list(packet)

    def _mark(self, record):
        packet_done = record.packet_at is not None or record not in self.packet_order
        if record.status_at is not None and packet_done:
            record.done_at = self.cycle
            record.done.set()

    def _fail(self, message):
        self.errors.append(message)
        self.log.error(message)
        raise AssertionError(message)

    async def _collect_status(self):
        await self.enable_irq(IRQ_CPL)
        while True:
            if not int(self.dut.irq_o.value):
                await RisingEdge(self.dut.irq_o)
            count = (await self.read(Reg.STATUS) >> 5) & 0x1F
            if count == 0:
                # irq_o can trail the last pop by a few cycles
                await ClockCycles(self.dut.clk_i, 8)
                continue
            for _ in range(count):
                cpl0, cpl1 = await self.pop_completion()
                self.check_status(cpl0, cpl1)

    def check_status(self, cpl0, cpl1):
        index = self.status_seen
        self.status_seen += 1
        if index >= len(self.status_order):
            self._fail(f"unexpected status record {describe_status(cpl0, cpl1)}")
        record = self.status_order[index]
        want0, want1 = record.expected_status
        if (cpl0, cpl1) != (want0, want1):
            self._fail(
                f"status of {record.name}: expected {describe_status(want0, want1)}, "
                f"seen {describe_status(cpl0, cpl1)}"
            )
        record.status_at = self.cycle
        self._mark(record)

    async def _collect_packets(self):
        while True:
            frame = await self.sink.recv(compact=False)
            self._check_packet(beats_of(frame))

    def _check_packet(self, beats):
        index = self.packets_seen
        self.packets_seen += 1
        if index >= len(self.packet_order):
            self._fail(f"unexpected output packet of {len(beats)} beats with TID {beats[0].tid}")
        record = self.packet_order[index]
        problems = compare_beats(record.expected_packet, beats)
        if problems:
            want0, want1 = record.expected_status
            self._fail(f"packet of {record.name} ({describe_status(want0, want1)}): " + "; ".join(problems))
        record.packet_at = self.cycle
        self._mark(record)

    async def _check_output_hold(self):
        dut = self.dut
        fields = (dut.m_axis_tdata_o, dut.m_axis_tid_o, dut.m_axis_tuser_o, dut.m_axis_tlast_o)
        held = None
        while True:
            if held is None and not int(dut.m_axis_tvalid_o.value):
                await RisingEdge(dut.m_axis_tvalid_o)
            await RisingEdge(dut.clk_i)
            valid = int(dut.m_axis_tvalid_o.value)
            if held is not None:
                now = tuple(int(signal.value) for signal in fields)
                if not valid or now != held:
                    self._fail(f"output beat changed or dropped before it was taken (held {held}, now valid {valid} {now})")
            if valid and not int(dut.m_axis_tready_i.value):
                held = tuple(int(signal.value) for signal in fields)
            else:
                held = None

    async def wait_jobs(self, records=None):
        last = None
        if records is not None:
            last = max((self.status_order.index(record) for record in records), default=-1)
        previous_done = 0
        for index, record in enumerate(self.status_order):
            if last is not None and index > last:
                break
            if not record.done.is_set():
                start = max(record.ready_at, previous_done)
                remaining = start + record.bound - self.cycle
                if remaining > 0:
                    await First(record.done.wait(), Timer(remaining * CLOCK_PS, "ps"))
            if not record.done.is_set():
                status = await self.read(Reg.STATUS)
                irq = await self.read(Reg.IRQ_STATUS)
                self._fail(
                    f"{record.name} not complete {record.bound} cycles after it could start "
                    f"(status {'seen' if record.status_at else 'missing'}, packet "
                    f"{'seen' if record.packet_at else 'missing' if record in self.packet_order else 'none'}, "
                    f"STATUS={status:#x}, IRQ_STATUS={irq:#x})"
                )
            previous_done = record.done_at

    async def finish(self, quiet_cycles=500):
        await self.wait_jobs()
        await ClockCycles(self.dut.clk_i, quiet_cycles)
        assert self.status_seen == len(self.status_order)
        assert self.packets_seen == len(self.packet_order)
        assert not self.errors, self.errors[0]
        status = await self.read(Reg.STATUS)
        assert status == 0, f"STATUS reads {status:#x} after every job completed"
        self.log.info(
            "%d jobs checked, halves %s",
            len(self.status_order),
            [(record.expected_status[0] >> 12) & 0x1F for record in self.status_order],
        )

    # stimulus checks

    def halves_of(self, records):
        return [(record.expected_status[0] >> 12) & 0x1F for record in records]

    def results_of(self, records):
        return [(record.expected_status[0] >> 8) & 0x7 for record in records]
