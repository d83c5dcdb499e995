import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from dv.tests.unit.instances import Ports, clog2, run_instances

COUNTS = [1, 2, 5, 8]


def first_at_or_after(requests, pointer, count):
    for offset in range(count):
        index = (pointer + offset) % count
        if requests >> index & 1:
            return index
    return None


def arbiter_ports(count):
    return [
        ("input", "req_i", count),
        ("input", "advance_i", 1),
        ("output", "grant_o", count),
        ("output", "grant_idx_o", clog2(max(count, 2))),
        ("output", "grant_valid_o", 1),
    ]


async def start(top):
    arbiters = [Ports(top, index) for index in range(len(COUNTS))]
    top.rst_ni.value = 0
    for dut in arbiters:
        dut.req_i.value = 0
        dut.advance_i.value = 0
    Clock(top.clk_i, 2, unit="ns").start()
    for _ in range(3):
        await RisingEdge(top.clk_i)
    top.rst_ni.value = 1
    await RisingEdge(top.clk_i)
    return arbiters


async def each_arbiter(top, check):
    # every requester count runs at once on its own ports
    arbiters = await start(top)
    tasks = [cocotb.start_soon(check(dut, count)) for dut, count in zip(arbiters, COUNTS)]
    for task in tasks:
        await task


async def step(dut, count, requests, advance, pointer):
    dut.req_i.value = requests
    dut.advance_i.value = int(advance)

    await ReadOnly()
    winner = first_at_or_after(requests, pointer, count)
    if winner is None:
        assert int(dut.grant_valid_o.value) == 0, f"{count} requesters"
        assert int(dut.grant_o.value) == 0, f"{count} requesters"
    else:
        assert int(dut.grant_valid_o.value) == 1, f"{count} requesters"
        assert int(dut.grant_o.value) == 1 << winner, f"{count} requesters"
        assert int(dut.grant_idx_o.value) == winner, f"{count} requesters"
        if advance:
            pointer = (winner + 1) % count

    await RisingEdge(dut.clk_i)
    return winner, pointer


@cocotb.test()
async def random_requests(top):
    await each_arbiter(top, random_requests_one)


async def random_requests_one(dut, count):
    pointer = 0
    grants = 0

    for _ in range(3000):
        requests = random.getrandbits(count)
        advance = random.random() < 0.6
        winner, pointer = await step(dut, count, requests, advance, pointer)
        grants += winner is not None and advance

    assert grants > 0, f"no grant with {count} requesters"


@cocotb.test()
async def rotation(top):
    await each_arbiter(top, rotation_one)


async def rotation_one(dut, count):
    pointer = 0

    for cycle in range(4 * count):
        winner, pointer = await step(dut, count, (1 << count) - 1, True, pointer)
        assert winner == cycle % count, f"{count} requesters"


@cocotb.test()
async def fairness(top):
    await each_arbiter(top, fairness_one)


async def fairness_one(dut, count):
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
        winner, pointer = await step(dut, count, requests, advance, pointer)
        if winner is None or not advance:
            continue

        pending[winner] = False
        served[winner] += 1
        for index in range(count):
            if pending[index]:
                waited[index] += 1
                assert waited[index] < count, f"requester {index} passed over {waited[index]} times"

    assert min(served) > 0, f"a requester of {count} never served"


def test_atd_rr_arb():
    instances = [({"NumReq": count}, arbiter_ports(count)) for count in COUNTS]
    run_instances(__file__, "atd_rr_arb", instances)
