# MMIO write tests

import json
import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, Combine, FallingEdge, with_timeout
from cocotb_coverage.coverage import CoverPoint, coverage_db
from cocotbext.axi import AxiBurstType

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_env import OdrEnv, seed_from_env  # noqa: E402
from odr_model import (  # noqa: E402
    BARRIER_SLACK,
    BEAT_BYTES,
    COMMIT_LATENCY,
    DECERR,
    ENTRY_LATENCY,
    OKAY,
    SLVERR,
    START_LATENCY,
)
from cocotbext.pcie.core.tlp import Tlp, TlpType  # noqa: E402

log = logging.getLogger("cocotb.odr.test")

WINDOW_LOG2 = 24
BARRIER_CACHE = 0b0010
BUFFERABLE_CACHE = 0b0011
TIMEOUT_US = 200
CONFIG_BASE = 0x7000_0000
MISS_BASE = 0x6000_0000


def axi_base(port):
    return 0x4000_0000 + (port << WINDOW_LOG2)


def pcie_base(port, high=False):
    return (0x40_0000_0000 if high else 0x9000_0000) + (port << WINDOW_LOG2)


# Cover points
def alignment(address):
    if address % 32 == 0:
        return "beat"
    if address % 4 == 0:
        return "dw"
    return "byte"


def strobe_class(write):
    if not write.entries:
        return "zero"
    span = write.beats * (1 << write.size) - write.address % (1 << write.size)
    if len(write.entries) == span:
        return "full"
    addresses = sorted(entry.address for entry in write.entries)
    return "contiguous" if addresses[-1] - addresses[0] + 1 == len(addresses) else "sparse"


def in_range(value, bin_range):
    return bin_range[0] <= value <= bin_range[1]


@CoverPoint("mmio.write.size", xf=lambda write: write.size, bins=list(range(6)))
@CoverPoint("mmio.write.alignment", xf=lambda write: alignment(write.address), bins=["beat", "dw", "byte"])
@CoverPoint(
    "mmio.write.strobes", xf=strobe_class, bins=["full", "contiguous", "sparse", "zero"]
)
@CoverPoint(
    "mmio.write.beats",
    xf=lambda write: write.beats,
    bins=[(1, 1), (2, 4), (5, 8), (9, 16)],
    rel=in_range,
)
@CoverPoint("mmio.write.combinable", xf=lambda write: write.combinable, bins=[True, False])
@CoverPoint("mmio.write.barrier", xf=lambda write: write.barrier, bins=[True, False])
@CoverPoint("mmio.write.target", xf=lambda write: write.kind or "miss", bins=["memory", "config", "miss"])
def sample_write(write):
    pass


@CoverPoint("mmio.tlp.header_dws", xf=lambda record, mps: 4 if record.dws[0] >> 29 & 1 else 3, bins=[3, 4])
@CoverPoint("mmio.tlp.mps", xf=lambda record, mps: mps, bins=list(range(6)))
@CoverPoint(
    "mmio.tlp.length",
    xf=lambda record, mps: record.tlp.length,
    bins=[(1, 1), (2, 16), (17, 64), (65, 1024)],
    rel=in_range,
)
def sample_tlp(record, mps):
    pass


def report_coverage():
    log.info("coverage of this run:")
    bins = {}
    for name in sorted(coverage_db):
        item = coverage_db[name]
        if name.count(".") == 2:
            log.info("  %-24s %3d of %3d bins  %5.1f %%", name, item.coverage, item.size, item.cover_percentage)
            bins[name] = {repr(key): hits for key, hits in item.detailed_coverage.items()}

    # Leave the bins in the run folder for the session summary
    Path("coverage.json").write_text(json.dumps(bins, indent=1))


# Bring-up
async def bring_up(dut, ports=(0,), combine=True, hold=256, mps=0, high=False, credits=None, tx_ready=0.7,
                   w_gap=0.15, b_stall=0.2, seed_offset=0, exact_barrier=True, port_credits=None):
    env = OdrEnv(dut, seed_from_env() + seed_offset)
    env.model.barrier_slack = None if exact_barrier else BARRIER_SLACK
    for port in range(env.num_ports):
        if credits:
            env.set_credits(port, "p", *credits)
        if port_credits and port in port_credits:
            env.set_credits(port, "p", *port_credits[port])
    env.model.write_listeners.append(sample_write)
    for device in env.devices:
        device.listeners.append(lambda port, record, env=env: sample_tlp(record, env.model.settings[port].mps))
    await env.start()

    for port in ports:
        await env.setup_port(port, mps=mps)
        await env.setup_memory_window(port, axi_base(port), pcie_base(port, high), WINDOW_LOG2, combine=combine)
        await env.set_hold(port, hold)
    env.set_tx_ready(tx_ready, stall_length=4)
    env.set_host_backpressure(w_gap=w_gap, b_stall=b_stall)
    log.info("ports %s configured: combine %s hold %d MPS %d PCIe %s 4 GB", list(ports), combine, hold,
             128 << mps, "above" if high else "below")
    return env


async def finish(env, drain_cycles=40000):
    await env.wait_host()
    await env.drain(drain_cycles)
    report_coverage()
    env.finish()


# Stimulus
def write_span(address, size, beats):
    return beats * (1 << size) - address % (1 << size)


def clamp_beats(address, size, beats):
    aligned = address & ~((1 << size) - 1)
    room = (0x1000 - (aligned & 0xFFF)) >> size
    return max(1, min(beats, room))


def random_write(rng, base, span, sizes=range(6), max_beats=16, sparse=0.0, zero=0.0, hot_lines=None):
    size = rng.choice(list(sizes))
    if hot_lines:
        offset = rng.choice(hot_lines) * 64 + rng.randrange(64)
    else:
        offset = rng.randrange(span)
    address = base + offset
    beats = clamp_beats(address, size, rng.randint(1, max_beats))
    length = write_span(address, size, beats)
    strobes = None
    pick = rng.random()
    if pick < zero:
        strobes = [0] * beats
    elif pick < zero + sparse:
        strobes = [rng.getrandbits(32) for _ in range(beats)]
    return dict(address=address, data=rng.randbytes(length), size=size, strobes=strobes, awid=rng.randrange(16))


async def issue(env, writes, cache=BUFFERABLE_CACHE, expect=None):
    events = []
    for write in writes:
        events.append(env.host_write_nowait(write["address"], write["data"], awid=write.get("awid", 0),
                                            size=write.get("size"), cache=write.get("cache", cache),
                                            strobes=write.get("strobes"), burst=write.get("burst",
                                                                                        AxiBurstType.INCR)))
    await Combine(*events)
    responses = [task.result().resp if task.result() is not None else None for task in events]
    if expect is not None:
        wrong = [(index, response) for index, response in enumerate(responses) if response != expect]
        assert not wrong, f"{len(wrong)} writes answered {wrong[0][1]}, expected {expect}"
    return responses


