import random

import cocotb
import pytest
from cocotb.triggers import ClockCycles

from dv.tests.top.tb import BUILDS, build_id
from dv.tests.top.tb_periph import PeriphBench, Status, beat, crc_appended, field, prep, read_header, run_periph

WATCHDOG_US = 600
LENGTH = 96

DESC0_FIELDS = [
    ("BLOCK_LEN", "block_len"),
    ("TERMINATED", "terminated"),
    ("G0", "g0"),
    ("G1", "g1"),
    ("TABLE_SEL", "table_sel"),
    ("ITER_CAP", "iter_cap"),
    ("ALGORITHM", "algorithm"),
]
DESC1_FIELDS = [
    ("EXT_SCALE", "ext_scale"),
    ("RESCALE", "rescale"),
    ("SOFT_EN", "soft_en"),
    ("STAB_EN", "stab_en"),
    ("CRC_EN", "crc_en"),
    ("CRC_DEGREE", "crc_degree"),
    ("PUNCT_PERIOD_M1", "punct_period"),
    ("TAG", "tag"),
]
CPL0_FIELDS = [
    ("TAG", "tag"),
    ("RESULT", "result"),
    ("LENGTH_ERROR", "length_error"),
    ("HALVES", "halves"),
    ("CONVERGED", "converged"),
    ("CRC_PASS", "crc_pass"),
]
RESULTS = {
    "CONVERGED": Status.CONVERGED,
    "CAP_REACHED": Status.CAP,
    "ABORTED": Status.ABORTED,
    "CONFIG_ERROR": Status.CONFIG_ERROR,
    "TABLE_ERROR": Status.TABLE_ERROR,
}


def offset(header, name):
    return header[f"ATD_{name}_OFFSET"]


def descriptor(header, job):
    words = [0] * header["ATD_DESC_WORDS"]
    for name, attribute in DESC0_FIELDS:
        words[0] |= prep(header, f"ATD_DESC0_{name}", int(getattr(job, attribute)))
    for name, attribute in DESC1_FIELDS:
        value = int(getattr(job, attribute)) - (attribute == "punct_period")
        words[1] |= prep(header, f"ATD_DESC1_{name}", value)
    words[2] = job.punct_mask & 0xFFFFFFFF
    words[3] = prep(header, "ATD_DESC3_PUNCT_MASK_HI", job.punct_mask >> 32)
    words[4] = job.crc_poly
    words[5] = job.crc_init
    return words


class HeaderBench(PeriphBench):
    header = read_header()

    def reg(self, name):
        return offset(self.header, name)

    async def push_words(self, words, error=False):
        for index, word in enumerate(words):
            await self.write(self.reg("DESC0") + 4 * index, word)
        await self.write(self.reg("PUSH"), 1, error=error)

    async def push_job(self, job):
        words = descriptor(self.header, job)
        assert words == job.desc_words(), f"header packs {describe_words(words)}, model {describe_words(job.desc_words())}"
        assert self.model.push(job)
        await self.push_words(words)
        self.pushed.append(job)

    async def status_field(self, name):
        return field(self.header, f"ATD_STATUS_{name}", await self.read(self.reg("STATUS")))


