# MMIO write tests

import json
import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import Combine
from cocotb_coverage.coverage import CoverPoint, coverage_db
from cocotbext.axi import AxiBurstType

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_env import OdrEnv, seed_from_env  # noqa: E402
from odr_model import DECERR, OKAY, SLVERR  # noqa: E402

log = logging.getLogger("cocotb.odr.test")

WINDOW_LOG2 = 24
BARRIER_CACHE = 0b0010
BUFFERABLE_CACHE = 0b0011
TIMEOUT_US = 4000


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
                   w_gap=0.15, b_stall=0.2, seed_offset=0):
    env = OdrEnv(dut, seed_from_env() + seed_offset)
    for port in range(env.num_ports):
        if credits:
            env.set_credits(port, "p", *credits)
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
    env.host.write_if.b_channel.set_pause_generator(None)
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
    assert rate >= 0.95, f"sustained {rate:.3f} MWr per cycle, expected at least 0.95"


@cocotb.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
async def test_eight_ports(dut):
    env = await bring_up(dut, ports=range(8), combine=True, hold=40)
    rng = env.rng
    for port in (2, 5):
        await env.setup_memory_window(port, axi_base(port), pcie_base(port, True), WINDOW_LOG2, combine=False)
    writes = []
    for _ in range(800):
        port = rng.randrange(8)
        write = random_write(rng, axi_base(port), 0x4000, max_beats=8, sparse=0.25, hot_lines=[0, 1, 2])
        if rng.random() < 0.05:
            write["cache"] = BARRIER_CACHE
        writes.append(write)
    log.info("issuing %d writes over eight ports", len(writes))
    await issue(env, writes, expect=OKAY)
    await finish(env)
    silent = [port for port in range(8) if not env.devices[port].tlps]
    assert not silent, f"ports {silent} received no TLP"

