import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from dv.tests.unit.instances import Ports, clog2, run_instances

SIZES = [(1, 8), (2, 8), (3, 16), (4, 1), (8, 32)]


def fifo_ports(depth, width):
    return [
        ("input", "clear_i", 1),
        ("input", "in_valid_i", 1),
        ("output", "in_ready_o", 1),
        ("input", "in_data_i", width),
        ("output", "out_valid_o", 1),
        ("input", "out_ready_i", 1),
        ("output", "out_data_o", width),
        ("output", "count_o", clog2(depth + 1)),
    ]


async def start(top):
    fifos = [Ports(top, index) for index in range(len(SIZES))]
    top.rst_ni.value = 0
    for dut in fifos:
        dut.clear_i.value = 0
        dut.in_valid_i.value = 0
        dut.in_data_i.value = 0
        dut.out_ready_i.value = 0
    Clock(top.clk_i, 2, unit="ns").start()
    for _ in range(3):
        await RisingEdge(top.clk_i)
    top.rst_ni.value = 1
    await RisingEdge(top.clk_i)
    return fifos


async def each_fifo(top, check):
    # every size runs at once on its own ports
    fifos = await start(top)
    tasks = [cocotb.start_soon(check(dut, depth, width)) for dut, (depth, width) in zip(fifos, SIZES)]
    for task in tasks:
        await task


async def drive(dut, depth, width, cycles, push_rate, pop_rate, clear_rate, model, stats):

    for _ in range(cycles):
        in_valid = random.random() < push_rate
        out_ready = random.random() < pop_rate
        clear = random.random() < clear_rate
        data = random.getrandbits(width)
        dut.in_valid_i.value = int(in_valid)
        dut.in_data_i.value = data
        dut.out_ready_i.value = int(out_ready)
        dut.clear_i.value = int(clear)

        await ReadOnly()
        size = f"depth {depth}, width {width}"
        assert int(dut.count_o.value) == len(model), size
        assert int(dut.in_ready_o.value) == int(len(model) < depth), size
        assert int(dut.out_valid_o.value) == int(len(model) > 0), size
        if model:
            assert int(dut.out_data_o.value) == model[0], size

        # scoreboard update from the state before this edge
        push = in_valid and len(model) < depth
        pop = out_ready and len(model) > 0
        stats["full"] += len(model) == depth
        stats["both"] += push and pop
        stats["pops"] += pop and not clear
        if clear:
            model.clear()
        else:
            if pop:
                model.popleft()
            if push:
                model.append(data)

        await RisingEdge(dut.clk_i)


@cocotb.test()
async def random_traffic(top):
    await each_fifo(top, random_traffic_one)


async def random_traffic_one(dut, depth, width):
    model = deque()
    stats = {"full": 0, "both": 0, "pops": 0}

    # fill, drain, balanced and flushing phases
    for push_rate, pop_rate, clear_rate in [
        (0.9, 0.3, 0.0),
        (0.3, 0.9, 0.0),
        (0.7, 0.7, 0.0),
        (0.6, 0.5, 0.02),
    ] * 3:
        await drive(dut, depth, width, 250, push_rate, pop_rate, clear_rate, model, stats)

    assert stats["full"] > 0, f"fifo of depth {depth} never filled"
    if depth > 1:
        assert stats["both"] > 0, f"no cycle pushed and popped together at depth {depth}"


@cocotb.test()
async def streaming(top):
    await each_fifo(top, streaming_one)


async def streaming_one(dut, depth, width):
    model = deque()
    stats = {"full": 0, "both": 0, "pops": 0}
    cycles = 200

    await drive(dut, depth, width, cycles, 1.0, 1.0, 0.0, model, stats)

    # a single entry cannot be refilled in the cycle it drains
    expected = cycles - 1 if depth > 1 else cycles // 2
    assert stats["pops"] == expected, f"{stats['pops']} pops at depth {depth}"


def test_atd_fifo():
    instances = [({"Width": width, "Depth": depth}, fifo_ports(depth, width)) for depth, width in SIZES]
    run_instances(__file__, "atd_fifo", instances)
