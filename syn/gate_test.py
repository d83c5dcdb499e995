import argparse
import json
import os
import re
import sys
import zlib
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[1]
MACROS = REPO / "rtl" / "wrap" / "asap7"
DRAWS = ("power-up 1", "power-up 2", "power-up 3")


def fail(message):
    print(f"gate_test: {message}", file=sys.stderr)
    sys.exit(1)


def config_params(config, design="atd_top"):
    text = (REPO / "syn" / "config.mk").read_text()
    block = re.search(rf"ATD_CONFIG\),{re.escape(config)}\)\nATD_DESIGN := {design}\nATD_PARAMS := (.+)\n", text)
    if not block:
        fail(f"no {design} parameter line for ATD_CONFIG={config} in syn/config.mk")
    words = block.group(1).split()
    return {name: int(value) for name, value in zip(words[::2], words[1::2])}


def cell_models():
    if "FLOW_HOME" not in os.environ:
        fail("FLOW_HOME is not set")
    folder = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(folder.glob("*RVT*.v"))
    if not models or not (folder / "empty.v").is_file():
        fail(f"no RVT cell models or empty.v in {folder}")
    return [*models, folder / "empty.v"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--config", required=True)
    parser.add_argument("--draw", action="append", choices=DRAWS, help="run only this power-up draw")
    args = parser.parse_args()

    netlist = args.netlist.resolve()
    if not netlist.is_file():
        fail(f"{netlist} not found")

    # the run must start from x, so the netlist may not preset any state
    if re.search(r"^\s*initial\b", netlist.read_text(), re.MULTILINE):
        fail(f"{netlist} has an initial statement")
    macros = sorted(MACROS.glob("*.v"))
    if not macros:
        fail(f"no macro models in {MACROS}")

    params = config_params(args.config)
    build_dir = REPO / "build" / "gate" / args.config
    sys.path.insert(0, str(REPO))

    runner = get_runner("icarus")
    runner.build(
        sources=[netlist, *cell_models(), *macros],
        hdl_toplevel="atd_top",
        build_dir=build_dir,
        includes=[REPO / "rtl" / "include"],
        defines={"ATD_MACRO_RANDOM_INIT": 1},
        timescale=("1ns", "1ps"),
        always=True,
    )

    # The first run leaves every macro word at x. The bit-exact job runs once per power-up draw,
    # each seeded from its name, which gives the flops' values and +atd_macro_seed.
    base_seed = os.environ.get("COCOTB_RANDOM_SEED", "1")
    runs = [] if args.draw else [("gate_controls_from_x", None, None)]
    for draw in args.draw or DRAWS:
        runs.append(("gate_decode", draw, zlib.crc32(f"{base_seed} {draw}".encode()) & 0x7FFFFFFF))

    # each run starts its own simulation, so each starts from x
    failed = []
    for test, draw, seed in runs:
        name = test if draw is None else f"{test}, {draw}, seed {seed}"
        print(f"gate_test: running {name}", flush=True)
        env = {"ATD_PARAMETERS": json.dumps(params), "ATD_NETLIST": str(netlist)}
        plusargs = []
        if draw is not None:
            env |= {"ATD_POWER_UP_DRAW": draw, "ATD_POWER_UP_SEED": str(seed)}
            plusargs.append(f"+atd_macro_seed={seed}")
        results = runner.test(
            test_module="dv.tests.gate.gate_top",
            hdl_toplevel="atd_top",
            build_dir=build_dir,
            test_dir=build_dir,
            seed=base_seed,
            extra_env=env,
            plusargs=plusargs,
            test_filter=rf"\.{test}$",
            results_xml=f"{test}.xml" if draw is None else f"{test}-{draw.replace(' ', '-')}.xml",
        )
        ran, lost = get_results(results)
        if ran != 1:
            fail(f"{name} ran {ran} tests, see {build_dir}")
        if lost:
            failed.append(name)
        print(f"gate_test: {name} {'failed' if lost else 'passed'}", flush=True)

    if failed:
        fail(f"{len(failed)} of {len(runs)} gate-level runs failed ({'; '.join(failed)}), see {build_dir}")
    print(f"gate_test: {len(runs)} gate-level runs passed on {netlist.name} ({params})")


if __name__ == "__main__":
    main()
