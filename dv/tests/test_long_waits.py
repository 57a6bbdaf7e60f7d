# Long wait tests

import logging
import sys
import time
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, Event, with_timeout

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import test_doorbell as doorbell  # noqa: E402
from odr_device import COMPLETION, COMPLETIONS, MEMORY_READS, MEMORY_WRITES, NON_POSTED, Answer  # noqa: E402
from odr_inbound_model import axi_reads, dma_completions  # noqa: E402
from odr_model import OKAY  # noqa: E402
from odr_order_watch import DmaStalls  # noqa: E402
from test_dma_reads import (  # noqa: E402
    HOST_BASE,
    MSI_BASE,
    WINDOW_LOG2,
    DmaReadBench,
    HostReads,
    axi_base,
    make_msi,
    make_mwr,
    mrd_for_bytes,
    pcie_base,
)
from test_inbound_order import wait_until  # noqa: E402
from test_mmio_bresp import Bench, config_base, ecam_offset  # noqa: E402

log = logging.getLogger("cocotb.odr.long_waits")

PORT = 0
TIMEOUT_US = 1000

# The fence compares 16-bit counts, so 2^15 later BRESPs make a passed fence read as not reached
WRAP_WRITES = (1 << 15) + 232
WRITE_BASE = HOST_BASE + 0x10_0000
PROGRESS_WRITES = 8192

# Testbench bounds, in cycles from the release of the last hold
MSI_ACCEPT_CYCLES = 4
READ_RELEASE_CYCLES = 64
AR_RELEASE_CYCLES = 256
CPL_RELEASE_CYCLES = 2000

# A 4 KB MRd is read in 16 AXI reads, of which the first few are let through
DMA_READ_BYTES = 4096
AR_LET_THROUGH = 4

# Queued entries: three MSI-X writes behind a DMA write, and a 512-byte MRd with a 256-byte MRd behind it. One port
# sends at most one message every three cycles, and the bench allows one cycle more.
MSI_QUEUED = 3
MSI_FOLLOW_CYCLES = 4
QUEUED_READ_BYTES = (512, 256)

# The transmit side compares 8-bit counts of posted lines, so 128 lines sent behind a waiting request make its
# drained lines read as not sent. The earlier lines are written before the request, the passing lines while it waits.
EARLIER_LINES = 2
PASSING_LINES = 136
LINE_BYTES = 64
BURST_BYTES = 256
EARLIER_OFFSET = 0x400
PASSING_OFFSET = 0x1000
CREDIT_RELEASE_CYCLES = 64
QUEUED_READS = 8
QUEUED_READ_CYCLES = 3000
LINES_SENT_CYCLES = 8000
CPL_QUEUE_CYCLES = 200

# Deadline test: a line opened by a doorbell ring and held by a 2-beat write that stalls between its beats
HOLD_CYCLES = 256
W_STALL_CYCLES = 70_000
DOORBELL_STRIDE_LOG2 = 5
DOORBELL_COUNT = 2
LINE_OFFSET = doorbell.DOORBELL_OFFSET
DOORBELL_NUMBER = 1
HELD_OFFSET = LINE_OFFSET + 0x08
LATE_OFFSET = LINE_OFFSET + 0x10

# Entry within 8 cycles, commit within 8 cycles of the later of deadline and last beat, start within 16
COMMIT_START_CYCLES = 8 + 8 + 16

# Read stream test. One port takes about one AR in three cycles, so the stream runs 4-beat reads on both ports to
# keep R busy in every cycle.
STREAM_READS = 500
STREAM_BEATS = 4
STREAM_PORTS = (0, 1)
STREAM_IDS = range(1, 16)
CONFIG_AFTER_BEATS = 300
STREAM_WINDOW = 200
STREAM_DENSITY = 0.8
CPL_HEADER_BYTE = 0x0A


