# Gate-level top-level test

import re
from pathlib import Path

import cocotb
from cocotb.triggers import Timer

import test_mmio_write

HARNESS = Path(__file__).resolve().parents[1] / "tb" / "odr_tb.sv"
PORTS = 8


def harness_inputs(dut):
    """Give the harness's input ports that exist in this build."""
    names = []
    for name in re.findall(r"^\s*input\s+logic\s+(?:\[[^\]]*\]\s*)?([\w`]+)", HARNESS.read_text(), re.M):
        names += [name.replace("p``n``", f"p{port}") for port in range(PORTS)] if "``n``" in name else [name]
    names = [name for name in dict.fromkeys(names) if name not in ("clk", "rst_n")]
    return [getattr(dut, name) for name in names if hasattr(dut, name)]


@cocotb.test(timeout_time=test_mmio_write.TIMEOUT_US, timeout_unit="us")
async def test_single_writes(dut):
    # Drive every input but the clock and reset low before the environment takes over. The AXI
    # and TLP drivers leave data and flag inputs undriven until their first beat, which Icarus
    # reads as X where Verilator reads 0.
    for handle in harness_inputs(dut):
        handle.value = 0

    # Wait for the simulator to drive the harness's constant outputs, which Icarus leaves
    # unknown at time 0
    await Timer(1, "ns")
    await test_mmio_write.test_single_writes.func(dut)
