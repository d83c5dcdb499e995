import numpy as np

from atd_model import Job, Params, crc_register, decode
from model_blocks import make_block

CRC24A = 0x864CFB


def remainder(message: int, message_bits: int, poly: int, degree: int) -> int:
    value = message << degree
    divisor = poly | (1 << degree)
    for bit in range(message_bits + degree - 1, degree - 1, -1):
        if value >> bit & 1:
            value ^= divisor << (bit - degree)
    return value


def as_int(bits) -> int:
    return int("".join(str(int(b)) for b in bits), 2)


def test_crc24a_matches_polynomial_division():
    rng = np.random.default_rng(4)
    for length in (40, 100, 1000):
        bits = rng.integers(0, 2, length)
        assert crc_register(bits, 24, CRC24A, 0) == remainder(as_int(bits), length, CRC24A, 24)


def test_crc_init_and_ignored_bits():
    rng = np.random.default_rng(5)
    bits = rng.integers(0, 2, 200)
    init = 0x5A5A5A
    # a preset register equals the message with the preset added to its first d bits
    flipped = bits.copy()
    flipped[:24] ^= np.array([(init >> (23 - i)) & 1 for i in range(24)])
    assert crc_register(bits, 24, CRC24A, init) == crc_register(flipped, 24, CRC24A, 0)
    assert crc_register(bits, 24, CRC24A, init | 0xFF000000) == crc_register(bits, 24, CRC24A, init)


def test_appended_crc_passes_and_stops_decoding():
    rng = np.random.default_rng(6)
    data = rng.integers(0, 2, 488)
    check = crc_register(data, 24, CRC24A, 0)
    block = np.concatenate([data, [(check >> (23 - i)) & 1 for i in range(24)]])
    assert crc_register(block, 24, CRC24A, 0) == 0

    job = Job(block_len=512, crc_en=True, crc_degree=24, crc_poly=CRC24A)
    u, pi, _, chan = make_block(job, rng, sigma=0.6, bits=block)
    result = decode(job, chan, pi, Params())
    assert (result.result, result.halves, result.crc_pass) == (0, 3, True)
    assert np.array_equal(result.hard, block)
