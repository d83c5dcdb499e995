import bisect
import enum
import fcntl
import json
import logging
import math
import os
import random
import re
import shutil
import sys
import zlib
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
from cocotb import start_soon
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import ClockCycles, Event, FallingEdge, First, Lock, ReadOnly, RisingEdge
from cocotb_tools.runner import get_results
from cocotbext.apb import Apb4Bus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from dv.common import runner

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))

from atd_ldpc_model import (  # noqa: E402
    Beat,
    Descriptor,
    Encoder,
    Profile,
    Status,
    aborted_status,
    awgn_llrs,
    config_error,
    entry_word,
    header_words,
    output_bits,
    pack_beats,
    packet_llrs,
    quantize,
    read_profile,
    receive,
    run_job,
    sigma_for,
    validate,
)
from atd_ldpc_model.aborts import loading_aborted_status, queued_aborted_status  # noqa: E402
from atd_ldpc_model.job import ABORTED, CONFIG_ERROR, PROFILE_ERROR  # noqa: E402

FILELIST = "rtl/atd_ldpc.f"
WAIVERS = "rtl/lint/ldpc.vlt"
TOPLEVEL = "atd_ldpc_top"

DEFAULT = {}
SMALL = {"LANES": 32, "LLR_WIDTH": 5}
MIDDLE = {"LANES": 64, "LLR_WIDTH": 6}
WIDE = {"LANES": 128, "LLR_WIDTH": 7}
BUILDS = [DEFAULT, SMALL]
ALL_BUILDS = [DEFAULT, SMALL, MIDDLE]

# ATD_LDPC_WIDE_BUILDS=1 runs every module on all four builds, outside CI
if os.environ.get("ATD_LDPC_WIDE_BUILDS", "0") == "1":
    BUILDS = ALL_BUILDS = [DEFAULT, SMALL, MIDDLE, WIDE]

# longer random runs and the throughput target stay out of CI
EPOCHS = int(os.environ.get("ATD_LDPC_EPOCHS", "1"))
THROUGHPUT = os.environ.get("ATD_LDPC_THROUGHPUT", "0") == "1"

CLOCK_PS = 1876
QUEUE_DEPTH = 16
CPL_DEPTH = 16
PROFILES = 4
BEAT_LANES = 16
HARD_BITS = 128
LLR_LSB = 0.25
REFERENCE_CODE = REPO / "dv" / "tests" / "cases" / "ldpc_reference_code.txt"

RESULT_NAMES = ["converged", "cap reached", "aborted", "configuration error", "profile error"]
INVALID, VALIDATING, VALID = 0, 1, 2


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
    PUSH = 0x040
    CPL_POP = 0x044
    CPL0 = 0x050
    CPL1 = 0x054
    CPL2 = 0x058
    CPL3 = 0x05C
    PROF_ADDR = 0x060
    PROF_DATA = 0x064
    PROF_HDR0 = 0x068
    PROF_HDR1 = 0x06C
    PROF_VALIDATE = 0x070
    PROF_STATE = 0x074
    PROF_RULE = 0x078
    VERSION = 0x07C


ID_VALUE = 0x4154444C
VERSION_VALUE = 0x00000001
IRQ_CPL = 1 << 0
IRQ_STRAY = 1 << 1
IRQ_PROF_DONE = 1 << 2


# builds


def build_id(parameters):
    return "-".join(f"{name.lower().replace('llr_width', 'l')}{value}" for name, value in parameters.items()) or "default"


def run_ldpc(test_file, parameters=None, testcase=None):
    # every module of one parameter set runs on one build of atd_ldpc_top, made by the
    # first worker under a lock. Verilator skips an unchanged build, so the others only
    # wait for it. Each module runs in its own folder.
    test_path = Path(test_file).resolve()
    parameters = dict(parameters or {})
    key = build_id(parameters)
    build_dir = runner.BUILD / "ldpc-shared" / key
    cases = testcase if testcase is None or isinstance(testcase, str) else "+".join(testcase)
    seed = os.environ.get("COCOTB_RANDOM_SEED", "1")

    # runs on other seeds or epochs get their own folders, so that they can run beside CI's
    variant = "".join([f"seed{seed}" if seed != "1" else "", f"x{EPOCHS}" if EPOCHS != 1 else ""])
    parts = (test_path.stem.removeprefix("test_"), cases, key, variant)
    test_dir = runner.BUILD / "ldpc" / re.sub(r"[^\w.=-]", "_", "-".join(part for part in parts if part))

    if str(test_path.parent) not in sys.path:
        sys.path.insert(0, str(test_path.parent))
    includes, sources = runner.read_filelist(runner.ROOT / FILELIST)
    waves = os.environ.get("WAVES", "0") == "1"

    simulator = runner.simulator()
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        simulator.build(
            sources=[runner.ROOT / WAIVERS, *sources],
            includes=includes,
            hdl_toplevel=TOPLEVEL,
            parameters=parameters,
            build_args=list(runner.BUILD_ARGS),
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
            waves=waves,
        )
    results = simulator.test(
        test_module=test_path.stem,
        hdl_toplevel=TOPLEVEL,
        build_dir=build_dir,
        test_dir=test_dir,
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env={"ATD_PARAMETERS": json.dumps(parameters)},
        waves=waves,
    )

    total, failed = get_results(results)
    assert total > 0, f"{test_path.name} ran no cocotb test on {TOPLEVEL}"
    assert failed == 0, f"{failed} of {total} cocotb tests failed on {TOPLEVEL} ({key})"

    if not runner.COVERAGE_ON:
        return
    runner.COVERAGE.mkdir(parents=True, exist_ok=True)
    label = os.path.relpath(test_dir, runner.ROOT / "build").replace(os.sep, "--")
    shutil.copyfile(test_dir / "coverage.dat", runner.COVERAGE / f"{label}.dat")