class MsiOffer:
    """First offer of the interrupt message and every withdrawal of msi_valid before msi_ready."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.first = None
        self.withdrawn = []
        self.waiting = False
        self.accepted = 0
        bench.env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        valid = int(self.dut.msi_valid.value)
        accepted = sum(len(cycles) for cycles in self.bench.msi.accepted)
        if self.waiting and not valid:
            self.withdrawn.append(cycle)
        if valid and self.first is None:
            self.first = cycle
        self.waiting = bool(valid) and accepted == self.accepted
        self.accepted = accepted


class WriteBeatGate:
    """Keep one W beat of the host master out of its channel queue until it is opened."""

    def __init__(self, env):
        self.channel = env.host.write_if.w_channel
        self.send = self.channel.send
        self.channel.send = self._send
        self.beats = 0
        self.held = None
        self.opened = Event()

    def hold(self, index):
        self.held = self.beats + index
        self.opened.clear()

    def open(self):
        self.opened.set()

    async def _send(self, beat):
        if self.beats == self.held:
            await self.opened.wait()
        self.beats += 1
        await self.send(beat)


class CompletionArrivals:
    """Cycle and tag of every Cpl without data taken on the receive stream of one port."""

    def __init__(self, env, port):
        dut = env.dut
        self.signals = {name: getattr(dut, f"p{port}_rx_{name}") for name in ("valid", "ready", "sop", "sop_pos",
                                                                               "data")}
        self.arrivals = []
        self.env = env
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        signals = self.signals
        if self.env.in_reset or not (int(signals["valid"].value) and int(signals["ready"].value)
                                     and int(signals["sop"].value)):
            return
        start = 4 if int(signals["sop_pos"].value) else 0
        data = int(signals["data"].value)
        dw0 = (data >> (32 * start)) & 0xFFFFFFFF
        if dw0 >> 24 == CPL_HEADER_BYTE:
            dw2 = (data >> (32 * (start + 2))) & 0xFFFFFFFF
            self.arrivals.append((cycle, (dw2 >> 8) & 0xFF))


async def send_wrap_writes(bench, count=WRAP_WRITES, base=WRITE_BASE):
    """Send 1-DW MWrs, wait for all of their BRESPs and return the bytes sent."""
    env = bench.env
    watch = bench.dma_watch[PORT]
    answered = len(watch.b_cycles)
    payload = bytearray()
    for index in range(count):
        tlp = make_mwr(bench.rng, base + 4 * index, 1)
        payload += tlp.data
        bench.send_write(PORT, tlp, label=f"wrap write {index}")
    log.info("cycle %d: %d 1-DW MWrs queued", env.cycle, count)

    start = env.cycle
    wall = time.time()
    reported = 0
    while len(watch.b_cycles) - answered < count:
        assert env.cycle - start < 4 * count, \
            f"{len(watch.b_cycles) - answered} of {count} BRESPs in {env.cycle - start} cycles"
        await ClockCycles(bench.dut.clk, 256)
        done = len(watch.b_cycles) - answered
        if done - reported >= PROGRESS_WRITES:
            reported = done
            log.info("cycle %d: %d BRESPs", env.cycle, done)
    cycles = env.cycle - start
    log.info("cycle %d: %d MWrs answered in %d cycles (%.2f per cycle), %.1f s", env.cycle, count, cycles,
             count / cycles, time.time() - wall)
    return bytes(payload)


def check_written(bench, payload, base=WRITE_BASE):
    stored = bench.env.dma[PORT].read(base, len(payload))
    if stored != payload:
        wrong = next(index for index in range(len(payload)) if stored[index] != payload[index])
        raise AssertionError(f"DMA memory differs from the MWrs at byte {wrong} ({base + wrong:#x})")


async def release_msi(bench, offer):
    """Raise msi_ready and return the cycles from then to the acceptance of the message, or None."""
    env = bench.env
    accepted = bench.msi.accepted_from(PORT)
    bench.msi.hold = False
    released = env.cycle
    await wait_until(env, lambda: bench.msi.accepted_from(PORT) > accepted, 400)
    if bench.msi.accepted_from(PORT) == accepted:
        return released, None
    return released, bench.msi.accepted[PORT][accepted] - released


async def write_lines(env, address, count, ids=16):
    """Write count 64-byte lines from address in 256-byte bursts, wait for every B and return the bytes."""
    data = env.rng.randbytes(count * LINE_BYTES)
    tasks = [env.host_write_nowait(address + offset, data[offset:offset + BURST_BYTES], awid=index % ids)
             for index, offset in enumerate(range(0, len(data), BURST_BYTES))]
    responses = [await with_timeout(task, 200, "us") for task in tasks]
    assert all(response.resp == OKAY for response in responses), \
        f"line writes answered {[response.resp for response in responses]}"
    return data


def lines_at_device(device, start, stop, since=0):
    """64-byte lines in [start, stop) that MWrs carried to the device, from record index since on."""
    lines = set()
    for record in device.received[since:]:
        tlp = record.tlp
        if tlp.fmt_type in MEMORY_WRITES and start <= tlp.address < stop:
            lines.update(range(tlp.address & ~0x3F, tlp.address + 4 * tlp.length, LINE_BYTES))
    return lines


def first_record(device, kinds, since=0):
    """Index of the first TLP of one of the kinds received from record index since on, or None."""
    return next((index for index, record in enumerate(device.received) if index >= since
                 and record.tlp.fmt_type in kinds), None)


def last_write_to(device, start, stop):
    """Index of the last MWr record with a DW in [start, stop), or None."""
    found = None
    for index, record in enumerate(device.received):
        tlp = record.tlp
        if tlp.fmt_type in MEMORY_WRITES and tlp.address < stop and tlp.address + 4 * tlp.length > start:
            found = index
    return found


async def pass_lines(bench, label):
    """Write the passing lines while a request waits, and return how many reached the device."""
    env = bench.env
    device = env.devices[PORT]
    since = len(device.received)
    start = pcie_base(PORT) + PASSING_OFFSET
    started = env.cycle
    await write_lines(env, axi_base(PORT) + PASSING_OFFSET, PASSING_LINES)
    assert await wait_until(env, lambda: not env.model.pending(), LINES_SENT_CYCLES), \
        f"{env.model.pending()} bytes of the passing lines not at the device"
    passed = len(lines_at_device(device, start, start + PASSING_LINES * LINE_BYTES, since))
    log.info("cycle %d: %d lines sent past the waiting %s in %d cycles", env.cycle, passed, label,
             env.cycle - started)
    assert passed == PASSING_LINES, f"{passed} of {PASSING_LINES} passing lines reached the device"
    return passed


# MSI-X write offered with msi_ready low while 2^15 later writes complete
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_msix_after_fence_wrap(dut):
    bench = DmaReadBench(dut, gap=0.0, start=0)
    await bench.start()
    env = bench.env
    offer = MsiOffer(bench)

    # Offer the MSI-X write with msi_ready low
    bench.msi.hold = True
    bench.send_write(PORT, make_msi(bench.rng, MSI_BASE + 0x10))
    assert await wait_until(env, lambda: offer.first is not None, 400), "the MSI-X write was never offered"
    log.info("cycle %d: MSI-X write offered with msi_ready low", offer.first)

    # Complete the later writes, then raise msi_ready
    payload = await send_wrap_writes(bench)
    withdrawn = list(offer.withdrawn)
    released, latency = await release_msi(bench, offer)
    log.info("cycle %d: msi_ready raised, MSI-X accepted %s cycles later, msi_valid withdrawn at %s", released,
             latency, withdrawn[:4])
    assert not withdrawn, f"msi_valid fell at cycle {withdrawn[0]} before msi_ready, {WRAP_WRITES} later writes " \
                          f"completing"
    assert latency is not None and latency <= MSI_ACCEPT_CYCLES, \
        f"MSI-X write accepted {latency} cycles after msi_ready rose, bound {MSI_ACCEPT_CYCLES}"
    check_written(bench, payload)
    await bench.finish()


# MMIO read data behind a held MSI-X write while 2^15 later writes complete
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_data_after_fence_wrap(dut):
    bench = DmaReadBench(dut, gap=0.0, start=0)
    await bench.start()
    env = bench.env
    host = HostReads(bench)
    await host.setup(PORT)
    device = env.devices[PORT]
    offer = MsiOffer(bench)
    arid = 2
    address = 0x40

    # Hold the read's CplD at the device and offer an MSI-X write with msi_ready low
    device.withhold_completions = True
    read = cocotb.start_soon(env.host.read(axi_base(PORT) + address, 32, arid=arid))
    assert await wait_until(env, lambda: device.cpl_queue, 400), "the host read never reached the device"
    bench.msi.hold = True
    bench.send_write(PORT, make_msi(bench.rng, MSI_BASE + 0x20))
    assert await wait_until(env, lambda: offer.first is not None, 400), "the MSI-X write was never offered"

    # Send the CplD behind the MSI-X write, then the later writes
    device.release_completions()
    assert await wait_until(env, lambda: device.completions_idle() and not bench.rx[PORT].busy, 400), \
        "the CplD did not leave the receive driver"
    log.info("cycle %d: CplD received behind the MSI-X write offered at cycle %d", env.cycle, offer.first)
    payload = await send_wrap_writes(bench)
    assert not read.done(), "R data returned before the earlier MSI-X write was accepted"

    # Raise msi_ready and wait for the R data
    released, latency = await release_msi(bench, offer)
    accepted = bench.msi.accepted[PORT][0] if bench.msi.accepted[PORT] else None
    await wait_until(env, read.done, READ_RELEASE_CYCLES + 400)
    first_beat = next((cycle for cycle in host.first_beat.get(arid, []) if accepted and cycle >= accepted), None)
    delay = None if first_beat is None else first_beat - accepted
    log.info("cycle %d: msi_ready raised, MSI-X accepted %s cycles later, R data %s cycles after the acceptance",
             released, latency, delay)
    assert latency is not None and latency <= MSI_ACCEPT_CYCLES, \
        f"MSI-X write accepted {latency} cycles after msi_ready rose, bound {MSI_ACCEPT_CYCLES}"
    assert delay is not None and delay <= READ_RELEASE_CYCLES, \
        f"R data {delay} cycles after the MSI-X acceptance, bound {READ_RELEASE_CYCLES}"
    response = read.result()
    expected = device.read_memory(pcie_base(PORT) + address, 32)
    assert response.resp == OKAY, f"read answered {response.resp}"
    assert bytes(response.data) == expected, f"read returned {bytes(response.data).hex()}, device holds " \
                                             f"{expected.hex()}"
    check_written(bench, payload)
    await bench.finish(host.model)


# DMA read with its AXI reads held part way while 2^15 later writes complete
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_dma_read_after_fence_wrap(dut):
    bench = DmaReadBench(dut, gap=0.0, start=0)
    await bench.start()
    env = bench.env
    watch = bench.dma_watch[PORT]
    stalls = DmaStalls(env, PORT)
    bench.preload(PORT, HOST_BASE, DMA_READ_BYTES)
    segments = DMA_READ_BYTES // 256

    # Let the first AXI reads through and hold AR ready for the rest
    def hold_ar(cycle):
        if watch.ar_count >= AR_LET_THROUGH and not stalls.held["ar"]:
            stalls.hold("ar")

    env.cycle_listeners.append(hold_ar)
    bench.send_read(PORT, mrd_for_bytes(HOST_BASE, DMA_READ_BYTES, bench.next_tag()))
    assert await wait_until(env, lambda: watch.ar_count >= AR_LET_THROUGH, 400), \
        f"{watch.ar_count} AXI reads issued, expected {AR_LET_THROUGH}"
    await ClockCycles(dut.clk, 50)
    issued = watch.ar_count
    log.info("cycle %d: AR ready held after %d of %d AXI reads", env.cycle, issued, segments)
    assert issued < segments, f"all {issued} AXI reads issued before AR ready was held"

    # Complete the later writes, then let AR through again
    payload = await send_wrap_writes(bench)
    assert watch.ar_count == issued, f"{watch.ar_count - issued} AXI reads taken with AR ready held"
    env.cycle_listeners.remove(hold_ar)
    stalls.hold("ar", False)
    released = env.cycle
    await wait_until(env, lambda: watch.ar_count == segments, AR_RELEASE_CYCLES)
    ar_done = env.cycle - released
    await wait_until(env, lambda: not bench.cpl[PORT].pending, CPL_RELEASE_CYCLES)
    log.info("cycle %d: AR ready returned, %d of %d AXI reads issued after %d cycles, %d completions missing",
             released, watch.ar_count, segments, ar_done,
             sum(len(state["completions"]) for state in bench.cpl[PORT].pending.values()))
    assert watch.ar_count == segments, \
        f"{watch.ar_count} of {segments} AXI reads issued {AR_RELEASE_CYCLES} cycles after AR ready returned"
    assert not bench.cpl[PORT].pending, f"CplDs missing {CPL_RELEASE_CYCLES} cycles after AR ready returned"
    check_written(bench, payload)
    await bench.finish()


# MSI-X writes behind the head of the queue while 2^15 later writes complete
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_msix_queue_after_fence_wrap(dut):
    bench = DmaReadBench(dut, gap=0.0, start=0)
    await bench.start()
    env = bench.env
    offer = MsiOffer(bench)
    watch = bench.dma_watch[PORT]

    # Queue a DMA write and the MSI-X writes behind it with msi_ready low
    bench.msi.hold = True
    lead = make_mwr(bench.rng, WRITE_BASE - 0x100, 8)
    bench.send_write(PORT, lead, label="lead write")
    for index in range(MSI_QUEUED):
        bench.send_write(PORT, make_msi(bench.rng, MSI_BASE + 0x40 + 4 * index), label=f"MSI-X write {index + 1}")
    assert await wait_until(env, lambda: offer.first is not None and not bench.rx[PORT].busy, 400), \
        "the first MSI-X write was never offered"
    log.info("cycle %d: first of %d MSI-X writes offered with msi_ready low, lead BRESP at cycle %s", offer.first,
             MSI_QUEUED, watch.b_cycles[:1])
    assert len(watch.b_cycles) == 1, f"{len(watch.b_cycles)} BRESPs before the later writes, expected 1"

    # Complete the later writes, then raise msi_ready
    payload = await send_wrap_writes(bench)
    withdrawn = list(offer.withdrawn)
    bench.msi.hold = False
    released = env.cycle
    await wait_until(env, lambda: bench.msi.accepted_from(PORT) >= MSI_QUEUED, 400)
    accepted = list(bench.msi.accepted[PORT])
    gaps = [cycle - previous for previous, cycle in zip([released] + accepted, accepted)]
    log.info("cycle %d: msi_ready raised, %d of %d MSI-X writes accepted, %s cycles apart", released,
             len(accepted), MSI_QUEUED, gaps)
    assert not withdrawn, f"msi_valid fell at cycle {withdrawn[0]} before msi_ready"
    assert len(accepted) == MSI_QUEUED, \
        f"{len(accepted)} of {MSI_QUEUED} MSI-X writes accepted 400 cycles after msi_ready rose"
    assert gaps[0] <= MSI_ACCEPT_CYCLES, \
        f"first MSI-X write accepted {gaps[0]} cycles after msi_ready rose, bound {MSI_ACCEPT_CYCLES}"
    assert max(gaps[1:]) <= MSI_FOLLOW_CYCLES, \
        f"MSI-X writes accepted {gaps[1:]} cycles after the one before, bound {MSI_FOLLOW_CYCLES}"
    assert bytes(env.dma[PORT].read(lead.address, 4 * lead.length)) == bytes(lead.data), \
        "DMA memory differs from the lead write"
    check_written(bench, payload)
    await bench.finish()


# MRds in the read planner and the NP queue behind a held AR while 2^15 later writes complete
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_queued_reads_after_fence_wrap(dut):
    bench = DmaReadBench(dut, gap=0.0, start=0)
    await bench.start()
    env = bench.env
    watch = bench.dma_watch[PORT]
    stalls = DmaStalls(env, PORT)
    bench.preload(PORT, HOST_BASE, sum(QUEUED_READ_BYTES))
    arvalid = getattr(dut, f"p{PORT}_m_axi_arvalid")

    # Hold AR ready and send the MRds back to back
    stalls.hold("ar")
    requests = []
    address = HOST_BASE
    for length in QUEUED_READ_BYTES:
        requests.append(mrd_for_bytes(address, length, bench.next_tag()))
        address += length
    for tlp in requests:
        bench.send_read(PORT, tlp)
    segments = sum(len(axi_reads(tlp)) for tlp in requests)
    assert await wait_until(env, lambda: int(arvalid.value) and not bench.rx[PORT].busy, 400), \
        "the first AXI read was never offered"
    log.info("cycle %d: first of %d AXI reads offered with AR ready low", env.cycle, segments)

    # Complete the later writes, then let AR through
    payload = await send_wrap_writes(bench)
    assert watch.ar_count == 0, f"{watch.ar_count} AXI reads taken with AR ready held"
    stalls.hold("ar", False)
    released = env.cycle
    await wait_until(env, lambda: watch.ar_count == segments, AR_RELEASE_CYCLES)
    ar_done = env.cycle - released
    await wait_until(env, lambda: not bench.cpl[PORT].pending, CPL_RELEASE_CYCLES)
    arrivals = bench.cpl[PORT].arrivals
    log.info("cycle %d: AR ready returned, %d of %d AXI reads issued after %d cycles, %d CplDs by cycle %s",
             released, watch.ar_count, segments, ar_done, len(arrivals), arrivals[-1][0] if arrivals else None)
    assert watch.ar_count == segments, \
        f"{watch.ar_count} of {segments} AXI reads issued {AR_RELEASE_CYCLES} cycles after AR ready returned"
    assert not bench.cpl[PORT].pending, \
        f"CplDs of {[state['label'] for state in bench.cpl[PORT].pending.values()]} missing " \
        f"{CPL_RELEASE_CYCLES} cycles after AR ready returned"
    tags = [tag for _, tag in arrivals]
    expected = [tlp.tag for tlp in requests
                for _ in dma_completions(tlp, bench.boundary[PORT], bench.models[PORT].read_bytes)]
    assert tags == expected, f"CplD tags in the order {tags}, expected {expected}"
    check_written(bench, payload)
    await bench.finish()


# Host read held for NP credits while more than 128 posted lines pass it
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_request_after_posted_wrap(dut):
    bench = DmaReadBench(dut, gap=0.0, start=0)
    env = bench.env
    env.set_credits(PORT, NON_POSTED, 1, 0)
    await bench.start()
    host = HostReads(bench)
    await host.setup(PORT)
    device = env.devices[PORT]
    device.withhold_types.add(NON_POSTED)
    base = axi_base(PORT)
    earlier_bytes = EARLIER_LINES * LINE_BYTES

    # Spend the one NP header credit on a first read
    first = await with_timeout(env.host_read(base, 32, arid=1), 20, "us")
    assert first.resp == OKAY, f"first read answered {first.resp}"
    assert device.available(NON_POSTED)[0] == 0, f"NP credits {device.available(NON_POSTED)} after the first read"

    # Write the earlier lines, then start the read of them
    earlier = await write_lines(env, base + EARLIER_OFFSET, EARLIER_LINES)
    requests = len(device.requests)
    read = cocotb.start_soon(env.host_read(base + EARLIER_OFFSET, earlier_bytes, arid=2))
    start = pcie_base(PORT) + EARLIER_OFFSET
    assert await wait_until(env, lambda: len(lines_at_device(device, start, start + earlier_bytes)) == EARLIER_LINES,
                            400), "the earlier lines did not reach the device"
    log.info("cycle %d: read waits for NP credits, its %d earlier lines sent", env.cycle, EARLIER_LINES)

    # Pass the waiting MRd with posted lines, then return the credit
    await pass_lines(bench, "MRd")
    assert len(device.requests) == requests and not read.done(), "the MRd was sent with no NP credit"
    device.release_credits([NON_POSTED])
    released = env.cycle
    await wait_until(env, lambda: len(device.requests) > requests, CREDIT_RELEASE_CYCLES)
    sent = device.requests[requests].cycle - released if len(device.requests) > requests else None
    await wait_until(env, read.done, 400)
    log.info("cycle %d: NP credit returned, MRd at the device %s cycles later, read %s", released, sent,
             "returned" if read.done() else "still waiting")
    assert sent is not None, f"no MRd at the device {CREDIT_RELEASE_CYCLES} cycles after the NP credit returned"
    assert read.done(), "the read did not return 400 cycles after the NP credit returned"
    response = read.result()
    assert response.resp == OKAY, f"read answered {response.resp}"
    assert bytes(response.data) == earlier, f"read returned {bytes(response.data).hex()}, the earlier writes " \
                                            f"wrote {earlier.hex()}"
    mrd = first_record(device, MEMORY_READS, last_write_to(device, start, start + earlier_bytes))
    assert mrd is not None and device.received[mrd].tlp.address == start, \
        "the MRd reached the device ahead of its earlier lines"
    await bench.finish(host.model)


# Reads queued for NP credits, the last of them in the tracker's forwarding queue, while posted lines pass them
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_queue_full_after_posted_wrap(dut):
    bench = DmaReadBench(dut, gap=0.0, start=0)
    env = bench.env
    env.set_credits(PORT, NON_POSTED, 1, 0)
    await bench.start()
    host = HostReads(bench)
    await host.setup(PORT)
    device = env.devices[PORT]
    device.withhold_types.add(NON_POSTED)
    base = axi_base(PORT)

    # Spend the one NP header credit on a first read
    first = await with_timeout(env.host_read(base, 32, arid=1), 20, "us")
    assert first.resp == OKAY, f"first read answered {first.resp}"

    # Queue more reads than the transmit NP queue holds, so that the last ones wait in the tracker
    earlier = await write_lines(env, base + EARLIER_OFFSET, QUEUED_READS // 2)
    requests = len(device.requests)
    reads = [cocotb.start_soon(env.host_read(base + EARLIER_OFFSET + 32 * index, 32, arid=2 + index))
             for index in range(QUEUED_READS)]
    await ClockCycles(dut.clk, 200)
    assert len(device.requests) == requests, "an MRd was sent with no NP credit"
    log.info("cycle %d: %d reads wait for NP credits", env.cycle, QUEUED_READS)

    # Pass the waiting reads with posted lines, then let the credits flow again
    await pass_lines(bench, "reads")
    assert len(device.requests) == requests and not any(read.done() for read in reads), \
        "an MRd was sent with no NP credit"
    device.withhold_types.discard(NON_POSTED)
    device.release_credits([NON_POSTED])
    released = env.cycle
    await wait_until(env, lambda: all(read.done() for read in reads), QUEUED_READ_CYCLES)
    done = sum(read.done() for read in reads)
    log.info("cycle %d: NP credits returned at cycle %d, %d of %d reads returned, %d MRds sent", env.cycle,
             released, done, QUEUED_READS, len(device.requests) - requests)
    assert done == QUEUED_READS, \
        f"{done} of {QUEUED_READS} reads returned {QUEUED_READ_CYCLES} cycles after the NP credits returned"
    for index, read in enumerate(reads):
        response = read.result()
        assert response.resp == OKAY, f"read {index} answered {response.resp}"
        assert bytes(response.data) == earlier[32 * index:32 * index + 32], f"read {index} returned wrong data"
    await bench.finish(host.model)


# DMA read completion held for completion credits while more than 128 posted lines pass it
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_completion_after_posted_wrap(dut):
    bench = DmaReadBench(dut, gap=0.0, start=0)
    env = bench.env
    env.set_credits(PORT, COMPLETION, 1, 0)
    await bench.start()
    await env.setup_memory_window(PORT, axi_base(PORT), pcie_base(PORT), WINDOW_LOG2, combine=True)
    device = env.devices[PORT]
    device.withhold_types.add(COMPLETION)
    watch = bench.dma_watch[PORT]
    checker = bench.cpl[PORT]
    bench.preload(PORT, HOST_BASE, 0x400)

    # Spend the one completion header credit on a 1-DW read
    bench.send_read(PORT, mrd_for_bytes(HOST_BASE + 0x300, 4, bench.next_tag()))
    assert await wait_until(env, lambda: not checker.pending, 400), "the first CplD never arrived"
    assert device.available(COMPLETION)[0] == 0, \
        f"completion credits {device.available(COMPLETION)} after the first CplD"

    # Write the earlier lines, then send the MRd and let its CplD reach the head of the queue
    await write_lines(env, axi_base(PORT) + EARLIER_OFFSET, EARLIER_LINES)
    tlp = mrd_for_bytes(HOST_BASE, QUEUED_READ_BYTES[1], bench.next_tag())
    bench.send_read(PORT, tlp)
    segments = watch.ar_count + len(axi_reads(tlp))
    assert await wait_until(env, lambda: watch.ar_count == segments, 400), "the AXI read of the MRd never issued"
    await ClockCycles(dut.clk, CPL_QUEUE_CYCLES)
    start = pcie_base(PORT) + EARLIER_OFFSET
    earlier_sent = len(lines_at_device(device, start, start + EARLIER_LINES * LINE_BYTES))
    log.info("cycle %d: CplD waits for completion credits, %d of its %d earlier lines sent", env.cycle,
             earlier_sent, EARLIER_LINES)
    assert earlier_sent == EARLIER_LINES, f"{earlier_sent} of {EARLIER_LINES} earlier lines sent before the CplD"

    # Pass the waiting CplD with posted lines, then return the credit
    await pass_lines(bench, "CplD")
    assert tlp.tag in checker.pending and checker.received == 1, "a CplD was sent with no completion credit"
    device.release_credits([COMPLETION])
    released = env.cycle
    await wait_until(env, lambda: checker.received > 1, CREDIT_RELEASE_CYCLES)
    sent = checker.arrivals[1][0] - released if checker.received > 1 else None
    await wait_until(env, lambda: not checker.pending, CPL_RELEASE_CYCLES)
    log.info("cycle %d: completion credit returned, first CplD at the device %s cycles later, %d CplDs", released,
             sent, checker.received - 1)
    assert sent is not None, f"no CplD at the device {CREDIT_RELEASE_CYCLES} cycles after the credit returned"
    assert not checker.pending, f"CplDs missing {CPL_RELEASE_CYCLES} cycles after the credit returned"
    cpl = first_record(device, COMPLETIONS, last_write_to(device, start, start + EARLIER_LINES * LINE_BYTES))
    assert cpl is not None and device.received[cpl].tlp.tag == tlp.tag, \
        "the CplD reached the device ahead of its earlier lines"
    await bench.finish()


def line_dws(device, line):
    """(offset in line, First BE, data, cycle) of every DW that MWr TLPs carried to one 64-byte line, in arrival order."""
    dws = []
    for record in device.received:
        tlp = record.tlp
        if tlp.fmt_type not in MEMORY_WRITES:
            continue
        for index in range(tlp.length):
            address = tlp.address + 4 * index
            if address & ~0x3F != line:
                continue
            enables = tlp.first_be if index == 0 else tlp.last_be if index == tlp.length - 1 else 0xF
            dws.append((address & 0x3F, enables, bytes(tlp.data[4 * index:4 * index + 4]), record.cycle))
    return dws


# Line held past its deadline by a 2-beat write whose second beat comes 70,000 cycles later
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_line_held_past_deadline(dut):
    env, _ = await doorbell.bring_up(dut, hold=HOLD_CYCLES, stride_log2=DOORBELL_STRIDE_LOG2, count=DOORBELL_COUNT)
    device = env.devices[PORT]
    gate = WriteBeatGate(env)
    rng = env.rng
    base = axi_base(PORT)
    line = pcie_base(PORT) + LINE_OFFSET
    doorbell_offset = LINE_OFFSET + (DOORBELL_NUMBER << DOORBELL_STRIDE_LOG2)
    w_cycles = []
    env.monitor.w_listeners.append(lambda cycle, data, strobe, last: w_cycles.append(cycle))
    await env.reg_write("CNT_SUPERSEDE", 0, PORT)

    # Ring the doorbell, which opens the line, then start the 2-beat write into it
    first_value = rng.randbytes(4)
    held_data = rng.randbytes(8)
    late_data = rng.randbytes(4)
    second_value = rng.randbytes(4)
    response = await env.host_write(base + doorbell_offset, first_value, size=2)
    assert response.resp == OKAY, f"doorbell ring answered {response.resp}"
    opened = w_cycles[-1]
    gate.hold(1)
    held = env.host_write_nowait(base + HELD_OFFSET, held_data, size=2)
    assert await wait_until(env, lambda: len(w_cycles) >= 2, 200), "first beat of the 2-beat write not taken"
    first_beat = w_cycles[-1]
    log.info("cycle %d: doorbell rung, cycle %d: first beat of the 2-beat write, second beat held", opened,
             first_beat)
    assert first_beat - opened < HOLD_CYCLES - COMMIT_START_CYCLES, \
        f"first beat {first_beat - opened} cycles after the ring, too late to merge before the deadline"

    # Send the second beat, then a combinable write and a second ring to the same line
    await ClockCycles(dut.clk, W_STALL_CYCLES - (env.cycle - first_beat))
    early = line_dws(device, line)
    beats_before = len(w_cycles)
    gate.open()
    late = env.host_write_nowait(base + LATE_OFFSET, late_data, size=2)
    rung = env.host_write_nowait(base + doorbell_offset, second_value, size=2)
    responses = [await with_timeout(task, 20, "us") for task in (held, late, rung)]
    last_beat = w_cycles[beats_before]
    log.info("cycle %d: second beat taken %d cycles after the first", last_beat, last_beat - first_beat)

    # Wait for the lines, then commit anything left with a barrier to another line
    await ClockCycles(dut.clk, 400)
    prompt = line_dws(device, line)
    await env.host_write(base + doorbell.FLUSH_OFFSET, rng.randbytes(4), size=2, cache=doorbell.BARRIER_CACHE)
    await env.drain()
    seen = line_dws(device, line)
    supersedes = await env.reg_read("CNT_SUPERSEDE", PORT)

    expected = [
        (HELD_OFFSET - LINE_OFFSET, 0xF, held_data[:4]),
        (HELD_OFFSET - LINE_OFFSET + 4, 0xF, held_data[4:]),
        (doorbell_offset - LINE_OFFSET, 0xF, first_value),
        (LATE_OFFSET - LINE_OFFSET, 0xF, late_data),
        (doorbell_offset - LINE_OFFSET, 0xF, second_value),
    ]
    shown = [(offset, f"{enables:x}", data.hex(), cycle - last_beat) for offset, enables, data, cycle in seen]
    log.info("DWs of the line at the device (offset, BE, data, cycle after the last beat): %s", shown)
    log.info("expected: %s, CNT_SUPERSEDE %d", [(offset, data.hex()) for offset, _, data in expected], supersedes)
    failures = []
    if not all(response.resp == OKAY for response in responses):
        failures.append(f"writes answered {[response.resp for response in responses]}")
    if early:
        failures.append(f"the line was sent during the stall, before the last beat of the write filling it: {early}")
    if [dw[:3] for dw in seen] != expected:
        failures.append(f"device saw {shown}")
    if len(prompt) != len(expected):
        failures.append(f"{len(prompt)} of {len(expected)} DWs sent within 400 cycles of the last beat")
    start = seen[0][3] - last_beat if seen else None
    if start is None or start > COMMIT_START_CYCLES:
        failures.append(f"the held line started {start} cycles after the last beat, bound {COMMIT_START_CYCLES}")
    if supersedes:
        failures.append(f"CNT_SUPERSEDE {supersedes}, the ring after the deadline superseded a due value")
    assert not failures, "; ".join(failures)
    await doorbell.finish(env)


# Configuration write answered while a long read stream returns
async def stream_bench(dut):
    bench = Bench(dut)
    await bench.start()
    env = bench.env
    await env.reg_write("CPL_TIMEOUT", 50000)

    # Open the second port and let both devices answer each read with one CplD, two cycles after its MRd
    await env.setup_port(1)
    await env.setup_memory_window(1, axi_base(1), pcie_base(1), doorbell.WINDOW_LOG2)
    for port in STREAM_PORTS:
        device = env.devices[port]
        device.completer_id = env.model.settings[port].sec_bus << 8
        device.attach_completer(bench.rx[port])
        device.cpl_delay = (2, 2)
        device.split = 0.0
        for index in range(0x1000):
            device.memory[pcie_base(port) + index] = bench.rng.randrange(256)
    for driver in bench.rx:
        driver.gap = 0.0

    # Deepen the read queues of the host master, whose depth of 2 would cap the stream
    read = env.host.read_if
    for queue in (read.ar_channel, read.r_channel, read.read_command_queue):
        queue.queue_occupancy_limit = 16
    return bench


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_config_write_beside_read_stream(dut):
    bench = await stream_bench(dut)
    env = bench.env
    arrivals = CompletionArrivals(env, PORT)
    beats = []
    env.monitor.r_listeners.append(lambda cycle, rid, rdata, rresp, rlast: beats.append(cycle))

    # Start the read stream, and the configuration write once it runs
    length = 32 * STREAM_BEATS
    reads = [cocotb.start_soon(env.host_read(axi_base(STREAM_PORTS[index % 2]) + length * (index // 2 % 32), length,
                                             arid=STREAM_IDS[index % len(STREAM_IDS)]))
             for index in range(STREAM_READS)]
    assert await wait_until(env, lambda: len(beats) >= CONFIG_AFTER_BEATS, 20 * CONFIG_AFTER_BEATS), \
        f"{len(beats)} R beats, the read stream did not start"
    config = bench.config_write(function=1, register=0x10, awid=0)
    assert await wait_until(env, lambda: arrivals.arrivals, 2000), "the CfgWr0 completion never arrived"
    arrived = arrivals.arrivals[0][0]
    log.info("cycle %d: CfgWr0 completion received, %d R beats so far", arrived, len(beats))
    response = await with_timeout(config, 100, "us")
    answered = bench.b_cycle(0, 0)
    results = [await with_timeout(task, 100, "us") for task in reads]

    # Judge the B against the stream
    window = sum(1 for cycle in beats if arrived <= cycle < arrived + STREAM_WINDOW)
    left = sum(1 for cycle in beats if cycle > answered)
    log.info("cycle %d: B %d cycles after the completion, %d R beats in the %d cycles after the completion, %d R "
             "beats after the B, stream ended at cycle %d", answered, answered - arrived, window, STREAM_WINDOW,
             left, beats[-1])
    assert window >= STREAM_DENSITY * STREAM_WINDOW, \
        f"{window} R beats in the {STREAM_WINDOW} cycles after the completion, the stream was not running"
    assert sum(1 for cycle in beats if cycle > arrived) >= STREAM_READS * STREAM_BEATS // 2, \
        "fewer than half of the R beats returned after the completion"
    assert response.resp == OKAY, f"configuration write answered {response.resp}"
    assert all(result.resp == OKAY for result in results), "a read of the stream failed"
    assert answered < beats[-1], \
        f"B {answered - arrived} cycles after the completion, {beats[-1] - answered} cycles after the read stream ended"
    await bench.finish()


# Two configuration writes whose completions return in the opposite order of their tags
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_config_writes_in_completion_order(dut):
    bench = Bench(dut)
    await bench.start()
    env = bench.env
    await env.reg_write("CPL_TIMEOUT", 50000)
    arrivals = CompletionArrivals(env, PORT)

    # Tags are given out in index order after reset, so the first write has index 0
    bench.plan.extend([Answer(delay=300), Answer(delay=20)])
    older = bench.config_write(function=2, register=0x20, awid=1)
    await bench.wait_requests(1)
    younger = bench.config_write(function=2, register=0x21, awid=2)
    await bench.wait_requests(2)
    tags = [record.tlp.tag & 0x3F for record in bench.cfg_requests[:2]]
    responses = [await with_timeout(task, 40, "us") for task in (older, younger)]
    await wait_until(env, lambda: len(arrivals.arrivals) >= 2, 400)
    older_b = bench.b_cycle(1, 0)
    younger_b = bench.b_cycle(2, 0)
    log.info("tag indices %s, completions at %s, B of the older write at cycle %d, of the younger at %d", tags,
             arrivals.arrivals, older_b, younger_b)
    assert tags == [0, 1], f"tag indices {tags} after reset, expected [0, 1]"
    assert [tag & 0x3F for _, tag in arrivals.arrivals[:2]] == [1, 0], \
        f"completions arrived as {arrivals.arrivals}, expected tag index 1 first"
    assert all(response.resp == OKAY for response in responses), f"writes answered {responses}"
    assert younger_b < older_b, \
        f"B of the write completed first at cycle {younger_b}, after the other at {older_b}"
    await bench.finish()