# Directed shapes
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_single_writes(dut):
    env = await bring_up(dut, combine=False)
    base = axi_base(0)
    writes = []
    for size in range(6):
        for offset in (0, 1 << size, 64 - (1 << size), 128 + 3 * (1 << size)):
            address = base + 0x100 * size + offset
            writes.append(dict(address=address, data=env.rng.randbytes(1 << size), size=size))
    log.info("issuing %d single-beat aligned writes of 1 to 32 bytes", len(writes))
    await issue(env, writes, expect=OKAY)
    await finish(env)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_narrow_sizes(dut):
    env = await bring_up(dut, combine=False)
    base = axi_base(0) + 0x1000
    writes = []
    for size in range(6):
        for beats in (1, 2, 3, 8, 16):
            for misalign in (0, 1, 3):
                address = base + len(writes) * 0x40 + (misalign % (1 << size))
                writes.append(dict(address=address, size=size,
                                   data=env.rng.randbytes(write_span(address, size, beats))))
    log.info("issuing %d narrow INCR bursts", len(writes))
    await issue(env, writes, expect=OKAY)
    await finish(env)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_unaligned_bursts(dut):
    env = await bring_up(dut, combine=True)
    base = axi_base(0) + 0x4000
    writes = []
    for beats in range(1, 17):
        for start in (0, 1, 5, 31):
            address = base + len(writes) * 0x400 + start
            beats_here = clamp_beats(address, 5, beats)
            writes.append(dict(address=address, size=5, data=env.rng.randbytes(write_span(address, 5, beats_here)),
                               awid=beats % 16))
    log.info("issuing %d INCR bursts of 1 to 16 beats at unaligned starts", len(writes))
    await issue(env, writes, expect=OKAY)
    await finish(env)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_sparse_strobes(dut):
    env = await bring_up(dut, combine=False)
    rng = env.rng
    writes = [random_write(rng, axi_base(0), 0x8000, sparse=1.0) for _ in range(150)]
    log.info("issuing %d writes with random sparse strobes in a non-combinable window", len(writes))
    await issue(env, writes, expect=OKAY)
    await finish(env)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_zero_strobes(dut):
    env = await bring_up(dut, combine=True, hold=64)
    rng = env.rng
    writes = []
    for index in range(60):
        write = random_write(rng, axi_base(0), 0x2000, max_beats=4, hot_lines=[1, 2, 3])
        if index % 3 == 0:
            write["strobes"] = [0] * 16
        elif index % 3 == 1:
            write["strobes"] = [rng.choice([0, 0xFFFFFFFF]) for _ in range(16)]
        writes.append(write)
    log.info("issuing %d writes with all-zero or partly zero beats", len(writes))
    await issue(env, writes, expect=OKAY)
    await finish(env)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_combinable_merge(dut):
    env = await bring_up(dut, combine=True, hold=4000, tx_ready=1.0, w_gap=0.0, b_stall=0.0)
    rng = env.rng
    base = axi_base(0) + 0x3000
    writes = []
    for line in range(4):
        for dw in rng.sample(range(16), 16):
            writes.append(dict(address=base + line * 64 + dw * 4, data=rng.randbytes(4), size=2,
                               awid=rng.randrange(16)))
    log.info("issuing %d DW writes that fill four lines in random order", len(writes))
    await issue(env, writes, expect=OKAY)
    merged = await env.reg_read("CNT_MERGE", 0)
    await finish(env)
    tlps = env.devices[0].tlps
    log.info("%d writes became %d TLPs, CNT_MERGE %d", len(writes), tlps, merged)
    assert tlps < len(writes), "no write was combined although every write hit the open line"
    assert merged == len(writes) - 4, f"CNT_MERGE {merged}, expected {len(writes) - 4}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_non_combinable(dut):
    env = await bring_up(dut, combine=False)
    rng = env.rng
    base = axi_base(0) + 0x5000
    writes = []
    for _ in range(40):
        dw = rng.randrange(4)
        writes.append(dict(address=base + dw * 4, data=rng.randbytes(4), size=2, awid=rng.randrange(16)))
    log.info("issuing %d overlapping DW writes to one line of a non-combinable window", len(writes))
    await issue(env, writes, expect=OKAY)
    await finish(env)
    received = sum(len(record.bytes_written) for record in env.devices[0].received)
    assert received == 4 * len(writes), f"device received {received} bytes, expected every write's 4 bytes"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_barrier(dut):
    env = await bring_up(dut, combine=True, hold=2000)
    rng = env.rng
    for round_index in range(12):
        writes = [random_write(rng, axi_base(0), 0x1000, sizes=[2, 3, 5], max_beats=2, hot_lines=[0, 1, 5])
                  for _ in range(rng.randint(1, 8))]
        await issue(env, writes, expect=OKAY)
        barrier = random_write(rng, axi_base(0), 0x1000, sizes=[2], max_beats=1)
        barrier["cache"] = BARRIER_CACHE
        start = env.cycle
        await issue(env, [barrier], expect=OKAY)
        log.info("round %d: barrier B after %d cycles with hold limit 2000", round_index, env.cycle - start)
        assert env.cycle - start < 1000, "barrier B waited for the hold timer"
    await finish(env)
    log.info("barrier B responses ahead of device arrival: %d of %d", env.model.stats["barrier_early"],
             env.model.stats["barriers"])


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_hold_limits(dut):
    env = await bring_up(dut, combine=True, hold=0)
    rng = env.rng
    for hold in (0, 1, 2, 5, 16, 100):
        await env.set_hold(0, hold)
        await env.reg_read("CNT_MERGE", 0)
        await env.reg_write("CNT_MERGE", 0, 0)
        writes = [random_write(rng, axi_base(0), 0x1000, sizes=[0, 2, 3], max_beats=1, hot_lines=[2, 3])
                  for _ in range(40)]
        await issue(env, writes, expect=OKAY)
        await env.drain()
        merged = await env.reg_read("CNT_MERGE", 0)
        log.info("hold %d: %d single-beat writes, CNT_MERGE %d", hold, len(writes), merged)
        if hold == 0:
            assert merged == 0, f"CNT_MERGE {merged} with combining turned off"
    await finish(env)


