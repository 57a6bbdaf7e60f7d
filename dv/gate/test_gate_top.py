# Gate-level top-level test

import cocotb
from cocotb.triggers import Timer

import test_mmio_write


@cocotb.test(timeout_time=test_mmio_write.TIMEOUT_US, timeout_unit="us")
async def test_single_writes(dut):
    # Wait for the simulator to drive the harness's constant outputs, which Icarus leaves
    # unknown at time 0
    await Timer(1, "ns")
    await test_mmio_write.test_single_writes.func(dut)
