import numpy as np
import pytest
from model_blocks import make_block

from atd_model import (
    AtdModel,
    Beat,
    Job,
    Params,
    Status,
    condition,
    config_error,
    crc_register,
    decode,
    depuncture,
    llr_count,
    output_beats,
    pack_beats,
)

PARAMS = Params()
LENGTH = 200


@pytest.fixture
def rng():
    return np.random.default_rng(2024)


@pytest.fixture
def model(rng):
    top = AtdModel(PARAMS)
    top.pi = np.asarray(rng.permutation(LENGTH))
    assert top.load_table(0, top.pi)
    return top


def stimulus(model, rng, tag, sigma=0.6, **fields):
    job = Job(block_len=LENGTH, tag=tag, stab_en=True, iter_cap=3, **fields)
    u, _, v, _ = make_block(job, rng, sigma=sigma, pi=model.pi)
    return job, u, v


def expected(job, v, pi, fill=0):
    received = v[: len(v) - fill] if fill else v
    y, saturated, erased = condition(received, job.rescale, PARAMS.llr_width)
    y = np.concatenate([y, np.zeros(fill, dtype=np.int64)])
    result = decode(job, depuncture(y, job), pi, PARAMS)
    return result, saturated, erased + fill


def status_of(model, index):
    return Status.from_words(*model.expected_status[index])


def test_normal_job_status_and_packet(model, rng):
    job, u, v = stimulus(model, rng, 5, soft_en=True, rescale=1)
    v[3] = 0
    assert model.push(job)
    model.input_beats(pack_beats(v, 5))
    model.run()
    result, saturated, erased = expected(job, v, model.pi)
    assert saturated > 0 and erased >= 1
    assert model.expected_status == [
        Status(5, result.result, False, result.halves, False, saturated, erased).words()
    ]
    assert model.expected_packets == [output_beats(result.hard, result.soft, 5)]
    assert np.array_equal(result.hard, u)
    assert model.stray_count == 0


def test_lost_tlast_drains_to_the_next_tlast(model, rng):
    first, _, v1 = stimulus(model, rng, 1)
    second, _, v2 = stimulus(model, rng, 2)
    assert model.push(first) and model.push(second)
    beats = pack_beats(v1, 1)
    beats[-1] = Beat(beats[-1].tdata, 1, 0, 0)
    model.input_beats(beats + [Beat(0, 1, 0, 0), Beat(0, 9, 0, 1)] + pack_beats(v2, 2))
    model.run()
    assert model.stray_count == 2
    one, two = status_of(model, 0), status_of(model, 1)
    assert (one.tag, one.length_error, two.tag, two.length_error) == (1, True, 2, False)
    assert model.expected_packets[0] == output_beats(expected(first, v1, model.pi)[0].hard, None, 1)
    assert model.expected_packets[1] == output_beats(expected(second, v2, model.pi)[0].hard, None, 2)


def test_lost_tlast_followed_by_a_first_beat(model, rng):
    first, _, v1 = stimulus(model, rng, 1)
    second, _, v2 = stimulus(model, rng, 2)
    assert model.push(first) and model.push(second)
    beats = pack_beats(v1, 1)
    beats[-1] = Beat(beats[-1].tdata, 1, 0, 0)
    model.input_beats(beats + pack_beats(v2, 2))
    model.run()
    assert model.stray_count == 0
    assert [status_of(model, i).length_error for i in (0, 1)] == [True, False]


def test_early_tlast_fills_erasures(model, rng):
    job, _, v = stimulus(model, rng, 3, sigma=0.4)
    count = llr_count(job)
    assert model.push(job)
    beats = pack_beats(v, 3)[:-3]
    beats[-1] = Beat(beats[-1].tdata, 3, 0, 1)
    model.input_beats(beats)
    model.run()
    fill = count - 16 * len(beats)
    result, saturated, erased = expected(job, v, model.pi, fill=fill)
    status = status_of(model, 0)
    assert status == Status(3, result.result, True, result.halves, False, saturated, erased)
    assert status.erased >= fill
    assert model.expected_packets == [output_beats(result.hard, None, 3)]


def test_first_beat_ends_a_packet_early(model, rng):
    first, _, v1 = stimulus(model, rng, 1)
    second, _, v2 = stimulus(model, rng, 2)
    assert model.push(first) and model.push(second)
    beats = pack_beats(v1, 1)
    model.input_beats(beats[:5] + pack_beats(v2, 2))
    model.run()
    fill = llr_count(first) - 80
    assert status_of(model, 0).erased == expected(first, v1, model.pi, fill=fill)[2]
    assert [status_of(model, i).length_error for i in (0, 1)] == [True, False]
    assert model.stray_count == 0