# Equal byte value written again as its line reaches the deadline
async def repeat_at_deadline(dut, strobe):
    hold = 24
    repeated = 7
    env = await bring_up(dut, combine=True, hold=hold, tx_ready=1.0, w_gap=0.0, b_stall=0.0)
    rng = env.rng
    failures = []
    split = 0

    # Sweep the second write across the first one's deadline
    for round_number, delay in enumerate(range(hold - 12, hold + 8)):
        await env.drain(quiet_cycles=16)
        await env.reg_write("CNT_MERGE", 0, 0)
        env.model.clear_counts(0)
        offset = 0x3000 + 64 * round_number
        first = rng.randbytes(16)
        second = bytes(value if lane == repeated else value ^ 0xFF for lane, value in enumerate(first))
        since = len(env.devices[0].received)

        # Write the line, then the same value of one byte again with the strobes given
        opening = env.host_write_nowait(axi_base(0) + offset, first, size=4)
        await ClockCycles(env.dut.clk, delay)
        repeat = env.host_write_nowait(axi_base(0) + offset, second, size=4, strobes=[strobe])
        responses = [(await opening).resp, (await repeat).resp]
        assert responses == [OKAY, OKAY], f"delay {delay}: responses {responses}"

        # Wait out the hold of a line that the repeat may have opened
        # The model takes an equal byte as delivered by the first line, so the drain sees nothing
        # pending while that line still waits for its own deadline.
        await env.drain(quiet_cycles=ENTRY_LATENCY + hold + COMMIT_LATENCY + START_LATENCY)

        # Count the copies of the repeated byte at the device and the merges the port counted
        address = pcie_base(0) + offset + repeated
        copies = sum(1 for record in env.devices[0].received[since:] for written, _ in record.bytes_written
                     if written == address)
        merged = await env.reg_read("CNT_MERGE", 0)
        at_deadline = env.model.counts[0]["merge_maybe"] > 0
        split += at_deadline and copies == 2
        log.info("delay %d: repeated byte sent %d times, CNT_MERGE %d, beat %s the deadline", delay, copies, merged,
                 "near" if at_deadline else "away from")

        # Expect one copy from a merged beat, and otherwise a second copy from the line the beat opened
        if not env.model.count_matches(0, "merge", merged):
            failures.append(f"delay {delay}: CNT_MERGE {merged}, expected {env.model.count_text(0, 'merge')}")
        if copies != 2 - merged:
            failures.append(f"delay {delay}: repeated byte sent {copies} times with CNT_MERGE {merged}")
    await finish(env)
    assert not failures, f"{len(failures)} rounds failed, first: {failures[0]}"
    assert split, "no round sent the repeated byte in two lines with the beat near the deadline"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_equal_byte_at_deadline(dut):
    await repeat_at_deadline(dut, strobe=0xFF80)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_equal_byte_alone_at_deadline(dut):
    await repeat_at_deadline(dut, strobe=0x0080)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_byte_enable_review(dut):
    env = await bring_up(dut, combine=True, hold=200)
    rng = env.rng
    base = axi_base(0) + 0x6000
    cases = 0
    for first in range(4):
        for second in (1, 2, 3, 4, 5, 6):
            for commit in ("hold", "barrier"):
                line = base + cases * 64
                cases += 1
                writes = [
                    dict(address=line + first, data=rng.randbytes(1), size=0),
                    dict(address=line + second, data=rng.randbytes(8), size=5),
                ]
                await issue(env, writes, expect=OKAY)
                if commit == "barrier":
                    barrier = dict(address=base + 0x800 + cases * 4, data=rng.randbytes(4), size=2,
                                   cache=BARRIER_CACHE)
                    await issue(env, [barrier], expect=OKAY)
    log.info("issued %d pairs of a 1-byte and an 8-byte store in one line", cases)
    await finish(env)
    illegal = [message for message in env.errors() if "BE" in message]
    assert not illegal, illegal[0]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_random_sparse_combining(dut):
    env = await bring_up(dut, combine=True, hold=48)
    rng = env.rng
    writes = [random_write(rng, axi_base(0), 0x1000, sizes=range(6), max_beats=3, sparse=0.7, zero=0.05,
                           hot_lines=[0, 1, 2, 3, 9]) for _ in range(300)]
    log.info("issuing %d sparse writes to five hot lines", len(writes))
    await issue(env, writes, expect=OKAY)
    await finish(env)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_two_ports(dut):
    env = await bring_up(dut, ports=(0, 1), combine=True, hold=32)
    rng = env.rng
    writes = []
    for _ in range(300):
        port = rng.randrange(2)
        write = random_write(rng, axi_base(port), 0x4000, max_beats=8, sparse=0.3, hot_lines=[0, 1, 7])
        if rng.random() < 0.1:
            write["cache"] = BARRIER_CACHE
        writes.append(write)
    log.info("issuing %d writes spread over both ports", len(writes))
    await issue(env, writes, expect=OKAY)
    await finish(env)
    assert env.devices[0].tlps and env.devices[1].tlps, "a port received no TLP"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_decode_miss(dut):
    env = await bring_up(dut, combine=True)
    rng = env.rng
    await env.setup_memory_window(1, axi_base(1), pcie_base(1), WINDOW_LOG2, enable=False)
    misses = [axi_base(0) - 0x40, axi_base(0) + (1 << WINDOW_LOG2), axi_base(1) + 0x100, 0x10, 0xFFFF_FFFF_FFFF_F000]
    for all_ones in (False, True):
        await env.set_error_mode(all_ones)
        writes = [dict(address=address, data=rng.randbytes(32), size=5, awid=index)
                  for index, address in enumerate(misses)]

        # Add FIXED and WRAP bursts, which still get DECERR when they miss
        for burst in (AxiBurstType.FIXED, AxiBurstType.WRAP):
            for size in (2, 5):
                address = MISS_BASE + 0x1000 * len(writes)
                writes.append(dict(address=address, data=rng.randbytes(4 << size), size=size, burst=burst,
                                   awid=len(writes) % 16))
        log.info("writing %d unmapped addresses with ERR_ALL_ONES %d", len(writes), all_ones)
        await issue(env, writes, expect=DECERR)
        hits = [random_write(rng, axi_base(0), 0x1000) for _ in range(10)]
        await issue(env, hits, expect=OKAY)
    await finish(env)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_fixed_wrap_bursts(dut):
    env = await bring_up(dut, combine=True)
    rng = env.rng
    for all_ones in (False, True):
        await env.set_error_mode(all_ones)
        expected = OKAY if all_ones else SLVERR
        writes = []
        for burst in (AxiBurstType.FIXED, AxiBurstType.WRAP):
            for beats in (2, 4, 8, 16):
                size = rng.choice([2, 5])
                address = axi_base(0) + 0x2000 + len(writes) * 0x200
                writes.append(dict(address=address, data=rng.randbytes(beats << size), size=size, burst=burst))
        log.info("issuing %d FIXED and WRAP bursts with ERR_ALL_ONES %d, expecting %s", len(writes), all_ones,
                 "OKAY" if all_ones else "SLVERR")
        await issue(env, writes, expect=expected)
        hits = [random_write(rng, axi_base(0), 0x1000) for _ in range(10)]
        await issue(env, hits, expect=OKAY)
    await finish(env)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_address_width(dut):
    env = await bring_up(dut, ports=(0, 1), combine=True, hold=16)
    rng = env.rng

    # Place port 1 on a window that spans the 4 GB line of the PCIe space
    await env.setup_memory_window(1, 0x2_0000_0000, 0, 33, combine=True)
    writes = []
    for _ in range(80):
        writes.append(random_write(rng, axi_base(0), 0x2000, max_beats=4))
        writes.append(random_write(rng, 0x2_0000_0000 + 0xFFFF_E000, 0x4000, max_beats=4))
    log.info("issuing %d writes below 4 GB and across the 4 GB line", len(writes))
    await issue(env, writes, expect=OKAY)
    await finish(env)
    headers = {(record.tlp.address >> 32 != 0, 4 if record.dws[0] >> 29 & 1 else 3)
               for device in env.devices for record in device.received}
    log.info("address and header size pairs seen: %s", sorted(headers))
    assert (False, 3) in headers and (True, 4) in headers, "both header sizes must be exercised"


@cocotb.test(timeout_time=3 * TIMEOUT_US, timeout_unit="us")
async def test_every_mps(dut):
    env = await bring_up(dut, combine=True, hold=64, high=True, tx_ready=0.9, w_gap=0.0, b_stall=0.0)
    rng = env.rng
    for mps in range(6):
        await env.setup_port(0, mps=mps)
        base = axi_base(0) + 0x10000 * (mps + 1) + 0xC00
        writes = []
        for index in range(12):
            address = base + index * 512
            writes.append(dict(address=address, size=5, data=rng.randbytes(write_span(address, 5, 16)),
                               awid=index % 16))
        await issue(env, writes, expect=OKAY)
        await env.drain()
        longest = max(record.tlp.length for record in env.devices[0].received)
        log.info("MPS %d bytes: longest MWr so far %d DWs", 128 << mps, longest)
    await finish(env)


# Full lines that follow one another, each committed by its own write, at the largest MPS
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_chained_line_start(dut):
    env = await bring_up(dut, combine=True, hold=0, mps=5, tx_ready=1.0, w_gap=0.0, b_stall=0.0)
    rng = env.rng
    base = axi_base(0) + 0x3000
    for page in range(3):
        writes = [dict(address=base + 0x1000 * page + 64 * index, size=5, data=rng.randbytes(64), awid=index % 16)
                  for index in range(64)]
        log.info("page %d: 64 two-beat writes of one line each, back to back", page)
        await issue(env, writes, expect=OKAY)
    await finish(env)
    lengths = [record.tlp.length for record in env.devices[0].received]
    log.info("%d MWr TLPs for 192 lines, longest %d DWs, worst start %s idle cycles after the commit bound",
             len(lengths), max(lengths), env.model.stats["start_idle"])
    assert env.model.stats["start_idle"] is not None, "no TLP start was checked against its commit bound"


@cocotb.test(timeout_time=3 * TIMEOUT_US, timeout_unit="us")
async def test_credit_starvation(dut):
    env = await bring_up(dut, combine=True, hold=32, credits=(4, 16), tx_ready=0.9)
    rng = env.rng
    device = env.devices[0]
    device.return_delay = 40

    limit = await env.reg_read_fields("CREDIT_P_LIMIT", 0)
    log.info("CREDIT_P_LIMIT after the first update: %s", limit)
    assert limit["INIT"] == 1 and limit["HDR"] == 4 and limit["DATA"] == 16, f"CREDIT_P_LIMIT {limit}"

    for phase in range(3):
        device.withhold = True
        writes = [random_write(rng, axi_base(0), 0x4000, max_beats=8) for _ in range(60)]
        events = [env.host_write_nowait(write["address"], write["data"], awid=write["awid"], size=write["size"])
                  for write in writes]
        await env.wait_cycles(1500)
        tlps_starved = device.tlps
        await env.wait_cycles(500)
        log.info("phase %d: credits withheld, %d TLPs so far, %d in the last 500 cycles", phase, device.tlps,
                 device.tlps - tlps_starved)
        assert device.tlps == tlps_starved, "TLPs kept flowing while every credit was withheld"
        device.release_credits()
        await Combine(*events)
        await env.drain()
        log.info("phase %d: credits released, %d TLPs received", phase, device.tlps)
    await finish(env)


