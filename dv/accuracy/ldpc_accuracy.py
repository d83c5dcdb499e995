#!/usr/bin/env python3
import argparse
import math
import multiprocessing
import resource
import sys
import time
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from atd_ldpc_model import Encoder, condition, quantize, read_profile, sigma_for  # noqa: E402
from atd_ldpc_model.batched import decode_app, decode_float_app  # noqa: E402
from atd_ldpc_model.fixed import NORMALIZED, OFFSET  # noqa: E402

TARGET_BER = 1e-4
LIMIT_DB = 0.3
ITERATIONS = 10
LLR_WIDTH = 8
LSB = 0.25
RESCALE = 0
MAX_JOBS = 4

CODE_FILE = ROOT / "dv" / "tests" / "cases" / "ldpc_reference_code.txt"
PROFILE = read_profile(CODE_FILE)
ENCODER = Encoder(PROFILE)
INFO_BITS = PROFILE.info_bits
RATE = INFO_BITS / ENCODER.length

BIT_TRUE = "bit-true"
SUM_PRODUCT = "sum-product"
MIN_SUM = "min-sum"
DECODERS = (BIT_TRUE, SUM_PRODUCT, MIN_SUM)

SETTINGS = [(NORMALIZED, scale, 0) for scale in range(4, 9)] + [(OFFSET, 0, offset) for offset in range(8)]

# the setting is chosen on a noise stream of its own, apart from the frames that measure it
CURVE_STREAM = 0
SWEEP_STREAM = 1


def setting_name(setting) -> str:
    algorithm, scale, offset = setting
    if algorithm == NORMALIZED:
        return f"normalized, scale {scale} ({scale / 8:g})"
    return f"offset, offset {offset} ({offset * LSB:g})"


def draw_frames(stream, seed, milli_db, batch, size):
    rng = np.random.default_rng([seed, stream, milli_db & 0xFFFFFFFF, batch])
    info = rng.integers(0, 2, (size, INFO_BITS), dtype=np.uint8)
    words = ENCODER.encode(info)
    sigma = sigma_for(milli_db / 1000.0, RATE)
    received = 1.0 - 2.0 * words + sigma * rng.standard_normal(words.shape)
    return info, 2.0 * received / sigma**2


def channel_values(llrs):
    received = quantize(llrs, LSB, 8)
    values, _, _ = condition(received, RESCALE, LLR_WIDTH)
    return values


def decode_bit_true(values, setting):
    algorithm, scale, offset = setting
    return decode_app(PROFILE, values, ITERATIONS, algorithm, scale, offset, LLR_WIDTH) < 0


def count_errors(hard, info):
    wrong = np.asarray(hard)[:, :INFO_BITS] != info
    return np.array([wrong.sum(), wrong.any(axis=1).sum()], dtype=np.int64)


def sweep_batch(task):
    seed, milli_db, batch, size = task
    info, llrs = draw_frames(SWEEP_STREAM, seed, milli_db, batch, size)
    values = channel_values(llrs)
    return np.array([count_errors(decode_bit_true(values, setting), info) for setting in SETTINGS])


def curve_batch(task):
    seed, milli_db, batch, size, names, setting = task
    info, llrs = draw_frames(CURVE_STREAM, seed, milli_db, batch, size)
    counts = {}
    for name in names:
        if name == BIT_TRUE:
            hard = decode_bit_true(channel_values(llrs), setting)
        else:
            hard = decode_float_app(PROFILE, llrs, ITERATIONS, name.replace("-", "_")) < 0
        counts[name] = count_errors(hard, info)
    return counts


def enough(total, args) -> bool:
    frames, bit_errors, frame_errors = total
    return frames >= args.frames or (bit_errors >= args.errors and frame_errors >= args.frame_errors)


