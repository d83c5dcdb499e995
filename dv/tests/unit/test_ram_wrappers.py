import os
import random
from typing import NamedTuple
from unittest import mock

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from dv.common import runner
from dv.common.runner import REPO, run_cocotb

FLOP_MAX_BITS = 4096
RANDOM_CYCLES = 3000
ADDR_BITS = 11
DATA_BITS = 256


class Ram(NamedTuple):
    toplevel: str
    depth: int
    width: int
    hold: bool = True
    max_flop_bits: int = FLOP_MAX_BITS
    macro: str = ""


# with macros these are one macro with unused width, rows and columns with a partial last row,
# rows only, columns only, one macro with unused depth, and arrays small enough for flops
SIZES = [
    Ram("atd_ram_sp", 2048, 10),
    Ram("atd_ram_sp", 256, 192),
    Ram("atd_ram_sp", 600, 70),
    Ram("atd_ram_sp", 300, 20),
    Ram("atd_ram_sp", 64, 100),
    Ram("atd_ram_sp", 16, 8),
    Ram("atd_ram_1r1w", 200, 100),
    Ram("atd_ram_1r1w", 512, 32),
    Ram("atd_ram_1r1w", 128, 160),
    Ram("atd_ram_1r1w", 100, 50),
    Ram("atd_ram_1r1w", 32, 11),
]

# without the hold flops, the output buffer's bank and a tiling with rows
UNHELD = [
    Ram("atd_ram_1r1w", 128, 144, False),
    Ram("atd_ram_1r1w", 200, 100, False),
]

# the engine's arrays at the shipped window lengths 16 to 64 and llr widths 5 to 8, all in
# macros, with the macro the least area picks for each single tile, and the same tiles without
# the hold flops, which no engine array leaves out. The flop build ignores MaxFlopBits, and the
# sizes above already run it.
ENGINE_SIZES = [
    Ram("atd_ram_1r1w", 16, 27, True, 0, "gen_32x46"),
    Ram("atd_ram_1r1w", 16, 11, True, 0, "gen_32x46"),
    Ram("atd_ram_1r1w", 32, 33, True, 0, "gen_32x46"),
    Ram("atd_ram_1r1w", 32, 18, True, 0, "gen_32x46"),
    Ram("atd_ram_1r1w", 48, 29, True, 0, "gen_64x64"),
    Ram("atd_ram_1r1w", 64, 31, True, 0, "gen_64x64"),
    Ram("atd_ram_1r1w", 64, 11, True, 0, "gen_64x64"),
    Ram("atd_ram_1r1w", 16, 18, False, 0, "gen_32x46"),
    Ram("atd_ram_1r1w", 32, 11, False, 0, "gen_32x46"),
    Ram("atd_ram_1r1w", 48, 18, False, 0, "gen_64x64"),
    Ram("atd_ram_1r1w", 64, 33, False, 0, "gen_64x64"),
    Ram("atd_ram_sp", 16, 256, True, 0, "gen_64x256"),
    Ram("atd_ram_sp", 48, 256, True, 0, "gen_64x256"),
]

RAMS = {"flops": SIZES + UNHELD, "macros": SIZES + UNHELD + ENGINE_SIZES}


def address_bits(depth):
    return max(1, (depth - 1).bit_length())