@cocotb.test(timeout_time=3 * TIMEOUT_US, timeout_unit="us")
async def test_reset_under_traffic(dut):
    env = await bring_up(dut, combine=True, hold=64)
    rng = env.rng
    writes = [random_write(rng, axi_base(0), 0x4000, max_beats=8, sparse=0.2) for _ in range(200)]
    for write in writes:
        env.host_write_nowait(write["address"], write["data"], awid=write["awid"], size=write["size"],
                              strobes=write["strobes"])
    await env.wait_cycles(rng.randint(300, 600))
    log.info("cycle %d: asserting reset with %d TLPs received", env.cycle, env.devices[0].tlps)
    await env.reset(cycles=6)
    await env.bring_links_up()

    status = await env.reg_read_fields("MEM_CTRL", 0)
    assert status["EN"] == 0, f"MEM_CTRL after reset {status}"
    for device in env.devices:
        device.memory.clear()
        device.received.clear()

    await env.setup_port(0)
    await env.setup_memory_window(0, axi_base(0), pcie_base(0), WINDOW_LOG2, combine=True)
    await env.set_hold(0, 64)
    writes = [random_write(rng, axi_base(0), 0x4000, max_beats=8, sparse=0.2) for _ in range(150)]
    log.info("issuing %d writes after reset", len(writes))
    await issue(env, writes, expect=OKAY)
    await finish(env)


@cocotb.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
async def test_random_traffic(dut):
    env = await bring_up(dut, ports=(0, 1), combine=True, hold=24, tx_ready=0.6, w_gap=0.25, b_stall=0.3)
    rng = env.rng
    await env.setup_memory_window(1, axi_base(1), pcie_base(1, True), WINDOW_LOG2, combine=False)
    await env.setup_doorbells(0, axi_base(0) + 0x8000, 3, 16)
    writes = []
    for _ in range(600):
        port = rng.randrange(2)
        write = random_write(rng, axi_base(port), 0x9000, max_beats=16, sparse=0.3, zero=0.03,
                             hot_lines=[0, 1, 2, 0x200, 0x201] if rng.random() < 0.6 else None)
        if rng.random() < 0.05:
            write["cache"] = BARRIER_CACHE
        if port == 0 and rng.random() < 0.15:
            write = dict(address=axi_base(0) + 0x8000 + 8 * rng.randrange(16), data=rng.randbytes(4), size=2,
                         awid=rng.randrange(16))
        writes.append(write)
    log.info("issuing %d random writes, doorbells on port 0", len(writes))
    await issue(env, writes, expect=OKAY)
    await finish(env)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_b_per_id_limit(dut):
    env = await bring_up(dut, combine=True, tx_ready=1.0, w_gap=0.0, b_stall=0.0)
    env.model.check_id_limit = True
    accepted = {3: 0, 5: 0}
    env.monitor.aw_listeners.append(lambda cycle, awid, *rest: accepted.__setitem__(awid, accepted.get(awid, 0) + 1))

    # Hold BREADY low so that every B stays owed
    env.host.write_if.b_channel.set_pause_generator(iter(lambda: True, None))
    writes = [dict(address=axi_base(0) + 64 * index, data=env.rng.randbytes(4), size=2, awid=3) for index in range(8)]
    writes += [dict(address=axi_base(0) + 0x800 + 64 * index, data=env.rng.randbytes(4), size=2, awid=5)
               for index in range(2)]
    tasks = [env.host_write_nowait(write["address"], write["data"], awid=write["awid"], size=2) for write in writes]
    await env.wait_cycles(300)
    log.info("with BREADY low: %d AWs of ID 3 and %d of ID 5 accepted", accepted[3], accepted[5])
    assert accepted[3] == 4, f"{accepted[3]} AWs of ID 3 accepted while every B was held, expected 4"
    env.set_host_backpressure()
    await Combine(*tasks)
    await finish(env)


# Large build
@cocotb.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
async def test_one_dw_throughput(dut):
    env = await bring_up(dut, combine=False, tx_ready=1.0, w_gap=0.0, b_stall=0.0)
    device = env.devices[0]
    count = 3000
    base = axi_base(0) + 0x10000

    # Space the DWs 8 bytes apart so that no two writes can share a TLP
    tlp_cycles = []
    w_cycles = []
    device.listeners.append(lambda port, record: tlp_cycles.append(record.cycle))
    env.monitor.w_listeners.append(lambda cycle, *beat: w_cycles.append(cycle))
    events = [env.host_write_nowait(base + 8 * index, bytes([index & 0xFF, 1, 2, 3]), awid=index % 16, size=2)
              for index in range(count)]
    await Combine(*events)
    await finish(env)

    warm = tlp_cycles[200:-200]
    rate = (len(warm) - 1) / (warm[-1] - warm[0])
    w_rate = (len(w_cycles) - 1) / (w_cycles[-1] - w_cycles[0])
    log.info("%d one-DW MWr TLPs, %.3f TLPs per cycle after warm-up (host W rate about %.3f)", len(tlp_cycles),
             rate, w_rate)
    assert len(tlp_cycles) == count, f"{len(tlp_cycles)} TLPs for {count} writes"
    assert rate >= 1.0, f"sustained {rate:.3f} MWr per cycle, expected one per cycle"


@cocotb.test(timeout_time=8 * TIMEOUT_US, timeout_unit="us")
async def test_eight_ports(dut):
    env = await bring_up(dut, ports=range(8), combine=True, hold=40, tx_ready=0.7,
                         port_credits={1: (8, 64), 6: (4, 32)})
    rng = env.rng

    # Vary window type, address width, hold and credits across the ports
    doorbells = {}
    for port in range(8):
        if port in (2, 5):
            await env.setup_memory_window(port, axi_base(port), pcie_base(port, True), WINDOW_LOG2, combine=False)
        if port % 3 == 0:
            doorbells[port] = axi_base(port) + DOORBELL_OFFSET
            await env.setup_doorbells(port, doorbells[port], 3, 16)
        await env.set_hold(port, (0, 4, 40, 200)[port % 4])
        if port in (1, 6):
            env.devices[port].return_delay = 30
    log.info("ports with doorbells %s, holds 0/4/40/200 by port", sorted(doorbells))

    writes = [mixed_write(rng, port, doorbells.get(port))
              for port in (rng.randrange(8) for _ in range(1000))]
    log.info("issuing %d mixed writes over eight ports", len(writes))
    await issue(env, writes)
    await finish(env)
    silent = [port for port in range(8) if not env.devices[port].tlps]
    assert not silent, f"ports {silent} received no TLP"


# Mixed stimulus for the long random runs
DOORBELL_OFFSET = 0x8000


def doorbell_write(rng, base, count=16, stride_log2=3):
    number = rng.randrange(count)
    address = base + (number << stride_log2)
    pick = rng.random()
    if pick < 0.7:
        return dict(address=address, data=rng.randbytes(4), size=2, awid=rng.randrange(16))
    if pick < 0.85:
        return dict(address=address + rng.choice([0, 2]), data=rng.randbytes(2), size=1, awid=rng.randrange(16))
    address &= ~0xF
    return dict(address=address, data=rng.randbytes(16), size=4, awid=rng.randrange(16))