def test_lost_packet_loads_an_erased_block(model, rng):
    first, _, _ = stimulus(model, rng, 1)
    second, u2, v2 = stimulus(model, rng, 2)
    assert model.push(first) and model.push(second)
    model.input_beats(pack_beats(v2, 2))
    model.run()
    lost, good = status_of(model, 0), status_of(model, 1)
    assert lost == Status(1, Status.CAP, True, 7, False, 0, llr_count(first))
    assert len(model.expected_packets[0]) == 2 and not any(b.tdata for b in model.expected_packets[0])
    assert (good.result, good.length_error) == (Status.CONVERGED, False)
    assert model.expected_packets[1] == output_beats(u2, None, 2)


def test_stray_beats_are_counted_and_skipped(model, rng):
    job, u, v = stimulus(model, rng, 4)
    assert model.push(job)
    beats = pack_beats(v, 4)
    noise = [Beat(123, 77, 1, 0), Beat(5, 4, 0, 0), Beat(6, 77, 0, 1)]
    model.input_beats(noise + beats[:2] + [Beat(7, 8, 0, 0)] + beats[2:])
    model.run()
    assert model.stray_count == 4
    assert model.irq_stray
    assert status_of(model, 0).length_error is False
    assert model.expected_packets == [output_beats(u, None, 4)]


def test_config_error_completes_in_turn_and_reserves_its_tag(model, rng):
    good, _, v = stimulus(model, rng, 1)
    bad = Job(block_len=LENGTH, tag=2, ext_scale=0)
    assert config_error(bad, PARAMS)
    assert model.push(good) and model.push(bad)
    model.input_beats(pack_beats(v, 1))
    assert model.expected_status == []
    model.run()
    assert [status_of(model, i).tag for i in (0, 1)] == [1, 2]
    assert status_of(model, 1) == Status(2, Status.CONFIG_ERROR)
    assert [len(packet) > 0 for packet in model.expected_packets] == [True, False]

    # the discarded packet of the failed job ends the reservation once a job is waiting
    assert not model.push(bad.replace(ext_scale=16))
    model.input_beats([Beat(0, 2, 1, 0), Beat(0, 2, 0, 1)])
    assert model.stray_count == 0
    assert model.push(Job(block_len=LENGTH, tag=3))
    assert model.stray_count == 2
    assert model.push(bad.replace(ext_scale=16))


def test_idle_stage_can_discard_instead_of_holding(rng):
    model = AtdModel(PARAMS, hold_when_idle=False)
    assert model.push(Job(block_len=LENGTH, tag=2, iter_cap=0))
    model.input_beats([Beat(0, 2, 1, 0), Beat(0, 2, 0, 1)])
    assert model.stray_count == 2
    assert model.reserved == set()


def test_tag_release_and_table_error(model, rng):
    wrong = Job(block_len=LENGTH + 1, tag=6)
    assert model.push(wrong)
    model.run()
    assert status_of(model, 0) == Status(6, Status.TABLE_ERROR)
    assert not model.push(wrong.replace(block_len=LENGTH))
    model.release(6)
    assert model.push(wrong.replace(block_len=LENGTH))
    assert not model.push(wrong.replace(block_len=LENGTH))


def test_abort_of_queued_and_loading_jobs(model, rng):
    first, _, v1 = stimulus(model, rng, 1)
    second, _, v2 = stimulus(model, rng, 2)
    third, _, v3 = stimulus(model, rng, 3)
    assert model.push(first) and model.push(second) and model.push(third)
    model.abort(2)
    assert model.expected_status == [Status(2, Status.ABORTED).words()]

    model.input_beats(pack_beats(v1, 1)[:2])
    model.abort(1)
    received = v1[:32]
    _, saturated, erased = condition(received, 0, 8)
    assert status_of(model, 1) == Status(1, Status.ABORTED, False, 0, False, saturated, erased)

    model.input_beats(pack_beats(v1, 1)[2:] + pack_beats(v2, 2) + pack_beats(v3, 3))
    model.run()
    assert status_of(model, 2).tag == 3 and status_of(model, 2).result == Status.CONVERGED
    assert model.reserved == set()
    assert model.stray_count == len(pack_beats(v1, 1)) - 2 + len(pack_beats(v2, 2))


def test_abort_during_decoding_sends_no_packet(model, rng):
    job, _, v = stimulus(model, rng, 1)
    assert model.push(job)
    model.input_beats(pack_beats(v, 1))
    model.abort(1, halves=2)
    model.run()
    assert status_of(model, 0).result == Status.ABORTED and status_of(model, 0).halves == 2
    assert model.expected_packets == [[]]
    assert model.push(job)


