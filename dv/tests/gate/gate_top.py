import os
import random
import re
from pathlib import Path

import cocotb
from cocotb import start_soon
from cocotb.handle import Deposit
from cocotb.triggers import FallingEdge, RisingEdge

from dv.tests.top.tb import Bench

BLOCK_LEN = 40
CONTROL_OUTPUTS = ("s_axis_tready_o", "m_axis_tvalid_o", "pready_o", "pslverr_o", "irq_o")

# flip-flop and latch cells without a set or reset pin, and the net on their output pin
FLOP_CELL = re.compile(r"^\s*((?:DFF|SDF|DHL|DLL)\w*)\s+(\\\S+|\w+)\s*\((.*?)\);", re.MULTILINE | re.DOTALL)
PIN = re.compile(r"\.(\w+)\(\s*(\\\S+\s|[^()\s]+)\s*\)")


def unreset_flop_outputs(netlist):
    outputs = []
    for match in FLOP_CELL.finditer(Path(netlist).read_text()):
        pins = dict(PIN.findall(match.group(3)))
        if "RESETN" in pins or "SETN" in pins:
            continue
        net = pins.get("Q", pins.get("QN"))
        if net is None:
            raise AssertionError(f"flop {match.group(2)} has no output pin")
        outputs.append(net.strip().lstrip("\\"))
    if not outputs:
        raise AssertionError(f"no flops without reset found in {netlist}")
    return outputs


async def watch_controls(tb):
    dut = tb.dut
    while True:
        await FallingEdge(dut.clk_i)
        unknown = [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]
        if unknown:
            tb._fail(f"{', '.join(unknown)} unknown at cycle {tb.cycle}")


async def give_power_up_state(tb, flop_outputs):
    # Every flop that is still x is given a random value, as it has in silicon. Left at x, its
    # value leaks through gates that ignore it in the RTL (the engine's first-half branch sum
    # and its metric load), so the netlist would show x where the hardware has a defined result.
    dut = tb.dut
    await FallingEdge(dut.clk_i)
    nets = {handle._name: handle for handle in dut}
    missing = [name for name in flop_outputs if name not in nets]
    assert not missing, f"{len(missing)} flop outputs not found in the netlist, first {missing[0]}"
    power_up = random.Random(str(tb.seed("power-up state")))
    unknown = 0
    for name in flop_outputs:
        if not nets[name].value.is_resolvable:
            nets[name].value = Deposit(power_up.getrandbits(1))
            unknown += 1
    tb.log.info("%d of %d flops without reset still x, given a random value", unknown, len(flop_outputs))


@cocotb.test()
async def gate_decode(dut):
    flop_outputs = unreset_flop_outputs(os.environ["ATD_NETLIST"])

    # the bench holds reset from time zero, so the outputs are checked from the first cycle
    tb = Bench(dut, "gate_decode")
    start_soon(watch_controls(tb))
    await tb.reset()
    tb.start_collectors()

    # the control outputs are checked from x through reset, register accesses and the table
    # load, and the state left unwritten gets its power-up values only then
    await tb.load_random_table(0, BLOCK_LEN)
    await give_power_up_state(tb, flop_outputs)

    # one short soft-output job, both engines busy, because icarus runs the netlist at about one
    # cycle a second
    await tb.run_job(2.0, BLOCK_LEN, iter_cap=1, soft_en=True)
    await tb.finish(quiet_cycles=50)


@cocotb.test()
async def gate_controls_from_x(dut):
    # The whole decode runs from x, so the control outputs are checked through it as well. The
    # sink holds tready low, because the decisions can be x where the gates let an unused x
    # through, and the test ends at the first beat offered.
    tb = Bench(dut, "gate_controls_from_x")
    tb.sink.pause = True
    start_soon(watch_controls(tb))
    await tb.reset()

    await tb.load_random_table(0, BLOCK_LEN)
    record = await tb.run_job(2.0, BLOCK_LEN, iter_cap=1, soft_en=True)
    for _ in range(record.bound):
        await RisingEdge(dut.clk_i)
        if dut.m_axis_tvalid_o.value.is_resolvable and int(dut.m_axis_tvalid_o.value):
            break
    else:
        raise AssertionError(f"no output beat within {record.bound} cycles")

    framing = ("m_axis_tlast_o", "m_axis_tid_o", "m_axis_tuser_o")
    unknown = [name for name in framing if not getattr(dut, name).value.is_resolvable]
    assert not unknown, f"{', '.join(unknown)} unknown on the first beat"
    assert int(dut.m_axis_tid_o.value) == record.job.tag, "first beat carries another tag"
    assert not tb.errors, tb.errors[0]