def measure(pool, args, milli_db, names, setting):
    # whole waves only, so the counts do not depend on which worker finishes first
    totals = {name: np.zeros(3, dtype=np.int64) for name in names}
    wave = 0
    while True:
        needed = [name for name in names if not enough(totals[name], args)]
        if not needed:
            return totals
        tasks = [(args.seed, milli_db, wave * args.jobs + i, args.batch, needed, setting) for i in range(args.jobs)]
        for counts in pool.map(curve_batch, tasks):
            for name, found in counts.items():
                totals[name] += (args.batch, *found)
        wave += 1


def ber(total) -> float:
    return total[1] / (total[0] * INFO_BITS)


def crossing(curve):
    # curve maps milli-dB to (frames, bit errors, frame errors)
    points = [(milli_db, ber(total)) for milli_db, total in sorted(curve.items())]
    for (low_db, low_ber), (high_db, high_ber) in zip(points, points[1:]):
        if low_ber >= TARGET_BER > high_ber:
            if high_ber == 0:
                return None, (low_db, high_db), "no errors at the upper point"
            slope = (math.log10(high_ber) - math.log10(low_ber)) / (high_db - low_db)
            return low_db + (math.log10(TARGET_BER) - math.log10(low_ber)) / slope, (low_db, high_db), ""
    return None, None, "the points do not bracket the target"


