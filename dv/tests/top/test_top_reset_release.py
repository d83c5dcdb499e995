import cocotb
import pytest
from cocotb import start_soon
from cocotb.triggers import FallingEdge

from dv.tests.top.tb import BUILDS, ID_VALUE, build_id
from dv.tests.top.tb_periph import PeriphBench, Reg, beat, run_periph

LENGTH = 96
WATCHDOG_US = 300


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def first_cycle_after_reset(dut):
    tb = await PeriphBench.create(dut, "first_cycle_after_reset", auto_pop=False)
    await tb.load_random(0, LENGTH)
    await tb.write(Reg.IRQ_ENABLE, 0x4)

    job = tb.job(LENGTH, soft_en=True, stab_en=True)
    pi = tb.tables[0]
    packet = tb.block_of(job, 2.5)
    stray = beat(0x5A, data=7)

    def present_beats():
        # a stray beat, then a first beat that must wait for its job, both valid at release
        tb.send([stray] + packet, model=False)

    await tb.reset_now(before_release=present_beats)

    # APB accesses start while the synchronized reset is still active and complete after it
    read_id = start_soon(tb.apb.read(int(Reg.ID)))
    await FallingEdge(dut.clk_i)
    assert int(dut.pready_o.value) == 0 and int(dut.s_axis_tready_o.value) == 0
    assert await read_id == ID_VALUE
    await tb.apb.write(int(Reg.IRQ_ENABLE), 0x3)
    await tb.expect_reg(Reg.IRQ_ENABLE, 0x3)

    # the stray goes at once, the first beat is held until its job is pushed; the two-beat
    # input buffer may take the first beat and one more before tready falls
    held = await tb.input_held(100)
    assert held and 1 <= tb.beats_taken <= 3, (
        f"{tb.beats_taken} beats taken after reset with no job queued, expected the stray "
        "and at most two held beats"
    )
    tb.model.hold_when_idle = False
    tb.model.input_beats([stray])
    tb.model.hold_when_idle = True
    await tb.check_stray()
    tb.model.input_beats(packet)
    await tb.load(0, pi)
    await tb.push(job)
    await tb.wait_input()
    await tb.finish()


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_reset_release(parameters):
    run_periph(__file__, parameters)