def mixed_write(rng, port, doorbell_base=None):
    pick = rng.random()
    if doorbell_base is not None and pick < 0.12:
        write = doorbell_write(rng, doorbell_base)
    elif pick < 0.15:
        burst = rng.choice([AxiBurstType.FIXED, AxiBurstType.WRAP])
        size = rng.choice([2, 3, 5])
        beats = rng.choice([2, 4, 8])
        address = axi_base(port) + 0x100 * rng.randrange(64)
        write = dict(address=address, data=rng.randbytes(beats << size), size=size, burst=burst,
                     awid=rng.randrange(16))
    elif pick < 0.17:
        address = MISS_BASE + rng.randrange(0x10000)
        write = dict(address=address, data=rng.randbytes(rng.randint(1, 64)), size=rng.choice([0, 2, 5]),
                     awid=rng.randrange(16))
    else:
        hot = [0, 1, 2, 3, 0x40, 0x41] if rng.random() < 0.6 else None
        write = random_write(rng, axi_base(port), 0x4000, max_beats=16, sparse=0.25, zero=0.03, hot_lines=hot)
    if write.get("burst", AxiBurstType.INCR) == AxiBurstType.INCR and rng.random() < 0.06:
        write["cache"] = BARRIER_CACHE
    return write


async def credit_stalls(env, port, stop, period=900, length=250):
    device = env.devices[port]
    while not stop:
        await env.wait_cycles(period)
        device.withhold = True
        await env.wait_cycles(length)
        device.release_credits()


# Barrier response after transmission
@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_barrier_transmitted(dut):
    env = await bring_up(dut, ports=(0, 1), combine=True, hold=2000, tx_ready=0.4, port_credits={0: (6, 40)})
    rng = env.rng
    env.set_tx_ready(0.4, stall_length=12)
    await env.setup_memory_window(1, axi_base(1), pcie_base(1), WINDOW_LOG2, combine=False)

    for round_index in range(16):
        writes = []
        for _ in range(rng.randint(2, 10)):
            port = rng.randrange(2)
            writes.append(random_write(rng, axi_base(port), 0x2000, max_beats=16, hot_lines=[0, 1, 8, 9]))
        barrier = random_write(rng, axi_base(0), 0x2000, sizes=[2, 5], max_beats=rng.choice([1, 4]))
        barrier["cache"] = BARRIER_CACHE
        start = env.cycle
        await issue(env, writes + [barrier], expect=OKAY)
        log.info("round %d: %d writes and a barrier answered in %d cycles", round_index, len(writes),
                 env.cycle - start)
    await finish(env)
    log.info("barriers checked %d, answered before their older bytes had left %d", env.model.stats["barriers"],
             env.model.stats["barrier_early"])
    assert env.model.stats["barriers"] >= 16, "the model saw fewer barrier B responses than were issued"


# Writes that follow a barrier or a non-combinable write in the next cycles
FOLLOW_LINE_STRIDE = 0x100
FOLLOW_LEAD_ID = 6
FOLLOW_ID = 9


def enabled_bytes(write):
    """Map the AXI address of every byte that an INCR write enables to its value."""
    size = write["size"]
    aligned = write["address"] & ~((1 << size) - 1)
    strobes = write.get("strobes")
    enabled = {}
    for index, value in enumerate(write["data"]):
        address = write["address"] + index
        beat = (address - aligned) >> size
        if strobes is None or strobes[beat] >> (address % BEAT_BYTES) & 1:
            enabled[address] = value
    return enabled


def lead_write(rng, line):
    length = rng.choice([1, 2, 4, 8])
    address = line + rng.randrange(0, 64, length)
    return dict(address=address, data=rng.randbytes(length), size=length.bit_length() - 1, awid=FOLLOW_LEAD_ID)


def follow_write(rng, line, taken):
    """Draw a write to bytes of the line that the lead write left alone."""
    if rng.random() < 0.35:
        # Cover the whole line in two beats with the lead bytes and some others masked off
        strobes = []
        for beat in range(2):
            mask = rng.getrandbits(32) | rng.choice([0, 0xFFFFFFFF])
            for address in taken:
                if (address - line) // BEAT_BYTES == beat:
                    mask &= ~(1 << (address % BEAT_BYTES))
            strobes.append(mask)
        return dict(address=line, data=rng.randbytes(64), size=5, strobes=strobes, awid=FOLLOW_ID)
    while True:
        size = rng.choice([0, 1, 2, 3, 4, 5])
        beats = rng.choice([1, 1, 2, 3])
        address = line + rng.randrange(64)
        span = write_span(address, size, beats)
        if (address - line) + span > 64:
            continue
        write = dict(address=address, data=rng.randbytes(span), size=size, awid=FOLLOW_ID)
        if not set(enabled_bytes(write)) & set(taken):
            return write


async def issue_pair(env, lead, follow, gap):
    """Issue two writes so that the second trails the first by gap cycles on AW and on W."""
    clock = env.dut.clk
    channels = (env.host.write_if.aw_channel, env.host.write_if.w_channel)

    # Queue both between edges, then pause the sources for gap cycles after the lead beats go out
    await FallingEdge(clock)
    tasks = [env.host_write_nowait(write["address"], write["data"], awid=write["awid"], size=write["size"],
                                   cache=write["cache"], strobes=write.get("strobes"))
             for write in (lead, follow)]
    if gap:
        await FallingEdge(clock)
        for channel in channels:
            channel.pause = True
        for _ in range(gap):
            await FallingEdge(clock)
        for channel in channels:
            channel.pause = False
    await Combine(*tasks)
    return [task.result().resp for task in tasks]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_write_after_barrier(dut):
    env = await bring_up(dut, ports=(0, 1), combine=True, hold=400, tx_ready=0.7, w_gap=0.0, b_stall=0.2)
    rng = env.rng
    await env.setup_memory_window(1, axi_base(1), pcie_base(1), WINDOW_LOG2, combine=False)
    owner = {}
    arrivals = {}
    failures = []
    current = {}

    # Record handshake cycles and every byte that reaches a device
    aw_cycles = []
    w_cycles = []
    env.monitor.aw_listeners.append(lambda cycle, *fields: aw_cycles.append(cycle))
    env.monitor.w_listeners.append(lambda cycle, *fields: w_cycles.append(cycle))

    def on_tlp(port, record):
        rounds = {}
        for address, value in record.bytes_written:
            key = (port, address)
            if key not in owner:
                continue
            number, role, expected = owner[key]
            arrivals.setdefault(key, []).append((record.end_cycle, value))
            rounds.setdefault(number, set()).add(role)
        for number, roles in rounds.items():
            if len(roles) == 2:
                failures.append(f"round {number}: lead and follower bytes arrived in one MWr at cycle "
                                f"{record.end_cycle}, addr {record.tlp.address:#x} len {record.tlp.length}")

    def on_b(cycle, bid, bresp):
        if bid != FOLLOW_LEAD_ID or not current.get("barrier"):
            return
        missing = [key for key in current["lead"] if key not in arrivals]
        if missing:
            failures.append(f"round {current['number']}: barrier B at cycle {cycle} with "
                            f"{len(missing)} of its bytes not at the device, first {missing[0][1]:#x}")

    for device in env.devices[:2]:
        device.listeners.append(on_tlp)
    env.monitor.b_listeners.append(on_b)

    rounds = []
    gaps_seen = {}
    number = 0
    for lead_kind in ("barrier", "non-combinable"):
        port = 0 if lead_kind == "barrier" else 1
        for gap in range(4):
            log.info("%s lead write on port %d, follower %d cycles behind", lead_kind, port, gap)
            for _ in range(8):
                line = axi_base(port) + 0x10000 + number * FOLLOW_LINE_STRIDE
                lead = lead_write(rng, line)
                lead["cache"] = BARRIER_CACHE if lead_kind == "barrier" else BUFFERABLE_CACHE
                lead_bytes = enabled_bytes(lead)
                follow = follow_write(rng, line, lead_bytes)
                follow["cache"] = BUFFERABLE_CACHE
                follow_bytes = enabled_bytes(follow)

                # Map every byte to its PCIe address, round and role
                translate = env.model.settings[port].memory.translate
                keys = {}
                for role, enabled in (("lead", lead_bytes), ("follow", follow_bytes)):
                    keys[role] = []
                    for address, value in enabled.items():
                        key = (port, translate(address))
                        owner[key] = (number, role, value)
                        keys[role].append(key)
                current.update(number=number, barrier=lead_kind == "barrier", lead=keys["lead"])
                rounds.append((number, lead_kind, keys))

                aw_index, w_index = len(aw_cycles), len(w_cycles)
                responses = await issue_pair(env, lead, follow, gap)
                assert responses == [OKAY, OKAY], f"round {number}: responses {responses}"
                lead_beats = 1
                aw_gap = aw_cycles[aw_index + 1] - aw_cycles[aw_index] - 1
                w_gap = w_cycles[w_index + lead_beats] - w_cycles[w_index + lead_beats - 1] - 1
                gaps_seen.setdefault(gap, []).append((aw_gap, w_gap))
                log.info("round %d: lead %d bytes at %#x, follower size %d, %d bytes, AW gap %d, W gap %d",
                         number, len(lead_bytes), lead["address"], follow["size"], len(follow_bytes), aw_gap,
                         w_gap)
                number += 1

    current.clear()
    await finish(env)

    # Check every byte once, with its value, and the lead bytes ahead of the follower bytes
    for number, lead_kind, keys in rounds:
        last_lead = 0
        for role in ("lead", "follow"):
            for key in keys[role]:
                seen = arrivals.get(key, [])
                expected = owner[key][2]
                if [value for _, value in seen] != [expected]:
                    failures.append(f"round {number} ({lead_kind}): {role} byte {key[1]:#x} arrived as "
                                    f"{[hex(value) for _, value in seen]}, expected [{expected:#04x}]")
                    continue
                if role == "lead":
                    last_lead = max(last_lead, seen[0][0])
                elif seen[0][0] < last_lead:
                    failures.append(f"round {number} ({lead_kind}): follower byte {key[1]:#x} arrived at cycle "
                                    f"{seen[0][0]}, ahead of a lead byte at cycle {last_lead}")

    for gap, seen in sorted(gaps_seen.items()):
        exact = sum(1 for aw_gap, w_gap in seen if aw_gap == gap and w_gap == gap)
        log.info("target gap %d: %d of %d rounds had exactly that gap on AW and W, seen %s", gap, exact,
                 len(seen), sorted(set(seen)))
    for message in failures[:20]:
        log.error("%s", message)
    assert not failures, f"{len(failures)} checks failed, first: {failures[0]}"


