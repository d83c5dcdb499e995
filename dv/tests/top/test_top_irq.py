from dataclasses import dataclass

import cocotb
import pytest
from cocotb import start_soon
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from dv.tests.top.tb import Beat, Bench, Reg, build_id, describe, frame_of, run_top
from dv.tests.top.tb_periph import IRQ_CPL, IRQ_STRAY, IRQ_TBL_DONE

LENGTH = 40
WATCHDOG_US = 500
IRQ_ALL = IRQ_CPL | IRQ_STRAY | IRQ_TBL_DONE
STRAY_TID = 0xEE

# the irq flop does not depend on the parameters, so one cheap build is enough
BUILDS = [{"NUM_ENGINES": 1}]

# cycles from the ABORT write to the record entering the empty completion queue
QUEUED_RECORD = 1
LOADING_RECORD = 3

RECORDS_SHIFT = 5
UNFINISHED = 1 << 10


@dataclass
class Access:
    setup: int
    address: int
    value: int | None = None
    data: int | None = None
    error: bool | None = None

    @property
    def run(self):
        return self.setup + 1

    @property
    def ready(self):
        return self.setup + 2


class IrqBench(Bench):
    def __init__(self, dut, name):
        super().__init__(dut, name)
        self.expect_level = None
        self.wrong_levels = []
        start_soon(self._watch_level())

    async def _watch_level(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            if self.expect_level is not None and int(self.dut.irq_o.value) != self.expect_level:
                self.wrong_levels.append(self.cycle)

    def hold_level(self, level):
        self.expect_level = level
        self.wrong_levels = []

    def check_held(self, what):
        level = self.expect_level
        self.expect_level = None
        assert not self.wrong_levels, (
            f"irq_o left {level} {what}, in {len(self.wrong_levels)} cycles from cycle {self.wrong_levels[0]}"
        )

    async def push(self, job):
        await self.push_job(job, ("irq", job.tag))

    def model_abort(self, job):
        self.model.abort(job.tag)
        self._take_expectations()
        self.record(job).ready_at = self.cycle

    async def schedule(self, accesses, cycles):
        # One wait state is expected on every access, so the cycles below are fixed. Signals
        # change after a rising edge and are sampled at the falling edge of the same cycle.
        dut = self.dut
        phases = {}
        for access in accesses:
            for cycle in (access.setup, access.run, access.ready):
                assert cycle not in phases, f"accesses overlap in cycle {cycle}"
                phases[cycle] = access
        levels = []
        async with self.apb_lock:
            for cycle in range(cycles):
                await RisingEdge(dut.clk_i)
                access = phases.get(cycle)
                dut.psel_i.value = int(access is not None)
                dut.penable_i.value = int(access is not None and cycle > access.setup)
                dut.pwrite_i.value = int(access is not None and access.value is not None)
                dut.paddr_i.value = int(access.address) if access is not None else 0
                dut.pwdata_i.value = int(access.value or 0) if access is not None else 0

                await FallingEdge(dut.clk_i)
                levels.append(int(dut.irq_o.value))
                if access is None or cycle == access.setup:
                    continue
                ready = int(dut.pready_o.value)
                assert ready == (cycle == access.ready), (
                    f"pready_o {ready} in cycle {cycle} of the access to {int(access.address):#05x} set up in {access.setup}"
                )
                if ready:
                    access.data = int(dut.prdata_o.value)
                    access.error = bool(int(dut.pslverr_o.value))
            assert cycles > max(phases, default=-1), "schedule ends inside an access"
        return levels

    async def pop_checked(self):
        cpl0, cpl1 = await self.pop_completion()
        self.check_status(cpl0, cpl1)


# irq_o in cycle n + 1 is the OR of the enabled causes in cycle n, and a command that runs in
# cycle n changes its register from n + 1
def expected_levels(cycles, enable, causes, records, events):
    levels = []
    for cycle in range(cycles):
        levels.append(int(bool(enable & (causes | int(records > 0)))))
        for kind, value in events.get(cycle - 1, ()):
            if kind == "enter":
                records += 1
            elif kind == "pop":
                records -= 1
            elif kind == Reg.IRQ_ENABLE:
                enable = value & IRQ_ALL
            elif kind == Reg.IRQ_STATUS:
                causes &= ~(value & (IRQ_STRAY | IRQ_TBL_DONE))
    return levels


def command_events(accesses):
    events = {}
    for access in accesses:
        if access.value is None:
            continue
        kind = "pop" if access.address == Reg.CPL_POP else access.address
        events.setdefault(access.run, []).append((kind, access.value))
    return events


def compare_levels(what, seen, want, anchors):
    # each mismatch is named against the nearest anchor at or before it, such as X or a write
    if seen == want:
        return
    cycle = next(index for index, (got, wanted) in enumerate(zip(seen, want)) if got != wanted)
    named = [("start", 0)] + [(name, at) for name, at in anchors.items() if at <= cycle]
    name, origin = max(named, key=lambda item: item[1])
    trace = "".join(map(str, seen))
    wanted = "".join(map(str, want))
    raise AssertionError(
        f"{what}: irq_o {seen[cycle]} in cycle {name}{cycle - origin:+d}, expected {want[cycle]} "
        f"(seen {trace}, expected {wanted} from cycle 0, anchors {anchors})"
    )


def first_high(levels):
    return next((cycle for cycle, level in enumerate(levels) if level), None)


async def bench(dut, name):
    tb = IrqBench(dut, name)
    await tb.reset()
    tb.start_packet_checks()
    await tb.load_random_table(0, LENGTH)
    await tb.write(Reg.IRQ_STATUS, IRQ_TBL_DONE)
    return tb


async def push_loading(tb):
    # with no packet sent the input stage takes the job and waits for it
    job = tb.new_job(LENGTH, iter_cap=2)
    await tb.push(job)
    await ClockCycles(tb.dut.clk_i, 40)
    assert tb.model.state_of(job.tag) == "loading", f"{describe(job)} is {tb.model.state_of(job.tag)} in the model"
    return job


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def cpl_rise_and_fall(dut):
    tb = await bench(dut, "cpl_rise_and_fall")
    await tb.enable_irq(IRQ_CPL)
    first = await push_loading(tb)
    second = tb.new_job(LENGTH, iter_cap=2)
    await tb.push(second)
    await ClockCycles(dut.clk_i, 8)
    assert tb.model.state_of(second.tag) == "queued", f"{describe(second)} is {tb.model.state_of(second.tag)} in the model"
    assert not int(dut.irq_o.value), "irq_o high with the completion queue empty"

    # abort of the queued job, so its record enters the empty queue in X = t + 1
    abort = Access(0, Reg.ABORT, second.tag)
    status = Access(3, Reg.STATUS)
    accesses = [abort, status]
    cycles = 16
    levels = await tb.schedule(accesses, cycles)
    tb.model_abort(second)
    entered = abort.ready + QUEUED_RECORD
    want = expected_levels(cycles, IRQ_CPL, 0, 0, {entered: [("enter", 0)]})
    assert not abort.error, "write to ABORT refused"
    tb.log.info("record in X = %d, irq_o first high in %s, expected X+2", entered, first_high(levels))
    compare_levels("CPL rise after a queued abort", levels, want, {"t": abort.ready, "X": entered})
    assert status.data == 1 << RECORDS_SHIFT | UNFINISHED, (
        f"STATUS reads {status.data:#x} in X{status.run - entered:+d}, expected one record and a job unfinished"
    )

    # the second record enters behind the first while irq_o is high
    tb.hold_level(1)
    block = tb.block(first, 3.0)
    tb.model.input_beats(block.beats)
    tb.model.run()
    tb._take_expectations()
    await tb.send(tb.record(first), block)
    for _ in range(tb.record(first).bound // 32):
        if (await tb.read(Reg.STATUS) >> RECORDS_SHIFT) & 0x1F == 2:
            break
        await ClockCycles(dut.clk_i, 32)
    await tb.expect_reg(Reg.STATUS, 2 << RECORDS_SHIFT)
    tb.check_held("while the second record entered")

    # the first pop leaves a record, the second empties the queue in P
    accesses = [
        Access(0, Reg.CPL0),
        Access(3, Reg.CPL1),
        Access(6, Reg.CPL_POP, 1),
        Access(9, Reg.CPL0),
        Access(12, Reg.CPL1),
        Access(15, Reg.CPL_POP, 1),
    ]
    cycles = 26
    levels = await tb.schedule(accesses, cycles)
    for cpl0, cpl1, pop in (accesses[:3], accesses[3:]):
        assert not pop.error, f"CPL_POP in cycle {pop.run} refused"
        tb.check_status(cpl0.data, cpl1.data)
    events = command_events(accesses)
    want = expected_levels(cycles, IRQ_CPL, 0, 2, events)
    popped = {"start": 0, "first pop": accesses[2].run, "P": accesses[5].run}
    compare_levels("CPL fall after the last pop", levels, want, popped)

    tb.hold_level(0)
    await ClockCycles(dut.clk_i, 20)
    tb.check_held("after the queue emptied")
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def enable_cleared_at_entry(dut):
    tb = await bench(dut, "enable_cleared_at_entry")

    # IRQ_ENABLE is cleared by a write that runs near X, the cycle in which the record of a
    # loading abort enters the empty queue. From X and earlier irq_o never rises.
    for offset in (-1, 0, 1, 2):
        await tb.enable_irq(IRQ_CPL)
        job = await push_loading(tb)
        abort = Access(0, Reg.ABORT, job.tag)
        entered = abort.ready + LOADING_RECORD
        enable = Access(entered + offset - 1, Reg.IRQ_ENABLE, 0)
        status = Access(enable.ready + 2, Reg.STATUS)
        causes = Access(status.ready + 1, Reg.IRQ_STATUS)
        accesses = [abort, enable, status, causes]
        cycles = causes.ready + 8
        levels = await tb.schedule(accesses, cycles)
        tb.model_abort(job)

        events = command_events(accesses)
        events.setdefault(entered, []).append(("enter", 0))
        want = expected_levels(cycles, IRQ_CPL, 0, 0, events)
        anchors = {"t": abort.ready, "X": entered}
        what = f"IRQ_ENABLE cleared in X{offset:+d}"
        tb.log.info("%s: irq_o %s, expected %s", what, "".join(map(str, levels)), "".join(map(str, want)))
        compare_levels(what, levels, want, anchors)
        assert status.data == 1 << RECORDS_SHIFT, f"STATUS reads {status.data:#x} after the loading abort"
        assert causes.data == IRQ_CPL, f"IRQ_STATUS reads {causes.data:#x}, expected CPL alone"

        await tb.pop_checked()
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def enable_and_clear(dut):
    tb = await bench(dut, "enable_and_clear")

    # every cause set: a record of a loading abort, a stray beat and a table load
    job = await push_loading(tb)
    await tb.write(Reg.ABORT, job.tag)
    tb.model_abort(job)
    stray = Beat(0, STRAY_TID, 0, 1)
    await tb.source.send(frame_of([stray]))
    await tb.source.wait()
    tb.model.input_beats([stray])
    await tb.load_random_table(1, LENGTH)
    await ClockCycles(dut.clk_i, 8)
    await tb.expect_reg(Reg.STATUS, 1 << RECORDS_SHIFT)
    await tb.expect_reg(Reg.IRQ_STATUS, IRQ_ALL)
    await tb.expect_reg(Reg.STRAY_COUNT, tb.model.stray_count)
    assert not int(dut.irq_o.value), "irq_o high with every cause masked"

    # one command every six cycles, each followed by idle cycles
    commands = [
        (Reg.IRQ_ENABLE, IRQ_CPL),
        (Reg.IRQ_ENABLE, 0),
        (Reg.IRQ_ENABLE, IRQ_STRAY),
        (Reg.IRQ_STATUS, IRQ_STRAY),
        (Reg.IRQ_ENABLE, IRQ_TBL_DONE | IRQ_CPL),
        (Reg.IRQ_STATUS, IRQ_TBL_DONE | IRQ_CPL),
        (Reg.IRQ_ENABLE, IRQ_TBL_DONE),
        (Reg.IRQ_ENABLE, IRQ_ALL),
        (Reg.CPL0, None),
        (Reg.CPL1, None),
        (Reg.CPL_POP, 1),
        (Reg.IRQ_STATUS, None),
    ]
    accesses = [Access(6 * index, address, value) for index, (address, value) in enumerate(commands)]
    cycles = accesses[-1].ready + 8
    levels = await tb.schedule(accesses, cycles)
    for access in accesses:
        assert not access.error, f"access to {int(access.address):#05x} in cycle {access.run} refused"
    tb.check_status(accesses[8].data, accesses[9].data)
    assert accesses[-1].data == 0, f"IRQ_STATUS reads {accesses[-1].data:#x} after every cause was cleared"

    want = expected_levels(cycles, 0, IRQ_STRAY | IRQ_TBL_DONE, 1, command_events(accesses))
    anchors = {f"W{index}": access.run for index, access in enumerate(accesses)}
    compare_levels("IRQ_ENABLE and IRQ_STATUS writes", levels, want, anchors)
    await tb.finish()


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_irq(parameters):
    run_top(__file__, parameters)
