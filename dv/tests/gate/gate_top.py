import cocotb
from cocotb import start_soon
from cocotb.triggers import FallingEdge

from dv.tests.top.tb import Bench

BLOCK_LEN = 40
CONTROL_OUTPUTS = ("s_axis_tready_o", "m_axis_tvalid_o", "pready_o", "pslverr_o", "irq_o")


async def watch_controls(tb):
    dut = tb.dut
    while True:
        await FallingEdge(dut.clk_i)
        unknown = [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]
        if unknown:
            tb._fail(f"{', '.join(unknown)} unknown at cycle {tb.cycle}")


@cocotb.test()
async def gate_decode(dut):
    tb = await Bench.create(dut, "gate_decode", collect=False)
    start_soon(watch_controls(tb))
    tb.start_collectors()

    # one terminated soft-output job and one unterminated hard-output job, both engines busy
    await tb.load_random_table(0, BLOCK_LEN)
    await tb.run_job(2.0, BLOCK_LEN, terminated=True, soft_en=True, stab_en=True)
    await tb.run_job(1.5, BLOCK_LEN, terminated=False, iter_cap=3)
    await tb.finish(quiet_cycles=100)
