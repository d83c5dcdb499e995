import cocotb
import pytest

from dv.tests.top.tb import BUILDS, build_id, mask_of
from dv.tests.top.tb_periph import CONFIG_ERROR, TABLE_ERROR, PeriphBench, Reg, config_error, run_periph

LENGTH = 64
WATCHDOG_US = 600

VALID = (1, 2)
LOADING = (4, 8)
LOCKED = (16, 32)
ERROR = (64, 128)


async def bench(dut, name, tables=(0,), **options):
    tb = await PeriphBench.create(dut, name, **options)
    for sel in tables:
        await tb.load_random(sel, LENGTH)
    return tb


def good_job(tb, **fields):
    fields.setdefault("stab_en", True)
    fields.setdefault("soft_en", True)
    fields.setdefault("iter_cap", 4)
    return tb.job(LENGTH, **fields)


async def expect_table_status(tb, extra=0, clear=0):
    expected = (tb.model.tbl_status() | extra) & ~clear
    await tb.expect_reg(Reg.TBL_STATUS, expected)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def configuration_errors(dut):
    tb = await bench(dut, "configuration_errors")
    limit = tb.params.max_block_len
    cases = {
        "K 39": dict(block_len=39),
        "K past MAX_BLOCK_LEN": dict(block_len=limit + 1),
        "K 0x7fff": dict(block_len=0x7FFF),
        "g0 without bit 0": dict(g0=0b10010),
        "g0 without bit 4": dict(g0=0b00011),
        "nothing kept in the period": dict(punct_period=3, punct_mask=mask_of([0, 0, 0, 7, 7, 7])),
        "empty mask": dict(punct_mask=0),
        "scale 0": dict(ext_scale=0),
        "scale 17": dict(ext_scale=17),
        "cap 0": dict(iter_cap=0),
        "rescale -4": dict(rescale=-4),
        "CRC degree 7": dict(crc_en=True, crc_degree=7),
        "CRC degree 33": dict(crc_en=True, crc_degree=33),
    }

    # each error sits between two good jobs and completes in its turn
    bad = []
    for index, (name, fields) in enumerate(cases.items()):
        item = good_job(tb, terminated=index % 2 == 0).replace(**fields)
        assert config_error(item, tb.params), f"model takes '{name}' as a good job"
        await tb.submit_job(good_job(tb, terminated=index % 2 == 1), 2.5)
        await tb.push(item)
        bad.append(item)
        if index % 4 == 3:
            await tb.settle()
    await tb.submit_job(good_job(tb), 2.5)
    await tb.finish()
    for item in bad:
        record = tb.record_of(item.tag)
        assert record.result == CONFIG_ERROR and record.halves == 0

    # legal corner values are not errors
    corners = [
        dict(crc_en=False, crc_degree=7),
        dict(crc_en=True, crc_degree=8),
        dict(crc_en=True, crc_degree=32),
        dict(ext_scale=16, rescale=-3),
        dict(ext_scale=1, rescale=3, iter_cap=15),
        dict(g0=0b11111, punct_period=16, punct_mask=1 << 45),
    ]
    for fields in corners:
        item = good_job(tb, iter_cap=2).replace(**fields)
        assert not config_error(item, tb.params)
        await tb.submit_job(item, 2.0)
    await tb.finish()

    # every failed tag stays reserved until released
    for item in bad[:3]:
        await tb.push(good_job(tb).replace(tag=item.tag), refused=True)
        await tb.release(item.tag)
        await tb.submit_job(good_job(tb).replace(tag=item.tag), 2.5)
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def table_errors(dut):
    tb = await bench(dut, "table_errors")

    # table 1 never loaded, and table 0 of the wrong length
    await tb.submit_job(good_job(tb), 2.5)
    never = good_job(tb, table_sel=1)
    await tb.push(never)
    short = tb.job(LENGTH + 16, stab_en=True)
    await tb.push(short)
    await tb.submit_job(good_job(tb), 2.5)
    await tb.finish()
    assert tb.record_of(never.tag).result == TABLE_ERROR
    assert tb.record_of(short.tag).result == TABLE_ERROR

    # a job taken while its table is loading
    pi = tb.rng("loading").permutation(LENGTH)
    await tb.open_table(1, LENGTH)
    await tb.table_data(pi[: LENGTH // 2])
    await expect_table_status(tb, extra=LOADING[1])
    loading = good_job(tb, table_sel=1)
    await tb.push(loading)
    assert (await tb.wait_record(loading.tag)).result == TABLE_ERROR
    await tb.table_data(pi[LENGTH // 2 :])
    await tb.wait_table(1)
    tb.model_table(1, pi)
    await expect_table_status(tb)
    await tb.submit_job(good_job(tb, table_sel=1), 2.5)
    await tb.finish()

    # loads that close invalid: a value out of range, a value twice
    for name, broken in [("out of range", LENGTH), ("repeated", int(pi[5]))]:
        values = pi.copy()
        values[17] = broken
        await tb.open_table(1, LENGTH)
        await tb.table_data(values)
        await tb.wait_table(1)
        tb.model_table(1, values)
        await expect_table_status(tb)
        assert tb.model.tables[1].error, f"model takes the {name} table as valid"
        invalid = good_job(tb, table_sel=1)
        await tb.push(invalid)
        await tb.submit_job(good_job(tb), 2.5)
        await tb.finish()
        assert tb.record_of(invalid.tag).result == TABLE_ERROR


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def table_lock(dut):
    tb = await bench(dut, "table_lock", tables=(0, 1))

    # a waiting job and a queued job both lock their table
    first, second = good_job(tb), good_job(tb, table_sel=1)
    await tb.push(first)
    await tb.push(second)
    await expect_table_status(tb)
    assert tb.model.tbl_status() & (LOCKED[0] | LOCKED[1]) == LOCKED[0] | LOCKED[1]
    for sel in (0, 1):
        await tb.write(Reg.TBL_OPEN, sel | LENGTH << 16, error=True)
    await tb.expect_reg(Reg.TBL_STATUS, VALID[0] | VALID[1] | LOCKED[0] | LOCKED[1])

    # table 1 is reloaded while jobs keep decoding on table 0
    tb.send(tb.block_of(first, 2.5))
    tb.send(tb.block_of(second, 2.5))
    await tb.wait_record(second.tag)
    runners = [await tb.submit_job(good_job(tb, iter_cap=8), 1.0) for _ in range(3)]
    await tb.load_random(1, LENGTH + 36)
    await expect_table_status(tb)
    await tb.submit_job(tb.job(LENGTH + 36, table_sel=1, stab_en=True), 2.5)
    await tb.finish()
    assert all(tb.record_of(item.tag) is not None for item in runners)
    await expect_table_status(tb)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def table_load_abandoned(dut):
    tb = await bench(dut, "table_load_abandoned", tables=(0,))
    pi = tb.rng("abandoned").permutation(LENGTH)

    # opening table 1 abandons the load of table 0, which is left invalid with its error flag
    await tb.open_table(0, LENGTH)
    await tb.table_data(pi[:10])
    await tb.open_table(1, LENGTH)
    tb.model.tables[0].error = True
    await expect_table_status(tb, extra=LOADING[1])
    await tb.table_data(pi)
    await tb.wait_table(1)
    tb.model_table(1, pi)
    await expect_table_status(tb)

    # a TBL_DATA past the last entry, or with no load open, is refused
    await tb.write(Reg.TBL_DATA, 0x00010000, error=True)
    await tb.open_table(0, 41)
    values = tb.rng("odd").permutation(41)
    await tb.table_data(values)
    await tb.write(Reg.TBL_DATA, 0x00030002, error=True)
    await tb.wait_table(0)
    tb.model_table(0, values)
    await expect_table_status(tb)
    await tb.expect_reg(Reg.TBL_LEN0, 41)
    await tb.expect_reg(Reg.TBL_LEN1, LENGTH)
    await tb.write(Reg.TBL_DATA, 0x00030002, error=True)

    # both tables decode after the abandoned load, and table 1 reloads
    await tb.submit_job(good_job(tb, table_sel=1), 2.5)
    await tb.submit_job(tb.job(41, stab_en=True, soft_en=True), 2.5)
    await tb.finish()
    await tb.load_random(1, 100)
    await tb.submit_job(tb.job(100, table_sel=1, stab_en=True), 2.5)
    await tb.finish()
    await expect_table_status(tb)


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_errors(parameters):
    run_periph(__file__, parameters)