def test_push_refusals(model):
    jobs = [Job(block_len=LENGTH, tag=tag) for tag in range(18)]
    assert all(model.push(job) for job in jobs[:17])
    assert not model.push(jobs[17])
    assert not model.push(jobs[3].replace(block_len=300))


def test_table_load_rules(model):
    assert not model.load_table(1, np.arange(39))
    assert not model.load_table(1, np.arange(PARAMS.max_block_len + 1))
    assert model.load_table(1, np.array([0] * 40))
    assert model.tbl_status() == 0b10_00_00_01
    assert model.load_table(1, np.arange(1, 41))
    assert model.tbl_status() == 0b10_00_00_01
    assert model.load_table(1, np.arange(40)[::-1])
    assert model.tbl_status() == 0b00_00_00_11
    assert model.push(Job(block_len=40, table_sel=1, tag=1))
    assert model.tbl_status() == 0b00_10_00_11
    assert not model.load_table(1, np.arange(40))
    assert model.load_table(0, np.arange(40))


def test_held_beats_wait_for_a_push(model, rng):
    job, u, v = stimulus(model, rng, 8)
    model.input_beats(pack_beats(v, 8))
    assert model.stray_count == 0
    assert model.push(job)
    model.run()
    assert model.expected_packets == [output_beats(u, None, 8)]


def test_status_word_packing():
    status = Status(0xAB, Status.CAP, True, 13, True, 0x1234, 0xBEEF)
    assert status.words() == (0xAB | 1 << 8 | 1 << 11 | 13 << 12 | 1 << 18, 0xBEEF1234)
    assert Status(7, Status.CONVERGED, halves=5).words() == (7 | 5 << 12 | 1 << 17, 0)
    assert Status(1, Status.TABLE_ERROR).words() == (1 | 4 << 8, 0)
    assert Status.from_words(*status.words()) == status


def test_descriptor_words():
    job = Job(
        block_len=6144, terminated=True, g0=0b11001, g1=0b10111, table_sel=1, iter_cap=8, algorithm=1,
        ext_scale=11, rescale=-3, soft_en=True, stab_en=False, crc_en=True, crc_degree=24,
        punct_period=16, punct_mask=0xABCD_1234_5678, crc_poly=0x864CFB, crc_init=0x123, tag=0x5C,
    )
    words = job.desc_words()
    assert words == [
        6144 | 1 << 15 | 0b11001 << 16 | 0b10111 << 21 | 1 << 26 | 8 << 27 | 1 << 31,
        11 | 0b101 << 5 | 1 << 8 | 1 << 10 | 24 << 11 | 15 << 17 | 0x5C << 24,
        0x1234_5678,
        0xABCD,
        0x864CFB,
        0x123,
    ]
    assert Job.from_words(words) == job


def test_configuration_errors():
    good = Job(block_len=40)
    assert not config_error(good, PARAMS)
    for change in [
        dict(block_len=39), dict(block_len=16385), dict(g0=0b10010), dict(g0=0b00011), dict(punct_mask=0b111000),
        dict(ext_scale=0), dict(ext_scale=17), dict(iter_cap=0), dict(rescale=-4), dict(crc_en=True, crc_degree=7),
        dict(crc_en=True, crc_degree=33),
    ]:
        assert config_error(good.replace(**change), PARAMS), change
    assert not config_error(good.replace(crc_degree=7), PARAMS)
    assert not config_error(good.replace(punct_period=2, punct_mask=0b111000), PARAMS)
    assert config_error(good.replace(block_len=1024), Params(max_block_len=512))


def test_abort_of_a_loaded_job_completes_at_once(model, rng):
    first, _, v1 = stimulus(model, rng, 1)
    second, _, v2 = stimulus(model, rng, 2, sigma=0.4)
    assert model.push(first) and model.push(second)
    beats = pack_beats(v2, 2)[:-2]
    beats[-1] = Beat(beats[-1].tdata, 2, 0, 1)
    model.input_beats(pack_beats(v1, 1) + beats)
    model.abort(2)

    fill = llr_count(second) - 16 * len(beats)
    _, saturated, erased = expected(second, v2, model.pi, fill=fill)
    assert model.expected_status == [Status(2, Status.ABORTED, True, 0, False, saturated, erased).words()]
    assert model.expected_packets == [[]]
    assert model.reserved == set()

    model.run()
    assert [status_of(model, i).tag for i in (0, 1)] == [2, 1]
    assert model.expected_packets[1] == output_beats(expected(first, v1, model.pi)[0].hard, None, 1)
    assert model.push(second)


