#!/usr/bin/env python3
import argparse
import math
import multiprocessing
import os
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
from atd_model import Job, Params, condition, decode, decode_float, depuncture, encode, transmitted_bits  # noqa: E402

TARGET_BER = 1e-4
LIMIT_DB = 0.25
BLOCK_LEN = 1024
ITERATIONS = 6
WINDOW = 32

JOB = Job(block_len=BLOCK_LEN, iter_cap=ITERATIONS, algorithm=0, ext_scale=16)
PARAMS = Params(num_engines=8, window_len=WINDOW, llr_width=8)
RATE = BLOCK_LEN / (3 * BLOCK_LEN + 12)


def run_batch(task):
    seed, milli_db, batch, count = task
    rng = np.random.default_rng([seed, milli_db & 0xFFFFFFFF, batch])
    sigma = math.sqrt(1.0 / (2.0 * RATE * 10.0 ** (milli_db / 10000.0)))
    errors = np.zeros(2, dtype=np.int64)
    for _ in range(count):
        u = rng.integers(0, 2, BLOCK_LEN)
        pi = rng.permutation(BLOCK_LEN)
        symbols = 1.0 - 2.0 * transmitted_bits(encode(u, JOB, pi), JOB)
        llr = 2.0 * (symbols + sigma * rng.standard_normal(len(symbols))) / sigma**2

        # fixed point, 8-bit channel values with an lsb of 1/4
        received = np.clip(np.rint(4.0 * llr), -128, 127).astype(np.int64)
        conditioned, _, _ = condition(received, JOB.rescale, PARAMS.llr_width)
        fixed = decode(JOB, depuncture(conditioned, JOB), pi, PARAMS).hard
        errors[0] += np.count_nonzero(fixed != u)

        chan = depuncture(llr, JOB)
        floating = decode_float(JOB, chan.x, chan.z1, chan.z2, chan.tail, pi, "log", WINDOW, ITERATIONS)
        errors[1] += np.count_nonzero(floating != u)
    return errors


def measure(pool, args, milli_db):
    # whole waves only, so the counts do not depend on which worker finishes first
    errors = np.zeros(2, dtype=np.int64)
    blocks = 0
    wave = 0
    while errors.min() < args.errors and blocks < args.blocks:
        size = min(args.batch, -(-(args.blocks - blocks) // args.jobs))
        tasks = [(args.seed, milli_db, wave * args.jobs + i, size) for i in range(args.jobs)]
        for found in pool.map(run_batch, tasks):
            errors += found
        blocks += size * args.jobs
        wave += 1
    return blocks, errors


def crossing(points, column):
    curve = [(milli_db, errors[column] / (blocks * BLOCK_LEN)) for milli_db, (blocks, errors) in sorted(points.items())]
    for (low_db, low_ber), (high_db, high_ber) in zip(curve, curve[1:]):
        if low_ber >= TARGET_BER > high_ber:
            if high_ber == 0:
                return None, (low_db, high_db)
            slope = (math.log10(high_ber) - math.log10(low_ber)) / (high_db - low_db)
            return low_db + (math.log10(TARGET_BER) - math.log10(low_ber)) / slope, (low_db, high_db)
    return None, None


def report(args, points, elapsed):
    lines = [
        "Athos-TDEC decoding accuracy",
        "",
        f"block {BLOCK_LEN} bits, rate 1/3 terminated (R = {RATE:.5f}), BPSK on AWGN, random permutation per block",
        f"fixed: log-MAP, P={PARAMS.num_engines} W={PARAMS.window_len} L={PARAMS.llr_width}, scale 16/16, "
        f"cap {ITERATIONS}, no stopping, input round(4*LLR) clipped to -128..127",
        f"float: SW-Log-BCJR (exact), window {WINDOW}, {ITERATIONS} iterations, real channel LLRs 2y/sigma^2",
        f"seed {args.seed}, at least {args.errors} errors per decoder or {args.blocks} blocks per point",
        "",
        f"{'Eb/N0 dB':>9} {'blocks':>7} {'fixed err':>10} {'fixed BER':>10} {'float err':>10} {'float BER':>10}",
    ]
    for ebn0, (blocks, errors) in sorted(points.items()):
        bits = blocks * BLOCK_LEN
        lines.append(
            f"{ebn0 / 1000:9.2f} {blocks:7d} {errors[0]:10d} {errors[0] / bits:10.3e} {errors[1]:10d} {errors[1] / bits:10.3e}"
        )
    lines.append("")

    found = {}
    for column, name in ((0, "fixed"), (1, "float")):
        value, bracket = crossing(points, column)
        found[name] = value
        if value is None:
            lines.append(f"{name}: no crossing of BER {TARGET_BER:g} with errors on both sides {bracket or ''}")
        else:
            lines.append(f"{name}: Eb/N0 = {value / 1000:.3f} dB at BER {TARGET_BER:g}")
    if None in found.values():
        verdict = "FAIL (the crossing could not be measured)"
    else:
        gap = (found["fixed"] - found["float"]) / 1000
        verdict = f"gap {gap:+.3f} dB, limit {LIMIT_DB} dB: {'PASS' if gap <= LIMIT_DB else 'FAIL'}"
    lines += [verdict, f"run time {elapsed / 60:.1f} min on {args.jobs} processes", ""]
    return "\n".join(lines), verdict.endswith("PASS")


def main():
    parser = argparse.ArgumentParser(description="fixed-point against floating-point BER at 1e-4")
    parser.add_argument("--start", type=float, default=0.0)
    parser.add_argument("--stop", type=float, default=1.5)
    parser.add_argument("--step", type=float, default=0.1)
    parser.add_argument("--errors", type=int, default=100)
    parser.add_argument("--blocks", type=int, default=4000, help="block cap per point")
    parser.add_argument("--batch", type=int, default=8, help="blocks per task")
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--report", type=Path, default=Path("build/accuracy/report.txt"))
    args = parser.parse_args()
    args.jobs = max(1, min(args.jobs, 6))

    os.nice(10)
    began = time.monotonic()
    points = {}
    with multiprocessing.Pool(args.jobs) as pool:

        def run_point(milli_db):
            if milli_db not in points:
                points[milli_db] = measure(pool, args, milli_db)
                blocks, errors = points[milli_db]
                print(f"{milli_db / 1000:5.2f} dB: {blocks} blocks, errors fixed {errors[0]} float {errors[1]}", flush=True)

        # coarse grid until both curves are below the target
        grid = np.arange(round(args.start * 1000), round(args.stop * 1000) + 1, round(args.step * 1000))
        for milli_db in grid:
            run_point(int(milli_db))
            blocks, errors = points[int(milli_db)]
            if errors.max() < TARGET_BER * blocks * BLOCK_LEN:
                break

        # halve the step inside each bracket of the target
        for column in (0, 1):
            _, bracket = crossing(points, column)
            if bracket:
                run_point((bracket[0] + bracket[1]) // 2)

    text, passed = report(args, points, time.monotonic() - began)
    args.report.parent.mkdir(parents=True, exist_ok=True)
    args.report.write_text(text)
    print(text)
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
