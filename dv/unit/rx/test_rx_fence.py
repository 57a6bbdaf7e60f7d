"""Unit tests of the upstream fences of the MSI-X queue and the read engine."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotbext.pcie.core.tlp import Tlp, TlpType

from odr_inbound_model import axi_read_beats

FENCE_MASK = 0xFFFF

# The counters run on by more than half their range while an item waits, in steps small enough
# for one queue scan per step
RUN_ON = 0x9000
RUN_STEP = 0x100


class FenceBench:
    """Drives tb_rx_fence, with the BRESP and MSI-X counts set by the test."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.bresp_count = 0
        self.msi_count = 0
        self.msi_ready = 0
        self.ar_ready = 0
        self.msi_out = []
        self.ars = []
        self.pushes = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for name in ("contained", "release_pulse", "bresp_count", "msi_count_in", "msi_push",
                     "msi_push_addr", "msi_push_data", "msi_push_fence", "msi_ready", "np_push",
                     "np_addr", "np_length", "np_tag", "np_wr_fence", "np_msi_fence", "ar_ready"):
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())
        await self.wait(2)

    async def wait(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def run(self):
        dut = self.dut
        while True:
            dut.bresp_count.value = self.bresp_count & FENCE_MASK
            dut.msi_count_in.value = self.msi_count & FENCE_MASK
            dut.msi_ready.value = self.msi_ready
            dut.ar_ready.value = self.ar_ready
            push = self.pushes.pop(0) if self.pushes else None
            dut.msi_push.value = int(push is not None and push[0] == "msi")
            dut.np_push.value = int(push is not None and push[0] == "np")
            if push is not None:
                for name, value in push[1].items():
                    getattr(dut, name).value = value
            await ReadOnly()
            if dut.msi_valid.value and self.msi_ready:
                self.msi_out.append((int(dut.msi_addr.value), int(dut.msi_data.value)))
            if dut.ar_valid.value and self.ar_ready:
                self.ars.append((int(dut.ar_addr.value), int(dut.ar_len.value) + 1))
            await RisingEdge(dut.clk)
            self.cycle += 1

    def push_msi(self, addr, data, fence):
        self.pushes.append(("msi", {"msi_push_addr": addr >> 2, "msi_push_data": data,
                                    "msi_push_fence": fence & FENCE_MASK}))

    def push_mrd(self, tlp, wr_fence, msi_fence):
        self.pushes.append(("np", {"np_addr": tlp.address >> 2, "np_length": tlp.length & 0x3FF,
                                   "np_tag": tlp.tag, "np_wr_fence": wr_fence & FENCE_MASK,
                                   "np_msi_fence": msi_fence & FENCE_MASK}))

    async def run_on(self, counter):
        """Advance one count by RUN_ON, a step a cycle."""
        self.dut._log.info("cycle %d: %s count runs on by %#x", self.cycle, counter, RUN_ON)
        for _ in range(RUN_ON // RUN_STEP):
            setattr(self, counter, getattr(self, counter) + RUN_STEP)
            await self.wait(1)

    async def wait_for(self, condition, limit):
        for _ in range(limit):
            if condition():
                return True
            await self.wait(1)
        return condition()

    async def flush(self):
        """Contain for a few cycles and release, as the port does."""
        self.dut.contained.value = 1
        await self.wait(4)
        self.dut.contained.value = 0
        self.dut.release_pulse.value = 1
        await self.wait(1)
        self.dut.release_pulse.value = 0
        await self.wait(2)


def make_mrd(address, length, tag):
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_READ
    tlp.address = address
    tlp.length = length
    tlp.first_be = 0xF
    tlp.last_be = 0 if length == 1 else 0xF
    tlp.tag = tag
    return tlp


@cocotb.test()
async def test_msi_fence_stays_passed(dut):
    """MSI-X writes through their fence stay through while the interrupt output holds them."""
    bench = FenceBench(dut)
    await bench.start()

    # Queue three writes, all through their fences, with the interrupt output held
    bench.bresp_count = 0x0104
    writes = [(0xFEE00000 + 4 * n, 0x1000 + n, 0x0100 + 2 * n) for n in range(3)]
    for addr, data, fence in writes:
        bench.push_msi(addr, data, fence)
    await bench.wait(10)
    assert bench.msi_out == [], "MSI-X write accepted with msi_ready low"
    assert dut.msi_valid.value == 1, "first MSI-X write not offered with its fence reached"

    # Let more than half the count range of later writes complete, then open the output
    await bench.run_on("bresp_count")
    bench.msi_ready = 1
    await bench.wait_for(lambda: len(bench.msi_out) == len(writes), 40)
    expect = [(addr, data) for addr, data, _ in writes]
    dut._log.info("cycle %d: %d of %d MSI-X writes offered", bench.cycle, len(bench.msi_out),
                  len(writes))
    assert bench.msi_out == expect, f"MSI-X writes {bench.msi_out}, expected {expect}"


@cocotb.test()
async def test_msi_fence_after_flush(dut):
    """A write queued after containment waits for its own fence, whatever passed before."""
    bench = FenceBench(dut)
    await bench.start()

    # Hold two writes through their fences, then discard them
    bench.bresp_count = 0x0010
    bench.push_msi(0xFEE00000, 1, 0x0010)
    bench.push_msi(0xFEE00004, 2, 0x0010)
    await bench.wait(10)
    await bench.flush()

    # Queue a write whose fence is still ahead, behind the write that was already offered
    bench.msi_ready = 1
    bench.push_msi(0xFEE00008, 3, 0x0020)
    await bench.wait(30)
    offered = [(0xFEE00000, 1)]
    assert bench.msi_out == offered, f"MSI-X writes {bench.msi_out} before the fence, expected {offered}"
    bench.bresp_count = 0x0020
    await bench.wait_for(lambda: len(bench.msi_out) == 2, 20)
    expect = offered + [(0xFEE00008, 3)]
    assert bench.msi_out == expect, f"MSI-X writes {bench.msi_out}, expected {expect}"


async def read_held_by_ar(dut, counter):
    bench = FenceBench(dut)
    await bench.start()

    # Split one MRd into two reads and queue another behind it, all through their fences
    bench.bresp_count = 0x0204
    bench.msi_count = 0x0010
    first = make_mrd(0x40000, 128, 1)
    second = make_mrd(0x50000, 64, 2)
    bench.push_mrd(first, 0x0200, 0x0010)
    bench.push_mrd(second, 0x0204, 0x0010)
    await bench.wait(20)
    assert dut.ar_valid.value == 1, "first read not offered with its fences reached"

    # Hold AR while the count runs on, then take every read
    await bench.run_on(counter)
    bench.ar_ready = 1
    expect = axi_read_beats([first, second])
    await bench.wait_for(lambda: len(bench.ars) == len(expect), 60)
    dut._log.info("cycle %d: %d of %d reads issued", bench.cycle, len(bench.ars), len(expect))
    assert bench.ars == expect, f"reads {bench.ars}, expected {expect}"


@cocotb.test()
async def test_read_write_fence_stays_passed(dut):
    """Reads of MRds through their write fence stay through while AR is held."""
    await read_held_by_ar(dut, "bresp_count")


@cocotb.test()
async def test_read_msi_fence_stays_passed(dut):
    """Reads of MRds through their MSI-X fence stay through while AR is held."""
    await read_held_by_ar(dut, "msi_count")


@cocotb.test()
async def test_read_fence_after_flush(dut):
    """An MRd queued after containment waits for its own fences."""
    bench = FenceBench(dut)
    await bench.start()

    # Hold a read through its fences, then discard it
    bench.bresp_count = 0x0010
    bench.msi_count = 0x0004
    bench.push_mrd(make_mrd(0x40000, 128, 1), 0x0010, 0x0004)
    bench.push_mrd(make_mrd(0x48000, 8, 2), 0x0010, 0x0004)
    await bench.wait(20)
    await bench.flush()

    # Queue a read whose fences are still ahead, and release them one at a time. The read that
    # was already offered completes its handshake.
    bench.ar_ready = 1
    tlp = make_mrd(0x50000, 8, 3)
    bench.push_mrd(tlp, 0x0020, 0x0008)
    await bench.wait(30)
    offered = [(0x40000, 8)]
    assert bench.ars == offered, f"reads {bench.ars} before the write fence, expected {offered}"
    bench.bresp_count = 0x0020
    await bench.wait(30)
    assert bench.ars == offered, f"reads {bench.ars} before the MSI-X fence, expected {offered}"
    bench.msi_count = 0x0008
    expect = offered + axi_read_beats([tlp])
    await bench.wait_for(lambda: len(bench.ars) == len(expect), 30)
    assert bench.ars == expect, f"reads {bench.ars}, expected {expect}"