def test_abort_after_the_last_half_has_no_effect(model, rng):
    job, u, v = stimulus(model, rng, 1)
    assert model.push(job)
    model.input_beats(pack_beats(v, 1))
    result = expected(job, v, model.pi)[0]
    model.abort(1, halves=result.halves)
    model.abort(1)
    model.run()
    assert status_of(model, 0).result == Status.CONVERGED
    assert status_of(model, 0).halves == result.halves
    assert model.expected_packets == [output_beats(u, None, 1)]


def test_crc_pass_is_clear_for_aborted_and_failed_jobs(model, rng):
    crc = dict(crc_en=True, crc_degree=8, crc_poly=0x07)
    data = rng.integers(0, 2, LENGTH - 8)
    check = crc_register(data, 8, 0x07, 0)
    bits = np.concatenate([data, [(check >> (7 - i)) & 1 for i in range(8)]])

    blocks = []
    for tag in (1, 2, 3):
        job = Job(block_len=LENGTH, tag=tag, iter_cap=3, **crc)
        blocks.append((job, make_block(job, rng, sigma=0.6, bits=bits, pi=model.pi)[2]))
        assert model.push(job)
    assert model.push(Job(block_len=LENGTH + 1, tag=4, **crc))
    for job, v in blocks:
        model.input_beats(pack_beats(v, job.tag))
    model.abort(2)
    model.abort(3, halves=2)
    model.abort(4)
    model.run()

    statuses = {status.tag: status for status in model.completed}
    assert (statuses[1].result, statuses[1].crc_pass) == (Status.CONVERGED, True)
    assert expected(blocks[2][0], blocks[2][1], model.pi)[0].crc_pass
    assert [statuses[tag].result for tag in (2, 3, 4)] == [Status.ABORTED, Status.ABORTED, Status.TABLE_ERROR]
    assert not any(statuses[tag].crc_pass for tag in (2, 3, 4))


def test_claim_matches_records_by_tag(model, rng):
    first, _, v1 = stimulus(model, rng, 1)
    second, _, v2 = stimulus(model, rng, 2)
    third, _, v3 = stimulus(model, rng, 3)
    assert model.push(first) and model.push(second) and model.push(third)
    model.input_beats(pack_beats(v1, 1) + pack_beats(v2, 2) + pack_beats(v3, 3))
    model.abort(2)
    model.run()
    assert [status.tag for status in model.completed] == [2, 1, 3]

    # records seen in another order are still found by tag
    assert model.unclaimed_count() == 3
    for tag in (1, 2, 3):
        claimed = model.claim(tag)
        assert claimed.status.tag == tag
        assert claimed.words == model.expected_status[[2, 1, 3].index(tag)]
        assert claimed.packet == model.expected_packets[[2, 1, 3].index(tag)]
    assert model.claim(1) is None
    assert model.unclaimed_count() == 0

    # a reused tag is claimed in push order
    assert model.push(first)
    model.abort(1)
    model.release(1)
    assert model.push(first.replace(rescale=1))
    model.input_beats(pack_beats(v1, 1))
    model.run()
    assert model.claim(1).status.result == Status.ABORTED
    assert model.claim(1).status.result == Status.CONVERGED
    assert model.claim(1) is None


def test_reserved_descriptor_bits_are_ignored():
    job = Job(block_len=300, tag=9, crc_en=True, crc_degree=16, punct_period=3, punct_mask=0x1FF)
    words = job.desc_words()
    words[1] |= 0b111 << 21
    words[3] |= 0xFFFF << 16
    seen = Job.from_words(words)
    assert seen == job
    assert not config_error(seen, PARAMS)

    model = AtdModel(PARAMS)
    assert model.load_table(0, np.arange(300))
    assert model.push(seen)
    model.run()
    assert model.expected_status == []
    assert model.loading.job == job


# channel buffers


def three_jobs(model, rng):
    blocks = [stimulus(model, rng, tag) for tag in (1, 2, 3)]
    for job, _, _ in blocks:
        assert model.push(job)
    return blocks


def test_third_job_waits_for_a_channel_buffer(model, rng):
    blocks = three_jobs(model, rng)
    model.input_beats(pack_beats(blocks[0][2], 1) + pack_beats(blocks[1][2], 2))
    assert [model.state_of(tag) for tag in (1, 2, 3)] == ["loaded", "loaded", "waiting"]
    assert model.buffers_in_use() == 2

    # the first beat is held while the job waits, a beat that continues no packet is a stray
    model.input_beats([Beat(0, 3, 0, 0)] + pack_beats(blocks[2][2], 3))
    assert model.stray_count == 1
    assert len(model.backlog) == len(pack_beats(blocks[2][2], 3))

    model.run(until=1)
    assert model.state_of(3) == "loaded" and not model.backlog
    model.run()
    statuses = {status.tag: status for status in model.completed}
    assert all(statuses[tag].result == Status.CONVERGED for tag in (1, 2, 3))
    assert model.expected_packets[2] == output_beats(blocks[2][1], None, 3)


