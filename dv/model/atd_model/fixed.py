from dataclasses import dataclass, field

import numpy as np

from .crc import crc_register
from .job import Job, Params
from .stream import ChannelBlock
from .trellis import KNOWN_START, STATES, UNIFORM, Trellis, corr_by_residue, maxstar_vec, sat, spread, trellis, wrap

APRIORI_BITS = 10
BOUNDARY_BITS = 10
SOFT_BITS = 8


@dataclass(frozen=True)
class Schedule:
    block_len: int
    window: int
    segment: int
    segments: int
    windows: int


def schedule(block_len: int, params: Params) -> Schedule:
    window = params.window_len
    per_engine = -(-block_len // (params.num_engines * window))
    segment = window * per_engine
    return Schedule(block_len, window, segment, -(-block_len // segment), -(-block_len // window))


@dataclass
class HalfOut:
    le: np.ndarray
    app: np.ndarray
    les: np.ndarray
    hard: np.ndarray
    carried: dict
    alpha: np.ndarray  # [k] alpha k, wrapped
    beta: np.ndarray  # [k] beta k+1 as used by step k, wrapped
    beta_end: np.ndarray  # beta K
    window_end_beta: np.ndarray  # [m] beta at e(m) that starts window m, wrapped
    spread: int
    carried_alpha: np.ndarray = field(repr=False, default=None)  # [p] alpha at p*S
    carried_beta: np.ndarray = field(repr=False, default=None)  # [m] beta at m*W


@dataclass
class DecodeResult:
    hard: np.ndarray
    soft: np.ndarray
    halves: int
    result: int
    crc_pass: bool
    app_per_half: list = field(default_factory=list)
    les_per_half: list = field(default_factory=list)
    x_mem: list = field(default_factory=list)  # after every D1 half
    y_mem: list = field(default_factory=list)  # (ext, dec) after every D2 half
    max_spread: int = 0


def branch_metrics(tr: Trellis, lsa: np.ndarray, lz: np.ndarray) -> np.ndarray:
    systematic = (tr.input_bit == 0).astype(np.int64)
    parity = (tr.parity_bit == 0).astype(np.int64)
    return lsa[:, None, None] * systematic[None] + lz[:, None, None] * parity[None]


def tail_beta(tr: Trellis, tail) -> tuple[np.ndarray, list]:
    states = np.arange(STATES)
    successor = (states << 1) & 0xF
    beta = KNOWN_START.copy()
    trace = [beta]
    for step in range(3, -1, -1):
        systematic, parity = int(tail[2 * step]), int(tail[2 * step + 1])
        metric = np.where(tr.feedback == 0, systematic, 0) + np.where(tr.tail_parity == 0, parity, 0)
        beta = wrap(beta[successor] + metric)
        trace.append(beta)
    return beta, trace


def boundary(vectors: np.ndarray) -> np.ndarray:
    return sat(wrap(vectors - vectors[..., :1]), BOUNDARY_BITS)


def _padded(values: np.ndarray, length: int) -> np.ndarray:
    if values.shape[0] == length:
        return values
    padding = np.zeros((length - values.shape[0],) + values.shape[1:], dtype=values.dtype)
    return np.concatenate([values, padding])


def _forward(tr: Trellis, gamma: np.ndarray, start: np.ndarray, sched: Schedule, corr: np.ndarray) -> np.ndarray:
    length, count = sched.segment, sched.segments
    into = np.arange(STATES) & 1
    first, second = tr.previous[:, 0], tr.previous[:, 1]

    # steps of every segment side by side, [i, p, s']
    gamma_first = _padded(gamma[:, first, into], length * count).reshape(count, length, STATES).transpose(1, 0, 2).copy()
    gamma_second = _padded(gamma[:, second, into], length * count).reshape(count, length, STATES).transpose(1, 0, 2).copy()

    alphas = np.empty((length + 1, count, STATES), dtype=np.int64)
    alphas[0] = start
    alpha = start
    for i in range(length):
        alpha = maxstar_vec(alpha.take(first, axis=1) + gamma_first[i], alpha.take(second, axis=1) + gamma_second[i], corr)
        alphas[i + 1] = alpha
    return alphas


def _backward(tr, gamma_windows, rows, starts, sched, corr):
    # beta through the windows in rows, each from its own start vector at the window end
    width = sched.window
    last_len = sched.block_len - (sched.windows - 1) * width
    short_row = np.flatnonzero(rows == sched.windows - 1) if last_len < width else np.array([], dtype=np.int64)
    zero, one = tr.next_state[:, 0], tr.next_state[:, 1]
    metrics = gamma_windows[rows].transpose(1, 0, 2, 3)

    trace = np.empty((width, len(rows), STATES), dtype=np.int64)
    beta = starts
    for i in range(width - 1, -1, -1):
        trace[i] = beta
        step = metrics[i]
        updated = maxstar_vec(beta.take(zero, axis=1) + step[:, :, 0], beta.take(one, axis=1) + step[:, :, 1], corr)
        if i >= last_len and short_row.size:
            updated[short_row] = beta[short_row]
        beta = updated
    return beta, trace


def _extrinsic(tr: Trellis, alpha: np.ndarray, beta: np.ndarray, lz: np.ndarray, corr: np.ndarray) -> np.ndarray:
    states = np.arange(STATES)
    totals = []
    for bit in (0, 1):
        register = bit ^ tr.feedback
        successor = tr.next_state[states, register]
        parity_zero = (tr.parity_bit[states, register] == 0).astype(np.int64)
        terms = alpha + beta[:, successor] + lz[:, None] * parity_zero[None, :]
        while terms.shape[1] > 1:
            terms = maxstar_vec(terms[:, 0::2], terms[:, 1::2], corr)
        totals.append(terms[:, 0])
    return wrap(totals[0] - totals[1])


def scale_extrinsic(le: np.ndarray, ext_scale: int) -> np.ndarray:
    return sat((le * ext_scale + 8) >> 4, APRIORI_BITS)


def run_half(tr, corr, sched, lsa, lz, tail, carried_alpha, carried_beta, ext_scale) -> HalfOut:
    length = sched.block_len
    width = sched.window
    lsa = np.asarray(lsa, dtype=np.int64)
    lz = np.asarray(lz, dtype=np.int64)
    gamma = branch_metrics(tr, lsa, lz)

    # forward, every segment from its own start
    start = np.array(carried_alpha, dtype=np.int64)
    start[0] = KNOWN_START
    alphas = _forward(tr, gamma, start, sched, corr)
    alpha = alphas[: sched.segment].transpose(1, 0, 2).reshape(-1, STATES)[:length]
    new_alpha = np.zeros((sched.segments, STATES), dtype=np.int64)
    new_alpha[1:] = boundary(alphas[sched.segment, :-1])

    # beta K
    if tail is not None:
        beta_end, tail_trace = tail_beta(tr, tail)
    else:
        beta_end, tail_trace = UNIFORM.copy(), []

    # acquisition over window m+1 for every window m that does not end at K
    gamma_windows = _padded(gamma, sched.windows * width).reshape(sched.windows, width, STATES, 2)
    acquired = np.empty((0, STATES), dtype=np.int64)
    acquisition_trace = np.empty((0, 0, STATES), dtype=np.int64)
    if sched.windows > 1:
        rows = np.arange(1, sched.windows)
        starts = np.empty((len(rows), STATES), dtype=np.int64)
        starts[:-1] = carried_beta[2:]
        starts[-1] = beta_end
        acquired, acquisition_trace = _backward(tr, gamma_windows, rows, starts, sched, corr)

    # windows proper
    rows = np.arange(sched.windows)
    starts = np.empty((sched.windows, STATES), dtype=np.int64)
    starts[:-1] = acquired
    starts[-1] = beta_end
    window_start_beta, trace = _backward(tr, gamma_windows, rows, starts, sched, corr)
    beta = trace.transpose(1, 0, 2).reshape(-1, STATES)[:length]
    new_beta = boundary(window_start_beta)

    le = _extrinsic(tr, alpha, beta, lz, corr)
    app = lsa + le
    worst = max(
        spread(alpha),
        spread(alphas[sched.segment, :-1]),
        spread(beta),
        spread(window_start_beta),
        spread(acquisition_trace),
        spread(acquired),
        spread(np.array(tail_trace)),
    )
    return HalfOut(
        le=le,
        app=app,
        les=scale_extrinsic(le, ext_scale),
        hard=(app < 0).astype(np.int64),
        carried={},
        alpha=wrap(alpha),
        beta=wrap(beta),
        beta_end=wrap(beta_end),
        window_end_beta=wrap(starts),
        spread=worst,
        carried_alpha=new_alpha,
        carried_beta=new_beta,
    )


def carried_arrays(carried: dict, sched: Schedule) -> tuple[np.ndarray, np.ndarray]:
    alpha = np.zeros((sched.segments, STATES), dtype=np.int64)
    beta = np.zeros((sched.windows, STATES), dtype=np.int64)
    for position, vector in (carried or {}).get("alpha", {}).items():
        if position % sched.segment or not 0 < position < sched.block_len:
            raise ValueError(f"no segment starts at step {position}")
        alpha[position // sched.segment] = vector
    for position, vector in (carried or {}).get("beta", {}).items():
        if position % sched.window or not 0 <= position < sched.block_len:
            raise ValueError(f"no window starts at step {position}")
        beta[position // sched.window] = vector
    return alpha, beta


def carried_dict(alpha: np.ndarray, beta: np.ndarray, sched: Schedule) -> dict:
    return {
        "alpha": {p * sched.segment: [int(v) for v in alpha[p]] for p in range(1, sched.segments)},
        "beta": {m * sched.window: [int(v) for v in beta[m]] for m in range(sched.windows)},
    }


def siso_half(decoder: str, lsa: np.ndarray, lz: np.ndarray, tail, carried: dict, job: Job, params: Params) -> HalfOut:
    if decoder not in ("D1", "D2"):
        raise ValueError(f"decoder must be D1 or D2, not {decoder!r}")
    sched = schedule(len(lsa), params)
    carried_alpha, carried_beta = carried_arrays(carried, sched)
    out = run_half(
        trellis(job.g0, job.g1),
        corr_by_residue(job.algorithm),
        sched,
        lsa,
        lz,
        tail,
        carried_alpha,
        carried_beta,
        job.ext_scale,
    )
    out.carried = carried_dict(out.carried_alpha, out.carried_beta, sched)
    return out


def decode(job: Job, chan: ChannelBlock, pi: np.ndarray, params: Params) -> DecodeResult:
    length = job.block_len
    tr = trellis(job.g0, job.g1)
    corr = corr_by_residue(job.algorithm)
    sched = schedule(length, params)
    pi = np.asarray(pi, dtype=np.int64)
    x = np.asarray(chan.x, dtype=np.int64)
    z1 = np.asarray(chan.z1, dtype=np.int64)
    z2 = np.asarray(chan.z2, dtype=np.int64)
    tails = (chan.tail[:8], chan.tail[8:16]) if job.terminated else (None, None)

    carried = [
        [np.zeros((sched.segments, STATES), dtype=np.int64), np.zeros((sched.windows, STATES), dtype=np.int64)]
        for _ in range(2)
    ]
    x_mem = np.zeros(length, dtype=np.int64)
    y_ext = np.zeros(length, dtype=np.int64)
    y_dec = np.zeros(length, dtype=np.int64)
    decoded = DecodeResult(
        hard=np.zeros(length, dtype=np.int64), soft=np.zeros(length, dtype=np.int64), halves=0, result=1, crc_pass=False
    )
    crc_zero = False

    for half in range(2 * job.iter_cap + 1):
        decoder = half % 2
        if decoder == 0:
            lsa = sat(x + y_ext, APRIORI_BITS)
            lz = z1
        else:
            lsa = x_mem[pi]
            lz = z2
        out = run_half(tr, corr, sched, lsa, lz, tails[decoder], *carried[decoder], job.ext_scale)
        carried[decoder] = [out.carried_alpha, out.carried_beta]
        decoded.app_per_half.append(out.app)
        decoded.les_per_half.append(out.les)
        decoded.max_spread = max(decoded.max_spread, out.spread)
        decoded.halves = half + 1

        if decoder == 1:
            y_ext = np.zeros(length, dtype=np.int64)
            y_ext[pi] = out.les
            decoded_bits = np.zeros(length, dtype=np.int64)
            decoded_bits[pi] = out.hard
            y_dec = decoded_bits
            decoded.y_mem.append((y_ext, y_dec))
            continue

        x_mem = sat(x + out.les, APRIORI_BITS)
        decoded.x_mem.append(x_mem)
        if half < 2:
            continue
        decoded.hard = out.hard
        decoded.soft = sat(out.app, SOFT_BITS)
        no_zero = bool(np.all(out.app != 0))
        crc_zero = job.crc_en and crc_register(out.hard, job.crc_degree, job.crc_poly, job.crc_init) == 0
        stable = job.stab_en and no_zero and bool(np.array_equal(out.hard, y_dec))
        if stable or (crc_zero and no_zero):
            decoded.result = 0
            break

    decoded.crc_pass = bool(crc_zero)
    return decoded