def describe_words(words):
    return " ".join(f"{word:08x}" for word in words)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def header_offsets(dut):
    tb = await HeaderBench.create(dut, "header_offsets", auto_pop=False)
    header = tb.header
    params = tb.params

    # every listed offset answers without PSLVERR
    offsets = {name[4:-7]: value for name, value in header.items() if name.endswith("_OFFSET")}
    assert len(offsets) == 24, f"header lists {len(offsets)} registers"
    for name, address in offsets.items():
        await tb.read(address)

    await tb.expect_reg(tb.reg("ID"), header["ATD_ID_VALUE"])
    await tb.expect_reg(tb.reg("VERSION"), header["ATD_VERSION_VALUE"])
    assert field(header, "ATD_VERSION_MAJOR", header["ATD_VERSION_VALUE"]) == 1
    assert field(header, "ATD_VERSION_MINOR", header["ATD_VERSION_VALUE"]) == 0
    config = await tb.read(tb.reg("CONFIG"))
    assert field(header, "ATD_CONFIG_ENGINES", config) == params.num_engines
    assert field(header, "ATD_CONFIG_WINDOW_LEN", config) == params.window_len
    assert field(header, "ATD_CONFIG_LLR_WIDTH", config) == params.llr_width
    assert 1 << field(header, "ATD_CONFIG_LOG2_MAX_LEN", config) == params.max_block_len

    # staging words read back at DESC0 + 4 i, packed with the header shifts
    rng = random.Random(tb.base_seed)
    for _ in range(4):
        job = tb.job(
            rng.randint(40, params.max_block_len),
            terminated=rng.random() < 0.5,
            g0=rng.randrange(32),
            g1=rng.randrange(32),
            table_sel=rng.randrange(2),
            iter_cap=rng.randrange(16),
            algorithm=rng.randrange(2),
            ext_scale=rng.randrange(32),
            rescale=rng.randint(-4, 3),
            soft_en=rng.random() < 0.5,
            stab_en=rng.random() < 0.5,
            crc_en=rng.random() < 0.5,
            crc_degree=rng.randrange(64),
            punct_period=rng.randint(1, 16),
            punct_mask=rng.getrandbits(48),
            crc_poly=rng.getrandbits(32),
            crc_init=rng.getrandbits(32),
        )
        words = descriptor(header, job)
        assert words == job.desc_words(), f"header packs {describe_words(words)}, model {describe_words(job.desc_words())}"
        for index, word in enumerate(words):
            await tb.write(tb.reg("DESC0") + 4 * index, word)
        for index, word in enumerate(words):
            await tb.expect_reg(tb.reg("DESC0") + 4 * index, word)

    # IRQ_ENABLE holds every cause bit, STRAY_COUNT clears on any write
    await tb.write(tb.reg("IRQ_ENABLE"), header["ATD_IRQ_ALL"])
    await tb.expect_reg(tb.reg("IRQ_ENABLE"), header["ATD_IRQ_ALL"])
    assert header["ATD_IRQ_ALL"] == header["ATD_IRQ_CPL"] | header["ATD_IRQ_STRAY"] | header["ATD_IRQ_TBL_DONE"]
    await tb.write(tb.reg("IRQ_ENABLE"), 0)
    tb.send_idle_strays([beat(0x44, data=1), beat(0x45, tlast=1)])
    await tb.wait_input()
    await tb.expect_reg(tb.reg("STRAY_COUNT"), 2)
    await tb.expect_reg(tb.reg("IRQ_STATUS"), header["ATD_IRQ_STRAY"])
    await tb.write(tb.reg("STRAY_COUNT"), 0x1234)
    await tb.expect_reg(tb.reg("STRAY_COUNT"), 0)
    await tb.write(tb.reg("IRQ_STATUS"), header["ATD_IRQ_STRAY"])
    await tb.expect_reg(tb.reg("IRQ_STATUS"), 0)

    # tables through TBL_OPEN and TBL_DATA packed with the header shifts
    pi = tb.rng("table").permutation(LENGTH - 1)
    sel = 1
    await tb.write(
        tb.reg("TBL_OPEN"),
        prep(header, "ATD_TBL_OPEN_TABLE", sel) | prep(header, "ATD_TBL_OPEN_LENGTH", len(pi)),
    )
    tb.model_table_open(sel)
    padded = list(pi) + [0xFFFF]
    words = [
        prep(header, "ATD_TBL_DATA_EVEN", int(padded[i])) | prep(header, "ATD_TBL_DATA_ODD", int(padded[i + 1]))
        for i in range(0, len(pi), 2)
    ]
    await tb.write_burst(tb.reg("TBL_DATA"), words)
    status = await tb.wait_table(sel)
    tb.model_table(sel, pi)
    mask = header["ATD_TBL_STATUS_FIELD_MASK"]
    assert (status >> header["ATD_TBL_STATUS_VALID_SHIFT"]) & mask == 1 << sel
    assert (status >> header["ATD_TBL_STATUS_LOADING_SHIFT"]) & mask == 0
    assert (status >> header["ATD_TBL_STATUS_ERROR_SHIFT"]) & mask == 0
    assert status == tb.model.tbl_status()
    assert await tb.read(tb.reg("TBL_LEN1")) & header["ATD_TBL_LEN_MASK"] == len(pi)
    assert await tb.read(tb.reg("IRQ_STATUS")) & header["ATD_IRQ_TBL_DONE"]

    # a job on table 1 locks it, as the LOCKED field shows
    job = tb.job(len(pi), table_sel=sel, stab_en=True, soft_en=True)
    await tb.push_job(job)
    status = await tb.read(tb.reg("TBL_STATUS"))
    assert (status >> header["ATD_TBL_STATUS_LOCKED_SHIFT"]) & mask == 1 << sel
    assert await tb.status_field("UNFINISHED") == 1
    tb.send(tb.block_of(job, 2.5))
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def header_results(dut):
    tb = await HeaderBench.create(dut, "header_results", auto_pop=False)
    header = tb.header
    for name, code in RESULTS.items():
        assert header[f"ATD_RESULT_{name}"] == code, f"ATD_RESULT_{name} is {header[f'ATD_RESULT_{name}']}"
    assert header["ATD_EXT_SCALE_ONE"] == 16
    await tb.load_random(0, LENGTH)

    # converged with a passing CRC, cap reached with saturation and a length error
    message = tb.rng("message").integers(0, 2, LENGTH - 24)
    crc = dict(crc_en=True, crc_degree=24, crc_poly=0x864CFB, crc_init=0)
    good = tb.job(LENGTH, soft_en=True, ext_scale=header["ATD_EXT_SCALE_ONE"], **crc)
    await tb.push_job(good)
    tb.send(tb.block_of(good, 3.0, u=crc_appended(message, 24, 0x864CFB, 0)))
    capped = tb.job(LENGTH, iter_cap=1, rescale=3)
    await tb.push_job(capped)
    tb.send(tb.block_of(capped, 1.0)[:-1])

    # configuration error at the smallest K below the limit, then an aborted queued job
    too_short = tb.job(header["ATD_MIN_BLOCK_LEN"] - 1)
    await tb.push_job(too_short)
    blocker, victim, tableless = tb.job(LENGTH), tb.job(LENGTH), tb.job(LENGTH, table_sel=1)
    for item in (blocker, victim, tableless):
        await tb.push_job(item)
    assert await tb.status_field("UNFINISHED") == 1

    # the abort register keeps only its tag bits
    stray_bits = ~header["ATD_ABORT_TAG_MASK"] & 0xFFFFFFFF
    await tb.write(tb.reg("ABORT"), victim.tag | stray_bits)
    tb.model.abort(victim.tag)
    tb.send(tb.block_of(blocker, 3.0))
    await tb.settle()

    seen = {}
    for record in tb.records:
        words = record.words()
        for name, attribute in CPL0_FIELDS:
            assert field(header, f"ATD_CPL0_{name}", words[0]) == int(getattr(record, attribute))
        assert field(header, "ATD_CPL1_SATURATED", words[1]) == record.saturated
        assert field(header, "ATD_CPL1_ERASED", words[1]) == record.erased
        seen.setdefault(field(header, "ATD_CPL0_RESULT", words[0]), record)
    assert sorted(seen) == sorted(RESULTS.values()), f"results seen {sorted(seen)}"
    assert seen[Status.CONVERGED].crc_pass and seen[Status.CAP].saturated and seen[Status.CAP].length_error

    # the failed tag is freed through TAG_RELEASE with its upper bits set
    stray_bits = ~header["ATD_TAG_RELEASE_TAG_MASK"] & 0xFFFFFFFF
    await tb.write(tb.reg("TAG_RELEASE"), too_short.tag | stray_bits)
    tb.model.release(too_short.tag)
    reused = tb.job(LENGTH).replace(tag=too_short.tag)
    await tb.push_job(reused)
    tb.send(tb.block_of(reused, 3.0))
    await tb.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def header_queue_depths(dut):
    tb = await HeaderBench.create(dut, "header_queue_depths", auto_pop=False)
    header = tb.header
    await tb.load_random(0, 40)
    depth = header["ATD_DESC_QUEUE_DEPTH"]

    # descriptor queue: the awaited job plus the depth, one more is refused
    jobs = [tb.job(40, iter_cap=1) for _ in range(depth + 1)]
    for item in jobs:
        await tb.push_job(item)
    assert await tb.status_field("QUEUED") == depth
    refused = tb.job(40)
    assert not tb.model.push(refused)
    await tb.push_words(descriptor(header, refused), error=True)
    assert await tb.status_field("QUEUED") == depth

    # completion queue: the count stops at its depth while later records wait
    for item in jobs:
        tb.send(tb.block_of(item, 3.0))
    for _ in range(400):
        if await tb.status_field("CPL_COUNT") == header["ATD_CPL_QUEUE_DEPTH"]:
            break
        await ClockCycles(dut.clk_i, 100)
    assert await tb.status_field("CPL_COUNT") == header["ATD_CPL_QUEUE_DEPTH"]
    assert await tb.status_field("UNFINISHED") == 1
    await tb.finish()


@pytest.mark.parametrize("parameters", BUILDS, ids=build_id)
def test_top_header(parameters):
    run_periph(__file__, parameters)