def test_abort_of_a_job_waiting_for_a_buffer(model, rng):
    blocks = three_jobs(model, rng)
    late = pack_beats(blocks[2][2], 3)
    model.input_beats(pack_beats(blocks[0][2], 1) + pack_beats(blocks[1][2], 2) + late)
    model.abort(3)

    # it took no input, so it reports no counts and keeps its tag until its TLAST beat
    assert status_of(model, 0) == Status(3, Status.ABORTED)
    assert model.reserved == {3}
    assert len(model.backlog) == len(late)
    fourth, _, v4 = stimulus(model, rng, 4)
    assert model.push(fourth)
    assert model.state_of(4) == "waiting" and model.stray_count == 0

    # the next job to get a buffer finds the late packet, which ends the reservation
    model.input_beats(pack_beats(v4, 4))
    model.run(until=1)
    assert model.reserved == set() and model.stray_count == len(late)
    assert model.state_of(4) == "loaded"
    model.run()
    assert [status.tag for status in model.completed] == [3, 1, 2, 4]


def test_abort_of_a_loaded_job_frees_its_buffer(model, rng):
    blocks = three_jobs(model, rng)
    model.input_beats(pack_beats(blocks[0][2], 1) + pack_beats(blocks[1][2], 2) + pack_beats(blocks[2][2], 3))
    assert model.state_of(3) == "waiting"
    model.abort(2)
    assert model.state_of(3) == "loaded" and not model.backlog
    model.run()
    assert [status.tag for status in model.completed] == [2, 1, 3]


def test_next_job_is_taken_while_no_buffer_is_free(model, rng):
    blocks = three_jobs(model, rng)
    assert model.push(Job(block_len=LENGTH + 1, tag=4))
    assert model.push(Job(block_len=LENGTH, tag=5, iter_cap=0))
    for job, _, v in blocks:
        model.input_beats(pack_beats(v, job.tag))
    assert model.state_of(3) == "waiting" and model.state_of(4) == "queued"

    # the table check and the configuration check happen when the input stage takes a job
    model.run(until=1)
    assert model.state_of(4) == "failed" and model.state_of(5) == "failed"
    assert model.reserved == {4, 5}
    model.run()
    assert [status.result for status in model.completed] == [
        Status.CONVERGED, Status.CONVERGED, Status.CONVERGED, Status.TABLE_ERROR, Status.CONFIG_ERROR
    ]


def test_queue_fills_behind_a_job_waiting_for_a_buffer(model, rng):
    blocks = three_jobs(model, rng)
    for job, _, v in blocks:
        model.input_beats(pack_beats(v, job.tag))
    jobs = [Job(block_len=LENGTH, tag=tag) for tag in range(10, 27)]
    assert all(model.push(job) for job in jobs[:16])
    assert not model.push(jobs[16])
    model.run(until=1)
    assert model.push(jobs[16])


def test_first_beat_of_a_later_job_is_held_during_a_buffer_wait(model, rng):
    blocks = three_jobs(model, rng)
    fourth, _, v4 = stimulus(model, rng, 4)
    assert model.push(fourth)
    model.input_beats(pack_beats(blocks[0][2], 1) + pack_beats(blocks[1][2], 2) + pack_beats(v4, 4))

    # only when the buffer frees does the beat show that the packet of tag 3 was lost
    assert model.state_of(3) == "waiting" and model.stray_count == 0
    model.run()
    statuses = {status.tag: status for status in model.completed}
    assert statuses[3].length_error and statuses[3].erased == llr_count(blocks[2][0])
    assert statuses[4].result == Status.CONVERGED and not statuses[4].length_error


def test_fork_is_independent(model, rng):
    blocks = three_jobs(model, rng)
    model.input_beats(pack_beats(blocks[0][2], 1)[:3])
    other = model.fork()
    other.input_beats(pack_beats(blocks[0][2], 1)[3:])
    other.abort(2)
    assert model.state_of(1) == "loading" and model.state_of(2) == "queued"
    assert len(model.loading.values) == 48 and not model.completed
    assert other.state_of(1) == "loaded" and other.state_of(2) is None and other.completed
