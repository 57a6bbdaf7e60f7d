# Tests for survivors of the mutation runs

import logging

import cocotb
from cocotb.triggers import ClockCycles

import test_dma_reads as dma
import test_inbound as inbound
from test_reads import TIMEOUT_US, ReadBench, axi_base, random_read
from odr_env import pause_pattern
from odr_model import OKAY

log = logging.getLogger("cocotb.odr.mutant_kills")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_bresp_holds_read_data(dut):
    """A host read completion received after a DMA write waits for that write's BRESP."""
    bench = dma.DmaReadBench(dut)
    await bench.start()
    rng = bench.rng
    port = 0
    host = dma.HostReads(bench)
    await host.setup(port)
    device = bench.env.devices[port]
    b_channel = bench.env.dma[port].write_if.b_channel

    # Hold the BRESP of one DMA write, then let the device answer an earlier host read
    b_channel.clear_pause_generator()
    b_channel.pause = True
    device.withhold_completions = True
    read = cocotb.start_soon(bench.env.host.read(dma.axi_base(port) + 0x40, 64, arid=3))
    await ClockCycles(dut.clk, 200)
    bench.send_write(port, dma.make_mwr(rng, dma.HOST_BASE + 0x400, 8))
    await ClockCycles(dut.clk, 100)
    device.release_completions()
    await ClockCycles(dut.clk, 800)
    assert not read.done(), "MMIO read data returned while an earlier DMA write waited for its BRESP"
    log.info("read held behind the BRESP for 800 cycles")

    # Release the BRESP, and the read completes
    b_channel.pause = False
    response = await read
    assert response.resp == OKAY, f"read answered {response.resp}"
    await bench.finish(host.model)


@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_host_r_backpressure(dut):
    """Multi-segment reads on both ports with RREADY held low in bursts."""
    bench = ReadBench(dut)
    await bench.start(ports=(0, 1), cpl_delay=(0, 60))
    env = bench.env
    rng = bench.rng
    for port in (0, 1):
        bench.preload(port, 0, 0x4000)
        env.devices[port].reorder = True
    env.host.read_if.r_channel.set_pause_generator(pause_pattern(rng, 0.6, 12))

    # Issue reads in groups, most of them longer than one 256-byte segment
    for group in range(5):
        tasks = [bench.read(**random_read(rng, rng.randrange(2), max_bytes=1024)) for _ in range(12)]
        for task in tasks:
            response = await task
            assert response.resp == OKAY, f"group {group}: read answered {response.resp}"
        log.info("group %d: 12 reads returned under R backpressure", group)

    env.host.read_if.r_channel.clear_pause_generator()
    env.host.read_if.r_channel.pause = False
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_waits_for_posted_credit(dut):
    """A read leaves only after the older lines are sent, even when they are committed and wait for credit."""
    bench = ReadBench(dut)
    bench.env.set_credits(0, "p", 2, 8)
    await bench.start(hold=16)
    env = bench.env
    device = env.devices[0]
    bench.preload(0, 0, 0x1000)
    order = []
    device.listeners.append(lambda port, record: order.append((record.cycle, record.tlp.fmt_type.name)))

    # Hold back posted credit, so that committed lines queue behind the first two MWr
    device.withhold = True
    writes = [env.host_write_nowait(axi_base(0) + 0x40 * index, bench.rng.randbytes(8)) for index in range(6)]
    await ClockCycles(dut.clk, 300)
    sent = [kind for _, kind in order]
    log.info("with posted credit held back the device saw %s", sent)
    assert "MEM_READ" not in sent and len(sent) < 6, f"device saw {sent} before the read"

    # Read another line, which must wait for the queued lines
    read = bench.read(axi_base(0) + 0x800, 16)
    await ClockCycles(dut.clk, 300)
    kinds = [kind for _, kind in order]
    assert "MEM_READ" not in kinds, f"device order {kinds}: the MRd passed committed lines that wait for credit"

    # Return the credit, and every write and the read finish in order
    device.release_credits()
    device.withhold = False
    for task in writes:
        assert (await task).resp == OKAY, "write not answered OKAY"
    assert (await read).resp == OKAY, "read not answered OKAY"
    kinds = [kind for _, kind in order]
    log.info("device order %s", kinds)
    assert kinds.index("MEM_READ") == 6, f"device order {kinds}, expected six MWr ahead of the MRd"
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_dma_writes_aw_stall(dut):
    """DMA writes keep every AW while the AW channel of the DMA master is stalled for long stretches."""
    bench = inbound.InboundBench(dut, seed=23)
    await bench.start(mps_code=2)
    rng = bench.rng
    aw_channel = bench.rams[0].write_if.aw_channel

    # Queue short writes behind a stalled AW channel, then let it go, three times over
    for round_index in range(3):
        aw_channel.clear_pause_generator()
        aw_channel.pause = True
        for _ in range(24):
            length = rng.randrange(1, 9)
            bench.send(0, inbound.make_mwr(rng, inbound.random_address(rng, 0, 4, length), length))
        await ClockCycles(dut.clk, 400)
        aw_channel.pause = False
        await ClockCycles(dut.clk, 200)
        log.info("round %d: 24 writes queued behind a 400-cycle AW stall", round_index)
    await bench.check()
