import random
from collections import deque

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from dv.common.runner import run_cocotb, sim_parameters


async def start(dut):
    dut.rst_ni.value = 0
    dut.clear_i.value = 0
    dut.in_valid_i.value = 0
    dut.in_data_i.value = 0
    dut.out_ready_i.value = 0
    Clock(dut.clk_i, 2, unit="ns").start()
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def drive(dut, cycles, push_rate, pop_rate, clear_rate, model, stats):
    depth = sim_parameters()["Depth"]
    width = sim_parameters()["Width"]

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
        assert int(dut.count_o.value) == len(model)
        assert int(dut.in_ready_o.value) == int(len(model) < depth)
        assert int(dut.out_valid_o.value) == int(len(model) > 0)
        if model:
            assert int(dut.out_data_o.value) == model[0]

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
async def random_traffic(dut):
    await start(dut)
    model = deque()
    stats = {"full": 0, "both": 0, "pops": 0}

    # fill, drain, balanced and flushing phases
    for push_rate, pop_rate, clear_rate in [
        (0.9, 0.3, 0.0),
        (0.3, 0.9, 0.0),
        (0.7, 0.7, 0.0),
        (0.6, 0.5, 0.02),
    ] * 3:
        await drive(dut, 250, push_rate, pop_rate, clear_rate, model, stats)

    assert stats["full"] > 0, "fifo never filled"
    if sim_parameters()["Depth"] > 1:
        assert stats["both"] > 0, "no cycle pushed and popped together"


@cocotb.test()
async def streaming(dut):
    await start(dut)
    model = deque()
    stats = {"full": 0, "both": 0, "pops": 0}
    cycles = 200

    await drive(dut, cycles, 1.0, 1.0, 0.0, model, stats)

    # a single entry cannot be refilled in the cycle it drains
    expected = cycles - 1 if sim_parameters()["Depth"] > 1 else cycles // 2
    assert stats["pops"] == expected


@pytest.mark.parametrize("depth, width", [(1, 8), (2, 8), (3, 16), (4, 1), (8, 32)])
def test_atd_fifo(depth, width):
    run_cocotb(
        __file__,
        toplevel="atd_fifo",
        parameters={"Depth": depth, "Width": width},
        sources=["rtl/common/atd_fifo.sv"],
    )
