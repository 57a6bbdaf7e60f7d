# Inbound ordering tests

import logging
import random
import sys
from collections import deque
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge
from cocotbext.pcie.core.tlp import TlpType

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_inbound_model import axi_reads  # noqa: E402
from odr_model import OKAY  # noqa: E402
from odr_order_watch import DmaStalls, OrderProbe, ScheduledRx  # noqa: E402
from odr_rx_driver import RX_NP_DEPTH, stream_nonposted, tlp_to_dws  # noqa: E402
from odr_watch import port_signals  # noqa: E402
from test_dma_reads import (  # noqa: E402
    HOST_BASE,
    MSI_BASE,
    DmaReadBench,
    HostReads,
    axi_base,
    make_mrd,
    make_msi,
    make_mwr,
    pcie_base,
)
from test_inbound import make_np_other  # noqa: E402

log = logging.getLogger("cocotb.odr.inbound_order")

TIMEOUT_US = 800
PORT = 0

ERR_MALFORMED = 0
ERR_SW_TRIGGER = 13
ERR_LINK_DOWN = 14
ALL_CODES = 0xFFFF
LOG_VALID = 1 << 31

# DMA stall windows, inclusive cycles from the cycle in which a case queues its TLPs
PROFILES = {
    "none": {},
    "aw": {"aw": [(0, 47)]},
    "w": {"w": [(0, 47)]},
    "b": {"b": [(0, 63)]},
    "ar": {"ar": [(0, 47)]},
    "all": {"aw": [(0, 11)], "w": [(4, 27)], "b": [(12, 63)], "ar": [(0, 79)]},
}

# Beats from the end of the first TLP to the start of the second
OFFSETS = (0, 1, 2)

# No TLP starts on the transmit stream from this cycle after a trigger
TX_START_BOUND = 4

# The B of the write ahead of a contained request is held this long past the trigger
CONTAIN_B_HOLD = 30
DRAIN_CYCLES = 4000


class OrderBench(DmaReadBench):
    """DMA read bench with scheduled receive drivers, DMA stall windows and order probes."""

    def __init__(self, dut):
        super().__init__(dut, gap=0.0, start=0)
        self.msi_windows = []

    def attach_rx(self):
        env = self.env
        dut = self.dut
        env.rx = [ScheduledRx(dut, port, dut.clk, dut.rst_n, seed=env.seed * 16 + port, gap=0.0, start=0,
                              log=env.log) for port in self.ports]
        return env.rx

    async def start(self, mps=2, rcb128=0, cpl_boundary=0, msi=True):
        await super().start(mps, rcb128, cpl_boundary, msi)
        env = self.env
        self.stalls = DmaStalls(env, PORT)
        self.probe = OrderProbe(env, PORT)
        self.failures = []
        env.cycle_listeners.append(self._msi_window)
        return self

    def _msi_window(self, cycle):
        if self.msi_windows:
            self.msi.hold = any(first <= cycle + 1 <= last for first, last in self.msi_windows)

    def check(self, condition, text):
        if not condition:
            log.error("%s", text)
            self.failures.append(text)
        return condition

    def plan_stalls(self, base, profile, msi_too=False):
        """Start the windows of a profile, and with msi_too hold msi_ready from the start to the end of its B
        window, because an MSI-X write that leads a case is accepted within a few cycles otherwise."""
        windows = PROFILES[profile]
        self.stalls.plan(base, windows)
        self.msi_windows = [(base, base + last) for _, last in windows.get("b", ())] if msi_too else []

    def clear_stalls(self):
        self.stalls.clear()
        self.msi_windows = []
        self.msi.hold = False

    async def finish(self, reads=None):
        self.clear_stalls()
        try:
            await super().finish(reads)
        except AssertionError as error:
            if self.failures:
                raise AssertionError(f"{len(self.failures)} order checks failed, first: {self.failures[0]}; "
                                     f"{error}") from error
            raise
        assert not self.failures, f"{len(self.failures)} order checks failed, first: {self.failures[0]}"


async def wait_until(env, condition, cycles):
    start = env.cycle
    while not condition() and env.cycle - start < cycles:
        await RisingEdge(env.dut.clk)
    return condition()


def with_digest(tlp):
    tlp.td = True
    return tlp


def first_tlp(bench, kind, start, offset, index):
    """The leading posted TLP, shaped so that the second TLP can start at DW4 of its last beat."""
    rng = bench.rng
    address = HOST_BASE + 0x200 * (index % 16)
    if kind == "mwr":
        if offset == 0:
            # End at DW0 to DW3 of a later beat, with the 4-DW header of an address above 4 GB
            length = (5 if start == 0 else 1) + index % 4
        else:
            length = (1, 12)[index % 2]
        return make_mwr(rng, address, length)
    tlp = make_msi(rng, MSI_BASE + 4 * (index % 64))
    return with_digest(tlp) if offset == 0 else tlp


def fits_shared(kind, start):
    # A 1-DW MSI-X write that starts at DW0 ends in its own start beat, and no second TLP can start there
    return not (kind == "msi" and start == 0)


def take_completion(device):
    entry = device.cpl_queue.pop(0)
    device.outstanding.pop(entry[4].tlp.tag, None)
    return entry[3]


async def host_completion(bench, index):
    """Issue a host read and take its CplD from the device before the device sends it."""
    env = bench.env
    device = env.devices[PORT]
    device.withhold_completions = True
    arid = index % 16
    read = cocotb.start_soon(env.host.read(axi_base(PORT) + 0x40 * (index % 64), 32, arid=arid))
    for _ in range(400):
        if device.cpl_queue:
            break
        await RisingEdge(bench.dut.clk)
    assert device.cpl_queue, "the host read never reached the device"
    return read, arid, take_completion(device)


async def order_case(bench, first_kind, second_kind, first_start, offset, second_start, profile, index):
    """Queue a posted TLP and a later TLP at a beat offset, and check that the later one waits as the rules say."""
    env = bench.env
    rx = bench.rx[PORT]
    probe = bench.probe
    ram = env.dma[PORT]
    label = (f"{first_kind} at DW{first_start}, {second_kind} at DW{second_start} {offset} beats later, "
             f"{profile} stalls")

    # Prepare the second TLP before the first is queued
    read = None
    first = first_tlp(bench, first_kind, first_start, offset, index)
    if second_kind == "cpl":
        read, arid, second = await host_completion(bench, index)
    elif second_kind == "mrd":
        address = first.address if first_kind == "mwr" else HOST_BASE + 0x2000 + 0x40 * (index % 32)
        length = (first.length + 1) if first_kind == "mwr" else 8
        second = make_mrd(address, length, bench.next_tag(), four_dw=True)
        if offset == 0:
            with_digest(second)
    else:
        second = make_msi(bench.rng, MSI_BASE + 0x100 + 4 * (index % 32))
        if offset == 0:
            with_digest(second)

    # Queue both TLPs with their gap and start the stall windows
    await RisingEdge(bench.dut.clk)
    probe.clear()
    base = env.cycle
    bench.plan_stalls(base, profile, msi_too=first_kind == "msi")
    rx.start = first_start
    bench.send_write(PORT, first, label=f"{label}: first")
    if offset:
        rx.end_beat()
        rx.idle(offset - 1)
    rx.start = second_start
    if second_kind == "mrd":
        bench.send_read(PORT, second, label=f"{label}: MRd")
    elif second_kind == "msi":
        bench.send_write(PORT, second, label=f"{label}: MSI-X")
    else:
        rx.send(second)
    rx.start = 0

    # Wait for every answer of the case
    if read is not None:
        response = await read
        bench.check(response.resp == OKAY, f"{label}: host read answered {response.resp}")
    await bench.drain()
    bench.clear_stalls()

    # Check the beat offset that the stream reached
    reached = None
    if len(probe.rx_starts) >= 2 and probe.rx_ends:
        reached = probe.rx_starts[1] - probe.rx_ends[0]

    # Find the release of the first TLP and the first offer of the second
    if first_kind == "mwr":
        release = probe.first_after(probe.b_cycles, base)
        released_by = "BRESP"
    else:
        release = probe.first_after(probe.msi_accepts, base)
        released_by = "MSI-X acceptance"
    if second_kind == "mrd":
        offered = probe.first_after(probe.ar_offers, base)
    elif second_kind == "msi":
        offered = probe.first_after(probe.msi_offers, base)
    else:
        offered = probe.first_after(probe.r_offers.get(arid, []), base)
    margin = None if release is None or offered is None else offered - release
    log.info("%s: starts at %s, ends at %s, offset reached %s, %s at +%s, second offered at +%s, margin %s", label,
             [cycle - base for cycle in probe.rx_starts], [cycle - base for cycle in probe.rx_ends], reached,
             released_by, None if release is None else release - base, None if offered is None else offered - base,
             margin)
    if offset == 0:
        bench.check(reached == 0, f"{label}: the two TLPs did not share a beat, starts {probe.rx_starts} ends "
                                  f"{probe.rx_ends}")
    bench.check(release is not None, f"{label}: no {released_by} for the first TLP")
    bench.check(offered is not None, f"{label}: the second TLP was never offered")
    if margin is not None:
        bench.check(margin >= 0, f"{label}: second TLP offered {-margin} cycles before the {released_by}")

    # Check the data written and the releases of the case
    if first_kind == "mwr":
        stored = ram.read(first.address, 4 * first.length)
        bench.check(stored == bytes(first.data), f"{label}: DMA memory holds {stored.hex()}, sent {first.data.hex()}")
    expected_pulses = 1 if second_kind == "mrd" else 0
    bench.check(len(probe.releases) == expected_pulses,
                f"{label}: {len(probe.releases)} rx_np_release pulses, expected {expected_pulses}")
    return reached


