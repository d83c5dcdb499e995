import os
import random
from unittest import mock

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from dv.common import runner
from dv.common.runner import REPO, run_cocotb, sim_parameters

FLOP_MAX_BITS = 4096
RANDOM_CYCLES = 3000


def check_branch(dut):
    params = sim_parameters()
    macros = os.environ.get("ATD_RAM_VARIANT") == "macros"
    max_flop_bits = params.get("MaxFlopBits", FLOP_MAX_BITS)
    expect_macros = macros and params["Depth"] * params["Width"] > max_flop_bits
    branch = "gen_macros" if expect_macros else "gen_flops"
    assert hasattr(dut, branch), f"{dut._name} did not elaborate {branch}"

    # the one macro of a single-tile array, where the test names it
    macro = os.environ.get("ATD_RAM_MACRO")
    if expect_macros and macro:
        tile = dut.gen_macros.gen_row[0].gen_col[0]
        assert hasattr(tile, macro), f"{dut._name} did not pick {macro}"


def pick_address(depth):
    # favour the ends of the array, where depth tiles meet and the last partial tile lies
    if random.random() < 0.2:
        return random.choice([0, depth - 1, depth // 2, depth // 2 - 1])
    return random.randrange(depth)


def check_read(dut, expected, stats):
    if expected is not None:
        assert int(dut.rdata_o.value) == expected, (
            f"rdata_o {int(dut.rdata_o.value):#x}, expected {expected:#x}"
        )
        stats["checks"] += 1


async def start(dut, inputs):
    for name in inputs:
        getattr(dut, name).value = 0
    Clock(dut.clk_i, 2, unit="ns").start()
    for _ in range(2):
        await RisingEdge(dut.clk_i)


@cocotb.test()
async def single_port_random(dut):
    check_branch(dut)
    depth = sim_parameters()["Depth"]
    width = sim_parameters()["Width"]
    await start(dut, ["en_i", "we_i", "addr_i", "wdata_i"])

    model = {}
    expected = None
    stats = {"checks": 0, "reads": 0, "held": 0}

    # fill every word, then a random mix of reads, writes and idle cycles
    plan = [(True, True, address) for address in range(depth)]
    for _ in range(RANDOM_CYCLES):
        plan.append((random.random() < 0.7, random.random() < 0.4, pick_address(depth)))

    for en, we, address in plan:
        data = random.getrandbits(width)
        dut.en_i.value = int(en)
        dut.we_i.value = int(we)
        dut.addr_i.value = address
        dut.wdata_i.value = data

        await ReadOnly()
        check_read(dut, expected, stats)

        if en and we:
            model[address] = data
        elif en:
            expected = model.get(address)
            stats["reads"] += 1
        elif expected is not None:
            stats["held"] += 1

        await RisingEdge(dut.clk_i)

    assert stats["reads"] > RANDOM_CYCLES // 4
    assert stats["held"] > 0
    assert stats["checks"] > RANDOM_CYCLES // 2


@cocotb.test()
async def one_read_one_write_random(dut):
    check_branch(dut)
    depth = sim_parameters()["Depth"]
    width = sim_parameters()["Width"]
    # without HoldRead the word is defined only in the cycle after its read
    hold = sim_parameters().get("HoldRead", 1) == 1
    await start(dut, ["we_i", "waddr_i", "wdata_i", "re_i", "raddr_i"])

    model = {}
    expected = None
    stats = {"checks": 0, "reads": 0, "held": 0, "collisions": 0}

    plan = [(True, address, False, 0) for address in range(depth)]
    for _ in range(RANDOM_CYCLES):
        waddr = pick_address(depth)
        raddr = waddr if random.random() < 0.2 else pick_address(depth)
        plan.append((random.random() < 0.5, waddr, random.random() < 0.6, raddr))

    for we, waddr, re, raddr in plan:
        data = random.getrandbits(width)
        dut.we_i.value = int(we)
        dut.waddr_i.value = waddr
        dut.wdata_i.value = data
        dut.re_i.value = int(re)
        dut.raddr_i.value = raddr

        await ReadOnly()
        check_read(dut, expected, stats)

        # a read returns the word from before a write on the same edge
        if re:
            expected = model.get(raddr)
            stats["reads"] += 1
            stats["collisions"] += we and waddr == raddr and raddr in model
        elif hold:
            stats["held"] += expected is not None
        else:
            expected = None
        if we:
            model[waddr] = data

        await RisingEdge(dut.clk_i)

    assert stats["reads"] > RANDOM_CYCLES // 4
    assert stats["held"] > 0 or not hold
    assert stats["collisions"] > 0
    assert stats["checks"] > RANDOM_CYCLES // 2


# with macros these are one macro with unused width, rows and columns with a partial last row,
# rows only, columns only, one macro with unused depth, and arrays small enough for flops
SIZES = [
    ("atd_ram_sp", 2048, 10),
    ("atd_ram_sp", 256, 192),
    ("atd_ram_sp", 600, 70),
    ("atd_ram_sp", 300, 20),
    ("atd_ram_sp", 64, 100),
    ("atd_ram_sp", 16, 8),
    ("atd_ram_1r1w", 200, 100),
    ("atd_ram_1r1w", 512, 32),
    ("atd_ram_1r1w", 128, 160),
    ("atd_ram_1r1w", 100, 50),
    ("atd_ram_1r1w", 32, 11),
]

# without the hold flops, the output buffer's bank and a tiling with rows
UNHELD = [
    ("atd_ram_1r1w", 128, 144),
    ("atd_ram_1r1w", 200, 100),
]
# the engine's arrays at the shipped window lengths 16 to 64 and llr widths 5 to 8, all in
# macros, with the macro the least area picks for each single tile, and the same tiles without
# the hold flops, which no engine array leaves out
ENGINE_SIZES = [
    ("atd_ram_1r1w", 16, 27, True, "gen_32x46"),
    ("atd_ram_1r1w", 16, 11, True, "gen_32x46"),
    ("atd_ram_1r1w", 32, 33, True, "gen_32x46"),
    ("atd_ram_1r1w", 32, 18, True, "gen_32x46"),
    ("atd_ram_1r1w", 48, 29, True, "gen_64x64"),
    ("atd_ram_1r1w", 64, 31, True, "gen_64x64"),
    ("atd_ram_1r1w", 64, 11, True, "gen_64x64"),
    ("atd_ram_1r1w", 16, 18, False, "gen_32x46"),
    ("atd_ram_1r1w", 32, 11, False, "gen_32x46"),
    ("atd_ram_1r1w", 48, 18, False, "gen_64x64"),
    ("atd_ram_1r1w", 64, 33, False, "gen_64x64"),
    ("atd_ram_sp", 16, 256, True, "gen_64x256"),
    ("atd_ram_sp", 48, 256, True, "gen_64x256"),
]
TESTCASES = {"atd_ram_sp": "single_port_random", "atd_ram_1r1w": "one_read_one_write_random"}


@pytest.mark.parametrize("variant", ["flops", "macros"])
@pytest.mark.parametrize(
    "toplevel, depth, width, hold",
    [(*size, True) for size in SIZES] + [(*size, False) for size in UNHELD],
)
def test_ram_wrappers(toplevel, depth, width, hold, variant):
    run_wrapper(toplevel, {"Depth": depth, "Width": width} | ({} if hold else {"HoldRead": 0}), variant)


# the flop build ignores MaxFlopBits, and the sizes above already run it
@pytest.mark.parametrize("toplevel, depth, width, hold, macro", ENGINE_SIZES)
def test_ram_wrappers_engine(toplevel, depth, width, hold, macro):
    parameters = {"Depth": depth, "Width": width, "MaxFlopBits": 0}
    run_wrapper(toplevel, parameters | ({} if hold else {"HoldRead": 0}), "macros", macro)


def run_wrapper(toplevel, parameters, variant, macro=None):
    sources = [f"rtl/wrap/{toplevel}.sv"]
    build_args = []
    if variant == "macros":
        models = sorted((REPO / "rtl" / "wrap" / "asap7").glob("*.v"))
        assert models, "no macro models in rtl/wrap/asap7"
        sources += [str(model.relative_to(REPO)) for model in models]
        build_args = ["-DATD_ASAP7_MACROS", "--x-assign", "unique"]

    # the branch under test goes to the simulator through the environment, and each variant
    # gets its own build folder because run_cocotb names folders by parameters only
    with (
        mock.patch.object(runner, "BUILD", runner.BUILD / "ramtest" / variant),
        mock.patch.dict(os.environ, {"ATD_RAM_VARIANT": variant, "ATD_RAM_MACRO": macro or ""}),
    ):
        run_cocotb(
            __file__,
            toplevel=toplevel,
            parameters=parameters,
            sources=sources,
            testcase=TESTCASES[toplevel],
            build_args=build_args,
        )
