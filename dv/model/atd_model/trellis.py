from dataclasses import dataclass
from functools import lru_cache

import numpy as np

STATES = 16
METRIC_BITS = 14
METRIC_MASK = (1 << METRIC_BITS) - 1
METRIC_HALF = 1 << (METRIC_BITS - 1)
UNREACHED = -1024

CORR_LOG = (3, 2, 2, 2, 1, 1, 1, 1, 1, 0, 0, 0, 0, 0, 0, 0)
CORR_MAXLOG = (0,) * 16

KNOWN_START = np.array([0] + [UNREACHED] * (STATES - 1), dtype=np.int64)
UNIFORM = np.zeros(STATES, dtype=np.int64)


def parity(value: int) -> int:
    return bin(value).count("1") & 1


def wrap(value):
    return ((value + METRIC_HALF) & METRIC_MASK) - METRIC_HALF


def sat(value, bits: int):
    limit = (1 << (bits - 1)) - 1
    if isinstance(value, np.ndarray):
        return np.clip(value, -limit, limit)
    return min(max(int(value), -limit), limit)


def corr_table(algorithm: int) -> tuple:
    return CORR_MAXLOG if algorithm else CORR_LOG


def maxstar(p: int, q: int, algorithm: int = 0) -> int:
    difference = wrap(p - q)
    larger = p if difference >= 0 else q
    return wrap(larger + corr_table(algorithm)[min(abs(difference), 15)])


@lru_cache(maxsize=4)
def corr_by_residue(algorithm: int) -> np.ndarray:
    # indexed by (p - q) mod 2^14, so one gather replaces abs, min and the table
    residue = np.arange(1 << METRIC_BITS)
    difference = wrap(residue)
    table = np.array(corr_table(algorithm), dtype=np.int64)
    return table[np.minimum(np.abs(difference), 15)]


def maxstar_vec(p: np.ndarray, q: np.ndarray, corr: np.ndarray) -> np.ndarray:
    # metrics are kept unwrapped for speed. the choice uses the wrapped difference, so every
    # result is congruent modulo 2^14 to the wrapped arithmetic and outputs are wrapped at the end
    residue = (p - q) & METRIC_MASK
    return np.where(residue < METRIC_HALF, p, q) + corr.take(residue)


def spread(vectors: np.ndarray) -> int:
    if vectors.size == 0:
        return 0
    vectors = vectors.reshape(-1, STATES)
    relative = wrap(vectors - vectors[:, :1])
    return int((relative.max(axis=1) - relative.min(axis=1)).max())


@dataclass(frozen=True)
class Trellis:
    g0: int
    g1: int
    feedback: np.ndarray  # [s]
    input_bit: np.ndarray  # [s, a] systematic bit u
    parity_bit: np.ndarray  # [s, a] parity bit c
    next_state: np.ndarray  # [s, a]
    previous: np.ndarray  # [s', i] the two states leading to s'
    tail_parity: np.ndarray  # [s] parity of the a = 0 branch


@lru_cache(maxsize=64)
def trellis(g0: int, g1: int) -> Trellis:
    states = np.arange(STATES)
    feedback = np.array([parity((g0 >> 1) & 0xF & s) for s in states], dtype=np.int64)
    forward = np.array([parity((g1 >> 1) & 0xF & s) for s in states], dtype=np.int64)
    register = np.array([0, 1], dtype=np.int64)
    input_bit = register[None, :] ^ feedback[:, None]
    parity_bit = ((g1 & 1) & register[None, :]) ^ forward[:, None]
    next_state = ((states[:, None] << 1) | register[None, :]) & 0xF
    previous = np.stack([states >> 1, (states >> 1) | 8], axis=1)
    return Trellis(g0, g1, feedback, input_bit, parity_bit, next_state, previous, forward)