async def offset_sweep(dut, first_kind, second_kind):
    bench = OrderBench(dut)
    await bench.start()
    if second_kind == "cpl":
        host = HostReads(bench)
        await host.setup(PORT)
    else:
        host = None
    bench.preload(PORT, HOST_BASE, 0x4000)
    reached = {}
    index = 0
    for first_start in (0, 4):
        for offset in OFFSETS:
            if offset == 0 and not fits_shared(first_kind, first_start):
                log.info("%s at DW%d ends in its start beat, so no second TLP can share it", first_kind,
                         first_start)
                continue
            for second_start in ((4,) if offset == 0 else (0, 4)):
                for profile in PROFILES:
                    distance = await order_case(bench, first_kind, second_kind, first_start, offset, second_start,
                                                profile, index)
                    reached.setdefault((first_start, offset), set()).add(distance)
                    index += 1
    log.info("%d cases, offsets reached by first start and planned offset: %s", index,
             {key: sorted(value, key=str) for key, value in sorted(reached.items())})
    for (first_start, offset), distances in sorted(reached.items()):
        bench.check(offset in distances, f"planned offset {offset} after a start at DW{first_start} never reached, "
                                         f"saw {sorted(distances, key=str)}")
    await bench.finish(host.model if host else None)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_write_then_read_offsets(dut):
    await offset_sweep(dut, "mwr", "mrd")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_write_then_msix_offsets(dut):
    await offset_sweep(dut, "mwr", "msi")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_write_then_completion_offsets(dut):
    await offset_sweep(dut, "mwr", "cpl")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_msix_then_read_offsets(dut):
    await offset_sweep(dut, "msi", "mrd")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_msix_then_completion_offsets(dut):
    await offset_sweep(dut, "msi", "cpl")


# Random order mix
class OfferFence:
    """Check the fences of every AR and host R run at its first offer, which a stall would hide at the
    handshake."""

    def __init__(self, bench):
        self.bench = bench
        self.reads = []
        self.completions = []
        self.checked = 0
        self.seen = 0

    def expect_read(self, tlp, writes, msi):
        for start, _ in axi_reads(tlp):
            self.reads.append((start, writes, msi, tlp.tag))

    def expect_completion(self, arid, cycle, writes, msi):
        self.completions.append((arid, cycle, writes, msi))

    def released(self, cycle):
        probe = self.bench.probe
        bresps = sum(1 for b in probe.b_cycles if b <= cycle)
        accepted = sum(1 for accept in probe.msi_accepts if accept <= cycle)
        return bresps, accepted

    def check(self):
        probe = self.bench.probe
        for cycle, address in probe.ar_offers[self.seen:]:
            self.seen += 1
            match = next((read for read in self.reads if read[0] & ~0x1F == address & ~0x1F), None)
            if match is None:
                continue
            self.reads.remove(match)
            self.checked += 1
            _, writes, msi, tag = match
            bresps, accepted = self.released(cycle)
            self.bench.check(bresps >= writes and accepted >= msi,
                             f"AR {address:#x} of tag {tag} offered at cycle {cycle} with {bresps} BRESPs and "
                             f"{accepted} MSI-X writes accepted, {writes} and {msi} received before its MRd")
        for arid, queued, writes, msi in self.completions:
            offered = probe.first_after(probe.r_offers.get(arid, []), queued)
            if not self.bench.check(offered is not None, f"no R data for ARID {arid} after its CplD"):
                continue
            self.checked += 1
            bresps, accepted = self.released(offered)
            self.bench.check(bresps >= writes and accepted >= msi,
                             f"R data of ARID {arid} offered at cycle {offered} with {bresps} BRESPs and "
                             f"{accepted} MSI-X writes accepted, {writes} and {msi} received before its CplD")
        self.completions.clear()


async def take_completions(bench, count):
    device = bench.env.devices[PORT]
    await wait_until(bench.env, lambda: len(device.cpl_queue) >= count, 600)
    taken = []
    while device.cpl_queue:
        taken.append(take_completion(device))
    return taken


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_order_random_mix(dut):
    bench = OrderBench(dut)
    await bench.start()
    rng = bench.rng
    env = bench.env
    rx = bench.rx[PORT]
    host = HostReads(bench)
    await host.setup(PORT)
    bench.preload(PORT, HOST_BASE, 0x8000)
    fence = OfferFence(bench)
    bench.probe.clear()
    env.devices[PORT].withhold_completions = True
    reads = []

    for round_index in range(30):
        # Take the CplDs of a few host reads, to place them in the stream
        arids = rng.sample(range(16), rng.randint(1, 3))
        for arid in arids:
            reads.append(cocotb.start_soon(env.host.read(axi_base(PORT) + 0x40 * rng.randrange(64), 32, arid=arid)))
        completions = list(zip(arids, await take_completions(bench, len(arids))))
        bench.check(len(completions) == len(arids), f"round {round_index}: {len(completions)} CplDs taken for "
                                                    f"{len(arids)} host reads")

        # Queue a burst of TLPs with random starts and gaps under a random stall profile
        profile = rng.choice(list(PROFILES))
        bench.plan_stalls(env.cycle, profile, msi_too=True)
        kinds = []
        read_ranges = []
        for _ in range(rng.randint(6, 14)):
            pick = rng.random()
            if rng.random() < 0.3:
                rx.end_beat()
                rx.idle(rng.randint(0, 2))
            rx.start = rng.choice((0, 4, "dense"))
            if pick < 0.4:
                # Move a write off the bytes of an earlier MRd, because a later write may pass a read
                length = rng.randint(1, 24)
                address = HOST_BASE + 0x40 * rng.randrange(0x100)
                address = min(address, (address | 0xFFF) + 1 - 4 * length)
                if any(address < stop and start < address + 4 * length for start, stop in read_ranges):
                    address = HOST_BASE + 0x6000 + 0x40 * rng.randrange(0x40)
                bench.send_write(PORT, make_mwr(rng, address, length))
                kinds.append("MWr")
            elif pick < 0.6:
                msi = make_msi(rng, MSI_BASE + 4 * rng.randrange(64))
                bench.send_write(PORT, with_digest(msi) if rng.random() < 0.5 else msi)
                kinds.append("MSI-X")
            elif pick < 0.85 or not completions:
                length = rng.randint(1, 48)
                offset = rng.randrange(0x3F00) & ~3
                offset = min(offset, (offset | 0xFFF) + 1 - 4 * length)
                tlp = make_mrd(HOST_BASE + offset, length, bench.next_tag(), four_dw=True)
                tlp.td = rng.random() < 0.5
                fence.expect_read(tlp, bench.writes_sent[PORT], bench.msi_sent[PORT])
                read_ranges.append((tlp.address, tlp.address + 4 * length))
                bench.send_read(PORT, tlp)
                kinds.append("MRd")
            else:
                arid, completion = completions.pop(0)
                fence.expect_completion(arid, env.cycle, bench.writes_sent[PORT], bench.msi_sent[PORT])
                rx.send(completion)
                kinds.append("CplD")
        rx.start = 0
        for arid, completion in completions:
            fence.expect_completion(arid, env.cycle, bench.writes_sent[PORT], bench.msi_sent[PORT])
            rx.send(completion)
            kinds.append("CplD")
        await wait_until(env, lambda: all(task.done() for task in reads), 4000)
        await bench.drain()
        bench.clear_stalls()
        fence.check()
        log.info("round %d, %s stalls: %s, %d fences checked at the offer so far", round_index, profile,
                 " ".join(kinds), fence.checked)

    for task in reads:
        response = await task
        bench.check(response.resp == OKAY, f"host read answered {response.resp}")
    bench.check(not fence.reads, f"{len(fence.reads)} AXI reads never offered")
    await bench.finish(host.model)


# Every pair of receive entries in one shared beat
ENTRY_KINDS = ("MWr", "MSI-X", "MRd", "CfgWr0", "CplD")


def config_write(bench):
    tlp = make_np_other(TlpType.CFG_WRITE_0, bench.next_tag())
    tlp.data = bytearray(bench.rng.randbytes(4))
    return with_digest(tlp)


