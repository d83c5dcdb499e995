import os
import random
import sys
from pathlib import Path
from unittest import mock

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from dv.common import runner
from dv.common.runner import run_cocotb, sim_parameters

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from atd_model import Job, Params, encode, interleaver_random, siso_half  # noqa: E402

SOURCES = [
    "rtl/pkg/atd_pkg.sv",
    "rtl/wrap/atd_ram_sp.sv",
    "rtl/wrap/atd_ram_1r1w.sv",
    "rtl/common/atd_fifo.sv",
    "rtl/siso/atd_siso_pkg.sv",
    "rtl/siso/atd_maxstar.sv",
    "rtl/siso/atd_acs.sv",
    "rtl/siso/atd_llr_tree.sv",
    "rtl/siso/atd_bmu.sv",
    "rtl/siso/atd_tail.sv",
    "rtl/siso/atd_bound_store.sv",
    "rtl/siso/atd_siso_wbuf.sv",
    "rtl/siso/atd_siso_ctrl.sv",
    "rtl/siso/atd_ext_out.sv",
    "rtl/siso/atd_siso.sv",
    "dv/tests/siso/atd_siso_tb.sv",
]

D1, D2 = 0, 1
LATENCY = 2
OFFSET_BITS = 14
APRI_MASK = (1 << 10) - 1
G0, G1 = 0b10011, 0b11101

# half_cfg_t fields, most significant first
HALF_CFG = [
    ("decoder", 1),
    ("first_half", 1),
    ("first_of_decoder", 1),
    ("write_out", 1),
    ("out_buf", 1),
    ("chan_buf", 1),
    ("table_sel", 1),
    ("terminated", 1),
    ("algorithm", 1),
    ("ext_scale", 5),
    ("g0", 5),
    ("g1", 5),
    ("block_len", 15),
    ("seg_len", 15),
    ("num_active", 4),
]


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def sat(value, bits):
    limit = (1 << (bits - 1)) - 1
    return np.clip(value, -limit, limit)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def lanes(values, width):
    word = 0
    for i, value in enumerate(values):
        word |= (int(value) & ((1 << width) - 1)) << (width * i)
    return word


