import numpy as np
from model_blocks import PUNCTURED

from atd_model import Beat, Job, condition, depuncture, encode, interleaver_random, output_beats, pack_beats, transmitted_bits
from atd_model.stream import unpack_lanes


def test_condition_rounding_and_saturation():
    v = np.array([3, -3, -1, 1, 2, -2, 0, 127, -128, 5])
    y, saturated, erased = condition(v, -1, 8)
    assert list(y) == [2, -1, 0, 1, 1, -1, 0, 64, -64, 3]
    assert (saturated, erased) == (0, 1)

    y, saturated, erased = condition(v, -2, 8)
    assert list(y) == [1, -1, 0, 0, 1, 0, 0, 32, -32, 1]

    y, saturated, erased = condition(v, 0, 5)
    assert list(y) == [3, -3, -1, 1, 2, -2, 0, 15, -15, 5]
    assert saturated == 2

    y, saturated, _ = condition(v, 3, 8)
    assert list(y) == [24, -24, -8, 8, 16, -16, 0, 127, -127, 40]
    assert saturated == 2

    y, saturated, _ = condition(np.array([-128, -127, 127]), 0, 8)
    assert list(y) == [-127, -127, 127]
    assert saturated == 1


def test_beats_carry_lanes_in_order():
    llrs = np.arange(-20, 15)
    beats = pack_beats(llrs, 9)
    assert len(beats) == 3
    assert [(b.tid, b.tuser, b.tlast) for b in beats] == [(9, 1, 0), (9, 0, 0), (9, 0, 1)]
    assert list(unpack_lanes(beats[0].tdata)) == list(range(-20, -4))
    assert beats[0].tdata & 0xFF == (-20) & 0xFF
    assert list(unpack_lanes(beats[2].tdata)[:3]) == [12, 13, 14]
    assert beats[2].tdata >> 24 == 0


def test_depuncture_inverts_the_stream_order():
    rng = np.random.default_rng(1)
    job = Job(block_len=61, **PUNCTURED)
    cw = encode(rng.integers(0, 2, 61), job, interleaver_random(61, rng))
    stream = transmitted_bits(cw, job) + 1
    chan = depuncture(stream, job)
    assert list(chan.x) == list(cw.x + 1)
    assert list(chan.z1[0::2]) == list(cw.z1[0::2] + 1)
    assert not chan.z1[1::2].any()
    assert list(chan.z2[1::2]) == list(cw.z2[1::2] + 1)
    assert not chan.z2[0::2].any()
    assert list(chan.tail) == list(cw.tail + 1)


def test_output_packet_format():
    hard = np.zeros(130, dtype=np.int64)
    hard[[0, 5, 127, 128, 129]] = 1
    soft = np.arange(130) - 65
    beats = output_beats(hard, soft, 3)
    assert len(beats) == 2 + 9
    assert beats[0] == Beat((1 << 0) | (1 << 5) | (1 << 127), 3, 0, 0)
    assert beats[1] == Beat(0b11, 3, 0, 0)
    assert [b.tuser for b in beats] == [0, 0] + [1] * 9
    assert [b.tlast for b in beats] == [0] * 10 + [1]
    assert list(unpack_lanes(beats[2].tdata)) == list(range(-65, -49))
    assert list(unpack_lanes(beats[10].tdata)) == [63, 64] + [0] * 14
    assert output_beats(hard, None, 3)[-1].tlast == 1


def test_depuncture_keeps_real_values():
    job = Job(block_len=40, **PUNCTURED)
    stream = np.linspace(-2.5, 2.5, 96)
    chan = depuncture(stream, job)
    assert chan.x.dtype == np.float64
    assert (chan.x[1], chan.z1[0], chan.z2[1]) == (stream[2], stream[1], stream[3])
    assert list(chan.tail) == list(stream[-16:])
    assert depuncture(np.arange(96), job).x.dtype == np.int64