# Credit initialization when the block is reset with the link up
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset_link_held(dut):
    env = await bring_up(dut, combine=True, hold=32, credits=(8, 64))
    rng = env.rng
    device = env.devices[0]
    writes = [random_write(rng, axi_base(0), 0x2000, max_beats=4) for _ in range(60)]
    for write in writes:
        env.host_write_nowait(write["address"], write["data"], awid=write["awid"], size=write["size"])
    await env.wait_cycles(200)

    log.info("cycle %d: reset with link_up high, %d TLPs received", env.cycle, device.tlps)
    await env.reset(keep_link=True)
    device.memory.clear()
    device.received.clear()
    limit = await env.reg_read_fields("CREDIT_P_LIMIT", 0)
    assert limit["INIT"] == 0, f"CREDIT_P_LIMIT {limit} before the first update after reset"

    # Queue writes before any credit update
    await env.setup_port(0)
    await env.setup_memory_window(0, axi_base(0), pcie_base(0), WINDOW_LOG2, combine=True)
    await env.set_hold(0, 32)
    writes = [random_write(rng, axi_base(0), 0x2000, max_beats=2) for _ in range(6)]
    tasks = [env.host_write_nowait(write["address"], write["data"], awid=write["awid"], size=write["size"])
             for write in writes]
    received = device.tlps
    await env.wait_cycles(300)
    log.info("cycle %d: %d TLPs sent with no credit update since reset", env.cycle, device.tlps - received)
    assert device.tlps == received, "TLPs were sent before the first credit update after reset"

    # Send the first update and expect traffic under its limits
    env.set_credits(0, "p", 5, 24)
    for kind in ("np", "cpl"):
        env.set_credits(0, kind, 0, 0)
    device.bring_link_up()
    await Combine(*tasks)
    await env.drain()
    limit = await env.reg_read_fields("CREDIT_P_LIMIT", 0)
    log.info("cycle %d: %d TLPs after the first update, CREDIT_P_LIMIT %s", env.cycle, device.tlps - received,
             limit)
    assert device.tlps > received, "no TLP was sent after the first credit update"
    assert limit["INIT"] == 1 and limit["HDR_INF"] == 0 and limit["DATA_INF"] == 0, f"CREDIT_P_LIMIT {limit}"
    state = device.credit["p"]
    assert (limit["HDR"], limit["DATA"]) == (state.hdr_limit, state.data_limit), \
        f"CREDIT_P_LIMIT {limit}, device advertised {state.hdr_limit} and {state.data_limit}"
    await finish(env)


# Register map
GLOBAL_REGISTERS = {
    "ID": "RO", "BUILD": "RO", "CTRL": "RW", "IRQ_STATUS": "RO", "MSI_BASE_LO": "RW", "MSI_BASE_HI": "RW",
    "MSI_MASK_LO": "RW", "MSI_MASK_HI": "RW", "TICK_PRESCALE": "RW", "CPL_TIMEOUT": "RW", "STALL_TIMEOUT": "RW",
}
PORT_REGISTERS = {
    "PORT_CFG": "RW", "PORT_LINK": "RW", "MEM_AXI_LO": "RW", "MEM_AXI_HI": "RW", "MEM_PCIE_LO": "RW",
    "MEM_PCIE_HI": "RW", "MEM_CTRL": "RW", "CFG_AXI_LO": "RW", "CFG_AXI_HI": "RW", "CFG_CTRL": "RW",
    "DB_BASE_LO": "RW", "DB_BASE_HI": "RW", "DB_CTRL": "RW", "WCB_HOLD": "RW", "CONTAIN_CTRL": "WO",
    "CONTAIN_STATUS": "RO", "ERR_STATUS": "W1C", "ERR_CLASS": "RW", "ERR_TRIGGER": "RW", "ERR_IRQ_EN": "RW",
    "ERR_LOG": "LOG", "ERR_LOG_HDR0": "RO", "ERR_LOG_HDR1": "RO", "ERR_LOG_HDR2": "RO", "ERR_LOG_HDR3": "RO",
    "CREDIT_P_LIMIT": "RO", "CREDIT_P_USED": "RO", "CREDIT_NP_LIMIT": "RO", "CREDIT_NP_USED": "RO",
    "CREDIT_CPL_LIMIT": "RO", "CREDIT_CPL_USED": "RO", "TAG_STATUS": "RO",
    **{f"ERR_COUNT{code}": "RC" for code in range(16)},
    "CNT_DB_WRITE": "RC", "CNT_SUPERSEDE": "RC", "CNT_DB_TLP": "RC", "CNT_MWR_TLP": "RC", "CNT_MERGE": "RC",
    "CNT_NP_REQ": "RC",
}
FIELD_RANGES = {
    ("MEM_CTRL", "SIZE_LOG2"): (12, 47),
    ("DB_CTRL", "STRIDE_LOG2"): (2, 12),
    ("DB_CTRL", "COUNT"): (0, 64),
    ("PORT_LINK", "MPS"): (0, 5),
    ("PORT_LINK", "CPL_BOUNDARY"): (0, 6),
}
TRIGGER_ALWAYS = (1 << 13) | (1 << 14)
UNMAPPED_GLOBAL = [0x02C, 0x030, 0x100, 0x800, 0xFFC]
UNMAPPED_PORT = [0x008, 0x00C, 0x024, 0x03C, 0x04C, 0x054, 0x068, 0x094, 0x0BC, 0x0FC, 0x158, 0x1FC]


def writable_mask(env, name, port):
    mask = 0
    for shift, field_mask in env.regs.register(name, port).fields.values():
        mask |= field_mask
    return mask