class Block:
    """Channel values of one block and the job fields the engine sees."""

    def __init__(self, rng, block_len, terminated=True, algorithm=0, ext_scale=16, g0=G0, g1=G1, amplitude=6):
        params = sim_parameters()
        self.params = Params(
            num_engines=params["NumEngines"],
            window_len=params["WindowLen"],
            llr_width=params["LlrWidth"],
            max_block_len=params["MaxBlockLen"],
        )
        self.job = Job(
            block_len=block_len, terminated=terminated, g0=g0, g1=g1, algorithm=algorithm, ext_scale=ext_scale
        )
        window = self.params.window_len
        self.segment = window * -(-block_len // (self.params.num_engines * window))
        self.active = -(-block_len // self.segment)
        self.limit = (1 << (self.params.llr_width - 1)) - 1
        self.pi = np.asarray(interleaver_random(block_len, rng), dtype=np.int64)
        bits = rng.integers(0, 2, block_len)
        code = encode(bits, self.job, self.pi)

        def noisy(sent):
            sent = np.asarray(sent, dtype=np.int64)
            values = (1 - 2 * sent) * amplitude + rng.normal(0, 2 * amplitude, sent.shape)
            return sat(np.round(values).astype(np.int64), self.params.llr_width)

        self.x = noisy(code.x)
        self.z1 = noisy(code.z1)
        self.z2 = noisy(code.z2)
        self.tail = noisy(code.tail) if terminated else np.zeros(16, dtype=np.int64)

    def zero(self):
        for values in (self.x, self.z1, self.z2, self.tail):
            values[:] = 0


class Reference:
    """Expected extrinsic memories and carried metrics, from the reference model only."""

    def __init__(self, block):
        length = block.job.block_len
        self.block = block
        self.x_mem = np.zeros(length, dtype=np.int64)
        self.y_ext = np.zeros(length, dtype=np.int64)
        self.y_dec = np.zeros(length, dtype=np.int64)
        self.carried = [{}, {}]

    def half(self, decoder, first_half, first_of_decoder, write_out):
        block = self.block
        if first_of_decoder:
            self.carried[decoder] = {}
        if decoder == D1:
            apriori = np.zeros_like(block.x) if first_half else self.y_ext
            lsa = sat(block.x + apriori, 10)
            lz = block.z1
            tail = list(block.tail[:8]) if block.job.terminated else None
        else:
            lsa = self.x_mem[block.pi]
            lz = block.z2
            tail = list(block.tail[8:]) if block.job.terminated else None
        out = siso_half("D1" if decoder == D1 else "D2", lsa, lz, tail, self.carried[decoder], block.job, block.params)
        self.carried[decoder] = out.carried

        expect = {"mismatch": 0, "zero_app": 0, "units": {}}
        if decoder == D1:
            words = sat(block.x + out.les, 10) & APRI_MASK
            expect["writes"] = {int(k): int(words[k]) for k in range(len(words))}
            if write_out:
                zero = out.app == 0
                wrong = (out.hard != self.y_dec) | zero
                for p in range(block.active):
                    steps = slice(p * block.segment, (p + 1) * block.segment)
                    expect["mismatch"] |= int(np.any(wrong[steps])) << p
                    expect["zero_app"] |= int(np.any(zero[steps])) << p
                soft = sat(out.app, 8)
                for unit in range(-(-len(soft) // 16)):
                    steps = range(16 * unit, min(16 * unit + 16, len(soft)))
                    hard = sum(int(out.hard[k]) << (k - 16 * unit) for k in steps)
                    expect["units"][unit] = hard | (lanes([soft[k] for k in steps], 8) << 16)
            self.x_mem = sat(block.x + out.les, 10)
        else:
            words = (out.hard << 10) | (out.les & APRI_MASK)
            expect["writes"] = {int(block.pi[j]): int(words[j]) for j in range(len(words))}
            self.y_ext = np.zeros_like(self.y_ext)
            self.y_dec = np.zeros_like(self.y_dec)
            self.y_ext[block.pi] = out.les
            self.y_dec[block.pi] = out.hard
        return expect


class Harness:
    """Channel banks, address unit, extrinsic network and output buffer around the engines."""

    def __init__(self, dut, seed, rd_ready=0.7, wr_ready=0.7, max_delay=12):
        self.dut = dut
        self.rng = random.Random(seed)
        self.engines = sim_parameters()["NumEngines"]
        self.rd_ready = rd_ready
        self.wr_ready = wr_ready
        self.max_delay = max_delay
        self.x_word = {}
        self.y_word = {}

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for name in (
            "half_start_i",
            "half_cfg_i",
            "half_abort_i",
            "tail_i",
            "chan_rd_data_i",
            "addr_i",
            "rd_req_ready_i",
            "rd_rsp_valid_i",
            "rd_rsp_tag_i",
            "rd_rsp_data_i",
            "wr_req_ready_i",
        ):
            getattr(dut, name).value = 0
        if not hasattr(self, "clock"):
            self.clock = Clock(dut.clk_i, 2, unit="ns")
            self.clock.start()
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)
        assert int(dut.done_o.value) == (1 << self.engines) - 1, "engines not idle after reset"

    def config(self, block, decoder, first_half, first_of_decoder, write_out):
        job = block.job
        return pack(
            HALF_CFG,
            {
                "decoder": decoder,
                "first_half": first_half,
                "first_of_decoder": first_of_decoder,
                "write_out": write_out,
                "terminated": job.terminated,
                "algorithm": job.algorithm,
                "ext_scale": job.ext_scale,
                "g0": job.g0,
                "g1": job.g1,
                "block_len": job.block_len,
                "seg_len": block.segment,
                "num_active": block.active,
            },
        )

    async def run_half(self, block, decoder, first_half, first_of_decoder, write_out, abort_after=None):
        """Run one half and return its writes, units and flags; cycles are counted at falling edges."""
        dut = self.dut
        rng = self.rng
        engines = self.engines
        length = block.job.block_len
        segment = block.segment
        chan = [lanes([block.x[k], block.z1[k], block.z2[k]], 8) for k in range(length)]
        dut.tail_i.value = lanes(block.tail, 8)
        dut.half_cfg_i.value = self.config(block, decoder, first_half, first_of_decoder, write_out)
        dut.half_start_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.half_start_i.value = 0

        def field(value, engine, width):
            return (value >> (engine * width)) & ((1 << width) - 1)

        def address(word):
            bank, offset = word >> OFFSET_BITS, word & ((1 << OFFSET_BITS) - 1)
            assert bank < block.active and offset < segment, f"address {bank}:{offset} outside the block"
            return bank * segment + offset

        chan_pipe = [[None] * engines for _ in range(LATENCY)]
        addr_pipe = [[None] * engines for _ in range(LATENCY)]
        pending = [[] for _ in range(engines)]
        writes = {}
        units = {}
        cycle = 0
        limit = 40 * length + 4000
        aborted = False
        all_done = (1 << engines) - 1
        while True:
            await FallingEdge(dut.clk_i)
            cycle += 1
            assert cycle < limit, f"half did not finish in {limit} cycles"

            if abort_after is not None and cycle == abort_after:
                dut.half_abort_i.value = 1
                aborted = True
                for queue in pending:
                    queue.clear()
            else:
                dut.half_abort_i.value = 0

            # channel and address reads of every engine
            chan_en, chan_addr = int(dut.chan_rd_en_o.value), int(dut.chan_rd_addr_o.value)
            addr_req, addr_idx = int(dut.addr_req_o.value), int(dut.addr_idx_o.value)
            chan_pipe.append([field(chan_addr, p, 14) if chan_en >> p & 1 else None for p in range(engines)])
            addr_pipe.append([field(addr_idx, p, 14) if addr_req >> p & 1 else None for p in range(engines)])
            chan_now, addr_now = chan_pipe.pop(0), addr_pipe.pop(0)
            chan_word, addr_word = 0, 0
            for p in range(engines):
                if chan_now[p] is not None:
                    step = p * segment + chan_now[p]
                    assert chan_now[p] < segment and step < length, f"engine {p} reads step {step}"
                    chan_word |= chan[step] << (24 * p)
                else:
                    chan_word |= rng.getrandbits(24) << (24 * p)
                if addr_now[p] is not None:
                    step = p * segment + addr_now[p]
                    if decoder == D2:
                        step = int(block.pi[step])
                    addr_word |= ((step // segment) << OFFSET_BITS | step % segment) << (17 * p)
                else:
                    addr_word |= rng.getrandbits(17) << (17 * p)
            dut.chan_rd_data_i.value = chan_word
            dut.addr_i.value = addr_word

            # network read requests and out-of-order responses
            rd_valid, rd_addr, rd_tag = (
                int(dut.rd_req_valid_o.value),
                int(dut.rd_req_addr_o.value),
                int(dut.rd_req_tag_o.value),
            )
            rd_ready = 0
            rsp_valid, rsp_tag, rsp_data = 0, 0, 0
            memory = self.y_word if decoder == D1 else self.x_word
            for p in range(engines):
                ready = rng.random() < self.rd_ready
                rd_ready |= int(ready) << p
                if rd_valid >> p & 1 and ready:
                    word = memory.get(address(field(rd_addr, p, 17)), 0)
                    delay = rng.randint(1, self.max_delay)
                    pending[p].append((cycle + delay, field(rd_tag, p, 9), word))
                due = [entry for entry in pending[p] if entry[0] <= cycle]
                if due and not aborted:
                    entry = rng.choice(due)
                    pending[p].remove(entry)
                    rsp_valid |= 1 << p
                    rsp_tag |= entry[1] << (9 * p)
                    rsp_data |= entry[2] << (11 * p)
                else:
                    rsp_tag |= rng.getrandbits(9) << (9 * p)
                    rsp_data |= rng.getrandbits(11) << (11 * p)
            dut.rd_req_ready_i.value = rd_ready
            dut.rd_rsp_valid_i.value = rsp_valid
            dut.rd_rsp_tag_i.value = rsp_tag
            dut.rd_rsp_data_i.value = rsp_data

            # extrinsic writes
            wr_valid, wr_addr, wr_data = (
                int(dut.wr_req_valid_o.value),
                int(dut.wr_req_addr_o.value),
                int(dut.wr_req_data_o.value),
            )
            wr_ready = 0
            for p in range(engines):
                ready = rng.random() < self.wr_ready
                wr_ready |= int(ready) << p
                if wr_valid >> p & 1 and ready:
                    step = address(field(wr_addr, p, 17))
                    assert step not in writes, f"second write to step {step}"
                    writes[step] = field(wr_data, p, 11)
            dut.wr_req_ready_i.value = wr_ready

            # output units, numbered over the block
            out_valid = int(dut.out_wr_valid_o.value)
            if out_valid:
                out_unit, out_data = int(dut.out_wr_unit_o.value), int(dut.out_wr_data_o.value)
                for p in range(engines):
                    if out_valid >> p & 1:
                        unit = (p * segment) // 16 + field(out_unit, p, 14)
                        assert unit not in units, f"second write of unit {unit}"
                        units[unit] = field(out_data, p, 144)

            if int(dut.done_o.value) == all_done and (aborted or cycle > 2):
                break

        if aborted:
            dut.half_abort_i.value = 0
            return cycle, None

        # nothing may follow done
        for _ in range(8):
            await FallingEdge(dut.clk_i)
            assert not int(dut.wr_req_valid_o.value), "write after done"
            assert not int(dut.out_wr_valid_o.value), "output unit after done"
            assert int(dut.done_o.value) == all_done, "done dropped before the next half"
        for step, word in writes.items():
            if decoder == D1:
                self.x_word[step] = word
            else:
                self.y_word[step] = word
        return cycle, {
            "writes": writes,
            "units": units,
            "mismatch": int(dut.mismatch_o.value),
            "zero_app": int(dut.zero_app_o.value),
        }


def compare(label, expect, seen):
    for offset in sorted(expect["writes"]):
        assert offset in seen["writes"], f"{label}: no write to offset {offset}"
        want, got = expect["writes"][offset], seen["writes"][offset]
        assert got == want, f"{label}: offset {offset} expected {want:#05x} seen {got:#05x}"
    extra = set(seen["writes"]) - set(expect["writes"])
    assert not extra, f"{label}: unexpected writes to {sorted(extra)[:8]}"
    assert set(seen["units"]) == set(expect["units"]), (
        f"{label}: units {sorted(seen['units'])} expected {sorted(expect['units'])}"
    )
    for unit, want in expect["units"].items():
        assert seen["units"][unit] == want, f"{label}: unit {unit} expected {want:#x} seen {seen['units'][unit]:#x}"
    if expect["units"]:
        assert seen["mismatch"] == expect["mismatch"], f"{label}: mismatch {seen['mismatch']}"
        assert seen["zero_app"] == expect["zero_app"], f"{label}: zero_app {seen['zero_app']}"


async def run_halves(harness, block, halves, label):
    reference = Reference(block)
    harness.x_word.clear()
    harness.y_word.clear()
    for half in range(halves):
        decoder = half % 2
        flags = (half == 0, half < 2, decoder == D1 and half >= 2)
        expect = reference.half(decoder, *flags)
        cycles, seen = await harness.run_half(block, decoder, *flags)
        harness.dut._log.info(f"{label} half {half}: {cycles} cycles for {block.job.block_len} steps")
        compare(f"{label} half {half}", expect, seen)


def seed_of(name):
    return sum(ord(c) for c in name) + int(cocotb.RANDOM_SEED)


@cocotb.test()
async def short_blocks(dut):
    rng = np.random.default_rng(seed_of("short"))
    harness = Harness(dut, seed_of("short"))
    await harness.reset()
    for block_len in (40, 41):
        for terminated in (True, False):
            block = Block(rng, block_len, terminated=terminated)
            await run_halves(harness, block, 5, f"K={block_len} terminated={terminated}")


@cocotb.test()
async def algorithms_and_scales(dut):
    rng = np.random.default_rng(seed_of("alg"))
    harness = Harness(dut, seed_of("alg"))
    await harness.reset()
    for algorithm, ext_scale, terminated in ((1, 11, False), (0, 11, True), (1, 16, True)):
        block = Block(rng, 200, terminated=terminated, algorithm=algorithm, ext_scale=ext_scale)
        await run_halves(harness, block, 5, f"K=200 algorithm={algorithm} scale={ext_scale}")


@cocotb.test()
async def long_block(dut):
    rng = np.random.default_rng(seed_of("long"))
    harness = Harness(dut, seed_of("long"), rd_ready=0.5, wr_ready=0.6, max_delay=30)
    await harness.reset()
    block = Block(rng, 1000, terminated=True, g0=0b11001, g1=0b10111)
    await run_halves(harness, block, 4, "K=1000 terminated")
    block = Block(rng, 1000, terminated=False, algorithm=1, ext_scale=11)
    await run_halves(harness, block, 3, "K=1000 unterminated")


@cocotb.test()
async def full_rate(dut):
    rng = np.random.default_rng(seed_of("rate"))
    harness = Harness(dut, seed_of("rate"), rd_ready=1.0, wr_ready=1.0, max_delay=1)
    await harness.reset()
    block = Block(rng, 1000, terminated=True)
    reference = Reference(block)
    for half in range(2):
        flags = (half == 0, True, False)
        expect = reference.half(half, *flags)
        cycles, seen = await harness.run_half(block, half, *flags)
        compare(f"full rate half {half}", expect, seen)
        # a window of fill, three of pipeline and the retirement tail on top of one step per cycle
        bound = block.segment + 5 * block.params.window_len + 64
        assert cycles <= bound, f"half {half} took {cycles} cycles, more than {bound}"


@cocotb.test()
async def saturated_contradiction(dut):
    rng = np.random.default_rng(seed_of("sat"))
    harness = Harness(dut, seed_of("sat"))
    await harness.reset()
    block = Block(rng, 200, terminated=True)
    signs = rng.choice([-1, 1], block.job.block_len)
    block.x[:] = signs * block.limit
    block.z1[:] = signs * block.limit
    block.z2[:] = -signs[block.pi] * block.limit
    block.tail[:] = rng.choice([-1, 1], 16) * block.limit

    # a-priori words at the opposite limit, read as if an earlier D2 had written them
    reference = Reference(block)
    reference.y_ext[:] = -signs * 511
    reference.y_dec[:] = (signs > 0).astype(np.int64)
    harness.x_word.clear()
    harness.y_word = {k: (int(reference.y_dec[k]) << 10) | (int(reference.y_ext[k]) & APRI_MASK) for k in range(200)}
    for half, flags in enumerate(((False, True, True), (False, True, False), (False, False, True))):
        decoder = D1 if half != 1 else D2
        expect = reference.half(decoder, *flags)
        _, seen = await harness.run_half(block, decoder, *flags)
        compare(f"saturated half {half}", expect, seen)


@cocotb.test()
async def all_zero(dut):
    rng = np.random.default_rng(seed_of("zero"))
    harness = Harness(dut, seed_of("zero"))
    await harness.reset()
    for terminated in (True, False):
        block = Block(rng, 200, terminated=terminated)
        block.zero()
        await run_halves(harness, block, 5, f"all zero terminated={terminated}")


@cocotb.test()
async def abort_then_next_job(dut):
    rng = np.random.default_rng(seed_of("abort"))
    harness = Harness(dut, seed_of("abort"))
    await harness.reset()
    block = Block(rng, 1000, terminated=True)
    for abort_after in (3, 150, 700):
        cycles, _ = await harness.run_half(block, D1, True, True, False, abort_after=abort_after)
        assert cycles <= abort_after + 2, f"done {cycles - abort_after} cycles after the abort"
    block = Block(rng, 200, terminated=True)
    await run_halves(harness, block, 5, "after abort")


PARAMETER_SETS = [(1, 32, 8, 1024), (1, 48, 6, 1024), (1, 16, 5, 2048), (2, 64, 8, 1024), (8, 16, 7, 1024)]

# the macro build runs at one set, or at every set with ATD_SISO_MACROS=all
MACRO_SETS = PARAMETER_SETS if os.environ.get("ATD_SISO_MACROS") == "all" else [(1, 16, 5, 2048)]


@pytest.mark.parametrize("engines, window, llr_width, max_len", PARAMETER_SETS)
def test_atd_siso(engines, window, llr_width, max_len):
    run_cocotb(
        __file__,
        toplevel="atd_siso_tb",
        parameters={"NumEngines": engines, "WindowLen": window, "LlrWidth": llr_width, "MaxBlockLen": max_len},
        sources=SOURCES,
    )


# the engine on the macro models, whose read data is x after a cycle without a read, with x
# turned into random values so that a word taken at the wrong time shows as a mismatch
@pytest.mark.parametrize("engines, window, llr_width, max_len", MACRO_SETS)
def test_atd_siso_macros(engines, window, llr_width, max_len):
    with mock.patch.object(runner, "BUILD", runner.BUILD / "macros"):
        run_cocotb(
            __file__,
            toplevel="atd_siso_tb",
            parameters={"NumEngines": engines, "WindowLen": window, "LlrWidth": llr_width, "MaxBlockLen": max_len},
            sources=SOURCES + runner.macro_models(),
            build_args=runner.MACRO_DEFINES,
        )
