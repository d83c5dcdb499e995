from dataclasses import dataclass

import numpy as np

from .job import Job
from .stream import kept_steps
from .trellis import parity


@dataclass
class Codeword:
    x: np.ndarray
    z1: np.ndarray
    z2: np.ndarray
    tail: np.ndarray  # 16 bits in stream order, empty when unterminated
    state1: int  # final encoder states, after the tail if any
    state2: int


def _encode_one(bits, g0: int, g1: int, terminated: bool):
    feedback_taps = (g0 >> 1) & 0xF
    forward_taps = (g1 >> 1) & 0xF
    state = 0
    parity_bits = np.zeros(len(bits), dtype=np.int64)
    for k, bit in enumerate(bits):
        register = int(bit) ^ parity(feedback_taps & state)
        parity_bits[k] = ((g1 & 1) & register) ^ parity(forward_taps & state)
        state = ((state << 1) | register) & 0xF

    tail = []
    if terminated:
        for _ in range(4):
            bit = parity(feedback_taps & state)
            tail += [bit, parity(forward_taps & state)]
            state = (state << 1) & 0xF
    return parity_bits, tail, state


def encode(u: np.ndarray, job: Job, pi: np.ndarray) -> Codeword:
    u = np.asarray(u, dtype=np.int64) & 1
    pi = np.asarray(pi, dtype=np.int64)
    z1, tail1, state1 = _encode_one(u, job.g0, job.g1, job.terminated)
    z2, tail2, state2 = _encode_one(u[pi], job.g0, job.g1, job.terminated)
    tail = np.array(tail1 + tail2, dtype=np.int64)
    return Codeword(u.copy(), z1, z2, tail, state1, state2)


def transmitted_bits(cw: Codeword, job: Job) -> np.ndarray:
    keep = kept_steps(job)
    steps = np.stack([cw.x, cw.z1, cw.z2], axis=1)
    bits = steps[keep]
    if job.terminated:
        bits = np.concatenate([bits, cw.tail])
    return bits.astype(np.int64)


def interleaver_random(k: int, rng) -> np.ndarray:
    return rng.permutation(k).astype(np.int64)
