from dataclasses import dataclass

import numpy as np

from .job import Job

LANES = 16
HARD_BITS_PER_BEAT = 128


@dataclass(frozen=True)
class Beat:
    tdata: int
    tid: int = 0
    tuser: int = 0
    tlast: int = 0


@dataclass
class ChannelBlock:
    x: np.ndarray
    z1: np.ndarray
    z2: np.ndarray
    tail: np.ndarray  # 16 values in stream order, zeros when unterminated


def kept_steps(job: Job) -> np.ndarray:
    entries = np.arange(job.block_len) % job.punct_period
    bits = 3 * entries[:, None] + np.arange(3)[None, :]
    return ((job.punct_mask >> bits) & 1).astype(bool)


def llr_count(job: Job) -> int:
    return int(kept_steps(job).sum()) + (16 if job.terminated else 0)


def pack_lanes(values) -> int:
    data = 0
    for lane, value in enumerate(values):
        data |= (int(value) & 0xFF) << (8 * lane)
    return data


def unpack_lanes(tdata: int) -> np.ndarray:
    raw = np.array([(tdata >> (8 * lane)) & 0xFF for lane in range(LANES)], dtype=np.int64)
    return np.where(raw >= 128, raw - 256, raw)


def pack_beats(llrs_int8: np.ndarray, tag: int) -> list[Beat]:
    llrs = np.asarray(llrs_int8, dtype=np.int64)
    count = -(-len(llrs) // LANES)
    beats = []
    for index in range(count):
        lanes = llrs[index * LANES : (index + 1) * LANES]
        beats.append(Beat(pack_lanes(lanes), tag, int(index == 0), int(index == count - 1)))
    return beats


def condition(v_int8: np.ndarray, rescale: int, llr_width: int):
    v = np.asarray(v_int8, dtype=np.int64)
    if rescale >= 0:
        t = v << rescale
    else:
        shift = -rescale
        t = (v + (1 << (shift - 1))) >> shift
    limit = (1 << (llr_width - 1)) - 1
    y = np.clip(t, -limit, limit)
    return y, int((y != t).sum()), int((v == 0).sum())


def depuncture(y_stream, job: Job) -> ChannelBlock:
    # real values stay real, so the floating-point decoder can take unquantized LLRs
    y = np.asarray(y_stream)
    y = y.astype(np.float64 if y.dtype.kind == "f" else np.int64)
    keep = kept_steps(job)
    kept = int(keep.sum())
    steps = np.zeros((job.block_len, 3), dtype=y.dtype)
    steps[keep] = y[:kept]
    tail = np.zeros(16, dtype=y.dtype)
    if job.terminated:
        tail[:] = y[kept : kept + 16]
    return ChannelBlock(steps[:, 0].copy(), steps[:, 1].copy(), steps[:, 2].copy(), tail)


def output_beats(hard: np.ndarray, soft: np.ndarray | None, tag: int) -> list[Beat]:
    hard = np.asarray(hard, dtype=np.int64) & 1
    words = []
    for start in range(0, len(hard), HARD_BITS_PER_BEAT):
        chunk = hard[start : start + HARD_BITS_PER_BEAT]
        words.append((int.from_bytes(np.packbits(chunk, bitorder="little").tobytes(), "little"), 0))
    if soft is not None:
        soft = np.asarray(soft, dtype=np.int64)
        for start in range(0, len(soft), LANES):
            words.append((pack_lanes(soft[start : start + LANES]), 1))
    return [Beat(data, tag, user, int(index == len(words) - 1)) for index, (data, user) in enumerate(words)]


def noisy_llrs(bits: np.ndarray, sigma: float, rng=None, lsb: float = 0.25) -> np.ndarray:
    symbols = 1.0 - 2.0 * np.asarray(bits, dtype=np.float64)
    if sigma <= 0:
        llr = 8.0 * symbols
    else:
        llr = 2.0 * (symbols + sigma * rng.standard_normal(len(symbols))) / sigma**2
    return np.clip(np.rint(llr / lsb), -127, 127).astype(np.int64)