def queue_entry(bench, kind, start, fence, completions, area):
    """Queue one TLP of a kind that runs past DW4 of its start beat when it starts there."""
    env = bench.env
    rx = bench.rx[PORT]
    rx.start = start
    if kind == "MWr":
        bench.send_write(PORT, make_mwr(bench.rng, area, 1))
    elif kind == "MSI-X":
        bench.send_write(PORT, with_digest(make_msi(bench.rng, MSI_BASE + 4 * bench.rng.randrange(64))))
    elif kind == "MRd":
        tlp = with_digest(make_mrd(area, 4, bench.next_tag(), four_dw=True))
        fence.expect_read(tlp, bench.writes_sent[PORT], bench.msi_sent[PORT])
        bench.send_read(PORT, tlp)
    elif kind == "CfgWr0":
        tlp = config_write(bench)
        bench.send_unsupported(PORT, tlp, f"CfgWr0 tag {tlp.tag}")
    else:
        arid, completion = completions.pop(0)
        fence.expect_completion(arid, env.cycle, bench.writes_sent[PORT], bench.msi_sent[PORT])
        rx.send(completion)
    rx.start = 0


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_entry_pairs_in_shared_beats(dut):
    bench = OrderBench(dut)
    await bench.start()
    env = bench.env
    probe = bench.probe
    host = HostReads(bench)
    await host.setup(PORT)
    bench.preload(PORT, HOST_BASE, 0x8000)
    fence = OfferFence(bench)
    probe.clear()
    env.devices[PORT].withhold_completions = True
    reads = []
    index = 0

    for first in ENTRY_KINDS:
        for second in ENTRY_KINDS:
            for profile in ("none", "b"):
                # Take the CplDs of the pair from host reads
                kinds = (first, second)
                arids = [(2 * index + offset) % 16 for offset in range(kinds.count("CplD"))]
                for arid in arids:
                    reads.append(cocotb.start_soon(env.host.read(axi_base(PORT) + 0x40 * (index % 64), 32,
                                                                 arid=arid)))
                completions = list(zip(arids, await take_completions(bench, len(arids))))

                # Queue the pair so that the second starts at DW4 of the first's last beat
                await RisingEdge(dut.clk)
                starts_before = len(probe.rx_starts)
                ends_before = len(probe.rx_ends)
                releases_before = len(probe.releases)
                bench.plan_stalls(env.cycle, profile, msi_too=True)
                area = HOST_BASE + 0x100 * (index % 32) + (0 if first == "MWr" else 0x4000)
                queue_entry(bench, first, 0 if first == "CplD" else 4, fence, completions, area)
                queue_entry(bench, second, 4, fence, completions, HOST_BASE + 0x6000 + 0x40 * (index % 64)
                            if second == "MWr" else area)
                await wait_until(env, lambda: all(task.done() for task in reads), 2000)
                await bench.drain()
                bench.clear_stalls()
                fence.check()

                # Check the shared beat and the pulses of the pair
                starts = probe.rx_starts[starts_before:]
                ends = probe.rx_ends[ends_before:]
                pulses = len(probe.releases) - releases_before
                nonposted = sum(kind in ("MRd", "CfgWr0") for kind in kinds)
                label = f"{first} then {second}, {profile} stalls"
                log.info("%s: starts %s, ends %s, %d pulses", label, starts, ends, pulses)
                bench.check(len(starts) == 2 and len(ends) == 2 and starts[1] == ends[0],
                            f"{label}: no shared beat, starts {starts} ends {ends}")
                bench.check(pulses == nonposted, f"{label}: {pulses} rx_np_release pulses for {nonposted} NP "
                                                 "requests")
                index += 1

    for task in reads:
        response = await task
        bench.check(response.resp == OKAY, f"host read answered {response.resp}")
    log.info("%d pairs in shared beats, %d fences checked at the offer", index, fence.checked)
    bench.check(not fence.reads, f"{len(fence.reads)} AXI reads never offered")
    await bench.finish(host.model)


# NP queue at its advertised limit
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_queue_at_limit(dut):
    bench = OrderBench(dut)
    await bench.start()
    rng = bench.rng
    env = bench.env
    rx = bench.rx[PORT]
    probe = bench.probe
    bench.preload(PORT, HOST_BASE, 0x8000)
    order = []

    # Fill the queue to its advertised count with AR held, posted writes between the requests
    bench.stalls.hold("ar")
    for index in range(RX_NP_DEPTH):
        rx.start = (0, 4)[index % 2]
        if index % 8 == 7:
            tlp = make_np_other(TlpType.CFG_READ_0, bench.next_tag())
            bench.send_unsupported(PORT, tlp, f"CfgRd0 tag {tlp.tag} in the full queue")
        else:
            tlp = make_mrd(HOST_BASE + 0x100 * index, rng.randint(1, 64), bench.next_tag(), four_dw=True)
            tlp.td = index % 3 == 0
            bench.send_read(PORT, tlp)
        order.append(tlp.tag)
        if index % 4 == 1:
            bench.send_write(PORT, make_mwr(rng, HOST_BASE + 0x4000 + 0x80 * index, rng.randint(1, 16)))
    filled = await wait_until(env, lambda: not rx.busy, 2000)
    held_releases = len(probe.releases)
    log.info("queue filled with AR held: %d NP requests taken, %d rx_np_release pulses, %d credits left, "
             "%d BRESPs", rx.np_sent, held_releases, rx.np_credits, len(probe.b_cycles))
    bench.check(filled and rx.np_sent == RX_NP_DEPTH,
                f"only {rx.np_sent} of {RX_NP_DEPTH} advertised NP requests taken with AR held")

    # Keep posted writes flowing past the full queue
    writes_before = bench.writes_sent[PORT]
    for index in range(24):
        rx.start = rng.choice((0, 4, "dense"))
        bench.send_write(PORT, make_mwr(rng, HOST_BASE + 0x6000 + 0x40 * index, rng.randint(1, 32)))
    flowed = await wait_until(env, lambda: len(bench.dma_watch[PORT].b_cycles) >= bench.writes_sent[PORT], 3000)
    log.info("%d posted writes behind the full queue, %d of %d BRESPs, AR still held", 24,
             len(bench.dma_watch[PORT].b_cycles), bench.writes_sent[PORT])
    bench.check(flowed, f"posted writes stopped behind the full NP queue: {len(bench.dma_watch[PORT].b_cycles)} "
                        f"BRESPs for {bench.writes_sent[PORT]} writes ({writes_before} before the fill ended)")
    bench.check(len(probe.releases) <= rx.np_sent, f"{len(probe.releases)} pulses for {rx.np_sent} requests")

    # Offer requests beyond the credits, which the link partner must hold until a pulse
    for index in range(8):
        rx.start = 0
        tlp = make_mrd(HOST_BASE + 0x7000 + 0x40 * index, 16, bench.next_tag(), four_dw=True)
        bench.send_read(PORT, tlp)
        order.append(tlp.tag)
    await ClockCycles(dut.clk, 200)
    taken = rx.np_sent
    pulses = len(probe.releases)
    log.info("beyond the credits with AR held: %d taken, %d pulses, %d credit waits", taken, pulses, rx.credit_waits)
    bench.check(taken == RX_NP_DEPTH + min(8, pulses),
                f"{taken} NP requests taken with {pulses} pulses and {RX_NP_DEPTH} credits")
    if pulses < 8:
        bench.check(rx.credit_waits > 0, "the link partner never ran out of NP credits with AR held")

    # Release AR and check every request answered once, in arrival order
    bench.stalls.hold("ar", False)
    await bench.drain()
    tags = [tag for _, tag in bench.cpl[PORT].arrivals]
    firsts = list(dict.fromkeys(tags))
    log.info("after the release: %d pulses, %d completions, %d requests", len(probe.releases),
             bench.cpl[PORT].received, len(order))
    bench.check(firsts == order, f"completions in tag order {firsts}, requests arrived as {order}")
    runs = [tag for index, tag in enumerate(tags) if index == 0 or tags[index - 1] != tag]
    bench.check(runs == firsts, "completions of one request interleaved with another's")
    bench.check(len(probe.releases) == len(order), f"{len(probe.releases)} pulses for {len(order)} NP requests")
    await bench.finish()


class ReadyWatch:
    """Cycles in which a receive beat is offered and rx_ready is low."""

    def __init__(self, env, port):
        self.env = env
        self.valid, self.ready = port_signals(env.dut, port, "rx", "valid", "ready")
        self.low = []
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        if not self.env.in_reset and int(self.valid.value) and not int(self.ready.value):
            self.low.append(cycle)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_burst_within_credits(dut):
    bench = OrderBench(dut)
    await bench.start()
    env = bench.env
    rx = bench.rx[PORT]
    probe = bench.probe
    bench.preload(PORT, HOST_BASE, 0x8000)
    watch = ReadyWatch(env, PORT)

    # Send the advertised count back to back with AR held, one MRd per beat and then in shared beats
    for layout in ("one per beat", "shared beats"):
        bench.stalls.hold("ar")
        watch.low.clear()
        probe.clear()
        sent_before = rx.np_sent
        for index in range(RX_NP_DEPTH):
            tlp = make_mrd(HOST_BASE + 0x100 * index, 8, bench.next_tag(), four_dw=True)
            if layout == "shared beats":
                rx.start = 4 if index == 0 else "dense"
                with_digest(tlp)
            else:
                rx.start = 0
            bench.send_read(PORT, tlp)
        rx.start = 0
        taken = await wait_until(env, lambda: not rx.busy, 1000)
        starts, ends = probe.rx_starts, probe.rx_ends
        shared = sum(1 for index in range(1, len(starts)) if index <= len(ends) and starts[index] == ends[index - 1])
        log.info("%s: %d MRds taken in %d cycles, %d beats shared, rx_ready low in %d cycles with a beat offered",
                 layout, rx.np_sent - sent_before, ends[-1] - starts[0] + 1 if ends else 0, shared, len(watch.low))
        if layout == "shared beats":
            bench.check(shared == RX_NP_DEPTH - 1, f"{layout}: {shared} shared beats, expected {RX_NP_DEPTH - 1}")
        bench.check(taken, f"{layout}: {RX_NP_DEPTH} MRds within the advertised credits not all taken")
        bench.check(not watch.low, f"{layout}: rx_ready low at {watch.low[:8]} while the NP queue had room for "
                                   "every request within the credits")

        # Release AR and let the reads finish before the next layout
        bench.stalls.hold("ar", False)
        await bench.drain()
    await bench.finish()