@dataclass(frozen=True)
class Params:
    lanes: int = 96
    llr_width: int = 8

    @property
    def limit(self):
        return (1 << (self.llr_width - 1)) - 1


def build_params():
    given = runner.sim_parameters()
    return Params(given.get("LANES", 96), given.get("LLR_WIDTH", 8))


# stimulus


def reference_code():
    return read_profile(REFERENCE_CODE)


def seed_of(*labels):
    return zlib.crc32(repr(labels).encode())


def random_gaps(probability, seed, bursts=0.0, burst_len=48):
    rng = random.Random(repr(seed))
    while True:
        if bursts and rng.random() < bursts:
            yield from [True] * rng.randint(1, burst_len)
        yield rng.random() < probability


def channel_llrs(profile, encoder, ebn0_db, rng, fillers=0):
    # a codeword with zero fillers where the code is systematic, in 8-bit LLRs of LSB 1/4
    if encoder is not None and encoder.systematic:
        info = rng.integers(0, 2, profile.info_bits)
        if fillers:
            info[profile.info_bits - fillers :] = 0
        bits = encoder.encode(info)
    elif encoder is not None:
        bits = encoder.random_codeword(rng)
    else:
        bits = np.zeros(profile.code_bits, dtype=np.int64)
    rate = profile.info_columns / profile.columns
    llrs = awgn_llrs(bits, sigma_for(ebn0_db, rate), rng)
    return np.asarray(bits, dtype=np.int64), quantize(llrs, LLR_LSB, 8)


def random_fields(rng, profile, cap=(1, 12), shorten=0.2):
    # a legal descriptor for the profile: both algorithms, every output mode, puncturing,
    # fillers and shortened packets
    info, lift = profile.info_columns, profile.lift
    fields = dict(
        iter_cap=int(rng.integers(cap[0], cap[1] + 1)),
        stop_en=bool(rng.random() < 0.7),
        algorithm=int(rng.integers(0, 2)),
        scale=int(rng.integers(4, 9)),
        offset=int(rng.integers(0, 8)),
        out_all=bool(rng.random() < 0.3),
        soft_en=bool(rng.random() < 0.3),
        rescale=int(rng.choice([0, 0, 0, -1, -2, -3, 1, 2, 3])),
    )
    punct = int(rng.integers(0, min(info - 1, 2) + 1)) if rng.random() < 0.3 else 0
    fillers = int(rng.integers(0, min((info - punct) * lift - 1, 3 * lift) + 1)) if rng.random() < 0.3 else 0
    most = (profile.columns - punct) * lift - fillers
    n_in = int(rng.integers(1, most + 1)) if rng.random() < shorten else most
    fields.update(punct_columns=punct, fillers=fillers, n_in=n_in)
    return fields


def bound_cycles(desc, profile):
    desc = desc.as_seen()
    bits = output_bits(desc, profile)
    soft = math.ceil(bits / BEAT_LANES) if desc.soft_en else 0
    per_iteration = 2 * profile.entry_count + 16 * profile.layers + 32
    return desc.iter_cap * per_iteration + 4 * profile.columns + math.ceil(bits / HARD_BITS) + soft + 64


def iteration_bound(profile):
    return 2 * profile.entry_count + 16 * profile.layers + 32


# reporting


def describe_profile(profile):
    if profile is None:
        return "never written"
    degrees = profile.degrees()
    return (
        f"Z={profile.lift} nb={profile.columns} mb={profile.layers} kb={profile.info_columns} "
        f"E={profile.entry_count} degrees={degrees if len(degrees) <= 12 else f'{degrees[:12]}...'}"
    )


def describe_desc(desc):
    d = desc
    words = " ".join(f"{word:08x}" for word in d.words())
    return (
        f"tag {d.tag} profile {d.profile} cap={d.iter_cap} stop={int(d.stop_en)} "
        f"alg={'offset' if d.algorithm else 'normalized'} a={d.scale} b={d.offset} out_all={int(d.out_all)} "
        f"soft={int(d.soft_en)} rescale={d.rescale} N_in={d.n_in} Pc={d.punct_columns} F={d.fillers} desc=[{words}]"
    )


def describe_status(words):
    cpl0, cpl1, cpl2 = (int(word) for word in words[:3])
    result = (cpl0 >> 8) & 0x7
    name = RESULT_NAMES[result] if result < len(RESULT_NAMES) else f"result {result}"
    text = (
        f"tag {cpl0 & 0xFF} {name}, iterations {(cpl0 >> 12) & 0x3F}, converged {(cpl0 >> 18) & 1}, "
        f"length_error {(cpl0 >> 11) & 1}, saturated {cpl1 & 0xFFFF}, erased {cpl1 >> 16}, failed {cpl2 & 0x1FFF}"
    )
    if len(words) > 3 and words[3] is not None:
        text += f", cycles {int(words[3]) & 0xFFFFFF}"
    return text


def signed8(value):
    value &= 0xFF
    return value - 256 if value & 0x80 else value


def compare_beats(expected, seen):
    problems = []
    if len(seen) != len(expected):
        problems.append(f"{len(seen)} beats, expected {len(expected)}")
    hard_errors = []
    soft_errors = []
    for index, (want, got) in enumerate(zip(expected, seen)):
        for name in ("tid", "tuser", "tlast"):
            if int(getattr(want, name)) != int(getattr(got, name)):
                problems.append(f"beat {index} {name} {int(getattr(got, name))}, expected {int(getattr(want, name))}")
        if want.tdata == got.tdata:
            continue
        if want.tuser:
            for lane in range(BEAT_LANES):
                if (want.tdata >> 8 * lane) & 0xFF != (got.tdata >> 8 * lane) & 0xFF:
                    soft_errors.append((index, lane, signed8(got.tdata >> 8 * lane), signed8(want.tdata >> 8 * lane)))
        else:
            diff = want.tdata ^ got.tdata
            hard_errors += [index * HARD_BITS + bit for bit in range(HARD_BITS) if diff >> bit & 1]
    if hard_errors:
        problems.append(f"{len(hard_errors)} hard decisions differ (first bits {hard_errors[:8]})")
    if soft_errors:
        first = ", ".join(f"beat {b} lane {lane} {got} != {want}" for b, lane, got, want in soft_errors[:4])
        problems.append(f"{len(soft_errors)} soft lanes differ ({first})")
    return problems