def register_value(env, rng, name, port, pattern):
    """Return a value for an RW register that keeps every ranged field legal."""
    mask = writable_mask(env, name, port)
    value = {"ones": mask, "zeros": 0, "random": rng.getrandbits(32) & mask}[pattern]
    for field_name, (shift, field_mask) in env.regs.register(name, port).fields.items():
        bounds = FIELD_RANGES.get((name, field_name))
        if bounds is None:
            continue
        low, high = bounds
        number = {"ones": high, "zeros": low, "random": rng.randint(low, high)}[pattern]
        value = (value & ~field_mask) | (number << shift)
    return value


def expected_reset(env, name, port, link_credits=None):
    if port is None and name == "BUILD":
        return env.num_ports | env.wcb_lines << 8 | 64 << 16 | 64 << 24
    if link_credits and name in link_credits:
        return link_credits[name]
    return env.regs.reset(name, port)


def credit_limit_word(hdr, data):
    word = 1 << 31
    word |= (1 << 29) if hdr == 0 else hdr
    word |= (1 << 30) if data == 0 else data << 8
    return word


async def check_register(env, rng, name, port, kind, failures):
    where = f"{name}" + ("" if port is None else f" of port {port}")

    async def expect(value, what):
        seen = await env.reg_read(name, port)
        if seen != value:
            failures.append(f"{where} {what}: read {seen:#010x}, expected {value:#010x}")
        return seen

    if kind == "RW":
        for pattern in ("ones", "random", "zeros", "random"):
            value = register_value(env, rng, name, port, pattern)
            await env.reg_write(name, value | ~writable_mask(env, name, port) & 0xFFFFFFFF, port)
            if name == "ERR_TRIGGER":
                value |= TRIGGER_ALWAYS
            await expect(value, f"after writing the {pattern} pattern")

        # Write single bytes with PSTRB and expect the other bytes kept
        base = register_value(env, rng, name, port, "zeros")
        await env.reg_write(name, base, port)
        value = register_value(env, rng, name, port, "ones")
        for lane in range(4):
            lane_mask = 0xFF << (8 * lane)
            await env.apb.write(env.regs.address(name, port), value, strb=1 << lane)
            base = (base & ~lane_mask) | (value & lane_mask)
            if name == "ERR_TRIGGER":
                base |= TRIGGER_ALWAYS
            await expect(base, f"after a write with PSTRB {1 << lane:04b}")
        await env.reg_write(name, expected_reset(env, name, port), port)
    elif kind in ("RO", "W1C", "LOG"):
        before = await env.reg_read(name, port)
        await env.reg_write(name, 0xFFFFFFFF if kind != "LOG" else 1 << 31, port)
        await expect(before if kind == "RO" else 0, "after a write of ones")
    elif kind == "RC":
        await env.reg_write(name, 0xFFFFFFFF, port)
        await expect(0, "after a write")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_registers(dut):
    env = OdrEnv(dut, seed_from_env())
    rng = env.rng
    await env.start(link_up=False)
    failures = []
    ports = list(range(env.num_ports))

    # Read reset values with every link down
    for name in GLOBAL_REGISTERS:
        seen = await env.reg_read(name)
        if seen != expected_reset(env, name, None):
            failures.append(f"{name} reset value {seen:#010x}, expected {expected_reset(env, name, None):#010x}")
    for port in ports:
        for name, kind in PORT_REGISTERS.items():
            if kind == "WO":
                continue
            seen = await env.reg_read(name, port)
            if seen != expected_reset(env, name, port):
                failures.append(f"{name} of port {port} reset value {seen:#010x}, "
                                f"expected {expected_reset(env, name, port):#010x}")
    log.info("reset values of %d global and %d port registers read, %d mismatches", len(GLOBAL_REGISTERS),
             len(PORT_REGISTERS) * len(ports), len(failures))

    # Bring the links up and read the credit limits of the first updates
    credits = {"p": (12, 300), "np": (0, 0), "cpl": (3, 0)}
    for port in ports:
        for kind, (hdr, data) in credits.items():
            env.set_credits(port, kind, hdr + port, data)
    await env.bring_links_up()
    for port in ports:
        for kind, (hdr, data) in credits.items():
            name = f"CREDIT_{kind.upper()}_LIMIT"
            expected = credit_limit_word(hdr + port, data)
            seen = await env.reg_read(name, port)
            if seen != expected:
                failures.append(f"{name} of port {port} after the first update: {seen:#010x}, "
                                f"expected {expected:#010x}")
            used = await env.reg_read(f"CREDIT_{kind.upper()}_USED", port)
            if used:
                failures.append(f"CREDIT_{kind.upper()}_USED of port {port} is {used:#x} with no TLP sent")

    # Check the access type of every register, on the first and last port only to keep the large build quick
    for name in GLOBAL_REGISTERS:
        await check_register(env, rng, name, None, GLOBAL_REGISTERS[name], failures)
    for port in sorted({0, ports[-1]}):
        for name, kind in PORT_REGISTERS.items():
            await check_register(env, rng, name, port, kind, failures)
    log.info("access types checked, %d mismatches so far", len(failures))

    # Unmapped offsets and absent port blocks answer PSLVERR and read zero
    addresses = list(UNMAPPED_GLOBAL)
    addresses += [env.regs.port_base(port) + offset for port in ports for offset in UNMAPPED_PORT]
    for port in range(env.num_ports, 8):
        addresses += [env.regs.port_base(port) + offset for offset in (0x000, 0x020, 0x050, 0x140)]
    addresses += [env.regs.port_base(8), 0x4000, 0x8000, 0xFFFC]
    for address in addresses:
        data = await env.apb.read(address, error_expected=True)
        if int.from_bytes(data, "little"):
            failures.append(f"unmapped address {address:#06x} read {int.from_bytes(data, 'little'):#x}")
        await env.apb.write(address, 0xFFFFFFFF, error_expected=True)
    log.info("%d unmapped addresses answered PSLVERR", len(addresses))

    # Confirm that the last writes left no register changed
    seen = await env.reg_read("WCB_HOLD", 0)
    if seen != env.regs.reset("WCB_HOLD", 0):
        failures.append(f"WCB_HOLD of port 0 reads {seen:#x} after the unmapped writes")
    assert int(dut.err_irq.value) == 0, "err_irq raised with no error status set"

    for message in failures:
        log.error("%s", message)
    log.info("simulated %d cycles", env.cycle)
    assert not failures, f"{len(failures)} register checks failed, first: {failures[0]}"


# Port counters against the model
async def counter_segment(env, rng, doorbells):
    writes = []
    for _ in range(rng.randint(4, 14)):
        port = rng.randrange(2)
        if rng.random() < 0.35:
            writes.append(doorbell_write(rng, doorbells[port]))
        else:
            writes.append(random_write(rng, axi_base(port), 0x1000, max_beats=6, hot_lines=[0, 1, 2, 0x201, 0x202]))
    for port in range(2):
        barrier = random_write(rng, axi_base(port), 0x1000, sizes=[2], max_beats=1)
        barrier["cache"] = BARRIER_CACHE
        writes.append(barrier)
    await issue(env, writes, expect=OKAY)
    await env.drain(quiet_cycles=16)
    return len(writes)


COUNTERS = {"CNT_DB_WRITE": "db_write", "CNT_MERGE": "merge", "CNT_MWR_TLP": "mwr_tlp", "CNT_DB_TLP": "db_tlp"}