# Containment and link down around a request behind a write
MALFORMED_KINDS = ("MWr with Last BE", "MRd with Last BE", "MRd of 9 DWs")


def send_malformed(bench, kind):
    """Send a 1-DW MWr or MRd with a non-zero Last BE, which the header check drops, or an MRd whose DW count
    shows only at its second beat."""
    tlp = make_mrd(HOST_BASE + 0x3000, 1, bench.next_tag(), four_dw=True)
    if kind.startswith("MWr"):
        tlp = make_mwr(bench.rng, HOST_BASE + 0x3000, 1)
    else:
        bench.models[PORT].np_requests += 1
    dws = None
    if kind.endswith("Last BE"):
        tlp.last_be = 0xF
    else:
        dws = tlp_to_dws(tlp) + [bench.rng.getrandbits(32) for _ in range(5)]
    bench.rx[PORT].send(tlp, start=0, dws=dws)


class TriggerAction:
    """Fire a software trigger or a link fall from the cycle loop, after the probe has sampled the cycle."""

    def __init__(self, bench, trigger, lead=None, delay=None, down=None):
        self.bench = bench
        self.trigger = trigger
        self.lead = lead
        self.delay = delay
        self.down = down
        self.base = None
        self.fall_cycle = None
        self.done = False

    def __call__(self, cycle):
        bench = self.bench
        env = bench.env

        # Raise the link again so that it is sampled high after down cycles low
        if self.down and self.fall_cycle is not None and cycle + 1 == self.fall_cycle + self.down:
            env.devices[PORT].bring_link_up()
        if self.done or self.base is None:
            return
        if self.trigger == "software" and cycle >= self.base + self.delay:
            cocotb.start_soon(env.reg_write_fields("CONTAIN_CTRL", PORT, TRIGGER=1))
            self.done = True
        # Aim at the MRd's last beat, which follows the write's last beat by one cycle in both layouts
        ends = bench.probe.rx_ends
        if self.trigger == "link down" and ends and cycle + 1 == ends[0] + 1 + self.lead:
            self.drop_link()
            self.fall_cycle = cycle + 1
            self.done = True

    def drop_link(self):
        # Stop the link partner in the same cycle, so that no beat is taken once link_up is sampled low
        device = self.bench.env.devices[PORT]
        device.link_up.value = 0
        device.link = False
        for queue in device.pending_updates.values():
            queue.clear()
        device.pending_returns.clear()
        self.bench.rx[PORT].stop()


def queue_round(bench, trigger, lead, shared, index):
    """Queue an MWr, the MRd behind it and, for a malformed trigger, the malformed TLP, and name their ends."""
    rng = bench.rng
    rx = bench.rx[PORT]

    # Lead with idle cycles, so that a software trigger can land before the stream starts
    rx.idle(4)
    write = make_mwr(rng, HOST_BASE + 0x1000 + 0x100 * (index % 16), 6)
    request = make_mrd(write.address, 8, bench.next_tag(), four_dw=True)
    rx.send(write, start=0)
    kind = MALFORMED_KINDS[index % len(MALFORMED_KINDS)]
    if trigger == "malformed" and lead < 0:
        send_malformed(bench, kind)
        rx.end_beat()
        rx.idle(-lead - 1)
        rx.send(request, start=0)
        return write, request, ("write", "trigger", "request")
    if shared:
        rx.send(with_digest(request), start=4)
    else:
        rx.end_beat()
        rx.send(request, start=0)
    if trigger == "malformed":
        rx.end_beat()
        rx.idle(max(lead - (2 if kind.endswith("DWs") else 1), 0))
        send_malformed(bench, kind)
        return write, request, ("write", "request", "trigger")
    return write, request, ("write", "request")


