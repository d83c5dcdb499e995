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
    # the bench holds reset from time zero, so the outputs are checked from the first cycle
    tb = Bench(dut, "gate_decode")
    start_soon(watch_controls(tb))
    await tb.reset()
    tb.start_collectors()

    # one short soft-output job, both engines busy, because icarus runs the netlist at about one
    # cycle a second
    await tb.load_random_table(0, BLOCK_LEN)
    await tb.run_job(2.0, BLOCK_LEN, iter_cap=1, soft_en=True)
    await tb.finish(quiet_cycles=50)
