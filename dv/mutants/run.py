#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
BUILD = REPO / "build" / "mutants"

KILLED = "killed"
SURVIVED = "survived"
BUILD_ERROR = "build error"
TIME_OUT = "time-out"
NOT_APPLIED = "not applied"
BROKEN = "test error"
EQUIVALENT = "equivalent"
WAIVED = "waived"
PASSING = {KILLED, EQUIVALENT, WAIVED}
MAX_WAIVERS = 2


def read_table(path):
    lines = [line for line in path.read_text().splitlines() if line and not line.startswith("#")]
    columns = lines[0].split("\t")
    return [dict(zip(columns, line.split("\t"))) for line in lines[1:]]


def waiver_reasons(path):
    lines = [line.split("\t") for line in path.read_text().splitlines() if line.startswith("# waived\t")]
    return {fields[1]: fields[2] for fields in lines if len(fields) > 2 and fields[2].strip()}


def apply(row, root):
    shutil.rmtree(root, ignore_errors=True)
    root.mkdir(parents=True)
    shutil.copytree(REPO / "rtl", root / "rtl", copy_function=shutil.copy)

    path = root / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    text = lines[number - 1]
    indent = text[: len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def classify(returncode, output):
    # pytest exits with 1 only when a test ran and failed, anything else is a broken run
    if returncode == 0:
        return SURVIVED
    if re.search(r"Exiting due to|make(\[\d+\])?: \*\*\*", output):
        return BUILD_ERROR
    if returncode != 1 or re.search(r"ModuleNotFoundError|ImportError|ERROR collecting|ran no cocotb test", output):
        return BROKEN
    return KILLED


def prove(row, root, module, timeout, whole=False):
    # gold is the repository, gate the mutated copy, both read with the same file list
    def script(base):
        filelist = "atd_ldpc.f" if row["file"].startswith("rtl/ldpc/") else "atd.f"
        listed = [line.strip() for line in (base / "rtl" / filelist).read_text().splitlines()]
        files = " ".join(str(base / line) for line in listed if line and not line.startswith("+"))
        return f"read_slang -D SYNTHESIS -I {base}/rtl/include {files} --top {module}\nprep -top {module}\n"

    # a whole module is one partition, where eqy would otherwise run the solver once for each
    # matched net, a few hundred times for a small module
    collect = "\n[collect *]\ngroup *\n" if whole else ""
    config = root / f"{row['id']}.eqy"
    config.write_text(
        f"[gold]\n{script(REPO)}\n[gate]\n{script(root)}\n"
        f"[strategy sby]\nuse sby\nengine smtbmc yices\ndepth 5\n{collect}"
    )
    if shutil.which("eqy") is None:
        return BROKEN
    command = ["eqy", "-f", "-j", "4", "-d", str(root / "eqy"), str(config)]
    with (root / "run.log").open("w") as out:
        try:
            returncode = subprocess.run(command, cwd=root, stdout=out, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return TIME_OUT
    return EQUIVALENT if returncode == 0 else SURVIVED


def run_row(row, timeout, reasons):
    root = BUILD / row["id"]
    test = row.get("test_after_review") or row["test"]
    start = time.monotonic()
    if not apply(row, root):
        return row, test, NOT_APPLIED, 0.0
    if test == WAIVED:
        return row, test, WAIVED if row["id"] in reasons else BROKEN, 0.0
    if test.startswith("eqy:"):
        module, *options = test.removeprefix("eqy:").split()
        result = prove(row, root, module, timeout, whole="whole" in options)
        return row, test, result, time.monotonic() - start

    env = dict(os.environ, ATD_RTL_ROOT=str(root), ATD_COVERAGE="0", PYTHONPATH=str(REPO))
    env.setdefault("COCOTB_RANDOM_SEED", "1")
    env.setdefault("PYTHONHASHSEED", "0")
    env.setdefault("PYTHONDONTWRITEBYTECODE", "1")

    # leading NAME=value words go into the environment, so that COCOTB_TEST_FILTER=name runs
    # one cocotb test of the module
    words = test.split()
    while words and re.fullmatch(r"[A-Z][A-Z0-9_]*=\S*", words[0]):
        name, value = words.pop(0).split("=", 1)
        env[name] = value
    command = [sys.executable, "-m", "pytest", "-p", "no:cacheprovider", "-q", *words]
    log = root / "run.log"
    with log.open("w") as out:
        process = subprocess.Popen(
            command, cwd=REPO, env=env, stdout=out, stderr=subprocess.STDOUT, start_new_session=True
        )
        try:
            returncode = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # the simulator runs in the child's own session, so the whole group is stopped
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            shutil.rmtree(root / "build", ignore_errors=True)
            return row, test, TIME_OUT, time.monotonic() - start
    result = classify(returncode, log.read_text(errors="replace"))

    # a simulator build takes about 180 MB, so only the log and the mutated rtl are kept
    shutil.rmtree(root / "build", ignore_errors=True)
    return row, test, result, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--only", default="", help="comma-separated mutant ids")
    parser.add_argument("--units", default="", help="comma-separated units, such as siso,xmem")
    parser.add_argument("--jobs", type=int, default=6)
    parser.add_argument("--timeout", type=float, default=2400.0, help="wall-clock limit per mutant in seconds")
    args = parser.parse_args()

    rows = read_table(args.table)
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if args.units:
        units = set(args.units.split(","))
        rows = [row for row in rows if row["file"].split("/")[1] in units]
    if not rows:
        sys.exit("no mutant selected")
    # a waiver needs its reason on a "# waived" line, and only two are allowed
    reasons = waiver_reasons(args.table)
    waived = [row["id"] for row in read_table(args.table) if row.get("test_after_review") == WAIVED]
    if len(waived) > MAX_WAIVERS:
        sys.exit(f"{len(waived)} waived mutants ({', '.join(waived)}), at most {MAX_WAIVERS} are allowed")

    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=min(args.jobs, 6)) as pool:
        results = list(pool.map(lambda row: run_row(row, args.timeout, reasons), rows))
    elapsed = time.monotonic() - start

    # summary
    BUILD.mkdir(parents=True, exist_ok=True)
    lines = ["id\tfile\tline\tclass\toperator\tresult\tseconds\ttest"]
    for row, test, result, seconds in results:
        lines.append("\t".join([row["id"], row["file"], row["line"], row["class"], row["operator"], result, f"{seconds:.0f}", test]))
    name = "results.tsv" if args.table.resolve() == TABLE else f"{args.table.stem}_results.tsv"
    (BUILD / name).write_text("\n".join(lines) + "\n")

    width = max(len(row["file"]) for row, *_ in results)
    for row, test, result, seconds in results:
        print(f"{row['id']:5} {row['file']:{width}} {row['line']:>4} {row['class']:8} {row['operator']:8} {result:12} {seconds:6.0f} s  {test}")
    passed = sum(result in PASSING for _, _, result, _ in results)
    print(f"wall time {elapsed:.0f} s")
    print(f"{passed} passed, {len(results) - passed} failed")
    sys.exit(0 if passed == len(results) else 1)


if __name__ == "__main__":
    main()