async def release_port(bench, label):
    env = bench.env
    drained = False
    for _ in range(DRAIN_CYCLES // 8):
        if (await env.reg_read_fields("CONTAIN_STATUS", PORT))["DRAINED"]:
            drained = True
            break
    bench.check(drained, f"{label}: DRAINED not set")
    await env.reg_write_fields("CONTAIN_CTRL", PORT, ARM=1)
    await env.reg_write_fields("CONTAIN_CTRL", PORT, RELEASE=1)
    await ClockCycles(bench.dut.clk, 4)
    status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
    bench.check(status["CONTAINED"] == 0, f"{label}: still contained after ARM and RELEASE, {status}")


async def contain_round(bench, trigger, shared, index, lead=None, delay=None, down=None):
    """Contain the port around an MRd that waits behind an MWr whose BRESP is held, and check every answer."""
    env = bench.env
    dut = bench.dut
    rx = bench.rx[PORT]
    probe = bench.probe
    ram = env.dma[PORT]

    # Clear the error state and hold the write's BRESP
    await env.reg_write("ERR_STATUS", ALL_CODES, PORT)
    await env.reg_write("ERR_LOG", LOG_VALID, PORT)
    await RisingEdge(dut.clk)
    probe.clear()
    bench.stalls.hold("b")
    sent_before = rx.np_sent
    released_before = rx.np_released
    action = TriggerAction(bench, trigger, lead, delay, down)
    env.cycle_listeners.append(action)

    # Queue the stream and fire the trigger
    action.base = env.cycle
    write, request, roles = queue_round(bench, trigger, lead, shared, index)
    bench.models[PORT].np_requests += 1
    old = ram.read(write.address, 4 * write.length)
    await wait_until(env, lambda: len(probe.rx_ends) >= len(roles) or action.fall_cycle is not None, 400)
    if trigger == "software":
        await wait_until(env, lambda: probe.trigger_writes, 100)
    await ClockCycles(dut.clk, 8)
    env.cycle_listeners.remove(action)
    ends = dict(zip(roles, probe.rx_ends))
    if trigger == "malformed":
        trigger_cycle = ends.get("trigger")
    elif trigger == "software":
        trigger_cycle = probe.trigger_writes[0] if probe.trigger_writes else None
    else:
        trigger_cycle = action.fall_cycle
    end_cycle = ends.get("request")
    if trigger == "link down" and "write" in ends:
        bench.check(end_cycle in (None, ends["write"] + 1), f"MRd ended at {end_cycle}, write at {ends['write']}")
        end_cycle = ends["write"] + 1
    reached = None if trigger_cycle is None or end_cycle is None else trigger_cycle - end_cycle
    cause = f"malformed {MALFORMED_KINDS[index % len(MALFORMED_KINDS)]}" if trigger == "malformed" else trigger
    if down:
        cause = f"link down for {down} cycle{'s' if down > 1 else ''}"
    label = f"{cause} {reached} cycles after the MRd's last beat, {'shared' if shared else 'separate'} beats"
    bench.check(trigger_cycle is not None, f"{label}: no trigger seen")

    # Restart the link partner's credits two cycles after a fall, so that pulses in the fall cycle count before it
    if trigger == "link down":
        await ClockCycles(dut.clk, 2 + (down or 0))
        if not down:
            env.devices[PORT].take_link_down()
        rx.clear()
        bench.models[PORT].np_requests = 0
    await ClockCycles(dut.clk, CONTAIN_B_HOLD)
    bench.stalls.hold("b", False)
    await ClockCycles(dut.clk, 200)

    # Check status, strobes, the request's fate and the written bytes
    status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
    errors = await env.reg_read("ERR_STATUS", PORT)
    code = {"malformed": ERR_MALFORMED, "software": ERR_SW_TRIGGER, "link down": ERR_LINK_DOWN}[trigger]
    bench.check(status["CONTAINED"] == 1, f"{label}: not contained, {status}")
    bench.check(errors >> code & 1, f"{label}: ERR_STATUS {errors:#06x} without bit {code}")
    if trigger == "link down":
        bench.check(status["LINK_UP"] == int(bool(down)), f"{label}: LINK_UP {status['LINK_UP']} with the link "
                                                          f"{'up again' if down else 'down'}")
    if trigger_cycle is not None:
        late = [cycle for cycle in probe.strobed_w if cycle > trigger_cycle]
        bench.check(not late, f"{label}: W beats with strobes first offered at {late}, trigger at {trigger_cycle}")
    bench.check(not probe.ar_offers, f"{label}: AR offered at {[cycle for cycle, _ in probe.ar_offers]} for an MRd "
                                     "behind a write without its BRESP at the trigger")
    stored = ram.read(write.address, 4 * write.length)
    mixed = [offset for offset in range(len(stored)) if stored[offset] not in (old[offset], write.data[offset])]
    bench.check(not mixed, f"{label}: DMA bytes {mixed} hold neither the old nor the written value")

    # Check one pulse per request taken, or none after the fall for requests taken before it
    if trigger == "link down":
        stale = [cycle for cycle in probe.releases if cycle > trigger_cycle]
        log.info("%s: pulses at %s from the fall", label, [cycle - trigger_cycle for cycle in probe.releases])
        bench.check(not stale, f"{label}: rx_np_release pulses at {stale} for requests taken before the fall at "
                               f"{trigger_cycle}")
        if not down:
            env.devices[PORT].bring_link_up()
        await ClockCycles(dut.clk, 8)
    else:
        sent = rx.np_sent - sent_before
        pulses = rx.np_released - released_before
        log.info("%s: %d NP requests taken, %d pulses", label, sent, pulses)
        bench.check(pulses == sent, f"{label}: {pulses} rx_np_release pulses for {sent} NP requests taken")

    # Release, then check a fresh write and read
    await release_port(bench, label)
    env.devices[PORT].forget_outstanding()
    for model in bench.models:
        model.memory.update({write.address + offset: stored[offset] for offset in range(len(stored))})
    bench.writes_sent[PORT] = len(bench.dma_watch[PORT].b_cycles)
    probe.clear()
    after = make_mwr(bench.rng, HOST_BASE + 0x5000 + 0x100 * (index % 16), 4)
    rx.start = 0
    bench.send_write(PORT, after)
    bench.send_read(PORT, make_mrd(after.address, 4, bench.next_tag(), four_dw=True))
    await bench.drain()
    bench.check(len(probe.releases) == 1, f"{label}: {len(probe.releases)} pulses for one MRd after the release")
    bench.check(ram.read(after.address, 16) == bytes(after.data), f"{label}: DMA write after the release lost")
    return reached


async def answered_round(bench, delay, shared, index):
    """Contain the port with a TRIGGER write while an MRd that no BRESP holds is read and answered."""
    env = bench.env
    dut = bench.dut
    rx = bench.rx[PORT]
    probe = bench.probe
    ram = env.dma[PORT]
    device = env.devices[PORT]

    # Clear the error state and queue the write and the request behind it
    await env.reg_write("ERR_STATUS", ALL_CODES, PORT)
    await env.reg_write("ERR_LOG", LOG_VALID, PORT)
    await RisingEdge(dut.clk)
    probe.clear()
    sent_before = rx.np_sent
    released_before = rx.np_released
    received_before = len(device.received)
    action = TriggerAction(bench, "software", delay=delay)
    env.cycle_listeners.append(action)
    action.base = env.cycle
    rx.idle(4)
    write = make_mwr(bench.rng, HOST_BASE + 0x1000 + 0x100 * (index % 16), 6)
    request = make_mrd(write.address, 8, bench.next_tag(), four_dw=True)
    rx.start = 0
    bench.send_write(PORT, write)
    if shared:
        with_digest(request)
        rx.start = 4
    else:
        rx.end_beat()
    label = bench.send_read(PORT, request)
    rx.start = 0
    await wait_until(env, lambda: probe.trigger_writes, 200)
    await ClockCycles(dut.clk, 300)
    env.cycle_listeners.remove(action)

    # Find the trigger, the AR offer and the completions that left whole
    trigger = probe.trigger_writes[0] if probe.trigger_writes else None
    ends = probe.rx_ends
    end_cycle = ends[1] if len(ends) >= 2 else None
    reached = None if trigger is None or end_cycle is None else trigger - end_cycle
    sent = [record for record in device.received[received_before:]
            if record.tlp.fmt_type in (TlpType.CPL, TlpType.CPL_DATA)]
    ar = [cycle - trigger for cycle, _ in probe.ar_offers] if trigger is not None else []
    outcome = "answered" if sent else ("read" if ar else "dropped")
    where = f"TRIGGER {reached} cycles after the MRd's last beat, {'shared' if shared else 'separate'} beats"
    log.info("%s: %s, AR offered at %s from the trigger, CplD starts at %s from it", where, outcome, ar,
             [record.cycle - trigger for record in sent] if trigger is not None else [])
    if not bench.check(trigger is not None, f"{where}: no trigger seen"):
        return reached, outcome

    # Check the starts, the AR offers and the pulses against the trigger
    late = [record.cycle - trigger for record in sent if record.cycle - trigger >= TX_START_BOUND]
    bench.check(not late, f"{where}: CplD started {late} cycles after the trigger without tx_nullify")
    bench.check(all(offset <= 0 for offset in ar), f"{where}: AR first offered {ar} cycles from the trigger")
    strobed = [cycle - trigger for cycle in probe.strobed_w if cycle > trigger]
    bench.check(not strobed, f"{where}: W beats with strobes first offered {strobed} cycles after the trigger")
    pulses = rx.np_released - released_before
    bench.check(pulses == rx.np_sent - sent_before,
                f"{where}: {pulses} rx_np_release pulses for {rx.np_sent - sent_before} NP requests taken")

    # Forget what containment may discard, then release and check a fresh write and read
    if request.tag in bench.cpl[PORT].pending:
        del bench.cpl[PORT].pending[request.tag]
    watch = bench.dma_watch[PORT]
    watch.reads = [read for read in watch.reads if read["label"] != label]
    await release_port(bench, where)
    device.forget_outstanding()
    stored = ram.read(write.address, 4 * write.length)
    for model in bench.models:
        model.memory.update({write.address + offset: stored[offset] for offset in range(len(stored))})
    bench.writes_sent[PORT] = len(watch.b_cycles)
    probe.clear()
    after = make_mwr(bench.rng, HOST_BASE + 0x5000 + 0x100 * (index % 16), 4)
    bench.send_write(PORT, after)
    bench.send_read(PORT, make_mrd(after.address, 4, bench.next_tag(), four_dw=True))
    await bench.drain()
    bench.check(len(probe.releases) == 1, f"{where}: {len(probe.releases)} pulses for one MRd after the release")
    return reached, outcome


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_software_trigger_around_answered_request(dut):
    bench = OrderBench(dut)
    await bench.start()
    bench.preload(PORT, HOST_BASE, 0x8000)
    _, mask = bench.env.regs.field("CONTAIN_CTRL", "TRIGGER", PORT)
    bench.probe.watch_trigger(bench.env.regs.address("CONTAIN_CTRL", PORT), mask)
    outcomes = {}
    for index, delay in enumerate(range(36)):
        for shared in (False, True):
            reached, outcome = await answered_round(bench, delay, shared, 2 * index + shared)
            outcomes.setdefault(outcome, []).append(reached)
    log.info("outcomes by trigger distance from the MRd's last beat: %s",
             {key: sorted(value, key=str) for key, value in outcomes.items()})
    for outcome in ("dropped", "read", "answered"):
        bench.check(outcome in outcomes, f"no trigger left the request {outcome}")
    await bench.finish()


async def contain_sweep(dut, trigger, plans, wanted):
    bench = OrderBench(dut)
    await bench.start()
    bench.preload(PORT, HOST_BASE, 0x8000)
    _, mask = bench.env.regs.field("CONTAIN_CTRL", "TRIGGER", PORT)
    bench.probe.watch_trigger(bench.env.regs.address("CONTAIN_CTRL", PORT), mask)
    reached = set()
    for index, (shared, lead, delay, *down) in enumerate(plans):
        distance = await contain_round(bench, trigger, shared, index, lead=lead, delay=delay,
                                       down=down[0] if down else None)
        reached.add((shared, distance))
        log.info("round %d of %d done", index + 1, len(plans))
    log.info("%s: trigger distances reached %s", trigger, sorted(reached, key=str))
    missed = [key for key in wanted if key not in reached]
    bench.check(not missed, f"{trigger}: (shared, distance) {missed} never reached")
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_malformed_trigger_around_request(dut):
    leads = (-3, -2, -1, 1, 2, 3, 4)
    plans = [(shared, lead, None) for lead in leads for shared in (False, True) for _ in MALFORMED_KINDS
             if lead > 0 or not shared]
    await contain_sweep(dut, "malformed", plans, [(shared, lead) for shared, lead, _ in plans])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_software_trigger_around_request(dut):
    plans = [(shared, None, delay) for delay in range(14) for shared in (False, True)]
    wanted = [(shared, lead) for lead in range(-2, 4) for shared in (False, True)]
    await contain_sweep(dut, "software", plans, wanted)


async def held_round(bench, lead, down, index):
    """Take an MRd while WREADY is held low behind long MWrs, then drop link_up for down cycles lead cycles
    after the MRd's last beat."""
    env = bench.env
    dut = bench.dut
    rx = bench.rx[PORT]
    probe = bench.probe
    device = env.devices[PORT]

    # Stall W until the receive path backs up, then queue the MRd behind the writes
    await RisingEdge(dut.clk)
    probe.clear()
    bench.stalls.hold("w")
    rx.start = 0
    # Send one MWr only, because a second one keeps rx_ready low until W moves
    rx.send(make_mwr(bench.rng, HOST_BASE + 0x6000 + 0x80 * (index % 16), 32))
    request = make_mrd(HOST_BASE + 0x200 * (index % 16), 8, bench.next_tag(), four_dw=True)
    if index % 2:
        request.length = 1
        request.last_be = 0xF
    rx.send(request)
    bench.models[PORT].np_requests += 1
    await wait_until(env, lambda: len(probe.rx_ends) >= 2, 200)
    held = len(probe.rx_ends)
    end_cycle = probe.rx_ends[-1] if probe.rx_ends else None
    if not bench.check(held >= 2, f"MRd behind stalled writes not taken, {held} TLPs taken"):
        bench.stalls.hold("w", False)
        await bench.drain()
        return None
    await wait_until(env, lambda: env.cycle + 1 >= end_cycle + lead, 10)

    # Drop the link for down cycles, then restart the partner's credits
    device.link_up.value = 0
    device.link = False
    for queue in device.pending_updates.values():
        queue.clear()
    device.pending_returns.clear()
    fall = env.cycle + 1
    await ClockCycles(dut.clk, down)
    device.bring_link_up()
    await ClockCycles(dut.clk, 2)
    rx.clear()
    bench.models[PORT].np_requests = 0

    # Let the writes drain, then check that no pulse followed the fall
    await ClockCycles(dut.clk, 40)
    bench.stalls.hold("w", False)
    await ClockCycles(dut.clk, 400)
    kind = "malformed MRd" if index % 2 else "MRd"
    where = f"{kind} {fall - end_cycle} cycles before a {down}-cycle link down behind writes with WREADY low"
    stale = [cycle - fall for cycle in probe.releases if cycle > fall]
    log.info("%s: pulses at %s from the fall", where, [cycle - fall for cycle in probe.releases])
    bench.check(not stale, f"{where}: rx_np_release pulses at {stale} cycles after the fall for a request taken "
                           "before it")
    status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
    bench.check(status["CONTAINED"] == 1 and status["LINK_UP"] == 1, f"{where}: status {status}")

    # Release and check a fresh read with one pulse
    await release_port(bench, where)
    device.forget_outstanding()
    bench.writes_sent[PORT] = len(bench.dma_watch[PORT].b_cycles)
    probe.clear()
    bench.send_read(PORT, make_mrd(HOST_BASE + 0x5000, 4, bench.next_tag(), four_dw=True))
    await bench.drain()
    bench.check(len(probe.releases) == 1, f"{where}: {len(probe.releases)} pulses for one MRd after the release")
    bench.check(rx.np_credits == RX_NP_DEPTH, f"{where}: link partner holds {rx.np_credits} NP credits")
    return fall - end_cycle


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_short_link_down_behind_stalled_writes(dut):
    bench = OrderBench(dut)
    await bench.start()
    bench.preload(PORT, HOST_BASE, 0x8000)
    index = 0
    for down in (1, 2):
        for lead in (1, 2, 3):
            for _ in range(2):
                await held_round(bench, lead, down, index)
                index += 1
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_release_with_full_queue(dut):
    bench = OrderBench(dut)
    await bench.start()
    env = bench.env
    rx = bench.rx[PORT]
    probe = bench.probe
    bench.preload(PORT, HOST_BASE, 0x8000)

    for round_index in range(3):
        # Fill the queue to the advertised count behind a held AR channel
        probe.clear()
        sent_before = rx.np_sent
        released_before = rx.np_released
        bench.stalls.hold("ar")
        watch = bench.dma_watch[PORT]
        label = f"queued MRd of round {round_index}"
        for index in range(RX_NP_DEPTH):
            tlp = make_mrd(HOST_BASE + 0x100 * index, 8, bench.next_tag(), four_dw=True)
            bench.models[PORT].np_requests += 1
            watch.expect_read(tlp, bench.writes_sent[PORT], bench.msi_sent[PORT], label)
            rx.send(tlp, start=(0, 4)[index % 2])
        bench.check(await wait_until(env, lambda: not rx.busy, 1000), f"round {round_index}: queue never filled")
        await ClockCycles(dut.clk, 8 * round_index)

        # Trigger, let the offered AR complete, and release at the first DRAINED that a read shows
        await env.reg_write_fields("CONTAIN_CTRL", PORT, TRIGGER=1)
        bench.stalls.hold("ar", False)
        polls = 0
        while not (await env.reg_read_fields("CONTAIN_STATUS", PORT))["DRAINED"] and polls < DRAIN_CYCLES:
            polls += 1
        await env.reg_write_fields("CONTAIN_CTRL", PORT, ARM=1)
        await env.reg_write_fields("CONTAIN_CTRL", PORT, RELEASE=1)
        released_at = env.cycle
        await ClockCycles(dut.clk, 200)
        status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
        taken = rx.np_sent - sent_before
        pulses = rx.np_released - released_before
        early = [cycle for cycle in probe.releases if cycle <= released_at]
        log.info("round %d: DRAINED after %d polls, %d requests taken, %d pulses, %d of them by the RELEASE write, "
                 "status %s", round_index, polls, taken, pulses, len(early), status)
        bench.check(status["CONTAINED"] == 0, f"round {round_index}: still contained after ARM and RELEASE")
        # Stop at a lost pulse, because the partner's missing credits would hold every later round
        if not bench.check(pulses == taken, f"round {round_index}: {pulses} rx_np_release pulses for {taken} "
                                            "requests queued when a release followed the first DRAINED"):
            break

        # Check that the partner's credits are whole again and reads pass after the release
        watch.reads = [read for read in watch.reads if read["label"] != label]
        env.devices[PORT].forget_outstanding()
        bench.writes_sent[PORT] = len(bench.dma_watch[PORT].b_cycles)
        for index in range(4):
            bench.send_read(PORT, make_mrd(HOST_BASE + 0x4000 + 0x40 * index, 4, bench.next_tag(), four_dw=True))
        await bench.drain()
        bench.check(rx.np_credits == RX_NP_DEPTH, f"round {round_index}: link partner holds {rx.np_credits} NP "
                                                  f"credits of {RX_NP_DEPTH} after the release")
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_short_link_down_around_request(dut):
    plans = [(shared, lead, None, down) for down in (1, 2) for lead in range(0, 7) for shared in (False, True)]
    await contain_sweep(dut, "link down", plans, [(shared, lead) for shared, lead, _, _ in plans])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_down_around_request(dut):
    leads = range(0, 7)
    plans = [(shared, lead, None) for lead in leads for shared in (False, True)]
    await contain_sweep(dut, "link down", plans, [(shared, lead) for shared, lead, _ in plans])


# Requests offered while link_up is low
OFFERED_KINDS = ("MRd", "malformed MRd", "CfgRd0")


def offered_request(bench, kind, index):
    """An NP request of one beat: an MRd, an MRd with a non-zero Last BE, or a CfgRd0 that gets a UR."""
    if kind == "CfgRd0":
        return make_np_other(TlpType.CFG_READ_0, bench.next_tag())
    tlp = make_mrd(HOST_BASE + 0x100 * (index % 32), 4 if kind == "MRd" else 1, bench.next_tag(), four_dw=True)
    if kind != "MRd":
        tlp.last_be = 0xF
    return tlp


class OfferedLinkDown:
    """Drop link_up after a count of NP starts while the link partner goes on offering beats, raise it again after
    down cycles, and record the handshake of every NP start with the link_up of its cycle."""

    def __init__(self, bench, after_starts, down, release_w=None):
        self.bench = bench
        self.after_starts = after_starts
        self.down = down
        self.release_w = release_w
        self.device = bench.env.devices[PORT]
        self.rx = {name: getattr(bench.dut, f"p{PORT}_rx_{name}") for name in ("valid", "ready", "sop", "sop_pos",
                                                                              "data")}
        self.starts = []
        self.low = []
        self.fall_cycle = None

    @property
    def done(self):
        return self.fall_cycle is not None and self.low and self.low[-1] < self.bench.env.cycle

    def __call__(self, cycle):
        # Sample the cycle before any drive of this listener
        link = int(self.device.link_up.value)
        if not link:
            self.low.append(cycle)
        rx = self.rx
        if int(rx["valid"].value) and int(rx["ready"].value) and int(rx["sop"].value):
            dw0 = int(rx["data"].value) >> (128 * int(rx["sop_pos"].value)) & 0xFFFFFFFF
            if stream_nonposted([dw0]):
                self.starts.append((cycle, link))

        # Raise the link so that it is sampled high after down cycles low
        if self.fall_cycle is not None:
            if cycle + 1 == self.fall_cycle + self.down:
                self.device.bring_link_up()
            if self.release_w is not None and cycle + 1 == self.fall_cycle + self.release_w:
                self.bench.stalls.hold("w", False)
            return

        # Drop the link without stopping the receive driver
        if len(self.starts) >= self.after_starts:
            device = self.device
            device.link_up.value = 0
            device.link = False
            for queue in device.pending_updates.values():
                queue.clear()
            device.pending_returns.clear()
            self.fall_cycle = cycle + 1


async def offered_round(bench, lead, down, index, release_w=None):
    """Offer NP requests of every kind through a link down behind an MWr whose BRESP is held, and check that only
    those taken after the rise pulse rx_np_release."""
    env = bench.env
    dut = bench.dut
    rx = bench.rx[PORT]
    probe = bench.probe
    ram = env.dma[PORT]
    held = release_w is not None

    # Clear the error state and hold the write's BRESP, and with W held back the stream too
    await env.reg_write("ERR_STATUS", ALL_CODES, PORT)
    await env.reg_write("ERR_LOG", LOG_VALID, PORT)
    await RisingEdge(dut.clk)
    probe.clear()
    bench.stalls.hold("b")
    if held:
        bench.stalls.hold("w")
    action = OfferedLinkDown(bench, lead, down, release_w)

    # Queue the writes and the requests behind them, then fire the fall from the cycle loop
    # Three long MWrs with W held keep rx_ready low, where one would be taken whole.
    rx.start = 0
    writes = [make_mwr(bench.rng, HOST_BASE + 0x6000 + 0x400 * (index % 4) + 0x100 * number, 32 if held else 6)
              for number in range(3 if held else 1)]
    for write in writes:
        rx.send(write)
    rx.end_beat()
    kinds = [OFFERED_KINDS[(index + position) % len(OFFERED_KINDS)] for position in range(10)]
    for position, kind in enumerate(kinds):
        rx.send(offered_request(bench, kind, 10 * index + position))
    if held:
        backed_up = await wait_until(env, lambda: rx.np_sent and int(action.rx["valid"].value) and
                                     not int(action.rx["ready"].value), 200)
        bench.check(backed_up, f"round {index}: no NP request waits at rx_ready low with W held")
    env.cycle_listeners.append(action)
    await wait_until(env, lambda: action.done and not rx.busy, 600)
    await ClockCycles(dut.clk, 8)
    env.cycle_listeners.remove(action)
    bench.stalls.hold("w", False)
    await ClockCycles(dut.clk, CONTAIN_B_HOLD)
    bench.stalls.hold("b", False)
    await ClockCycles(dut.clk, 200)

    # Count the pulses after the fall against the requests received in the new up period
    fall = action.fall_cycle
    label = f"{down}-cycle link down after {action.after_starts} NP starts" + (", W held" if held else "")
    if not bench.check(fall is not None and action.low, f"{label}: no link down"):
        return set()
    rise = action.low[-1] + 1
    received = [cycle for cycle, link in action.starts if cycle >= rise and link]
    pulses = [cycle for cycle in probe.releases if cycle > fall]
    places = []
    reached = set()
    for position, (cycle, link) in enumerate(action.starts):
        if cycle < fall:
            continue
        place = "fall" if cycle == fall else "last low" if cycle == rise - 1 else "low" if cycle < rise else "up"
        reached.add(place)
        places.append(f"{kinds[position]} at {cycle - fall}{'' if link else ' low'}")
    log.info("%s: rise at %d, NP starts %s, pulses at %s from the fall", label, rise - fall, places,
             [cycle - fall for cycle in probe.releases])
    bench.check(not [cycle for cycle in pulses if cycle < rise], f"{label}: rx_np_release while link_up was low, "
                                                                 f"at {[cycle - fall for cycle in pulses]}")
    bench.check(len(pulses) == len(received), f"{label}: {len(pulses)} rx_np_release pulses after the fall for "
                                              f"{len(received)} NP requests received after the rise")
    status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
    bench.check(status["CONTAINED"] == 1 and status["LINK_UP"] == 1, f"{label}: status {status}")

    # Restart the partner's credits, release, then check a fresh write and read
    rx.clear()
    bench.models[PORT].np_requests = 0
    await release_port(bench, label)
    env.devices[PORT].forget_outstanding()
    for write in writes:
        stored = ram.read(write.address, 4 * write.length)
        for model in bench.models:
            model.memory.update({write.address + offset: stored[offset] for offset in range(len(stored))})
    bench.writes_sent[PORT] = len(bench.dma_watch[PORT].b_cycles)
    probe.clear()
    after = make_mwr(bench.rng, HOST_BASE + 0x5000 + 0x100 * (index % 16), 4)
    bench.send_write(PORT, after)
    bench.send_read(PORT, make_mrd(after.address, 4, bench.next_tag(), four_dw=True))
    await bench.drain()
    bench.check(len(probe.releases) == 1, f"{label}: {len(probe.releases)} pulses for one MRd after the release")
    bench.check(rx.np_credits == RX_NP_DEPTH, f"{label}: link partner holds {rx.np_credits} NP credits")
    return reached


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_down_with_requests_offered(dut):
    bench = OrderBench(dut)
    await bench.start()
    bench.preload(PORT, HOST_BASE, 0x8000)
    reached = set()
    index = 0
    for down in (1, 2, 4):
        for lead in (1, 2, 3):
            reached |= await offered_round(bench, lead, down, index)
            index += 1
    for down, release_w in ((8, 2), (14, 2), (20, 6)):
        reached |= await offered_round(bench, 0, down, index, release_w=release_w)
        index += 1
    log.info("NP starts reached %s of the link down", sorted(reached))
    for place in ("fall", "low", "last low", "up"):
        bench.check(place in reached, f"no NP start taken at the {place} of a link down")
    await bench.finish()


# Held BRESPs under a random interleave
B_HOLD_MAX = 200

# Cycles from the last event that an upstream item or a DMA write waits for to its offer, a testbench bound
FENCE_LATENCY = 64

# A write past this many outstanding may wait for the BRESP of the write that many places ahead of it
WRITES_OUTSTANDING = 16

FENCE_ROUNDS = 80


class HeldResponses:
    """Hold the B of every DMA write of one port for its own random 0 to B_HOLD_MAX cycles, keeping write order."""

    def __init__(self, env, port):
        self.env = env
        self.rng = random.Random(env.seed * 97 + port)
        self.channel = env.dma[port].write_if.b_channel
        self.forward = self.channel.send
        self.waiting = deque()
        self.holds = []
        self.wake = Event()
        self.channel.send = self.hold
        cocotb.start_soon(self._release())

    async def hold(self, response):
        cycles = self.rng.randint(0, B_HOLD_MAX)
        self.holds.append(cycles)
        self.waiting.append((self.env.cycle + cycles, response))
        self.wake.set()

    async def _release(self):
        clock = RisingEdge(self.env.dut.clk)
        while True:
            if not self.waiting:
                self.wake.clear()
                await self.wake.wait()
            due, response = self.waiting[0]
            while self.env.cycle < due:
                await clock
            self.waiting.popleft()
            await self.forward(response)


@dataclass
class Upstream:
    kind: str
    tlp_index: int
    writes: int
    msi: int
    queued: int
    key: int
    label: str
    offered: int = None


class FenceBench(OrderBench):
    """Order bench on a port of the seed's choice, with held BRESPs and a record of every W last and R beat."""

    def __init__(self, dut):
        super().__init__(dut)
        self.port = self.env.seed % self.env.num_ports

    async def start(self):
        await super().start()
        env = self.env
        port = self.port
        self.fence_probe = OrderProbe(env, port)
        self.held = HeldResponses(env, port)
        self.host = HostReads(self)
        await self.host.setup(port)
        env.devices[port].withhold_completions = True
        self.preload(port, HOST_BASE, 0x4000)
        self.w_last = []
        self.r_beats = {}
        self.write_tlps = []
        self.write_msi = []
        self.items = []
        self.waits = {"CplD": [], "MSI-X": [], "MRd": []}
        self.margins = {"CplD": [], "MSI-X": [], "MRd": []}
        self.write_latency = []
        self.msi_held = []
        self.item_latency = []
        self.checked_writes = 0
        self.last_offer = {}
        wvalid, wready, wlast = (getattr(self.dut, f"p{port}_m_axi_{name}") for name in ("wvalid", "wready", "wlast"))
        env.cycle_listeners.append(
            lambda cycle: self.w_last.append(cycle)
            if not env.in_reset and int(wvalid.value) and int(wready.value) and int(wlast.value) else None)
        env.monitor.r_listeners.append(lambda cycle, rid, *rest: self.r_beats.setdefault(rid, []).append(cycle))
        log.info("port %d of %d, BRESPs held 0 to %d cycles each", port, env.num_ports, B_HOLD_MAX)
        return self

    def tlp_index(self):
        return len(self.rx[self.port].sent)

    def queue_write(self, address, length):
        index = self.tlp_index()
        self.send_write(self.port, make_mwr(self.rng, address, length))
        self.write_tlps.append(index)
        self.write_msi.append(self.msi_sent[self.port])

    def queue_item(self, kind, key, label):
        port = self.port
        item = Upstream(kind, self.tlp_index(), self.writes_sent[port], self.msi_sent[port], self.env.cycle, key,
                        label)
        self.items.append(item)
        return item

    async def take_completions(self, offsets):
        """Issue a host read of 32 bytes per (ARID, offset) and take its CplD from the device, by address."""
        env = self.env
        port = self.port
        device = env.devices[port]
        tasks = [cocotb.start_soon(env.host.read(axi_base(port) + offset, 32, arid=arid)) for arid, offset in offsets]
        await wait_until(env, lambda: len(device.cpl_queue) >= len(offsets), 600)
        by_offset = {}
        while device.cpl_queue:
            entry = device.cpl_queue.pop(0)
            request = entry[4]
            device.outstanding.pop(request.tlp.tag, None)
            by_offset.setdefault(request.tlp.address - pcie_base(port), []).append(entry[3])
        taken = []
        for arid, offset in offsets:
            completions = by_offset.get(offset, [])
            if self.check(len(completions) == 1, f"host read ARID {arid} at {offset:#x}: {len(completions)} CplDs"):
                taken.append((arid, completions[0]))
        return tasks, taken

    def release_of(self, item):
        """Cycles of the BRESP and the MSI-X acceptance that the item waits for, None where it waits for none."""
        probe = self.fence_probe
        bresp = probe.b_cycles[item.writes - 1] if item.writes and len(probe.b_cycles) >= item.writes else None
        accept = probe.msi_accepts[item.msi - 1] if item.msi and len(probe.msi_accepts) >= item.msi else None
        return bresp, accept

    def offer_of(self, item):
        probe = self.fence_probe
        if item.kind == "CplD":
            return probe.first_after(probe.r_offers.get(item.key, []), item.queued)
        if item.kind == "MRd":
            return next((cycle for cycle, address in probe.ar_offers
                         if cycle >= item.queued and address >> 8 == item.key), None)
        return probe.msi_offers[item.key][0] if len(probe.msi_offers) > item.key else None

    def queue_msi(self, round_index):
        port = self.port
        item = self.queue_item("MSI-X", self.msi_sent[port], f"round {round_index} MSI-X {self.msi_sent[port] + 1}")
        self.send_write(port, make_msi(self.rng, MSI_BASE + 4 * self.rng.randrange(64)), label=item.label)

    def check_writes(self):
        """Check that every DMA write left within FENCE_LATENCY of the last of its MWr, the write ahead of it, the
        BRESP that frees its place among the outstanding writes and the acceptance of the last MSI-X ahead of it.

        The receive path keeps its order, so a write can wait behind MSI-X writes that wait for their own fence.
        """
        probe = self.fence_probe
        ends = probe.rx_ends
        while self.checked_writes < len(self.write_tlps) and self.checked_writes < len(self.w_last):
            ordinal = self.checked_writes
            ready = ends[self.write_tlps[ordinal]]
            if ordinal:
                ready = max(ready, self.w_last[ordinal - 1])
            if ordinal >= WRITES_OUTSTANDING:
                if len(probe.b_cycles) <= ordinal - WRITES_OUTSTANDING:
                    break
                ready = max(ready, probe.b_cycles[ordinal - WRITES_OUTSTANDING])
            msi = self.write_msi[ordinal]
            if len(probe.msi_accepts) < msi:
                break

            # Count the writes that only the MSI-X ahead of them explains
            if self.w_last[ordinal] - ready > FENCE_LATENCY:
                self.msi_held.append(self.w_last[ordinal] - ready)
            if msi:
                ready = max(ready, probe.msi_accepts[msi - 1])
            latency = self.w_last[ordinal] - ready
            self.write_latency.append(latency)
            self.check(latency <= FENCE_LATENCY, f"DMA write {ordinal + 1}: last W beat {latency} cycles after it "
                                                 f"could leave at cycle {ready}, bound {FENCE_LATENCY}")
            self.checked_writes += 1

    def check_items(self):
        """Check every item of the round against the fence and the latency bound, and record its wait."""
        probe = self.fence_probe
        for item in self.items:
            item.offered = self.offer_of(item)
            bresp, accept = self.release_of(item)
            end = probe.rx_ends[item.tlp_index] if len(probe.rx_ends) > item.tlp_index else None
            if not self.check(item.offered is not None and end is not None,
                              f"{item.label}: never offered (last beat received at cycle {end})"):
                continue
            if item.writes and not self.check(bresp is not None, f"{item.label}: BRESP of DMA write {item.writes} "
                                                                  "never seen"):
                continue
            if bresp is not None:
                margin = item.offered - bresp
                self.margins[item.kind].append(margin)
                self.check(margin >= 0, f"{item.label}: offered at cycle {item.offered}, {-margin} cycles before the "
                                        f"BRESP of DMA write {item.writes}, the last DMA write received before it")

            # Bound the offer from the last event it waits for, the item of its kind ahead of it included
            ready = max(cycle for cycle in (end, bresp, accept, self.last_offer.get(item.kind)) if cycle is not None)
            latency = item.offered - ready
            self.item_latency.append(latency)
            self.check(latency <= FENCE_LATENCY, f"{item.label}: offered {latency} cycles after its last release at "
                                                 f"cycle {ready}, bound {FENCE_LATENCY}")
            self.last_offer[item.kind] = item.offered

            # Count an item as waiting on its BRESP when the BRESP came last of everything it waits for
            if bresp is not None and bresp > end and (accept is None or accept <= bresp):
                if item.kind == "CplD":
                    beat = next((cycle for cycle in self.r_beats.get(item.key, []) if cycle >= item.queued), None)
                    self.waits[item.kind].append((beat - bresp, bresp - end))
                else:
                    self.waits[item.kind].append((item.offered - bresp, bresp - end))
        self.items.clear()


def fence_round_limit(writes, msi, items, tlps):
    """Cycles in which a round ends when every step keeps its bound.

    The TLPs of a round take at most 8 beats each. The writes leave one after another within FENCE_LATENCY each, the
    last BRESP comes at most B_HOLD_MAX and 4 cycles after the last W beat, and the items then leave one after
    another within FENCE_LATENCY each. A hold adds to the others only where a write waits for a BRESP, behind an
    MSI-X or WRITES_OUTSTANDING places behind the write that the BRESP answers.
    """
    holds = msi + writes // WRITES_OUTSTANDING + 1
    return 8 * tlps + (writes + items + 1) * FENCE_LATENCY + holds * (B_HOLD_MAX + 4)


@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_held_bresp_random(dut):
    bench = FenceBench(dut)
    await bench.start()
    rng = bench.rng
    env = bench.env
    port = bench.port
    rx = bench.rx[port]

    for round_index in range(FENCE_ROUNDS):
        # Take the CplDs of one to three host reads
        arids = rng.sample(range(16), rng.randint(1, 3))
        offsets = [0x40 * block for block in rng.sample(range(64), len(arids))]
        tasks, completions = await bench.take_completions(list(zip(arids, offsets)))

        # Queue a DMA write, then writes, CplDs, MSI-X writes and MRds in random order
        writes_before = bench.writes_sent[port]
        tlps_before = bench.tlp_index()
        read_ranges = []
        read_blocks = rng.sample(range(64), 24)
        kinds = ["MWr"]
        bench.queue_write(HOST_BASE + 0x80 * rng.randrange(0x80), rng.randint(1, 32))
        for _ in range(rng.randint(8, 24)):
            if rng.random() < 0.25:
                rx.end_beat()
                rx.idle(rng.randint(0, 3))
            rx.start = rng.choice((0, 4, "dense"))
            pick = rng.random()
            if pick < 0.35:
                # Keep a write off the bytes of an earlier MRd of the round, because a write may pass a read
                length = rng.randint(1, 32)
                address = HOST_BASE + 4 * rng.randrange(0x1000)
                address = min(address, (address | 0xFFF) + 1 - 4 * length)
                if any(address < stop and start < address + 4 * length for start, stop in read_ranges):
                    address = HOST_BASE + 0x4000 + 0x80 * rng.randrange(0x40)
                bench.queue_write(address, length)
                kinds.append("MWr")
            elif pick < 0.55:
                bench.queue_msi(round_index)
                kinds.append("MSI-X")
            elif pick < 0.8 or not completions:
                if not read_blocks:
                    continue
                block = read_blocks.pop()
                start = 4 * rng.randrange(64)
                length = rng.randint(1, min(32, (256 - start) // 4))
                tlp = make_mrd(HOST_BASE + 0x100 * block + start, length, bench.next_tag())
                item = bench.queue_item("MRd", tlp.address >> 8, f"round {round_index} MRd tag {tlp.tag} "
                                                                 f"addr {tlp.address:#x} len {length}")
                read_ranges.append((tlp.address, tlp.address + 4 * length))
                bench.send_read(port, tlp, label=item.label)
                kinds.append("MRd")
            else:
                arid, completion = completions.pop(0)
                bench.queue_item("CplD", arid, f"round {round_index} CplD of host read ARID {arid}")
                rx.send(completion)
                kinds.append("CplD")
        rx.start = 0
        for arid, completion in completions:
            bench.queue_item("CplD", arid, f"round {round_index} CplD of host read ARID {arid}")
            rx.send(completion)
            kinds.append("CplD")

        # Wait for the round within its bound, then check it
        writes = bench.writes_sent[port] - writes_before
        limit = fence_round_limit(writes, kinds.count("MSI-X"), len(bench.items), bench.tlp_index() - tlps_before)
        started = env.cycle
        done = await wait_until(env, lambda: all(task.done() for task in tasks) and not rx.busy
                                and len(bench.fence_probe.b_cycles) >= bench.writes_sent[port]
                                and all(bench.offer_of(item) is not None for item in bench.items), limit)
        bench.check(done, f"round {round_index}: not finished within {limit} cycles")
        await bench.drain()
        for task in tasks:
            response = await task
            bench.check(response.resp == OKAY, f"round {round_index}: host read answered {response.resp}")
        bench.check_writes()
        bench.check_items()
        log.info("round %d: %s, %d writes, ended in %d cycles of %d", round_index, " ".join(kinds), writes,
                 env.cycle - started, limit)

    # Report the waits on a BRESP and the cycles from that BRESP to the item
    holds = bench.held.holds
    log.info("%d BRESPs held %d to %d cycles, mean %.1f", len(holds), min(holds), max(holds), sum(holds) / len(holds))
    log.info("DMA writes: last W beat at most %d cycles after each could leave", max(bench.write_latency))
    if bench.msi_held:
        log.info("%d DMA writes left %d to %d cycles after they could, behind MSI-X writes", len(bench.msi_held),
                 min(bench.msi_held), max(bench.msi_held))
    log.info("items: offered %d to %d cycles after their last release", min(bench.item_latency),
             max(bench.item_latency))
    for kind, waits in bench.waits.items():
        margins = bench.margins[kind]
        if bench.check(len(waits) >= 5, f"only {len(waits)} {kind} items waited on a BRESP"):
            after = [cycles for cycles, _ in waits]
            held = [cycles for _, cycles in waits]
            log.info("%s: %d waited on a BRESP for %d to %d cycles, left %d to %d cycles after it (%s), fewest "
                     "cycles from any fencing BRESP to the item %d", kind, len(waits), min(held), max(held),
                     min(after), max(after), "first R beat" if kind == "CplD" else "offer", min(margins))
    await bench.finish(bench.host.model)