def wrapper_testbench(rams):
    # every wrapper of the list in one model, the one under test picked by sel_i, so that a
    # build serves the whole list
    ports = [
        "    input  logic                   clk_i",
        "    input  logic [            7:0] sel_i",
        "    input  logic                   en_i",
        "    input  logic                   we_i",
        "    input  logic                   re_i",
        f"    input  logic [{ADDR_BITS - 1:>15}:0] addr_i",
        f"    input  logic [{ADDR_BITS - 1:>15}:0] raddr_i",
        f"    input  logic [{DATA_BITS - 1:>15}:0] wdata_i",
        f"    output logic [{DATA_BITS - 1:>15}:0] rdata_o",
    ]
    lines = ["module atd_ram_tb (", ",\n".join(ports), ");", ""]
    for index, ram in enumerate(rams):
        bits = address_bits(ram.depth)
        picked = f"sel_i == 8'd{index}"
        parameters = f".Depth({ram.depth}), .Width({ram.width}), .MaxFlopBits({ram.max_flop_bits})"
        if ram.toplevel == "atd_ram_sp":
            connections = [
                f".en_i(en_i && {picked})",
                ".we_i(we_i)",
                f".addr_i(addr_i[{bits - 1}:0])",
            ]
        else:
            parameters += f", .HoldRead(1'b{int(ram.hold)})"
            connections = [
                f".we_i(we_i && {picked})",
                f".waddr_i(addr_i[{bits - 1}:0])",
                f".re_i(re_i && {picked})",
                f".raddr_i(raddr_i[{bits - 1}:0])",
            ]
        connections = [".clk_i(clk_i)", *connections, f".wdata_i(wdata_i[{ram.width - 1}:0])", f".rdata_o(rdata{index})"]
        lines += [
            f"  logic [{ram.width - 1}:0] rdata{index};",
            f"  {ram.toplevel} #({parameters}) u_ram{index} (",
            ",\n".join(f"      {connection}" for connection in connections),
            "  );",
            "",
        ]
    lines += ["  always_comb begin", "    rdata_o = '0;", "    case (sel_i)"]
    lines += [f"      8'd{index}: rdata_o = {DATA_BITS}'(rdata{index});" for index in range(len(rams))]
    lines += ["      default: ;", "    endcase", "  end", "", "endmodule", ""]
    return "\n".join(lines)


def check_branch(ram, config, variant):
    expect_macros = variant == "macros" and config.depth * config.width > config.max_flop_bits
    branch = "gen_macros" if expect_macros else "gen_flops"
    assert len(ram.wdata_i) == config.width, f"{config}: wdata_i has {len(ram.wdata_i)} bits"
    assert len(ram.rdata_o) == config.width, f"{config}: rdata_o has {len(ram.rdata_o)} bits"
    assert hasattr(ram, branch), f"{config}: did not elaborate {branch}"

    # the one macro of a single-tile array, where the test names it
    if expect_macros and config.macro:
        tile = ram.gen_macros.gen_row[0].gen_col[0]
        assert hasattr(tile, config.macro), f"{config}: did not pick {config.macro}"


