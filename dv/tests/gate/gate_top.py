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
MACRO_CELL = re.compile(r"^\s*(fake(?:ram7|regfile)_\w+)\s+(\\\S+|\w+)\s*\(", re.MULTILINE)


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


def macro_instances(netlist):
    cells = {match.group(2).lstrip("\\"): match.group(1) for match in MACRO_CELL.finditer(Path(netlist).read_text())}
    if not cells:
        raise AssertionError(f"no macro instances found in {netlist}")
    return cells


async def watch_controls(tb):
    dut = tb.dut
    while True:
        await FallingEdge(dut.clk_i)
        unknown = [name for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]
        if unknown:
            tb._fail(f"{', '.join(unknown)} unknown at cycle {tb.cycle}")


class MacroReads:
    # Reads of words not written since time zero, seen on the macro pins at the falling edge
    # before the sampling edge. They show which drawn words a job could depend on.
    def __init__(self, tb, instances, macros):
        self.tb = tb
        self.rams = {name: instances[name] for name, cell in macros.items() if cell.startswith("fakeram7")}
        self.regfiles = {name: instances[name] for name, cell in macros.items() if cell.startswith("fakeregfile")}
        self.written = {name: {} for name in macros}
        self.unwritten = {}
        self.unknown = {}

    async def watch(self):
        while True:
            await FallingEdge(self.tb.dut.clk_i)
            for name, instance in self.rams.items():
                self.sample_ram(name, instance)
            for name, instance in self.regfiles.items():
                self.sample_regfile(name, instance)

    def sample_ram(self, name, instance):
        enable = instance["ce_in"].value
        if not enable.is_resolvable:
            self.note_unknown(name)
        elif int(enable):
            address = instance["addr_in"].value
            write = instance["we_in"].value
            if not (address.is_resolvable and write.is_resolvable):
                self.note_unknown(name)
            elif int(write):
                self.written[name][int(address)] = -1
            else:
                self.read(name, int(address), -1)

    def sample_regfile(self, name, instance):
        for enable, address in ((instance["wen_in"], instance["waddr_in"]), (instance["ren_in"], instance["raddr_in"])):
            if not (enable.value.is_resolvable and (not int(enable.value) or address.value.is_resolvable)):
                self.note_unknown(name)
                return
        if int(instance["ren_in"].value):
            self.read(name, int(instance["raddr_in"].value), (1 << len(instance["rdata_out"])) - 1)
        if int(instance["wen_in"].value):
            address = int(instance["waddr_in"].value)
            mask = instance["wmask_in"].value
            bits = int(mask) if mask.is_resolvable else (1 << len(mask)) - 1
            self.written[name][address] = self.written[name].get(address, 0) | bits

    def note_unknown(self, name):
        first, _, count = self.unknown.get(name, (self.tb.cycle, 0, 0))
        self.unknown[name] = (first, self.tb.cycle, count + 1)

    def read(self, name, address, full):
        if self.written[name].get(address, 0) & full != full:
            self.unwritten.setdefault((name, address), self.tb.cycle)

    def report(self):
        log = self.tb.log
        log.info("%d words read before any write to them", len(self.unwritten))
        for name in sorted({name for name, _ in self.unwritten}):
            reads = {address: cycle for (macro, address), cycle in self.unwritten.items() if macro == name}
            log.info(
                "  %s: words %s, first read in cycles %d to %d",
                name,
                ",".join(str(address) for address in sorted(reads)),
                min(reads.values()),
                max(reads.values()),
            )
        for name, (first, last, count) in self.unknown.items():
            log.info("  %s: enable or address unknown in %d cycles from %d to %d", name, count, first, last)


async def give_power_up_state(tb, handles, flop_outputs, instances, draw, seed):
    # Every flop that is still x is given a random value, as it has in silicon. Left at x, its
    # value leaks through gates that ignore it in the RTL (the engine's first-half branch sum
    # and its metric load), so the netlist would show x where the hardware has a defined result.
    await FallingEdge(tb.dut.clk_i)
    power_up = random.Random(seed)
    unknown = 0
    for name in flop_outputs:
        if not handles[name].value.is_resolvable:
            handles[name].value = Deposit(power_up.getrandbits(1))
            unknown += 1
    tb.log.info(
        "%s, seed %d, cycle %d: %d of %d flops without reset still x, given a random value",
        draw,
        seed,
        tb.cycle,
        unknown,
        len(flop_outputs),
    )

    # the macro models drew their words at time zero from the same seed, and set the instance
    # path that they hashed only then, so a word still x was written with x before this point
    words = 0
    unknown_words = 0
    for name, instance in instances.items():
        assert instance["path"].value.is_resolvable, f"macro {name} drew no words, +atd_macro_seed missing"
        for word in instance["mem"]:
            words += 1
            unknown_words += not word.value.is_resolvable
    tb.log.info("%s: %d macros, %d of %d words x after the table load", draw, len(instances), unknown_words, words)


@cocotb.test()
async def gate_decode(dut):
    # one power-up draw, named by the runner, for the flops here and the macro words in the models
    draw = os.environ["ATD_POWER_UP_DRAW"]
    seed = int(os.environ["ATD_POWER_UP_SEED"])
    flop_outputs = unreset_flop_outputs(os.environ["ATD_NETLIST"])
    macros = macro_instances(os.environ["ATD_NETLIST"])

    # the flat netlist's escaped names, and what lies below them, are found only by walking the
    # hierarchy, not by name
    handles = {handle._name: handle for handle in dut}
    missing = [name for name in [*flop_outputs, *macros] if name not in handles]
    assert not missing, f"{len(missing)} flop outputs or macros not found in the netlist, first {missing[0]}"
    instances = {name: {handle._name: handle for handle in handles[name]} for name in macros}

    # the bench holds reset from time zero, so the outputs are checked from the first cycle
    tb = Bench(dut, "gate_decode")
    reads = MacroReads(tb, instances, macros)
    start_soon(reads.watch())
    start_soon(watch_controls(tb))
    try:
        await tb.reset()
        tb.start_collectors()

        # the control outputs are checked from x through reset, register accesses and the table
        # load, and the state left unwritten gets its power-up values only then
        await tb.load_random_table(0, BLOCK_LEN)
        await give_power_up_state(tb, handles, flop_outputs, instances, draw, seed)

        # one short soft-output job, both engines busy, because icarus runs the netlist at about
        # one cycle a second
        await tb.run_job(2.0, BLOCK_LEN, iter_cap=1, soft_en=True)
        await tb.finish(quiet_cycles=50)
    finally:
        reads.report()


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
