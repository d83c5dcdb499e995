import os

import cocotb
import numpy as np
from cocotb import start_soon
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge

from dv.tests.gate.gate_top import unreset_flop_outputs
from dv.tests.ldpc.tb_ldpc import CLOCK_PS, Bench
from atd_ldpc_model import staircase_profile

CONTROL_OUTPUTS = ("s_axis_tready_o", "m_axis_tvalid_o", "pready_o", "pslverr_o", "irq_o")

# Z = 8, 7 columns, 3 layers, 13 circulants
LIFT = 8


async def watch_controls(dut, edges):
    while True:
        await FallingEdge(dut.clk_i)
        unknown = [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]
        if unknown:
            cycle = int(get_sim_time("ps")) // CLOCK_PS
            raise AssertionError(f"{', '.join(unknown)} unknown at cycle {cycle}")
        edges.append(int(get_sim_time("ps")) // CLOCK_PS)


@cocotb.test()
async def gate_ldpc_decode(dut):
    # the watch starts before the bench drives the clock and holds reset, so the control
    # outputs are checked from the first falling edge
    edges = []
    start_soon(watch_controls(dut, edges))
    tb = await Bench.create(dut, "gate_ldpc_decode", cycles=20_000)

    profile = staircase_profile(np.random.default_rng(11), LIFT, 4, [4, 5, 4])
    await tb.load_profile(0, profile)

    # no state is given a value here, so the job runs with whatever the reset left at x
    flop_outputs = unreset_flop_outputs(os.environ["ATD_NETLIST"])
    handles = {handle._name: handle for handle in dut}
    unknown = sum(1 for name in flop_outputs if not handles[name].value.is_resolvable)
    tb.log.info("%d of %d flops without reset still x after the profile load", unknown, len(flop_outputs))

    # a noisy codeword, so that the job runs several iterations and the soft output differs
    # from the channel values
    job = tb.job(0, ebn0_db=1.5, label="gate", iter_cap=6, stop_en=True, soft_en=True)
    await tb.submit(job)
    await tb.finish()

    assert edges and edges[0] == 0, "the control outputs were not checked from the first cycle"
    tb.log.info("control outputs known at every falling edge of cycles %d to %d", edges[0], edges[-1])
