from unittest import mock

from dv.common import runner
from dv.common.runner import run_cocotb

SHARED = ("clk_i", "rst_ni")


def clog2(value):
    return max(0, (value - 1).bit_length())


def wrapper_text(module, instances):
    # instances holds (parameters, ports) pairs, each port a (direction, name, width) triple. Every
    # instance gets its own top-level ports named u<index>_<port>, and shares the clock and reset.
    ports = [f"    input  logic {name}" for name in SHARED]
    bodies = []
    for index, (parameters, instance_ports) in enumerate(instances):
        connections = [f"      .{name}({name})" for name in SHARED]
        for direction, name, width in instance_ports:
            ports.append(f"    {direction:<6} logic [{width - 1}:0] u{index}_{name}")
            connections.append(f"      .{name}(u{index}_{name})")
        overrides = ", ".join(f".{name}({value})" for name, value in parameters.items())
        bodies += [f"  {module} #({overrides}) u{index} (", ",\n".join(connections), "  );", ""]
    return "\n".join([f"module {module}_tb (", ",\n".join(ports), ");", "", *bodies, "endmodule", ""])


class Ports:
    # the ports of one instance under the names of the module's own ports
    def __init__(self, dut, index):
        self._dut = dut
        self._index = index

    def __getattr__(self, name):
        if name in SHARED:
            return getattr(self._dut, name)
        return getattr(self._dut, f"u{self._index}_{name}")


def run_instances(test_file, module, instances):
    # the wrapper is written into the build folder, and only when it changes, so that an
    # unchanged build is not verilated again
    build = runner.BUILD / "instances" / module
    top = build / f"{module}_tb.sv"
    text = wrapper_text(module, instances)
    build.mkdir(parents=True, exist_ok=True)
    if not top.exists() or top.read_text() != text:
        top.write_text(text)

    with mock.patch.object(runner, "BUILD", build):
        run_cocotb(test_file, toplevel=f"{module}_tb", sources=[f"rtl/common/{module}.sv", str(top)])