@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_counters(dut):
    # Keep the hold limit far above a segment, so that only the barriers commit and merges are predictable
    env = await bring_up(dut, ports=(0, 1), combine=True, hold=4000)
    rng = env.rng
    doorbells = {port: axi_base(port) + DOORBELL_OFFSET for port in range(2)}
    for port in range(2):
        await env.setup_doorbells(port, doorbells[port], 3, 16)
    env.model.clear_counts()

    issued = 0
    for _ in range(30):
        issued += await counter_segment(env, rng, doorbells)
    log.info("%d writes issued in 30 segments", issued)

    failures = []
    for port in range(2):
        counts = env.model.counts[port]
        sent = sum(1 for record in env.devices[port].received if record.tlp.fmt_type in (TlpType.MEM_WRITE,
                                                                                          TlpType.MEM_WRITE_64))
        nonposted = len(env.devices[port].received) - sent
        expected = {name: env.model.count_range(port, key) for name, key in COUNTERS.items()}
        expected["CNT_MWR_TLP"] = (sent, sent)
        expected["CNT_NP_REQ"] = (nonposted, nonposted)
        for name, (low, high) in expected.items():
            seen = await env.reg_read(name, port)
            text = str(low) if low == high else f"{low} to {high}"
            log.info("port %d %-13s %6d, model %s", port, name, seen, text)
            if not low <= seen <= high:
                failures.append(f"port {port} {name} {seen}, expected {text}")
        if counts["mwr_tlp"] != sent:
            failures.append(f"port {port}: model matched {counts['mwr_tlp']} MWr TLPs, device received {sent}")

        # Clear every counter with a write
        for name in [*expected, "CNT_SUPERSEDE"]:
            await env.reg_write(name, rng.getrandbits(32), port)
            if await env.reg_read(name, port):
                failures.append(f"port {port} {name} not cleared by a write")
    await finish(env)
    assert not failures, f"{len(failures)} counter checks failed, first: {failures[0]}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_supersede_counter(dut):
    env = await bring_up(dut, combine=True, hold=4000, tx_ready=1.0, w_gap=0.0, b_stall=0.0)
    rng = env.rng
    base = axi_base(0) + DOORBELL_OFFSET
    await env.setup_doorbells(0, base, 3, 16)
    env.model.clear_counts()

    # Ring one doorbell between writes to other lines, so that most supersedes reach a closed line
    for round_index in range(4):
        for index in range(6):
            doorbell = dict(address=base + 8 * (round_index % 2), data=rng.randbytes(4), size=2)
            await issue(env, [doorbell], expect=OKAY)
            if index % 2:
                other = dict(address=axi_base(0) + 0x400 + 64 * index, data=rng.randbytes(8), size=3)
                await issue(env, [other], expect=OKAY)
        barrier = dict(address=axi_base(0) + 0x100, data=rng.randbytes(4), size=2, cache=BARRIER_CACHE)
        await issue(env, [barrier], expect=OKAY)
        await env.drain(quiet_cycles=16)
    await finish(env)

    low, high = env.model.count_range(0, "supersede")
    expected = env.model.count_text(0, "supersede")
    seen = await env.reg_read("CNT_SUPERSEDE", 0)
    log.info("CNT_SUPERSEDE %d, model %s", seen, expected)
    assert high > 0, "the stimulus produced no supersede in the model"
    assert low <= seen <= high, f"CNT_SUPERSEDE {seen}, expected {expected}"


# Configuration window
def ecam_offset(device, function, register):
    return device << 15 | function << 12 | register << 2


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_config_write(dut):
    env = await bring_up(dut, combine=True, tx_ready=1.0, w_gap=0.0, b_stall=0.0)
    rng = env.rng
    rx = env.attach_rx_drivers()
    device = env.devices[0]
    sec_bus = env.model.settings[0].sec_bus
    await env.setup_config_window(0, CONFIG_BASE)

    requests = []
    device.np_listeners.append(lambda port, record: requests.append(record))

    for case in range(6):
        function = rng.randrange(8)
        register = rng.randrange(1024)
        lanes = rng.choice([0xF, 0x1, 0x6, 0xC, 0x8])
        address = CONFIG_BASE + ecam_offset(0, function, register)
        data = rng.randbytes(4)
        lane_shift = address % 32
        task = env.host_write_nowait(address, data, size=2, strobes=[lanes << lane_shift])

        # Answer the CfgWr0 with a successful completion
        waited = 0
        while not requests and waited < 400:
            await env.wait_cycles(1)
            waited += 1
        assert requests, f"case {case}: no CfgWr0 for ECAM offset {address - CONFIG_BASE:#x} within 400 cycles"
        tlp = requests.pop(0).tlp
        expected_id = sec_bus << 8 | function
        assert tlp.fmt_type == TlpType.CFG_WRITE_0, f"case {case}: {tlp.fmt_type.name}, expected CFG_WRITE_0"
        assert int(tlp.completer_id) == expected_id, f"case {case}: destination {int(tlp.completer_id):#06x}"
        assert tlp.address & 0xFFC == register << 2, f"case {case}: register {tlp.address & 0xFFC:#x}"
        assert tlp.length == 1 and tlp.first_be == lanes and tlp.last_be == 0, f"case {case}: {tlp!r}"
        enabled = [index for index in range(4) if lanes >> index & 1]
        assert all(tlp.data[index] == data[index] for index in enabled), f"case {case}: payload {tlp.data.hex()}"
        completion = Tlp.create_completion_for_tlp(tlp, tlp.completer_id)
        completion.byte_count = 4
        rx[0].send(completion)
        response = await with_timeout(task, 4000, "ns")
        log.info("case %d: CfgWr0 function %d register %#x BE %04b answered %s", case, function, register, lanes,
                 response.resp)
        assert response.resp == OKAY, f"case {case}: BRESP {response.resp} after a successful completion"

    # Device numbers other than 0 are not forwarded
    for all_ones in (False, True):
        await env.set_error_mode(all_ones)
        response = await env.host_write(CONFIG_BASE + ecam_offset(3, 0, 4), rng.randbytes(4), size=2)
        await env.wait_cycles(100)
        assert not requests, f"a request to device 3 was forwarded: {requests[0].tlp!r}"
        assert response.resp == (OKAY if all_ones else SLVERR), f"device 3 write answered {response.resp}"
    await finish(env)


# Long random runs
@cocotb.test(timeout_time=8 * TIMEOUT_US, timeout_unit="us")
async def test_long_random(dut):
    env = await bring_up(dut, ports=(0, 1), combine=True, hold=24, tx_ready=0.7, w_gap=0.2, b_stall=0.25,
                         port_credits={1: (6, 48)})
    rng = env.rng
    doorbells = {0: axi_base(0) + DOORBELL_OFFSET}
    await env.setup_doorbells(0, doorbells[0], 3, 16)
    await env.setup_memory_window(1, axi_base(1), pcie_base(1, True), WINDOW_LOG2, combine=True)
    await env.set_hold(1, 2)
    env.devices[1].return_delay = 25
    stop = []
    cocotb.start_soon(credit_stalls(env, 1, stop))

    # Run the first phase and reset in the middle of it
    writes = [mixed_write(rng, port, doorbells.get(port)) for port in (rng.randrange(2) for _ in range(700))]
    log.info("phase 1: %d mixed writes over both ports", len(writes))
    await issue(env, writes[:400])
    for write in writes[400:]:
        env.host_write_nowait(write["address"], write["data"], awid=write["awid"], size=write.get("size"),
                              cache=write.get("cache", BUFFERABLE_CACHE), strobes=write.get("strobes"),
                              burst=write.get("burst", AxiBurstType.INCR))
    await env.wait_cycles(rng.randint(200, 500))
    log.info("cycle %d: reset under traffic, %d and %d TLPs received", env.cycle, env.devices[0].tlps,
             env.devices[1].tlps)
    stop.append(True)
    env.set_credits(0, "p", 4, 64)
    env.set_credits(1, "p", 0, 0)
    await env.reset(cycles=6)
    await env.bring_links_up()
    for device in env.devices:
        device.memory.clear()
        device.received.clear()
        device.withhold = False

    # Run the second phase with other holds, MPS and credits
    for port in range(2):
        await env.setup_port(port, mps=port + 1)
        await env.setup_memory_window(port, axi_base(port), pcie_base(port, port == 0), WINDOW_LOG2,
                                      combine=port == 0)
    await env.setup_doorbells(0, doorbells[0], 3, 16)
    await env.set_hold(0, 100)
    await env.set_hold(1, 0)
    stop = []
    cocotb.start_soon(credit_stalls(env, 0, stop, period=700, length=150))
    writes = [mixed_write(rng, port, doorbells.get(port)) for port in (rng.randrange(2) for _ in range(900))]
    log.info("phase 2: %d mixed writes, holds 100 and 0, MPS 256 and 512", len(writes))
    await issue(env, writes)
    stop.append(True)
    env.devices[0].release_credits()
    await finish(env)
