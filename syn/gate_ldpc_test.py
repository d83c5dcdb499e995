import argparse
import json
import re
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

from gate_test import MACROS, REPO, cell_models, config_params

TEST = "gate_ldpc_decode"


def fail(message):
    print(f"gate_ldpc_test: {message}", file=sys.stderr)
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--config", required=True)
    parser.add_argument("--build", type=Path, default=REPO / "build" / "gate")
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

    params = config_params(args.config, "atd_ldpc_top")
    build_dir = args.build.resolve() / args.config
    sys.path.insert(0, str(REPO))

    # the macro models are built without ATD_MACRO_RANDOM_INIT, so every word starts at x
    runner = get_runner("icarus")
    runner.build(
        sources=[netlist, *cell_models(), *macros],
        hdl_toplevel="atd_ldpc_top",
        build_dir=build_dir,
        includes=[REPO / "rtl" / "include"],
        timescale=("1ns", "1ps"),
        always=True,
    )

    print(f"gate_ldpc_test: running {TEST}", flush=True)
    results = runner.test(
        test_module="dv.tests.gate.gate_ldpc",
        hdl_toplevel="atd_ldpc_top",
        build_dir=build_dir,
        test_dir=build_dir,
        extra_env={"ATD_PARAMETERS": json.dumps(params), "ATD_NETLIST": str(netlist)},
        test_filter=rf"\.{TEST}$",
        results_xml=f"{TEST}.xml",
    )
    ran, lost = get_results(results)
    if ran != 1:
        fail(f"{TEST} ran {ran} tests, see {build_dir}")
    if lost:
        fail(f"{TEST} failed on {netlist.name}, see {build_dir}")
    print(f"gate_ldpc_test: {TEST} passed on {netlist.name} ({params})")


if __name__ == "__main__":
    main()
