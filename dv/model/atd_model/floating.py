import numpy as np

from .job import Job
from .trellis import STATES, Trellis, trellis

UNREACHABLE = -1.0e30


def _combine(algorithm: str):
    if algorithm == "log":
        return np.logaddexp
    if algorithm == "maxlog":
        return np.maximum
    raise ValueError(f"algorithm must be 'log' or 'maxlog', not {algorithm!r}")


def _known_start() -> np.ndarray:
    start = np.full(STATES, UNREACHABLE)
    start[0] = 0.0
    return start


def _tail_beta(tr: Trellis, tail) -> np.ndarray:
    successor = (np.arange(STATES) << 1) & 0xF
    beta = _known_start()
    for step in range(3, -1, -1):
        metric = np.where(tr.feedback == 0, tail[2 * step], 0.0) + np.where(tr.tail_parity == 0, tail[2 * step + 1], 0.0)
        beta = beta[successor] + metric
    return beta - beta.max()


def float_half(tr: Trellis, lsa, lz, tail, window: int, algorithm: str) -> np.ndarray:
    combine = _combine(algorithm)
    length = len(lsa)
    gamma = lsa[:, None, None] * (tr.input_bit == 0)[None] + lz[:, None, None] * (tr.parity_bit == 0)[None]

    # forward over the whole block from the known start
    into = np.arange(STATES) & 1
    first, second = tr.previous[:, 0], tr.previous[:, 1]
    gamma_first = gamma[:, first, into]
    gamma_second = gamma[:, second, into]
    alpha = np.empty((length, STATES))
    vector = _known_start()
    for k in range(length):
        alpha[k] = vector
        vector = combine(vector[first] + gamma_first[k], vector[second] + gamma_second[k])
        vector -= vector.max()

    beta_end = _tail_beta(tr, tail) if tail is not None else np.zeros(STATES)

    # backward, windows side by side
    windows = -(-length // window)
    last_len = length - (windows - 1) * window
    padded = np.zeros((windows * window, STATES, 2))
    padded[:length] = gamma
    per_window = padded.reshape(windows, window, STATES, 2)
    zero, one = tr.next_state[:, 0], tr.next_state[:, 1]

    def backward(rows, starts):
        metrics = per_window[rows].transpose(1, 0, 2, 3)
        short = rows == windows - 1
        trace = np.empty((window, len(rows), STATES))
        vectors = starts
        for i in range(window - 1, -1, -1):
            trace[i] = vectors
            updated = combine(vectors[:, zero] + metrics[i][:, :, 0], vectors[:, one] + metrics[i][:, :, 1])
            updated -= updated.max(axis=1, keepdims=True)
            if i >= last_len:
                updated[short] = vectors[short]
            vectors = updated
        return vectors, trace

    # acquisition from uniform metrics one window ahead
    starts = np.zeros((windows, STATES))
    starts[-1] = beta_end
    if windows > 1:
        acquisition_starts = np.zeros((windows - 1, STATES))
        acquisition_starts[-1] = beta_end
        acquired, _ = backward(np.arange(1, windows), acquisition_starts)
        starts[:-1] = acquired
    _, trace = backward(np.arange(windows), starts)
    beta = trace.transpose(1, 0, 2).reshape(-1, STATES)[:length]

    states = np.arange(STATES)
    totals = []
    for bit in (0, 1):
        register = bit ^ tr.feedback
        successor = tr.next_state[states, register]
        parity_zero = tr.parity_bit[states, register] == 0
        terms = alpha + beta[:, successor] + lz[:, None] * parity_zero[None, :]
        totals.append(combine.reduce(terms, axis=1))
    return totals[0] - totals[1]


def decode_float(
    job: Job,
    llr_x,
    llr_z1,
    llr_z2,
    tail,
    pi,
    algorithm: str = "log",
    window: int = 32,
    iterations: int = 6,
    lsb: float = 1.0,
    details: bool = False,
):
    tr = trellis(job.g0, job.g1)
    pi = np.asarray(pi, dtype=np.int64)
    x = np.asarray(llr_x, dtype=np.float64) * lsb
    z1 = np.asarray(llr_z1, dtype=np.float64) * lsb
    z2 = np.asarray(llr_z2, dtype=np.float64) * lsb
    tails = (None, None)
    if job.terminated:
        tail = np.asarray(tail, dtype=np.float64) * lsb
        tails = (tail[:8], tail[8:16])
    scale = job.ext_scale / 16.0

    length = len(x)
    y_ext = np.zeros(length)
    x_mem = np.zeros(length)
    app = np.zeros(length)
    for half in range(2 * iterations + 1):
        if half % 2 == 0:
            lsa = x + y_ext
            le = float_half(tr, lsa, z1, tails[0], window, algorithm)
            app = lsa + le
            x_mem = x + scale * le
        else:
            lsa = x_mem[pi]
            le = float_half(tr, lsa, z2, tails[1], window, algorithm)
            y_ext = np.zeros(length)
            y_ext[pi] = scale * le
    hard = (app < 0).astype(np.int64)
    return (hard, app) if details else hard
