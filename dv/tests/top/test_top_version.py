import cocotb
import pytest

from dv.tests.top.tb import BUILDS, Reg, Bench, build_id, run_top
from dv.tests.top.test_top_registers import check_reset_values

VERSION = Reg.VERSION
VERSION_VALUE = 1 << 16
UNALIGNED = [0x075, 0x076, 0x077]


@cocotb.test()
async def version_register(dut):
    tb = await Bench.create(dut, "version_register", collect=False)
    await tb.expect_reg(VERSION, VERSION_VALUE)

    # read only, so writes complete without an error and change nothing
    for word in (0xFFFFFFFF, 0x00000000, 0x00020001):
        await tb.write(VERSION, word)
        await tb.expect_reg(VERSION, VERSION_VALUE)
    await check_reset_values(tb)

    # a loaded table 1 gives TBL_LEN1 a value that VERSION cannot alias
    await tb.load_random_table(1, 41)
    await tb.write(VERSION, 0xFFFFFFFF)
    await tb.expect_reg(Reg.TBL_LEN1, 41)
    await tb.expect_reg(VERSION, VERSION_VALUE)

    for address in UNALIGNED:
        await tb.read(address, error=True)
        await tb.write(address, 0xFFFFFFFF, error=True)
        await tb.write(address, 0, error=True)
    await tb.expect_reg(VERSION, VERSION_VALUE)
    await tb.expect_reg(Reg.TBL_LEN1, 41)

    # the value is a constant, so a reset leaves it in place
    await tb.reset()
    await tb.expect_reg(VERSION, VERSION_VALUE)
    await check_reset_values(tb)


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_version(parameters):
    run_top(__file__, parameters)
