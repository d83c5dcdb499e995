import random

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from dv.common.runner import run_cocotb, sim_parameters


def first_at_or_after(requests, pointer, count):
    for offset in range(count):
        index = (pointer + offset) % count
        if requests >> index & 1:
            return index
    return None


async def start(dut):
    dut.rst_ni.value = 0
    dut.req_i.value = 0
    dut.advance_i.value = 0
    Clock(dut.clk_i, 2, unit="ns").start()
    for _ in range(3):
        await RisingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def step(dut, requests, advance, pointer):
    count = sim_parameters()["NumReq"]
    dut.req_i.value = requests
    dut.advance_i.value = int(advance)

    await ReadOnly()
    winner = first_at_or_after(requests, pointer, count)
    if winner is None:
        assert int(dut.grant_valid_o.value) == 0
        assert int(dut.grant_o.value) == 0
    else:
        assert int(dut.grant_valid_o.value) == 1
        assert int(dut.grant_o.value) == 1 << winner
        assert int(dut.grant_idx_o.value) == winner
        if advance:
            pointer = (winner + 1) % count

    await RisingEdge(dut.clk_i)
    return winner, pointer


@cocotb.test()
async def random_requests(dut):
    await start(dut)
    count = sim_parameters()["NumReq"]
    pointer = 0
    grants = 0

    for _ in range(3000):
        requests = random.getrandbits(count)
        advance = random.random() < 0.6
        winner, pointer = await step(dut, requests, advance, pointer)
        grants += winner is not None and advance

    assert grants > 0


@cocotb.test()
async def rotation(dut):
    await start(dut)
    count = sim_parameters()["NumReq"]
    pointer = 0

    for cycle in range(4 * count):
        winner, pointer = await step(dut, (1 << count) - 1, True, pointer)
        assert winner == cycle % count


@cocotb.test()
async def fairness(dut):
    await start(dut)
    count = sim_parameters()["NumReq"]
    pointer = 0
    pending = [False] * count
    waited = [0] * count
    served = [0] * count

    # a requester holds its request until granted with advance_i
    for _ in range(4000):
        for index in range(count):
            if not pending[index] and random.random() < 0.3:
                pending[index] = True
                waited[index] = 0
        requests = sum(1 << index for index in range(count) if pending[index])
        advance = random.random() < 0.7
        winner, pointer = await step(dut, requests, advance, pointer)
        if winner is None or not advance:
            continue

        pending[winner] = False
        served[winner] += 1
        for index in range(count):
            if pending[index]:
                waited[index] += 1
                assert waited[index] < count, f"requester {index} passed over {waited[index]} times"

    assert min(served) > 0


@pytest.mark.parametrize("num_req", [1, 2, 5, 8])
def test_atd_rr_arb(num_req):
    run_cocotb(
        __file__,
        toplevel="atd_rr_arb",
        parameters={"NumReq": num_req},
        sources=["rtl/common/atd_rr_arb.sv"],
    )