def pick_address(depth):
    # favour the ends of the array, where depth tiles meet and the last partial tile lies
    if random.random() < 0.2:
        return random.choice([0, depth - 1, depth // 2, depth // 2 - 1])
    return random.randrange(depth)


def check_read(dut, config, expected, stats):
    if expected is not None:
        assert int(dut.rdata_o.value) == expected, (
            f"{config}: rdata_o {int(dut.rdata_o.value):#x}, expected {expected:#x}"
        )
        stats["checks"] += 1


async def start(dut):
    for name in ("sel_i", "en_i", "we_i", "re_i", "addr_i", "raddr_i", "wdata_i"):
        getattr(dut, name).value = 0
    Clock(dut.clk_i, 2, unit="ns").start()
    for _ in range(2):
        await RisingEdge(dut.clk_i)


def rams_under_test(toplevel):
    variant = os.environ["ATD_RAM_VARIANT"]
    rams = [(index, ram) for index, ram in enumerate(RAMS[variant]) if ram.toplevel == toplevel]
    assert rams, f"no {toplevel} in the {variant} build"
    return variant, rams


async def select(dut, index):
    dut.en_i.value = 0
    dut.we_i.value = 0
    dut.re_i.value = 0
    dut.sel_i.value = index
    await RisingEdge(dut.clk_i)


@cocotb.test()
async def single_port_random(dut):
    variant, rams = rams_under_test("atd_ram_sp")
    await start(dut)
    for index, config in rams:
        check_branch(getattr(dut, f"u_ram{index}"), config, variant)
        await select(dut, index)
        await single_port(dut, config)


async def single_port(dut, config):
    depth = config.depth
    model = {}
    expected = None
    stats = {"checks": 0, "reads": 0, "held": 0}

    # fill every word, then a random mix of reads, writes and idle cycles
    plan = [(True, True, address) for address in range(depth)]
    for _ in range(RANDOM_CYCLES):
        plan.append((random.random() < 0.7, random.random() < 0.4, pick_address(depth)))

    for en, we, address in plan:
        data = random.getrandbits(config.width)
        dut.en_i.value = int(en)
        dut.we_i.value = int(we)
        dut.addr_i.value = address
        dut.wdata_i.value = data

        await ReadOnly()
        check_read(dut, config, expected, stats)

        if en and we:
            model[address] = data
        elif en:
            expected = model.get(address)
            stats["reads"] += 1
        elif expected is not None:
            stats["held"] += 1

        await RisingEdge(dut.clk_i)

    assert stats["reads"] > RANDOM_CYCLES // 4, f"{config}: {stats}"
    assert stats["held"] > 0, f"{config}: {stats}"
    assert stats["checks"] > RANDOM_CYCLES // 2, f"{config}: {stats}"


@cocotb.test()
async def one_read_one_write_random(dut):
    variant, rams = rams_under_test("atd_ram_1r1w")
    await start(dut)
    for index, config in rams:
        check_branch(getattr(dut, f"u_ram{index}"), config, variant)
        await select(dut, index)
        await one_read_one_write(dut, config)


async def one_read_one_write(dut, config):
    depth = config.depth
    # without HoldRead the word is defined only in the cycle after its read
    hold = config.hold
    model = {}
    expected = None
    stats = {"checks": 0, "reads": 0, "held": 0, "collisions": 0}

    plan = [(True, address, False, 0) for address in range(depth)]
    for _ in range(RANDOM_CYCLES):
        waddr = pick_address(depth)
        raddr = waddr if random.random() < 0.2 else pick_address(depth)
        plan.append((random.random() < 0.5, waddr, random.random() < 0.6, raddr))

    for we, waddr, re, raddr in plan:
        data = random.getrandbits(config.width)
        dut.we_i.value = int(we)
        dut.addr_i.value = waddr
        dut.wdata_i.value = data
        dut.re_i.value = int(re)
        dut.raddr_i.value = raddr

        await ReadOnly()
        check_read(dut, config, expected, stats)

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

    assert stats["reads"] > RANDOM_CYCLES // 4, f"{config}: {stats}"
    assert stats["held"] > 0 or not hold, f"{config}: {stats}"
    assert stats["collisions"] > 0, f"{config}: {stats}"
    assert stats["checks"] > RANDOM_CYCLES // 2, f"{config}: {stats}"


@pytest.mark.parametrize("variant", ["flops", "macros"])
def test_ram_wrappers(variant):
    build = runner.BUILD / "ramtest" / variant
    sources = ["rtl/wrap/atd_ram_sp.sv", "rtl/wrap/atd_ram_1r1w.sv"]
    build_args = []
    if variant == "macros":
        models = sorted((REPO / "rtl" / "wrap" / "asap7").glob("*.v"))
        assert models, "no macro models in rtl/wrap/asap7"
        sources += [str(model.relative_to(REPO)) for model in models]
        build_args = ["-DATD_ASAP7_MACROS", "--x-assign", "unique"]

    # the testbench is written into the build folder, and only when it changes, so that an
    # unchanged build is not verilated again
    top = build / "atd_ram_tb.sv"
    text = wrapper_testbench(RAMS[variant])
    build.mkdir(parents=True, exist_ok=True)
    if not top.exists() or top.read_text() != text:
        top.write_text(text)

    # each variant gets its own build folder because run_cocotb names folders by parameters only
    with (
        mock.patch.object(runner, "BUILD", build),
        mock.patch.dict(os.environ, {"ATD_RAM_VARIANT": variant}),
    ):
        run_cocotb(__file__, toplevel="atd_ram_tb", sources=[*sources, str(top)], build_args=build_args)