def choose_setting(pool, args):
    batches = -(-args.sweep_frames // args.batch)
    milli_db = round(args.sweep_db * 1000)
    tasks = [(args.seed, milli_db, batch, args.batch) for batch in range(batches)]
    counts = sum(pool.map(sweep_batch, tasks))
    best = int(np.argmin(counts[:, 0]))
    return SETTINGS[best], counts, batches * args.batch


def report(args, setting, sweep, curves, elapsed, cpu):
    sweep_counts, sweep_frames = sweep
    lines = [
        "Athos-TDEC LDPC decoder accuracy",
        "",
        f"reference code {PROFILE.columns * PROFILE.lift} bits, {INFO_BITS} information bits (R = {RATE:g}), "
        "BPSK on AWGN, random information words",
        f"{ITERATIONS} iterations, stop off, bit errors counted on the information bits",
        f"bit-true: L = {LLR_WIDTH}, {setting_name(setting)}, input round(LLR / {LSB:g}) clipped to -127..127, rescale {RESCALE}",
        "sum-product: floating-point layered sum-product on the unquantized LLRs 2y/sigma^2",
        "min-sum: floating-point layered min-sum, scale 1, offset 0, on the unquantized LLRs",
        f"seed {args.seed}, per decoder and point at least {args.errors} bit errors in {args.frame_errors} "
        f"frames, or {args.frames} frames",
        "",
        f"bit-true setting chosen at {args.sweep_db:.2f} dB on {sweep_frames} frames of their own",
        "",
        f"{'setting':<34} {'bit err':>8} {'frame err':>9} {'BER':>10}",
    ]
    for candidate, (bit_errors, frame_errors) in zip(SETTINGS, sweep_counts):
        mark = " chosen" if candidate == setting else ""
        lines.append(
            f"{setting_name(candidate):<34} {bit_errors:8d} {frame_errors:9d} {bit_errors / (sweep_frames * INFO_BITS):10.3e}{mark}"
        )
    lines.append("")

    heading = f"{'Eb/N0 dB':>8}"
    for name in DECODERS:
        heading += f" | {name + ' frames':>18} {'err':>6} {'f err':>5} {'BER':>9}"
    lines.append(heading)
    for milli_db in sorted(set().union(*curves.values())):
        row = f"{milli_db / 1000:8.2f}"
        for name in DECODERS:
            total = curves[name].get(milli_db)
            if total is None:
                row += f" | {'-':>18} {'-':>6} {'-':>5} {'-':>9}"
            else:
                row += f" | {total[0]:18d} {total[1]:6d} {total[2]:5d} {ber(total):9.2e}"
        lines.append(row)
    lines.append("")

    found = {}
    for name in DECODERS:
        value, bracket, reason = crossing(curves[name])
        found[name] = value
        if value is None:
            where = f" between {bracket[0] / 1000:.2f} and {bracket[1] / 1000:.2f} dB" if bracket else ""
            lines.append(f"{name}: no crossing of BER {TARGET_BER:g}, {reason}{where}")
        else:
            lines.append(
                f"{name}: Eb/N0 = {value / 1000:.3f} dB at BER {TARGET_BER:g} "
                f"(between {bracket[0] / 1000:.2f} and {bracket[1] / 1000:.2f} dB)"
            )
    if None in found.values():
        verdict = "FAIL (a crossing could not be measured)"
    else:
        gap = (found[BIT_TRUE] - found[SUM_PRODUCT]) / 1000
        gap_min_sum = (found[BIT_TRUE] - found[MIN_SUM]) / 1000
        lines.append(f"bit-true against min-sum: {gap_min_sum:+.3f} dB")
        verdict = f"bit-true against sum-product: {gap:+.3f} dB, limit {LIMIT_DB} dB: {'PASS' if gap <= LIMIT_DB else 'FAIL'}"
    lines += [
        verdict,
        f"run time {elapsed / 60:.1f} min, CPU time {cpu / 60:.1f} min, {args.jobs} processes",
        "",
    ]
    return "\n".join(lines), verdict.endswith("PASS")


def main():
    parser = argparse.ArgumentParser(description="bit-true LDPC decoding against floating point at BER 1e-4")
    parser.add_argument("--start", type=float, default=1.2)
    parser.add_argument("--stop", type=float, default=3.0)
    parser.add_argument("--step", type=float, default=0.2)
    parser.add_argument("--errors", type=int, default=100, help="bit errors per decoder and point")
    parser.add_argument("--frame-errors", type=int, default=50, help="frame errors per decoder and point")
    parser.add_argument("--frames", type=int, default=60000, help="frame cap per decoder and point")
    parser.add_argument("--batch", type=int, default=200, help="frames per task")
    parser.add_argument("--sweep-db", type=float, default=1.8, help="Eb/N0 at which the bit-true setting is chosen")
    parser.add_argument("--sweep-frames", type=int, default=8000)
    parser.add_argument("--jobs", type=int, default=MAX_JOBS)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--report", type=Path, default=Path("build/accuracy-ldpc/report.txt"))
    args = parser.parse_args()
    args.jobs = max(1, min(args.jobs, MAX_JOBS))

    began = time.monotonic()
    curves = {name: {} for name in DECODERS}
    with multiprocessing.Pool(args.jobs) as pool:
        setting, sweep_counts, sweep_frames = choose_setting(pool, args)
        print(f"bit-true setting: {setting_name(setting)}", flush=True)

        def run_point(milli_db, names):
            totals = measure(pool, args, milli_db, names, setting)
            for name, total in totals.items():
                curves[name][milli_db] = total
            found = ", ".join(f"{name} {total[1]} in {total[0]}" for name, total in totals.items())
            print(f"{milli_db / 1000:5.2f} dB: {found}", flush=True)

        # coarse grid, each decoder until it is below the target
        grid = np.arange(round(args.start * 1000), round(args.stop * 1000) + 1, round(args.step * 1000))
        for milli_db in grid:
            names = [name for name in DECODERS if all(ber(total) >= TARGET_BER for total in curves[name].values())]
            if not names:
                break
            run_point(int(milli_db), names)

        # halve the step inside each bracket of the target
        middles = {}
        for name in DECODERS:
            _, bracket, _ = crossing(curves[name])
            if bracket and bracket[1] - bracket[0] > 1:
                middles.setdefault((bracket[0] + bracket[1]) // 2, []).append(name)
        for milli_db, names in sorted(middles.items()):
            run_point(milli_db, names)

        pool.close()
        pool.join()

    elapsed = time.monotonic() - began
    usage = [resource.getrusage(who) for who in (resource.RUSAGE_SELF, resource.RUSAGE_CHILDREN)]
    cpu = sum(use.ru_utime + use.ru_stime for use in usage)
    text, passed = report(args, setting, (sweep_counts, sweep_frames), curves, elapsed, cpu)
    args.report.parent.mkdir(parents=True, exist_ok=True)
    args.report.write_text(text)
    print(text)
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
