from pathlib import Path

import pytest

from dv.tests.top.tb import build_id
from dv.tests.top.tb_multi import run_shared

HERE = Path(__file__).resolve().parent

MACRO_BUILDS = [
    {"NUM_ENGINES": 2, "WINDOW_LEN": 16, "LLR_WIDTH": 5, "MAX_BLOCK_LEN": 1024},
    {"NUM_ENGINES": 8, "WINDOW_LEN": 32, "LLR_WIDTH": 8, "MAX_BLOCK_LEN": 16384},
]

# cocotb tests of other modules, each with the longest block it sends
CASES = [
    ("test_top_sweep.py", "sweep_blocks", 1000),
    ("test_top_backpressure.py", "back_to_back", 200),
    ("test_top_crc.py", "crc_stop", 120),
    ("test_top_stopping.py", "soft_output_and_stability", 512),
    ("test_top_blocks.py", "block_lengths", 6144),
]

RUNS = [
    pytest.param(parameters, module, testcase, id=f"{build_id(parameters)}-{testcase}")
    for parameters in MACRO_BUILDS
    for module, testcase, longest in CASES
    if longest <= parameters["MAX_BLOCK_LEN"]
]


@pytest.mark.parametrize("parameters, module, testcase", RUNS)
def test_top_macros(parameters, module, testcase):
    run_shared(HERE / module, parameters, "top-macros", testcase=testcase, macros=True)
