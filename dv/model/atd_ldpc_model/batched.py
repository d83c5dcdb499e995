import numpy as np

from .code import Profile
from .fixed import NORMALIZED
from .floating import LLR_LIMIT, _phi

ENTRY_BITS = 5
TAKEN = 1 << 14


def _layer_rows(profile: Profile) -> list:
    lift = profile.lift
    lanes = np.arange(lift)
    rows = []
    for layer in profile.layer_entries():
        columns = np.array([entry.column for entry in layer], dtype=np.int64)
        shifts = np.array([entry.shift for entry in layer], dtype=np.int64)
        rows.append(columns[:, None] * lift + (lanes[None, :] + shifts[:, None]) % lift)
    return rows


def decode_app(
    profile: Profile,
    channel: np.ndarray,
    iterations: int,
    algorithm: int = NORMALIZED,
    scale: int = 6,
    offset: int = 1,
    llr_width: int = 8,
) -> np.ndarray:
    # one row per codeword position, with the words along the row
    if not 2 <= llr_width <= 8:
        raise ValueError(f"llr_width must be 2 to 8 for 16-bit arithmetic, not {llr_width}")
    channel = np.atleast_2d(np.asarray(channel, dtype=np.int64))
    words = channel.shape[0]
    limit = (1 << (llr_width + 1)) - 1
    cap = (1 << llr_width) - 1
    app = np.ascontiguousarray(channel.T).astype(np.int16)
    layers = _layer_rows(profile)
    entry_numbers = [np.arange(rows.shape[0], dtype=np.int16)[:, None, None] for rows in layers]
    r_stored = [np.zeros((rows.shape[0], profile.lift, words), dtype=np.int16) for rows in layers]

    for _ in range(iterations):
        for rows, entries, r_old in zip(layers, entry_numbers, r_stored):
            q = app[rows]
            q -= r_old
            np.clip(q, -limit, limit, out=q)
            flip = (q < 0).view(np.int8)

            # a key holds the magnitude above the entry number. The smallest key gives min1 and
            # the first entry holding it, and a tie leaves min2 equal to min1.
            key = np.abs(q)
            np.minimum(key, cap, out=key)
            key <<= ENTRY_BITS
            key |= entries
            first = key.min(axis=0)
            at_idx = key == first
            key += at_idx * np.int16(TAKEN)
            second = key.min(axis=0)
            min1 = first >> ENTRY_BITS
            min2 = second >> ENTRY_BITS
            if algorithm == NORMALIZED:
                min1 = (min1 * scale) >> 3
                min2 = (min2 * scale) >> 3
            else:
                min1 = np.maximum(min1 - offset, 0)
                min2 = np.maximum(min2 - offset, 0)

            # R is negated where the entry's sign differs from the parity of the others
            flip ^= np.bitwise_xor.reduce(flip, axis=0)
            negate = -flip.astype(np.int16)
            mag = at_idx * (min2 - min1)
            mag += min1
            mag ^= negate
            mag -= negate
            r_old[...] = mag
            q += mag
            np.clip(q, -limit, limit, out=q)
            app[rows] = q
    return np.ascontiguousarray(app.T).astype(np.int64)


def _phi_in_place(x: np.ndarray) -> np.ndarray:
    np.clip(x, 1e-12, LLR_LIMIT, out=x)
    x /= 2.0
    np.tanh(x, out=x)
    np.log(x, out=x)
    return np.negative(x, out=x)


def decode_float_app(
    profile: Profile,
    llrs: np.ndarray,
    iterations: int,
    kind: str = "sum_product",
    scale: float = 1.0,
    offset: float = 0.0,
) -> np.ndarray:
    # the operations of decode_float in the same order, done in place to keep every value equal
    if kind not in ("sum_product", "min_sum"):
        raise ValueError(f"kind must be 'sum_product' or 'min_sum', not {kind!r}")
    llrs = np.atleast_2d(np.asarray(llrs, dtype=np.float64))
    app = np.ascontiguousarray(llrs.T)
    layers = _layer_rows(profile)
    messages = [np.zeros((rows.shape[0], profile.lift, llrs.shape[0])) for rows in layers]

    for _ in range(iterations):
        for rows, r_old in zip(layers, messages):
            q = app[rows]
            q -= r_old
            np.clip(q, -LLR_LIMIT * 8, LLR_LIMIT * 8, out=q)
            flip = q < 0
            flip ^= np.bitwise_xor.reduce(flip, axis=0)
            magnitude = np.abs(q)
            if kind == "sum_product":
                _phi_in_place(magnitude)
                chosen = _phi_in_place(magnitude.sum(axis=0) - magnitude)
            else:
                min1 = np.full(magnitude.shape[1:], np.inf)
                min2 = min1.copy()
                for value in magnitude:
                    np.minimum(min2, np.maximum(min1, value), out=min2)
                    np.minimum(min1, value, out=min1)
                # with min1 held twice, min2 equals min1 and the choice of idx has no effect
                chosen = np.where(magnitude == min1, min2, min1)
                if scale != 1.0 or offset != 0.0:
                    chosen *= scale
                    chosen -= offset
                    np.maximum(chosen, 0.0, out=chosen)
            chosen *= 1.0 - 2.0 * flip
            r_old[...] = chosen
            q += chosen
            app[rows] = q
    return np.ascontiguousarray(app.T)