# stream buses


class InputBus(AxiStreamBus):
    # TLAST goes through the source's tdest field, so that a packet can lack it or carry it
    # early, whatever the frame boundaries
    _signals = {"tdata": "tdata_i"}
    _optional_signals = {
        "tvalid": "tvalid_i",
        "tready": "tready_o",
        "tid": "tid_i",
        "tuser": "tuser_i",
        "tdest": "tlast_i",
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


def frame_of(beats):
    data = bytearray()
    tid, tuser, tlast = [], [], []
    for beat in beats:
        data += int(beat.tdata).to_bytes(BEAT_LANES, "little")
        tid += [int(beat.tid)] * BEAT_LANES
        tuser += [int(beat.tuser)] * BEAT_LANES
        tlast += [int(beat.tlast)] * BEAT_LANES
    return AxiStreamFrame(data, tid=tid, tuser=tuser, tdest=tlast)


def beats_of(frame):
    count = len(frame.tdata) // BEAT_LANES
    return [
        Beat(
            int.from_bytes(bytes(frame.tdata[BEAT_LANES * index : BEAT_LANES * (index + 1)]), "little"),
            int(frame.tid[BEAT_LANES * index]),
            int(frame.tuser[BEAT_LANES * index]),
            int(index == count - 1),
        )
        for index in range(count)
    ]


# jobs


@dataclass
class Expect:
    status: Status
    beats: list
    kind: str = "decoded"

    @property
    def words(self):
        return self.status.words()


@dataclass(eq=False)
class Job:
    desc: Descriptor
    profile: Profile
    beats: list
    label: str = ""
    index: int = -1
    profile_valid: bool = True
    pushed_at: int | None = None
    abort_kind: str | None = None
    aborted_at: int | None = None
    # input framing
    framed: bool = False
    takes_input: bool = False
    start_beat: int = 0
    end_beat: int = 0
    input_end: int | None = None
    strays: tuple = (0, 0)
    # expectations and what was seen
    choices: list | None = None
    outcome: object = None
    packet: list | None = None
    packet_at: int | None = None
    words: list | None = None
    noticed_at: int | None = None
    notice_lag: int = 0
    final: Expect | None = None
    done: Event = field(default_factory=Event)

    @property
    def tag(self):
        return self.desc.tag

    @property
    def error(self):
        return not self.profile_valid or self.profile is None or config_error(self.desc, self.profile)

    @property
    def immediate(self):
        return self.abort_kind in ("queued", "waiting", "loading")

    @property
    def finished(self):
        return self.words is not None

    @property
    def result(self):
        return self.final.status.result if self.final else None

    def name(self):
        return f"job {self.index} ({self.label}) {describe_desc(self.desc)} on profile {describe_profile(self.profile)}"


class Bench:
    def __init__(self, dut, name, in_gaps=0.0, out_gaps=0.0, in_bursts=0.0, out_bursts=0.0):
        self.dut = dut
        self.name = name
        self.params = build_params()
        self.base_seed = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
        self.log = logging.getLogger(f"cocotb.tb.{name}")
        self.errors = []

        self.jobs = []
        self.old_jobs = []
        self.next_tag = 1 + seed_of(self.base_seed, name) % 200
        self.profiles = [None] * PROFILES
        self.profile_state = [INVALID] * PROFILES
        self.encoders = {}
        self.check_bound = False
        self.check_cycles = True
        self.bound_report = []
        self.bound_unchecked = []
        self.status_order = []
        self.packet_order = []
        self.collecting = False

        # port history
        self.accepted = []
        self.accepted_cycles = []
        self.apb_log = []
        self.out_stalls = []
        self.out_beats = 0
        self.first_out = {}
        self.last_out = {}
        self.in_reset = True
        self.stray_base = 0

        dut.rst_ni.value = 0
        dut.pstrb_i.value = 0
        dut.pprot_i.value = 0
        dut.m_axis_tready_i.value = 0
        # each test starts its clock where the previous test of the module ended, often half a
        # period off the earlier grid, so cycles are counted from this start
        Clock(dut.clk_i, CLOCK_PS, unit="ps").start()
        self.clock_start = int(get_sim_time("ps"))

        for name in ("cocotb.apb_host", f"cocotb.{dut._name}.s_axis", f"cocotb.{dut._name}.m_axis"):
            logging.getLogger(name).setLevel(logging.WARNING)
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
        self.apb.log.setLevel(logging.WARNING)
        self.apb_lock = Lock()

        self.source = AxiStreamSource(InputBus(dut, "s_axis"), dut.clk_i, dut.rst_ni, reset_active_level=False)
        self.sink = AxiStreamSink(OutputBus(dut, "m_axis"), dut.clk_i, dut.rst_ni, reset_active_level=False)
        self.source.log.setLevel(logging.WARNING)
        self.sink.log.setLevel(logging.WARNING)
        self.held = {"in": False, "out": False}
        self.source.set_pause_generator(self._pauses("in", random_gaps(in_gaps, self.seed("in"), in_bursts)))
        self.sink.set_pause_generator(self._pauses("out", random_gaps(out_gaps, self.seed("out"), out_bursts)))

    def _pauses(self, stream, gaps):
        for gap in gaps:
            yield gap or self.held[stream]

    def seed(self, *labels):
        return seed_of(self.base_seed, self.name, *labels)

    def rng(self, *labels):
        return np.random.default_rng(self.seed(*labels))

    @property
    def cycle(self):
        # the number of the last rising edge, also between edges
        return (int(get_sim_time("ps")) - self.clock_start) // CLOCK_PS

    @classmethod
    async def create(cls, dut, name, collect=True, cycles=200_000, **gaps):
        tb = cls(dut, name, **gaps)
        start_soon(tb._monitor())
        start_soon(tb._watchdog(cycles))
        await tb.reset()
        start_soon(tb._collect_packets())
        if collect:
            tb.start_status_collector()
        return tb

    async def _watchdog(self, cycles):
        await ClockCycles(self.dut.clk_i, cycles)
        pending = [job for job in self.jobs if not job.done.is_set()]
        self._fail(f"watchdog: test still running after {cycles} cycles, {len(pending)} jobs unfinished")

    def _fail(self, message):
        self.errors.append(message)
        self.log.error(message)
        raise AssertionError("; ".join(self.errors))

    def error(self, message):
        # recorded for finish() to report, so that the test goes on
        self.errors.append(message)
        self.log.error(message)

    # reset

    async def reset(self, cycles=None, at_release=None):
        # at_release drives accesses that start in the first cycle after reset
        dut = self.dut
        self.in_reset = True
        dut.rst_ni.value = 0
        cycles = cycles or 3 + self.seed("reset length") % 4
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            self._expect_quiet("during reset")
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        if at_release is not None:
            start_soon(at_release())

        # the synchronizer holds the block in reset over the next two edges
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        self._expect_quiet("in the first cycle after reset")
        await RisingEdge(dut.clk_i)
        self.in_reset = False
        self._forget_state()

    def _expect_quiet(self, when):
        dut = self.dut
        for name in ("s_axis_tready_o", "m_axis_tvalid_o", "pready_o", "irq_o"):
            if int(getattr(dut, name).value):
                self._fail(f"{name} is high {when}")

    def _forget_state(self):
        self.accepted = []
        self.accepted_cycles = []
        self.stray_base = 0
        self.profiles = [None] * PROFILES
        self.profile_state = [INVALID] * PROFILES
        for job in self.jobs:
            if not job.done.is_set():
                job.abort_kind = "reset"
                job.done.set()
        self.old_jobs += self.jobs
        self.jobs = []
        self.status_order = []
        self.packet_order = []

    async def reset_under_traffic(self, tasks=(), cycles=None, restart=True):
        # drops every transfer in flight: the tasks that drive them, the host's queue and the
        # streams' frames. Jobs not finished are forgotten.
        collecting = self.collecting
        if collecting:
            self.stop_status_collector()
        for task in tasks:
            task.cancel()
        self.apb.clear()
        self.apb._restart()
        self.apb_lock = Lock()
        for name in ("psel_i", "penable_i", "pwrite_i"):
            getattr(self.dut, name).value = 0
        self.source.clear()
        await self.reset(cycles)
        if collecting and restart:
            self.start_status_collector()

    # port monitor

    async def _monitor(self):
        dut = self.dut
        held = None
        fields = (dut.m_axis_tdata_o, dut.m_axis_tid_o, dut.m_axis_tuser_o, dut.m_axis_tlast_o)
        while True:
            await RisingEdge(dut.clk_i)
            if self.in_reset:
                held = None
                continue
            cycle = self.cycle

            if int(dut.psel_i.value) and int(dut.penable_i.value) and int(dut.pready_o.value):
                write = int(dut.pwrite_i.value)
                self.apb_log.append(
                    (
                        cycle,
                        int(dut.paddr_i.value),
                        write,
                        int(dut.pwdata_i.value) if write else int(dut.prdata_o.value),
                        int(dut.pslverr_o.value),
                    )
                )

            if int(dut.s_axis_tvalid_i.value) and int(dut.s_axis_tready_o.value):
                self.accepted.append(
                    Beat(
                        int(dut.s_axis_tdata_i.value),
                        int(dut.s_axis_tid_i.value),
                        int(dut.s_axis_tuser_i.value),
                        int(dut.s_axis_tlast_i.value),
                    )
                )
                self.accepted_cycles.append(cycle)

            valid = int(dut.m_axis_tvalid_o.value)
            if held is not None:
                now = tuple(int(signal.value) for signal in fields)
                if not valid or now != held:
                    self._fail(f"output beat changed or dropped before it was taken (held {held}, now valid {valid} {now})")
            if valid:
                ready = int(dut.m_axis_tready_i.value)
                if ready:
                    tid = int(dut.m_axis_tid_o.value)
                    self.first_out.setdefault(tid, cycle)
                    if int(dut.m_axis_tlast_o.value):
                        self.last_out[tid] = cycle
                    self.out_beats += 1
                    held = None
                else:
                    self.out_stalls.append(cycle)
                    held = tuple(int(signal.value) for signal in fields)
            else:
                held = None

    # the host returns at the falling edge on which it sees PREADY, so the transfer
    # completes on the next rising edge

    async def read(self, address, error=False):
        async with self.apb_lock:
            value = await self.apb.read(int(address), error_expected=error)
            self.access_cycle = self.cycle + 1
        return value

    async def write(self, address, value, error=False):
        async with self.apb_lock:
            await self.apb.write(int(address), int(value) & 0xFFFFFFFF, error_expected=error)
            self.access_cycle = self.cycle + 1
        return self.access_cycle

    async def write_burst(self, address, values):
        async with self.apb_lock:
            for value in values:
                self.apb.write_nowait(int(address), int(value) & 0xFFFFFFFF)
            await self.apb.wait()

    async def write_now(self, address, value):
        # a write that starts at the next edge, for accesses placed to the cycle
        dut = self.dut
        async with self.apb_lock:
            await RisingEdge(dut.clk_i)
            dut.psel_i.value = 1
            dut.penable_i.value = 0
            dut.pwrite_i.value = 1
            dut.paddr_i.value = int(address)
            dut.pwdata_i.value = int(value) & 0xFFFFFFFF
            await RisingEdge(dut.clk_i)
            dut.penable_i.value = 1
            await FallingEdge(dut.clk_i)
            while not int(dut.pready_o.value):
                await FallingEdge(dut.clk_i)
            error = int(dut.pslverr_o.value)
            await RisingEdge(dut.clk_i)
            dut.psel_i.value = 0
            dut.penable_i.value = 0
            dut.pwrite_i.value = 0
        return self.cycle, error

    async def expect_reg(self, address, value, mask=0xFFFFFFFF, fatal=True):
        seen = await self.read(address)
        name = Reg(address).name if address in Reg._value2member_map_ else f"{int(address):#05x}"
        if seen & mask != value & mask:
            (self._fail if fatal else self.error)(f"{name} reads {seen:#010x}, expected {value & mask:#010x} (mask {mask:#x})")
        return seen

    async def pop_record(self):
        words = [await self.read(Reg.CPL0 + 4 * index) for index in range(4)]
        await self.write(Reg.CPL_POP, 1)
        return words

    async def status_count(self):
        return (await self.read(Reg.STATUS) >> 5) & 0x1F

    # profiles

    async def write_profile(self, index, profile, error=False):
        await self.write(Reg.PROF_ADDR, index << 16)
        hdr0, hdr1 = header_words(profile)
        if error:
            await self.write(Reg.PROF_HDR0, hdr0, error=True)
            return
        await self.write(Reg.PROF_HDR0, hdr0)
        await self.write(Reg.PROF_HDR1, hdr1)
        await self.write_burst(Reg.PROF_DATA, [entry_word(entry) for entry in profile.entries])
        self.profiles[index] = profile
        self.profile_state[index] = INVALID

    async def start_validation(self, index):
        written = await self.write(Reg.PROF_VALIDATE, index)
        self.profile_state[index] = VALIDATING
        return written

    async def wait_verdict(self, index, written, check_time=True):
        profile = self.profiles[index]
        expected = validate(profile, self.params.lanes)
        header_ok = expected == 0 or expected > 5
        latest = written + (profile.entry_count if header_ok else 0) + 16
        earliest = written + profile.entry_count if header_ok else written
        while True:
            value = await self.read(Reg.PROF_STATE)
            cycle = self.access_cycle
            state = (value >> 2 * index) & 3
            if state != VALIDATING:
                break
            if check_time and cycle > latest + 1:
                self._fail(f"profile {index} ({describe_profile(profile)}) still validating {cycle - written} cycles after PROF_VALIDATE")
            if cycle > written + 4000:
                self._fail(f"profile {index} never reached a verdict")
        if check_time and cycle < earliest:
            self._fail(f"profile {index} reached its verdict {cycle - written} cycles after PROF_VALIDATE, before its E={profile.entry_count} entries were read")
        rule = (await self.read(Reg.PROF_RULE) >> 4 * index) & 0xF
        want_state = VALID if expected == 0 else INVALID
        if (state, rule) != (want_state, expected):
            self._fail(
                f"profile {index} ({describe_profile(profile)}): state {state} rule {rule}, "
                f"expected state {want_state} rule {expected}"
            )
        self.profile_state[index] = state
        return rule

    async def load_profile(self, index, profile, expect_valid=True):
        await self.write_profile(index, profile)
        written = await self.start_validation(index)
        rule = await self.wait_verdict(index, written)
        if expect_valid and rule:
            self._fail(f"profile {index} ({describe_profile(profile)}) failed rule {rule}")
        return rule

    def encoder(self, profile):
        key = id(profile)
        if key not in self.encoders:
            self.encoders[key] = (profile, Encoder(profile))
        return self.encoders[key][1]

    def locked(self, index):
        return any(job.desc.profile == index and job.profile_valid and not job.finished for job in self.jobs)

    # jobs

    def new_tag(self):
        # tags of jobs that ended without their whole packet may still be reserved, so they
        # are not reused
        busy = {job.tag for job in self.jobs if not job.done.is_set() or job.error or job.immediate}
        for _ in range(256):
            tag = self.next_tag
            self.next_tag = (self.next_tag + 1) % 256
            if tag not in busy:
                return tag
        raise AssertionError("no free tag")

    def job(self, profile_index, llrs=None, ebn0_db=None, label="", beats=None, **fields):
        # llrs: 8-bit LLRs of every codeword position; the packet is cut from them
        profile = self.profiles[profile_index]
        desc = Descriptor(tag=fields.pop("tag", None), profile=profile_index, **fields)
        if desc.tag is None:
            desc.tag = self.new_tag()
        if profile is None:
            desc.n_in = desc.n_in or BEAT_LANES
            return Job(desc, None, list(beats or pack_beats(np.ones(desc.n_in, dtype=np.int64), desc.tag)), label)
        if not desc.n_in:
            desc.n_in = max((profile.columns - desc.punct_columns) * profile.lift - desc.fillers, 1)
        if beats is None and config_error(desc, profile):
            beats = pack_beats(np.ones(min(desc.as_seen().n_in, profile.code_bits), dtype=np.int64), desc.tag)
        if beats is None:
            if llrs is None:
                rng = self.rng("codeword", len(self.jobs), label)
                encoder = self.encoder(profile) if ebn0_db is not None else None
                _, llrs = channel_llrs(profile, encoder, 3.0 if ebn0_db is None else ebn0_db, rng, desc.fillers)
            packet = packet_llrs(llrs, desc, profile) if len(llrs) == profile.code_bits else np.asarray(llrs)
            beats = pack_beats(packet[: desc.n_in], desc.tag)
        return Job(desc, profile, list(beats), label)

    async def push(self, job, refused=False, extra=(0, 0, 0)):
        words = job.desc.words()
        for index, word in enumerate(words):
            await self.write(Reg.DESC0 + 4 * index, word | extra[index])
        cycle = await self.write(Reg.PUSH, 1, error=refused)
        if refused:
            return cycle
        job.pushed_at = cycle
        job.profile = self.profiles[job.desc.profile]
        job.profile_valid = self.profile_state[job.desc.profile] == VALID
        job.index = len(self.jobs)
        self.jobs.append(job)
        return cycle

    def send(self, job_or_beats):
        beats = job_or_beats.beats if isinstance(job_or_beats, Job) else list(job_or_beats)
        if beats:
            self.source.send_nowait(frame_of(beats))

    async def submit(self, job, send=None, extra=(0, 0, 0)):
        # waits for room in the descriptor queue, pushes and sends the packet of a job that
        # takes input
        while sum(1 for other in self.jobs if not other.done.is_set()) >= QUEUE_DEPTH:
            await self.wait_jobs([next(other for other in self.jobs if not other.done.is_set())])
        await self.push(job, extra=extra)
        if send if send is not None else not job.error:
            self.send(job)
        return job

    def hold_input(self, held=True):
        self.held["in"] = held

    def hold_output(self, held=True):
        self.held["out"] = held

    async def input_idle(self):
        await self.source.wait()
        await ClockCycles(self.dut.clk_i, 2)

    async def wait_input_end(self, job, timeout=100_000):
        # the cycle in which the last beat of the job's packet was accepted
        position = bisect.bisect_left(self.accepted_cycles, job.pushed_at)
        for _ in range(timeout):
            while position < len(self.accepted):
                beat = self.accepted[position]
                if beat.tid == job.tag and beat.tlast:
                    return self.accepted_cycles[position]
                position += 1
            await RisingEdge(self.dut.clk_i)
        self._fail(f"{job.name()}: its packet never ended at the input")

    async def wait_output_valid(self, job, timeout=100_000):
        # the first cycle in which the job's first output beat is offered
        dut = self.dut
        for _ in range(timeout):
            await RisingEdge(dut.clk_i)
            if int(dut.m_axis_tvalid_o.value) and int(dut.m_axis_tid_o.value) == job.tag:
                return self.cycle
        self._fail(f"{job.name()}: no output beat offered")

    # abort

    async def abort(self, job, kind, now=False):
        # kind says how far the test means the job to be: queued, waiting (taken from the
        # queue, with no free buffer), loading, decoding (also loaded, and the abort may find
        # it ended) or late (no effect)
        if now:
            cycle, error = await self.write_now(Reg.ABORT, job.tag)
            if error:
                self._fail(f"ABORT of tag {job.tag} refused")
        else:
            cycle = await self.write(Reg.ABORT, job.tag)
        if job.error or job.finished:
            return cycle
        job.abort_kind = kind
        job.aborted_at = cycle
        return cycle

    # framing: which accepted beats each job took

    def _queue_tags(self, job, start, stop=None):
        # tags of jobs in the descriptor queue behind this one when a first beat reached the
        # stage while it waited. The scan ends at the job's own first beat or at a lost packet.
        later = {}
        for other in self.jobs[job.index + 1 :]:
            if other.abort_kind != "reset":
                later.setdefault(other.tag, other)
        tags = set()
        stop = len(self.accepted) if stop is None else stop
        for position in range(start, stop):
            beat = self.accepted[position]
            if not beat.tuser:
                continue
            if beat.tid == job.tag:
                break
            other = later.get(beat.tid)
            cycle = self.accepted_cycles[position]
            if other is None or other.pushed_at is None or other.pushed_at >= cycle:
                continue
            if other.abort_kind == "queued" and other.aborted_at <= cycle:
                continue
            tags.add(other.tag)
            break
        return tags

    def _frame(self, upto):
        cursor = 0
        for job in self.jobs[: upto.index + 1]:
            if job.abort_kind == "reset":
                continue
            if job.framed:
                cursor = job.end_beat
                continue
            job.start_beat = cursor
            job.takes_input = not job.error and job.abort_kind != "queued"
            if not job.takes_input:
                job.end_beat = cursor
                previous = [other.input_end for other in self.jobs[: job.index] if other.input_end is not None]
                job.input_end = max([job.pushed_at, *previous])
                job.framed = True
                continue

            if job.abort_kind == "waiting":
                # beats in the input buffer while the job waits for a buffer are not taken
                job.choices = [Expect(loading_aborted_status(job.desc, []), [], "aborted while waiting for a buffer")]
                job.end_beat = cursor
                job.input_end = job.aborted_at
                job.framed = True
                continue

            if job.abort_kind == "loading":
                # beats within 8 cycles before the abort may or may not have been taken
                first_maybe = bisect.bisect_left(self.accepted_cycles, job.aborted_at - 8, lo=cursor)
                last_maybe = bisect.bisect_left(self.accepted_cycles, job.aborted_at, lo=cursor)
                later = self._queue_tags(job, cursor, last_maybe)
                job.choices = []
                for cut in range(first_maybe, last_maybe + 1):
                    taken = self.accepted[cursor:cut]
                    try:
                        status = loading_aborted_status(job.desc, taken, self.params.llr_width, later)
                    except ValueError:
                        continue
                    job.choices.append(Expect(status, [], "aborted while loading"))
                if not job.choices:
                    self._fail(f"{job.name()}: its packet ended before the abort meant for a loading job")
                job.end_beat = first_maybe
                job.strays = self._loading_strays(job, cursor, first_maybe, last_maybe, later)
                job.input_end = job.aborted_at
                job.framed = True
                cursor = job.end_beat
                continue

            rest = self.accepted[cursor:]
            later = self._queue_tags(job, cursor)
            try:
                outcome = run_job(job.desc, job.profile, rest, self.params.llr_width, True, later) if rest else None
            except ValueError:
                return False
            if outcome is None:
                return False
            consumed = len(rest) - len(outcome.received.rest)
            job.outcome = outcome
            job.end_beat = cursor + consumed
            # a packet cut short ends with its TLAST beat or at the first beat of a later packet
            received = outcome.received
            closing = self.accepted[job.end_beat - 1] if consumed else None
            cut_by_tlast = closing is not None and closing.tlast and closing.tid == job.tag
            ended_by_next = received.filled > 0 and received.rest and received.rest[0].tuser and not cut_by_tlast
            last = job.end_beat if ended_by_next else job.end_beat - 1
            job.input_end = self.accepted_cycles[min(last, len(self.accepted_cycles) - 1)]
            job.strays = (outcome.received.strays, outcome.received.strays)
            job.framed = True
            cursor = job.end_beat
        return True

    def _loading_strays(self, job, cursor, first_maybe, last_maybe, later):
        # beats of the aborted packet in its last 8 cycles are counted as strays of the next
        # job, unless the aborted job took them. Its first beat can be one of them.
        strays = receive(self.accepted[cursor:first_maybe], job.desc.as_seen(), later).strays
        window = self.accepted[first_maybe:last_maybe]
        maybe = sum(1 for beat in window if beat.tid == job.tag)
        return (strays - maybe, strays)

    def expected_strays(self):
        # the range of STRAY_COUNT the framed jobs and the beats after them allow
        framed = [job for job in self.jobs if job.framed and job.abort_kind != "reset"]
        low = sum(job.strays[0] for job in framed)
        high = sum(job.strays[1] for job in framed)
        end = max((job.end_beat for job in framed), default=0)
        extra = len(self.accepted) - end - self.stray_base
        return low + extra, high + extra

    def clear_strays_expected(self):
        # after a write to STRAY_COUNT with every job framed and the stream quiet
        low, _ = self.expected_strays()
        self.stray_base += low

    def _expectations(self, job):
        if job.choices is not None and job.abort_kind != "decoding":
            return job.choices
        if job.error or job.abort_kind == "queued":
            if job.abort_kind == "queued":
                job.choices = [Expect(queued_aborted_status(job.desc), [], "aborted while queued")]
            else:
                outcome = run_job(job.desc, job.profile, None, self.params.llr_width, job.profile_valid)
                job.choices = [Expect(outcome.status, [], "error")]
            return job.choices
        if not self._frame(job):
            self._fail(f"{job.name()} completed before its packet ended at the input")
        if job.abort_kind in ("waiting", "loading"):
            return job.choices
        outcome = job.outcome
        status = outcome.status
        job.choices = [Expect(status, outcome.beats)]
        if job.abort_kind == "decoding":
            for done in range(int(outcome.decoded.iterations[0])):
                aborted = aborted_status(outcome, job.desc.as_seen(), done)
                if aborted is not None:
                    job.choices.append(Expect(aborted, [], f"aborted after {done} iterations"))
        return job.choices

    # completions

    def start_status_collector(self):
        self.collecting = True
        self.collector = start_soon(self._collect_status())

    def stop_status_collector(self):
        self.collecting = False
        self.collector.cancel()

    async def _collect_status(self):
        dut = self.dut
        # a record seen with irq_o already high entered after the last read of STATUS, so
        # its entry is known only to lie between that read and now
        await self.write(Reg.IRQ_ENABLE, IRQ_CPL)
        counted = self.cycle
        while True:
            if not int(dut.irq_o.value):
                await RisingEdge(dut.irq_o)
                noticed, lag = self.cycle, 2
            else:
                noticed = self.cycle
                lag = noticed - counted
            count = await self.status_count()
            counted = self.access_cycle
            if count == 0:
                # irq_o trails the last pop by up to two cycles
                await ClockCycles(dut.clk_i, 4)
                continue
            for _ in range(count):
                words = await self.pop_record()
                self.check_status(words, noticed, lag)

    def check_status(self, words, noticed=None, lag=0):
        tag = words[0] & 0xFF
        job = next((job for job in self.jobs if job.tag == tag and not job.finished and job.abort_kind != "reset"), None)
        if job is None:
            self._fail(f"status record of no unfinished job: {describe_status(words)}")
        job.words = [int(word) for word in words]
        job.noticed_at = self.cycle if noticed is None else noticed
        job.notice_lag = lag
        self.status_order.append(job)

        if job.immediate and lag == 2:
            # seen by the edge of irq_o, so it entered at most two cycles earlier
            limit = 4 if job.abort_kind == "queued" else 8
            if job.noticed_at - 2 > job.aborted_at + limit:
                self._fail(f"{job.name()} aborted while {job.abort_kind} completed {job.noticed_at - 2 - job.aborted_at} cycles after the abort")
        if not job.immediate:
            behind = [other for other in self.jobs[: job.index] if not other.immediate and not other.finished and other.abort_kind != "reset"]
            if behind:
                self._fail(f"{job.name()} completed before the earlier {behind[0].name()}")

        choices = self._expectations(job)
        match = None
        for choice in choices:
            if not choice.status.mismatches(job.words):
                match = choice
                break
        if match is None:
            listed = "; ".join(f"{choice.kind}: {describe_status(choice.words)}" for choice in choices[:4])
            more = f" and {len(choices) - 4} more" if len(choices) > 4 else ""
            problems = choices[0].status.mismatches(job.words)
            self._fail(
                f"status of {job.name()}: seen {describe_status(job.words)}, expected {listed}{more} "
                f"({'; '.join(problems)})"
            )
        if match.beats and job.packet is None:
            self._fail(f"status of {job.name()} ({match.kind}) entered the queue before its packet was seen")
        if not match.beats and job.packet is not None:
            self._fail(f"{job.name()} sent a packet of {len(job.packet)} beats, but its record says {describe_status(job.words)}")
        job.final = match
        self._check_cycles(job)
        self._check_bound(job)
        job.done.set()

    def _check_cycles(self, job):
        cycles = job.words[3] & 0xFFFFFF
        if job.words[3] & 0xFF000000:
            self._fail(f"{job.name()}: CPL3 reserved bits set ({job.words[3]:#010x})")
        want = job.final.status.cycles
        if want is not None:
            if cycles != want:
                self._fail(f"{job.name()}: cycles {cycles}, expected {want} for a job that was not decoded")
            return
        iterations = (job.words[0] >> 12) & 0x3F
        if job.final.status.result == ABORTED:
            iterations += 1
        limit = max(iterations, 1) * iteration_bound(job.profile)
        if self.check_cycles and cycles > limit:
            self._fail(f"{job.name()}: {cycles} decoding cycles for {iterations} iterations, above the bound {limit}")

    def _start_of(self, job):
        previous = self.jobs[job.index - 1] if job.index > 0 else None
        start = max(job.pushed_at, job.input_end if job.input_end is not None else job.pushed_at)
        if previous is not None and previous.noticed_at is not None and previous.abort_kind != "reset":
            start = max(start, previous.noticed_at)
        return start

    def _check_bound(self, job):
        if not self.check_bound or job.abort_kind is not None or job.noticed_at is None:
            return
        self._frame(job)
        start = self._start_of(job)
        entered = job.noticed_at - job.notice_lag
        # stalls are counted up to the earliest cycle in which the record can have entered,
        # because a later end adds at most one stall for every cycle it adds
        stalls = bisect.bisect_right(self.out_stalls, entered) - bisect.bisect_left(self.out_stalls, start)
        limit = (16 if job.error else bound_cycles(job.desc, job.profile)) + stalls
        aborts = [other for other in self.jobs if other.aborted_at is not None and start <= other.aborted_at <= job.noticed_at]
        took = entered - start
        self.bound_report.append((job, took, limit, stalls))
        if aborts:
            self.bound_unchecked.append(job)
            return
        if took > limit:
            self.error(
                f"{job.name()} ended {took} to {took + job.notice_lag} cycles after its start, above the bound {limit} "
                f"with {stalls} stalled cycles (pushed {job.pushed_at}, packet end {job.input_end}, start {start}, "
                f"record seen {job.noticed_at})"
            )

    async def _collect_packets(self):
        while True:
            frame = await self.sink.recv(compact=False)
            self.check_packet(beats_of(frame))

    def check_packet(self, beats):
        tag = beats[0].tid
        job = next(
            (job for job in self.jobs if job.tag == tag and not job.finished and job.packet is None and job.abort_kind != "reset"),
            None,
        )
        if job is None:
            self._fail(f"output packet of {len(beats)} beats with TID {tag}, which no unfinished job carries")
        job.packet = beats
        job.packet_at = self.cycle
        self.packet_order.append(job)
        senders = [choice for choice in self._expectations(job) if choice.beats]
        if not senders:
            self._fail(f"{job.name()} sent a packet of {len(beats)} beats, but it should send none")
        problems = compare_beats(senders[0].beats, beats)
        if problems:
            self._fail(f"packet of {job.name()}, expected {describe_status(senders[0].words)}: " + "; ".join(problems))

    # waiting and closing

    async def wait_jobs(self, jobs=None, slack=20_000):
        for job in self.jobs if jobs is None else jobs:
            while not job.done.is_set():
                await First(job.done.wait(), ClockCycles(self.dut.clk_i, 1000))
                if job.done.is_set():
                    break
                started = max([job.pushed_at, *(other.noticed_at or 0 for other in self.jobs[: job.index])])
                budget = 4 * bound_cycles(job.desc, job.profile) + slack + 8 * len(self.out_stalls)
                if self.cycle - started > budget:
                    status = await self.read(Reg.STATUS)
                    self._fail(f"{job.name()} not complete {self.cycle - started} cycles after it could start (STATUS={status:#x})")

    async def finish(self, strays=True, quiet=200):
        await self.wait_jobs()
        await self.input_idle()
        await ClockCycles(self.dut.clk_i, quiet)
        if not self.source.empty() or self.source.active:
            self.error("the input stream still holds beats that the block never took")
        packets = [job for job in self.jobs if job.final is not None and job.final.beats]
        if packets != self.packet_order:
            self.error(f"packets left in order {[job.index for job in self.packet_order]}, expected {[job.index for job in packets]}")
        status = await self.read(Reg.STATUS)
        if status != 0:
            self.error(f"STATUS reads {status:#x} after every job completed")
        if strays and self.jobs:
            self._frame(self.jobs[-1])
            seen = await self.read(Reg.STRAY_COUNT)
            low, high = self.expected_strays()
            if not low <= seen <= high:
                share = ", ".join(f"{job.label}: {job.strays[1]}" for job in self.jobs if job.strays[1])
                self.error(
                    f"STRAY_COUNT reads {seen}, expected {low if low == high else f'{low} to {high}'} "
                    f"({share}; {len(self.accepted) - max(job.end_beat for job in self.jobs)} after the last job)"
                )
        if self.bound_report:
            worst = max(self.bound_report, key=lambda item: item[1] / item[2])
            self.log.info("worst bound use %d of %d cycles (%s)", worst[1], worst[2], worst[0].label)
        for job in self.jobs:
            if job.words:
                self.log.info("%s: %s", job.name(), describe_status(job.words))
        self.log.info(
            "%d jobs checked, results %s",
            len(self.jobs),
            [RESULT_NAMES[job.result] if job.result is not None else job.abort_kind for job in self.jobs],
        )
        if self.errors:
            raise AssertionError("; ".join(self.errors))

    # summaries for tests

    def iterations_of(self, jobs=None):
        return [(job.words[0] >> 12) & 0x3F for job in (jobs or self.jobs) if job.words]

    def results_of(self, jobs=None):
        return [job.result for job in (jobs or self.jobs)]
