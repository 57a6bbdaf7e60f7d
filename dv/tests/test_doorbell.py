# Doorbell supersede tests

import json
import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles
from cocotb_coverage.coverage import CoverPoint, coverage_db

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_env import OdrEnv, seed_from_env  # noqa: E402
from odr_ideal_ring import HostAccess, IdealRing  # noqa: E402
from odr_model import OKAY, ReadModel  # noqa: E402

log = logging.getLogger("cocotb.odr.test")

WINDOW_LOG2 = 24
BARRIER_CACHE = 0b0010
BUFFERABLE_CACHE = 0b0011
TIMEOUT_US = 200

DOORBELL_OFFSET = 0x8000
DOORBELL_STRIDE_LOG2 = 3
DOORBELL_COUNT = 16
OTHER_OFFSET = 0x1000
FLUSH_OFFSET = 0x2000
FILLER_OFFSET = 0x4000

LONG_HOLD = 4000


def axi_base(port):
    return 0x4000_0000 + (port << WINDOW_LOG2)


def pcie_base(port):
    return 0x9000_0000 + (port << WINDOW_LOG2)


def doorbell_base(port):
    return axi_base(port) + DOORBELL_OFFSET


def full(value):
    return {offset: (value >> (8 * offset)) & 0xFF for offset in range(4)}


def value_of(observed):
    if sorted(observed) != [0, 1, 2, 3]:
        return None
    return sum(observed[offset] << (8 * offset) for offset in range(4))


def show(observations):
    shown = []
    for observed in observations:
        value = value_of(observed)
        if value is None:
            shown.append("{" + ", ".join(f"{offset}:{byte:02x}" for offset, byte in sorted(observed.items())) + "}")
        else:
            shown.append(f"{value:08x}")
    return "[" + " ".join(shown) + "]"


# Cover points
def doorbell_kind(write, settings):
    mask = (1 << settings.memory.size_log2) - 1
    touched = {}
    for entry in write.entries:
        number = settings.doorbells.index((settings.memory.axi_base & ~mask) | (entry.address & mask))
        if number is not None:
            touched.setdefault(number, 0)
            touched[number] += 1
    if not touched:
        return None
    if write.beats > 1:
        return "multi_beat"
    if len(touched) > 1:
        return "several"
    if len(write.entries) == 4 and next(iter(touched.values())) == 4:
        return "full_cover"
    return "partial"


@CoverPoint(
    "doorbell.write.kind",
    xf=lambda kind, combinable: kind,
    bins=["full_cover", "partial", "several", "multi_beat"],
)
@CoverPoint("doorbell.write.combinable", xf=lambda kind, combinable: combinable, bins=[True, False])
def sample_doorbell(kind, combinable):
    pass


def report_coverage():
    bins = {}
    for name in sorted(coverage_db):
        item = coverage_db[name]
        if name.count(".") == 2:
            log.info("  %-28s %3d of %3d bins  %5.1f %%", name, item.coverage, item.size, item.cover_percentage)
            bins[name] = {repr(key): hits for key, hits in item.detailed_coverage.items()}
    Path("coverage.json").write_text(json.dumps(bins, indent=1))


# Doorbell bytes seen at the device
class DoorbellLog:
    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.addresses = {}
        self.seen = {}
        self.tlps = 0
        env.devices[port].listeners.append(self._tlp)

    def configure(self, base, stride_log2, count):
        window = self.env.model.settings[self.port].memory
        self.addresses = {}
        for number in range(count):
            start = window.translate(base + (number << stride_log2))
            for offset in range(4):
                self.addresses[start + offset] = (number, offset)
        self.clear()

    def clear(self):
        self.seen = {}
        self.tlps = 0

    def _tlp(self, port, record):
        found = {}
        for address, value in record.bytes_written:
            hit = self.addresses.get(address)
            if hit is not None:
                found.setdefault(hit[0], {})[hit[1]] = value
        if found:
            self.tlps += 1
        for number, observed in found.items():
            self.seen.setdefault(number, []).append(observed)

    def observations(self, number):
        return self.seen.get(number, [])


# Bring-up
async def bring_up(dut, ports=(0,), combine=True, hold=LONG_HOLD, tx_ready=1.0, w_gap=0.0, b_stall=0.0,
                   stride_log2=DOORBELL_STRIDE_LOG2, count=DOORBELL_COUNT, credits=None):
    env = OdrEnv(dut, seed_from_env())
    for port in ports:
        if credits:
            env.set_credits(port, "p", *credits)

    def sample(write):
        if write.port is None or write.kind != "memory":
            return
        kind = doorbell_kind(write, env.model.settings[write.port])
        if kind:
            sample_doorbell(kind, write.combinable)

    env.model.write_listeners.append(sample)
    await env.start()

    logs = {}
    for port in ports:
        await env.setup_port(port)
        await env.setup_memory_window(port, axi_base(port), pcie_base(port), WINDOW_LOG2, combine=combine)
        await env.set_hold(port, hold)
        await env.setup_doorbells(port, doorbell_base(port), stride_log2, count)
        logs[port] = DoorbellLog(env, port)
        logs[port].configure(doorbell_base(port), stride_log2, count)
    env.set_tx_ready(tx_ready, stall_length=4)
    env.set_host_backpressure(w_gap=w_gap, b_stall=b_stall)
    log.info("ports %s: combine %s, hold %d, %d doorbells at stride %d", list(ports), combine, hold, count,
             1 << stride_log2)
    return env, logs


async def finish(env, drain_cycles=40000):
    await env.wait_host()
    await env.drain(drain_cycles)
    report_coverage()
    env.finish()


# Stimulus
def ring(number, value, port=0, awid=0):
    address = doorbell_base(port) + (number << DOORBELL_STRIDE_LOG2)
    return dict(address=address, data=value.to_bytes(4, "little"), size=2, awid=awid)


def partial(number, offset, data, port=0):
    address = doorbell_base(port) + (number << DOORBELL_STRIDE_LOG2) + offset
    return dict(address=address, data=bytes(data), size=len(data).bit_length() - 1)


def plain(offset, data, port=0, cache=BUFFERABLE_CACHE):
    return dict(address=axi_base(port) + offset, data=bytes(data), size=2 if len(data) <= 4 else 3, cache=cache)


def barrier(offset=FLUSH_OFFSET, port=0):
    return plain(offset, b"\xb0\xb1\xb2\xb3", port, cache=BARRIER_CACHE)


async def issue(env, writes):
    tasks = [
        env.host_write_nowait(write["address"], write["data"], awid=write.get("awid", 0), size=write.get("size"),
                              cache=write.get("cache", BUFFERABLE_CACHE), strobes=write.get("strobes"))
        for write in writes
    ]
    responses = [(await task).resp for task in tasks]
    wrong = [index for index, response in enumerate(responses) if response != OKAY]
    assert not wrong, f"writes {wrong} answered {[responses[index] for index in wrong]}, expected OKAY"


class Rounds:
    """Directed rounds, each flushed by a barrier and checked doorbell by doorbell."""

    def __init__(self, env, doorbells, port=0):
        self.env = env
        self.doorbells = doorbells
        self.port = port
        self.failures = []
        self.w_cycles = []
        env.monitor.w_listeners.append(lambda cycle, *beat: self.w_cycles.append(cycle))

    async def run(self, name, writes, expected, supersedes=None, flush=True):
        env = self.env
        await env.drain(quiet_cycles=8)
        await env.reg_write("CNT_SUPERSEDE", 0, self.port)
        self.doorbells.clear()
        self.w_cycles.clear()

        # Issue back to back, with the flush barrier last
        await issue(env, writes + ([barrier(port=self.port)] if flush else []))
        await env.drain(quiet_cycles=16)
        gaps = [later - earlier for earlier, later in zip(self.w_cycles, self.w_cycles[1:])]
        log.info("round %s: %d writes, W beat gaps %s", name, len(writes), gaps[: len(writes)])

        for number, wanted in expected.items():
            seen = self.doorbells.observations(number)
            if seen != wanted:
                self.fail(f"round {name}: doorbell {number} received {show(seen)}, expected {show(wanted)}")
            else:
                log.info("round %s: doorbell %d received %s", name, number, show(seen))
        if supersedes is not None:
            counted = await env.reg_read("CNT_SUPERSEDE", self.port)
            if counted != supersedes:
                self.fail(f"round {name}: CNT_SUPERSEDE {counted}, expected {supersedes}")

    def fail(self, message):
        log.error("%s", message)
        self.failures.append(message)

    async def finish(self):
        await finish(self.env)
        assert not self.failures, f"{len(self.failures)} rounds failed, first: {self.failures[0]}"


class Fresh:
    """Byte values that never repeat at one doorbell byte offset, so every arrival matches exactly one write."""

    def __init__(self):
        self.count = 0

    def data(self, length, offset=0):
        self.count += 1
        return bytes((7 * self.count + 0x35 * ((offset + index) % 4)) & 0xFF for index in range(length))

    def values(self, count):
        return [int.from_bytes(self.data(4), "little") for _ in range(count)]


def placed(data, offset):
    return {offset + index: byte for index, byte in enumerate(data)}


def doorbell_bytes(block, number, stride=8):
    return {offset: block[number * stride + offset] for offset in range(4)}


def others(fresh, count):
    return [plain(OTHER_OFFSET + 64 * index, fresh.data(8)) for index in range(count)]


# Partial writes never supersede
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_partial_no_supersede(dut):
    env, logs = await bring_up(dut, tx_ready=0.8)
    rounds = Rounds(env, logs[0])
    fresh = Fresh()
    other = others(fresh, 4)

    # Separate the three writes by other lines, so no merge can hide one of them
    for name, number, offset, length in (("upper half", 0, 2, 2), ("lower half", 0, 0, 2), ("single byte", 5, 3, 1)):
        first, last = fresh.values(2)
        data = fresh.data(length, offset)
        await rounds.run(
            name,
            [ring(number, first), other[0], partial(number, offset, data), other[1], ring(number, last)],
            {number: [full(first), placed(data, offset), full(last)]},
            supersedes=0,
        )

    # Merge the later ring into the partial write's own line, which is below the raised floor
    first, last = fresh.values(2)
    data = fresh.data(2)
    await rounds.run(
        "ring merged behind partial",
        [ring(2, first), other[2], partial(2, 0, data), ring(2, last)],
        {2: [full(first), full(last)]},
        supersedes=0,
    )
    await rounds.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_partial_between_rings(dut):
    env, logs = await bring_up(dut, tx_ready=0.8)
    rounds = Rounds(env, logs[0])
    fresh = Fresh()
    other = others(fresh, 4)

    first, last = fresh.values(2)
    data = fresh.data(2, 2)
    await rounds.run(
        "other doorbell in its own line",
        [ring(0, first), other[0], partial(1, 2, data), other[1], ring(0, last)],
        {0: [full(first), full(last)], 1: [placed(data, 2)]},
        supersedes=0,
    )

    # Follow the partial write on the next cycle, so the ring is merged into the line that raised the floor
    first, last = fresh.values(2)
    data = fresh.data(2, 0)
    await rounds.run(
        "ring right after partial",
        [partial(1, 0, data), ring(0, first), other[2], ring(0, last)],
        {0: [full(first), full(last)], 1: [placed(data, 0)]},
        supersedes=0,
    )
    first, last = fresh.values(2)
    data = fresh.data(1, 1)
    await rounds.run(
        "partial right after ring",
        [ring(0, first), partial(1, 1, data), other[3], ring(0, last)],
        {0: [full(first), full(last)], 1: [placed(data, 1)]},
        supersedes=0,
    )
    first, last = fresh.values(2)
    data = fresh.data(2, 2)
    await rounds.run(
        "doorbell of the other line",
        [ring(3, first), other[0], partial(12, 2, data), other[1], ring(3, last)],
        {3: [full(first), full(last)], 12: [placed(data, 2)]},
        supersedes=0,
    )
    await rounds.finish()


# Rings that must supersede
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_back_to_back_rings(dut):
    env, logs = await bring_up(dut)
    rounds = Rounds(env, logs[0])
    fresh = Fresh()
    other = others(fresh, 4)

    values = fresh.values(2)
    await rounds.run("two rings", [ring(0, value) for value in values], {0: [full(values[-1])]}, supersedes=1)
    values = fresh.values(8)
    await rounds.run("eight rings", [ring(4, value) for value in values], {4: [full(values[-1])]}, supersedes=7)

    # Put each ring in a line of its own, so only a supersede can keep the older values off the link
    a, b, c = fresh.values(3)
    await rounds.run(
        "rings in separate lines",
        [ring(0, a), other[0], ring(0, b), other[1], ring(0, c)],
        {0: [full(c)]},
        supersedes=2,
    )
    a, b, c, d = fresh.values(4)
    await rounds.run(
        "two doorbells, older line dead",
        [ring(0, a), ring(1, b), other[2], ring(0, c), ring(1, d)],
        {0: [full(c)], 1: [full(d)]},
        supersedes=2,
    )

    # Supersede in the line that the previous cycle merged into
    a, b, c, d = fresh.values(4)
    await rounds.run(
        "supersede after merge",
        [ring(0, a), other[3], ring(0, b), ring(1, c), ring(0, d)],
        {0: [full(d)], 1: [full(c)]},
        supersedes=2,
    )
    a, b, c, d = fresh.values(4)
    await rounds.run(
        "second doorbell line",
        [ring(9, a), other[0], ring(9, b), ring(15, c), other[1], ring(15, d)],
        {9: [full(b)], 15: [full(d)]},
        supersedes=2,
    )

    # A wide beat whose strobes cover exactly the doorbell is a full-cover write
    a, b = fresh.values(2)
    wide = dict(address=doorbell_base(0), data=b.to_bytes(4, "little") + bytes(28), size=5, strobes=[0x0000000F])
    await rounds.run("full cover by strobes", [ring(0, a), other[2], wide], {0: [full(b)]}, supersedes=1)
    await rounds.finish()


# Writes after a barrier
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_ring_after_barrier(dut):
    env, logs = await bring_up(dut, tx_ready=0.8)
    rounds = Rounds(env, logs[0])
    fresh = Fresh()
    pad = DOORBELL_OFFSET + 4

    a, b = fresh.values(2)
    await rounds.run(
        "barrier in the doorbell line",
        [ring(0, a), barrier(pad), ring(0, b)],
        {0: [full(a), full(b)]},
        supersedes=0,
    )
    a, b = fresh.values(2)
    await rounds.run(
        "barrier elsewhere",
        [ring(0, a), barrier(OTHER_OFFSET), ring(0, b)],
        {0: [full(a), full(b)]},
        supersedes=0,
    )
    a, b, c, d = fresh.values(4)
    await rounds.run(
        "two doorbells around a barrier",
        [ring(0, a), ring(1, b), barrier(pad + 8), ring(0, c), ring(1, d)],
        {0: [full(a), full(c)], 1: [full(b), full(d)]},
        supersedes=0,
    )
    a, b, c = fresh.values(3)
    await rounds.run(
        "barrier then two rings",
        [ring(2, a), barrier(OTHER_OFFSET + 64), ring(2, b), ring(2, c)],
        {2: [full(a), full(c)]},
    )
    await rounds.finish()


# Stale doorbell entry after the line sequence wraps
@cocotb.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
async def test_sequence_wrap(dut):
    env, logs = await bring_up(dut)
    rounds = Rounds(env, logs[0])
    fresh = Fresh()
    lines = env.wcb_lines
    pairs = [(0, 8), (3, 11)]

    # Open exactly wraps * lines lines between the two rings, so the other doorbell takes the old slot
    for commit in ("barrier", "ring full"):
        for wraps in (1, 2, 3, 4):
            number, other = pairs[wraps % 2]
            fillers = []
            for index in range(wraps * lines - 1):
                offset = FILLER_OFFSET + 64 * (index % 128)
                if commit == "barrier":
                    fillers.append(barrier(offset))
                else:
                    fillers.append(plain(offset, [index & 0xFF, 0xF1, 0xF2, 0xF3]))
            first, neighbour, late = fresh.values(3)
            await rounds.run(
                f"{commit} commit, {wraps} wraps of {lines} lines",
                [ring(number, first), *fillers, ring(other, neighbour), ring(number, late)],
                {number: [full(first), full(late)], other: [full(neighbour)]},
                supersedes=0,
            )
    await rounds.finish()


# Writes of several doorbells and multi-beat writes raise the floor
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_several_doorbells(dut):
    env, logs = await bring_up(dut, tx_ready=0.8)
    rounds = Rounds(env, logs[0])
    fresh = Fresh()
    other = others(fresh, 4)
    base = doorbell_base(0)

    # Ring one doorbell around a write of several, which reaches every checked doorbell between the two rings
    rows = (
        # Name, rung doorbell, write offset, bytes and size, other lines between, checked doorbell and its block lane
        ("16 bytes over the doorbell", 0, 0, 16, 4, (0, 1), {0: 0, 1: 1}),
        ("16 bytes over other doorbells", 0, 0x10, 16, 4, (2, 3), {2: 0}),
        ("two-beat write", 0, 0, 8, 2, (0, 1), {0: 0}),
        ("doorbell and its pad", 0, 0, 8, 3, (2, 3), {0: 0}),
        ("32-byte beat", 6, 0, 32, 5, (0,), {1: 1}),
    )
    for name, number, offset, length, size, between, checked in rows:
        a, b = fresh.values(2)
        block = fresh.data(length)
        write = dict(address=base + offset, data=block, size=size)
        expected = {number: [full(a), full(b)]}
        for covered, lane in checked.items():
            if covered == number:
                expected[number].insert(1, doorbell_bytes(block, lane))
            else:
                expected[covered] = [doorbell_bytes(block, lane)]
        await rounds.run(
            name,
            [ring(number, a), other[between[0]], write, *[other[index] for index in between[1:]], ring(number, b)],
            expected,
            supersedes=0,
        )
    await rounds.finish()


# Non-combinable windows commit every line
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_non_combinable_window(dut):
    env, logs = await bring_up(dut, combine=False, hold=256, tx_ready=0.8)
    rounds = Rounds(env, logs[0])
    fresh = Fresh()

    for setting in ("COMBINE clear", "hold limit 0"):
        if setting == "hold limit 0":
            await env.setup_memory_window(0, axi_base(0), pcie_base(0), WINDOW_LOG2, combine=True)
            await env.set_hold(0, 0)
        values = fresh.values(3)
        await rounds.run(
            f"{setting}, three rings",
            [ring(0, value) for value in values],
            {0: [full(value) for value in values]},
            supersedes=0,
        )
        a, b, c, d = fresh.values(4)
        await rounds.run(
            f"{setting}, two doorbells",
            [ring(0, a), ring(1, b), ring(0, c), ring(1, d)],
            {0: [full(a), full(c)], 1: [full(b), full(d)]},
            supersedes=0,
        )
        a, b = fresh.values(2)
        await rounds.run(
            f"{setting}, no flush",
            [ring(7, a), ring(7, b)],
            {7: [full(a), full(b)]},
            supersedes=0,
            flush=False,
        )
    await rounds.finish()


# Write merged into a doorbell line close to its deadline
@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_merge_near_deadline(dut):
    hold = 24
    env, logs = await bring_up(dut, hold=hold)
    fresh = Fresh()
    failures = []

    # Sweep the pad write across the doorbell line's deadline, so some rounds merge it just before the commit
    for delay in range(hold - 14, hold + 3):
        await env.drain(quiet_cycles=8)
        env.model.clear_counts(0)
        await env.reg_write("CNT_DB_TLP", 0, 0)
        logs[0].clear()
        value = fresh.values(1)[0]
        pad = plain(DOORBELL_OFFSET + 12, fresh.data(4))
        first = env.host_write_nowait(ring(0, value)["address"], value.to_bytes(4, "little"), size=2)
        await ClockCycles(env.dut.clk, delay)
        second = env.host_write_nowait(pad["address"], pad["data"], size=2)
        responses = [(await first).resp, (await second).resp]
        assert responses == [OKAY, OKAY], f"delay {delay}: responses {responses}"
        await env.drain(quiet_cycles=16)

        seen = logs[0].observations(0)
        if seen != [full(value)]:
            failures.append(f"delay {delay}: doorbell 0 received {show(seen)}, expected {show([full(value)])}")
        counted = await env.reg_read("CNT_DB_TLP", 0)
        expected = env.model.count_text(0, "db_tlp")
        log.info("delay %d: %d doorbell TLPs at the device, CNT_DB_TLP %d, model %s", delay, logs[0].tlps, counted,
                 expected)
        if not env.model.count_matches(0, "db_tlp", counted):
            failures.append(f"delay {delay}: CNT_DB_TLP {counted}, expected {expected}")
    await finish(env)
    assert not failures, f"{len(failures)} rounds failed, first: {failures[0]}"


# Random doorbell mix against the model
def mixed_doorbell_write(rng, port, stride_log2, count):
    base = doorbell_base(port)
    number = rng.randrange(count)
    address = base + (number << stride_log2)
    awid = rng.randrange(16)
    pick = rng.random()
    if pick < 0.50:
        write = dict(address=address, data=rng.randbytes(4), size=2)
    elif pick < 0.60:
        size = rng.choice([0, 1])
        write = dict(address=address + rng.randrange(0, 4, 1 << size), data=rng.randbytes(1 << size), size=size)
    elif pick < 0.66:
        start = address & ~0xF
        write = dict(address=start, data=rng.randbytes(16), size=4)
    elif pick < 0.70:
        start = address & ~0x1F
        write = dict(address=start, data=rng.randbytes(64), size=rng.choice([2, 5]))
    elif pick < 0.74:
        write = dict(address=address & ~0x1F, data=rng.randbytes(32), size=5, strobes=[0xF << (address % 32)])
    elif pick < 0.82 and stride_log2 > 2:
        write = dict(address=address + 4, data=rng.randbytes(4), size=2)
    else:
        offset = rng.choice([OTHER_OFFSET, FLUSH_OFFSET, FILLER_OFFSET]) + 64 * rng.randrange(4)
        offset += rng.randrange(0, 64, 4)
        size = rng.choice([2, 3, 4, 5])
        beats = rng.randint(1, 3)
        start = axi_base(port) + (offset & ~((1 << size) - 1))
        write = dict(address=start, data=rng.randbytes(beats << size), size=size)
    if rng.random() < 0.05:
        write["cache"] = BARRIER_CACHE
    write["awid"] = awid
    return write


async def credit_stalls(env, port, stop, period=700, length=200):
    device = env.devices[port]
    while not stop:
        await ClockCycles(env.dut.clk, period)
        device.withhold = True
        await ClockCycles(env.dut.clk, length)
        device.release_credits()


async def check_counters(env, when, failures):
    for port in (0, 1):
        model = env.model
        for name, key in (("CNT_DB_WRITE", "db_write"), ("CNT_DB_TLP", "db_tlp")):
            seen = await env.reg_read(name, port)
            expected = model.count_text(port, key)
            log.info("%s: port %d %-12s %5d, model %s", when, port, name, seen, expected)
            if not model.count_matches(port, key, seen):
                failures.append(f"{when}: port {port} {name} {seen}, expected {expected}")


@cocotb.test(timeout_time=6 * TIMEOUT_US, timeout_unit="us")
async def test_random_doorbell_mix(dut):
    env, logs = await bring_up(dut, ports=(0, 1), hold=64, tx_ready=0.7, w_gap=0.1, b_stall=0.1,
                               credits=(8, 64))
    rng = env.rng
    strides = {0: 3, 1: 2}
    counts = {0: 16, 1: 32}
    await env.setup_doorbells(1, doorbell_base(1), strides[1], counts[1])
    logs[1].configure(doorbell_base(1), strides[1], counts[1])
    env.model.clear_counts()
    for port in (0, 1):
        await env.reg_write("CNT_DB_WRITE", 0, port)
        await env.reg_write("CNT_DB_TLP", 0, port)

    stop = []
    for port in (0, 1):
        cocotb.start_soon(credit_stalls(env, port, stop))

    # Change the hold limit only between phases, while the windows are quiet
    failures = []
    supersedes = 0
    for phase, holds in enumerate([(64, 16), (300, 64), (0, 200), (24, 0), (1000, 8)]):
        for port, hold in enumerate(holds):
            await env.set_hold(port, hold)
        writes = []
        for _ in range(160):
            port = rng.randrange(2)
            writes.append(mixed_doorbell_write(rng, port, strides[port], counts[port]))
        before = sum(env.model.count_range(port, "supersede")[1] for port in (0, 1))
        await issue(env, writes)
        supersedes += sum(env.model.count_range(port, "supersede")[1] for port in (0, 1)) - before
        await env.wait_host()
        await env.drain(quiet_cycles=16)
        log.info("phase %d: holds %s, %d writes, %d supersedes allowed so far", phase, holds, len(writes), supersedes)
        await check_counters(env, f"phase {phase}", failures)
    stop.append(True)
    await finish(env)
    for port in (0, 1):
        log.info("port %d: %d MWr TLPs carried doorbell bytes", port, logs[port].tlps)
    assert supersedes > 0, "the stimulus offered no supersede"
    assert not failures, f"{len(failures)} counter checks failed, first: {failures[0]}"


# Buffer flow measured at the unit's own signals
class BufferProbe:
    """Counts the buffer's line events and samples its ring, every cycle, for the benchmark log.

    The counts are measurements and check nothing. Commits are credited to the cause that moved the commit
    pointer in that cycle, in the unit's own priority order.
    """

    CAUSES = ("non-combinable", "barrier", "flush", "deadline", "ring pressure", "dead line")

    def __init__(self, env, port=0):
        self.env = env
        unit = env.dut.u_dut.g_port[port].u_port.u_wcb
        self.unit = unit
        self.seq_mod = 1 << (env.wcb_lines.bit_length() + 1)
        self.names = {}
        for name in ("line_open", "line_merge", "supersede", "tail_q", "commit_q", "commit_next", "data_seq",
                     "commit_all", "beat_barrier", "seal_q", "seal_want", "expire_step", "accept", "accept_merge",
                     "slot_room", "lines_needed", "line_live"):
            self.names[name] = getattr(unit, name)
        self.names["flush"] = unit.u_commit.flush
        self.names["dead"] = unit.u_data.data_skip
        self.names["data_step"] = unit.u_data.data_step
        self.names["same_line"] = unit.u_beat.wr_same_line
        self.names["pressure"] = unit.u_commit.ring_pressure
        self.counts = dict.fromkeys(("opened", "merged", "superseded", "dead freed", "beats", "merge beats",
                                     "stalled cycles", "full cycles", "cycles",
                                     "same line beats", "refused cycles"), 0)
        self.commits = dict.fromkeys(self.CAUSES, 0)
        self.uncommitted = [0] * (env.wcb_lines + 1)
        self.committed = [0] * (env.wcb_lines + 1)
        self.commit_cycle = {}
        self.round_trips = []
        self.seal_cause = "flush"
        self.active = False
        env.cycle_listeners.append(self.sample)
        env.monitor.w_stall_listeners.append(self.w_stall)

    def w_stall(self, cycle):
        if self.active:
            self.counts["stalled cycles"] += 1

    def value(self, name):
        return int(self.names[name].value)

    def sample(self, cycle):
        if not self.active:
            return
        counts = self.counts
        counts["cycles"] += 1
        counts["opened"] += self.value("line_open")
        counts["merged"] += self.value("line_merge")
        counts["superseded"] += self.value("supersede")
        counts["dead freed"] += self.value("dead")
        if self.value("accept"):
            counts["beats"] += 1
            counts["merge beats"] += self.value("accept_merge")
            counts["same line beats"] += self.value("same_line")
        elif self.value("pressure") and self.value("lines_needed") > self.env.wcb_lines:
            counts["refused cycles"] += 1

        # Credit the commit of this cycle to its cause
        commit = self.value("commit_q")
        moved = (self.value("commit_next") - commit) % self.seq_mod
        if moved:
            if self.value("commit_all"):
                cause = "barrier" if self.value("beat_barrier") else "non-combinable"
            elif self.value("seal_want"):
                if self.value("flush"):
                    self.seal_cause = "flush"
                elif not self.value("seal_q"):
                    self.seal_cause = "deadline"
                cause = self.seal_cause
            elif self.value("expire_step"):
                cause = "deadline"
            elif (self.value("line_live") >> (commit % self.env.wcb_lines)) & 1:
                cause = "ring pressure"
            else:
                cause = "dead line"
            self.commits[cause] += moved
            for offset in range(moved):
                self.commit_cycle[(commit + offset) % self.seq_mod] = cycle

        # Sample the ring and time each line from commit to free
        tail = self.value("tail_q")
        data = self.value("data_seq")
        self.uncommitted[(tail - commit) % self.seq_mod] += 1
        self.committed[(commit - data) % self.seq_mod] += 1
        counts["full cycles"] += (tail - data) % self.seq_mod == self.env.wcb_lines
        if self.value("data_step"):
            started = self.commit_cycle.pop(data, None)
            if started is not None:
                self.round_trips.append(cycle - started)

    def report(self, label):
        counts = self.counts
        samples = max(counts["cycles"], 1)
        log.info("%s: %d lines opened, %d merges into the open line, %d supersedes, %d dead lines freed", label,
                 counts["opened"], counts["merged"], counts["superseded"], counts["dead freed"])
        log.info("%s: lines committed by %s", label,
                 ", ".join(f"{cause} {count}" for cause, count in self.commits.items()))
        log.info("%s: %d beats taken, %d of them to the line of the beat before and %d predicted to merge", label,
                 counts["beats"], counts["same line beats"], counts["merge beats"])
        log.info("%s: a beat waited for a free line in %d of %d cycles, host W channel stalled in %d", label,
                 counts["refused cycles"], counts["cycles"], counts["stalled cycles"])
        mean_uncommitted = sum(index * hits for index, hits in enumerate(self.uncommitted)) / samples
        mean_committed = sum(index * hits for index, hits in enumerate(self.committed)) / samples
        full = counts["full cycles"]
        log.info("%s: mean ring occupancy %.2f uncommitted and %.2f committed lines not yet freed, ring full "
                 "%.1f %% of cycles", label, mean_uncommitted, mean_committed, 100.0 * full / samples)
        log.info("%s: uncommitted lines by cycles %s", label, self.uncommitted)
        log.info("%s: committed lines not freed by cycles %s", label, self.committed)
        if self.round_trips:
            trips = sorted(self.round_trips)
            log.info("%s: commit to free %.1f cycles mean, %d median, %d longest, over %d lines", label,
                     sum(trips) / len(trips), trips[len(trips) // 2], trips[-1], len(trips))


# Host accesses of one port as the slave takes them
class HostTrace:
    """Every write to the port's memory window at its W handshake, and every read of its windows at its AR.

    Writes and reads of one cycle keep the monitor's order, W ahead of AR, because the specification leaves the
    order of a read and a write whose B has not been issued free.
    """

    def __init__(self, env, port=0):
        self.settings = env.model.settings[port]
        self.accesses = []
        self.waiting = []
        self.beat = 0
        self.active = False
        env.monitor.aw_listeners.append(self.aw)
        env.monitor.w_listeners.append(self.w)
        env.monitor.ar_listeners.append(self.ar)

    def aw(self, cycle, awid, address, length, size, burst, cache):
        self.waiting.append(HostAccess(cycle, "write", address, size, length + 1, combinable=bool(cache & 1)))

    def w(self, cycle, data, strobe, last):
        assert self.waiting, f"cycle {cycle}: W beat with no write waiting for it"
        write = self.waiting[0]
        if self.beat == 0:
            write.data, write.strobe = data, strobe
        self.beat += 1
        if not last:
            return
        self.waiting.pop(0)
        self.beat = 0

        # Stamp the write with its last beat, as the buffer takes it
        write.cycle = cycle
        write.combinable = write.combinable and self.settings.memory.combine and self.settings.hold != 0
        if self.active and self.settings.memory.hit(write.address):
            self.accesses.append(write)

    def ar(self, cycle, arid, address, length, size, burst):
        if self.active and (self.settings.memory.hit(address) or self.settings.config.hit(address)):
            self.accesses.append(HostAccess(cycle, "read", address, size, length + 1))

    def save(self, path):
        Path(path).write_text(json.dumps([vars(access) for access in self.accesses]))


# Doorbell coalescing benchmark
class TargetMissed(AssertionError):
    """A measured figure short of its target, raised after every other check of the test has passed.

    The runner finds the class by its name in results.xml, so that a known-issue mark can expect this failure alone.
    """


BENCH_HOLD = 256
BENCH_CYCLES = 20000
BENCH_INTERVAL = 20
FLUSH_PERIOD = 1000
RATIO_TARGET = 4.0
RATE_SLACK = 1.05
IDEAL_LINES = (8, 32)


@cocotb.test(timeout_time=20 * TIMEOUT_US, timeout_unit="us")
async def test_coalescing_benchmark(dut):
    env, logs = await bring_up(dut, hold=BENCH_HOLD)
    doorbells = logs[0]
    rng = env.rng
    clock = env.dut.clk
    for name in ("CNT_DB_WRITE", "CNT_DB_TLP", "CNT_SUPERSEDE", "CNT_MWR_TLP"):
        await env.reg_write(name, 0, 0)
    doorbells.clear()

    # Answer the flush reads from the device model on the port's receive stream
    rx = env.attach_rx_drivers()
    env.devices[0].attach_completer(rx[0])
    reads = ReadModel(env.model, env.devices).attach(env)
    log.info("an MMIO read of the memory window every %d cycles flushes the buffer", FLUSH_PERIOD)

    tails = [[] for _ in range(DOORBELL_COUNT)]
    flushes = []
    probe = BufferProbe(env)
    probe.active = True
    trace = HostTrace(env)
    trace.active = True
    start = env.cycle
    stop = start + BENCH_CYCLES

    # Keep one write in flight per queue, so the offered rate cannot run away from the slave
    async def queue(number):
        tail = 0
        due = env.cycle + rng.randint(1, 2 * BENCH_INTERVAL - 1)
        while True:
            if env.cycle < due:
                await ClockCycles(clock, due - env.cycle)
            if env.cycle >= stop:
                return
            tail += 1
            tails[number].append(tail)
            write = ring(number, tail, awid=number)
            await issue(env, [write])
            due += rng.randint(1, 2 * BENCH_INTERVAL - 1)

    # Issue the flush reads on a fixed 1,000-cycle schedule, without waiting for their data
    async def flusher():
        due = env.cycle + FLUSH_PERIOD
        while due < stop:
            await ClockCycles(clock, due - env.cycle)
            flushes.append(cocotb.start_soon(env.host.read(axi_base(0) + OTHER_OFFSET, 4, arid=15)))
            due += FLUSH_PERIOD

    tasks = [cocotb.start_soon(queue(number)) for number in range(DOORBELL_COUNT)]
    tasks.append(cocotb.start_soon(flusher()))
    progress = start
    while not all(task.done() for task in tasks):
        await ClockCycles(clock, 100)
        if env.cycle - progress >= 5000:
            progress = env.cycle
            log.info("cycle %d: %d doorbell writes, %d doorbell TLPs so far", env.cycle - start,
                     sum(map(len, tails)), doorbells.tlps)
    rung = env.cycle - start
    await env.wait_host()
    probe.active = False
    trace.active = False
    await env.drain(40000)

    # Per-queue order and final value
    failures = []
    for number in range(DOORBELL_COUNT):
        seen = doorbells.observations(number)
        values = [value_of(observed) for observed in seen]
        if None in values:
            failures.append(f"queue {number}: partial doorbell value delivered {show(seen)}")
            continue
        if any(later <= earlier for earlier, later in zip(values, values[1:])):
            failures.append(f"queue {number}: tail values not increasing {values[:16]}")
        if not values or values[-1] != tails[number][-1]:
            failures.append(f"queue {number}: last tail {values[-1] if values else None}, expected "
                            f"{tails[number][-1]}")

    writes = sum(map(len, tails))
    tlps = doorbells.tlps
    ratio = writes / max(tlps, 1)
    counted_writes = await env.reg_read("CNT_DB_WRITE", 0)
    counted_tlps = await env.reg_read("CNT_DB_TLP", 0)
    counted_supersedes = await env.reg_read("CNT_SUPERSEDE", 0)
    counted_ratio = counted_writes / max(counted_tlps, 1)
    build = f"{env.num_ports} ports, {env.wcb_lines} lines"
    log.info("%s: rung for %d cycles at a mean interval of %.1f cycles per queue, %d read flushes", build, rung,
             DOORBELL_COUNT * rung / max(writes, 1), len(flushes))
    finals = [value_of(doorbells.observations(number)[-1]) if doorbells.observations(number) else None
              for number in range(DOORBELL_COUNT)]
    log.info("final tail values delivered per queue: %s", " ".join(str(value) for value in finals))
    reads.final_check()
    failures += reads.errors
    failures += [f"flush read {index} answered {flush.result().resp}" for index, flush in enumerate(flushes)
                 if flush.result().resp != OKAY]
    probe.report(build)

    # Replay the slave's trace through ideal rings of both sizes
    trace.save("benchmark_trace.json")
    log.info("trace of %d writes and %d reads saved to benchmark_trace.json",
             sum(access.kind == "write" for access in trace.accesses),
             sum(access.kind == "read" for access in trace.accesses))
    ideal = {}
    for lines in IDEAL_LINES:
        bound = IdealRing(lines, BENCH_HOLD, doorbell_base(0), DOORBELL_STRIDE_LOG2, DOORBELL_COUNT)
        try:
            bound.replay(trace.accesses)
        except (AssertionError, ValueError) as error:
            failures.append(f"ideal {lines}-line ring: {error}")
            continue
        ideal[lines] = bound.ratio()
        counts = bound.counts
        log.info("ideal %d-line ring: %d doorbell writes / %d doorbell TLPs = %.2f, %d supersedes, %d dead lines, "
                 "%d joins, %d merges, %d lines opened, %d sent", lines, counts["doorbell writes"],
                 counts["doorbell tlps"], ideal[lines], counts["supersedes"], counts["dead lines"], counts["joins"],
                 counts["merged"], counts["opened"], counts["lines sent"])
        log.info("ideal %d-line ring: lines committed by %s", lines,
                 ", ".join(f"{cause} {count}" for cause, count in bound.commits.items()))
        if counts["doorbell writes"] != writes:
            failures.append(f"ideal {lines}-line ring: {counts['doorbell writes']} doorbell writes in the trace, "
                            f"{writes} issued")
        finals = bound.final_values()
        for number in range(DOORBELL_COUNT):
            if finals.get(number) != tails[number][-1]:
                failures.append(f"ideal {lines}-line ring: queue {number} last tail {finals.get(number)}, "
                                f"expected {tails[number][-1]}")

    # Check that the ring size alone explains the 8-line miss
    if len(ideal) == len(IDEAL_LINES):
        if ideal[8] >= RATIO_TARGET:
            failures.append(f"ideal 8-line ring reaches {ideal[8]:.2f}, so the 8-line miss is not the ring's size")
        if ideal[32] <= RATIO_TARGET:
            failures.append(f"ideal 32-line ring reaches only {ideal[32]:.2f} against {RATIO_TARGET}")
    log.info("coalescing ratio: %d doorbell writes / %d doorbell TLPs = %.2f on %d lines, ideal ring %s", writes,
             tlps, ratio, env.wcb_lines, ", ".join(f"{ideal[lines]:.2f} on {lines} lines" for lines in ideal))
    log.info("registers: CNT_DB_WRITE %d / CNT_DB_TLP %d = %.2f, CNT_SUPERSEDE %d", counted_writes, counted_tlps,
             counted_ratio, counted_supersedes)
    if counted_writes != writes:
        failures.append(f"CNT_DB_WRITE {counted_writes}, expected {writes}")
    if counted_tlps != tlps:
        failures.append(f"CNT_DB_TLP {counted_tlps}, {tlps} doorbell TLPs counted at the device")
    for message in failures:
        log.error("%s", message)
    report_coverage()
    env.finish()
    assert not failures, f"{len(failures)} checks failed, first: {failures[0]}"

    # Hold both builds to the offered rate, which both take in full
    interval = DOORBELL_COUNT * rung / max(writes, 1)
    assert interval <= RATE_SLACK * BENCH_INTERVAL, (
        f"queues rang every {interval:.1f} cycles, offered {BENCH_INTERVAL}, allowed {RATE_SLACK * BENCH_INTERVAL:.1f}")

    # Check the ratio last and on its own, because the 8-line build misses it as a known issue
    if ratio < RATIO_TARGET:
        raise TargetMissed(f"coalescing ratio {ratio:.2f} ({writes} doorbell writes, {tlps} doorbell TLPs) on "
                           f"{env.wcb_lines} lines, target {RATIO_TARGET}")
    log.info("coalescing ratio %.2f meets the target of %.0f", ratio, RATIO_TARGET)


# Single-doorbell rate
SINGLE_WRITES = 4000
SINGLE_WARM_UP = 200


@cocotb.test(timeout_time=10 * TIMEOUT_US, timeout_unit="us")
async def test_single_doorbell_rate(dut):
    env, logs = await bring_up(dut, hold=BENCH_HOLD)
    doorbells = logs[0]
    for name in ("CNT_DB_WRITE", "CNT_DB_TLP", "CNT_SUPERSEDE"):
        await env.reg_write(name, 0, 0)
    doorbells.clear()
    w_cycles = []
    env.monitor.w_listeners.append(lambda cycle, *beat: w_cycles.append(cycle))

    # Ring one doorbell with a write offered in every cycle, spreading the writes over every ID so that the
    # per-ID limit of the slave does not set the rate
    log.info("ringing doorbell 0 %d times, one write offered per cycle, hold %d", SINGLE_WRITES, BENCH_HOLD)
    tasks = [env.host_write_nowait(ring(0, tail)["address"], tail.to_bytes(4, "little"), awid=tail % 16, size=2)
             for tail in range(1, SINGLE_WRITES + 1)]
    responses = [(await task).resp for task in tasks]
    await env.wait_host()
    await env.drain(quiet_cycles=16)

    failures = []
    wrong = [index for index, response in enumerate(responses) if response != OKAY]
    if wrong:
        failures.append(f"writes {wrong[:8]} answered {[responses[index] for index in wrong[:8]]}, expected OKAY")
    values = [value_of(observed) for observed in doorbells.observations(0)]
    if None in values:
        failures.append(f"partial doorbell value delivered {show(doorbells.observations(0))}")
    elif any(later <= earlier for earlier, later in zip(values, values[1:])):
        failures.append(f"tail values not increasing {values[:16]}")
    if not values or values[-1] != SINGLE_WRITES:
        failures.append(f"last tail {values[-1] if values else None}, expected {SINGLE_WRITES}")

    # Measure the write rate after warm-up and the doorbell TLPs per write
    steady = w_cycles[SINGLE_WARM_UP:-SINGLE_WARM_UP]
    rate = (len(steady) - 1) / max(steady[-1] - steady[0], 1)
    tlps = doorbells.tlps
    counted_writes = await env.reg_read("CNT_DB_WRITE", 0)
    counted_tlps = await env.reg_read("CNT_DB_TLP", 0)
    counted_supersedes = await env.reg_read("CNT_SUPERSEDE", 0)
    build = f"{env.num_ports} ports, {env.wcb_lines} lines"
    log.info("%s: %.3f writes taken per cycle after warm-up, %d doorbell TLPs for %d writes (%.4f per write)", build,
             rate, tlps, SINGLE_WRITES, tlps / SINGLE_WRITES)
    log.info("registers: CNT_DB_WRITE %d, CNT_DB_TLP %d, CNT_SUPERSEDE %d", counted_writes, counted_tlps,
             counted_supersedes)
    if counted_writes != SINGLE_WRITES:
        failures.append(f"CNT_DB_WRITE {counted_writes}, expected {SINGLE_WRITES}")
    if counted_tlps != tlps:
        failures.append(f"CNT_DB_TLP {counted_tlps}, {tlps} doorbell TLPs counted at the device")
    await finish(env)
    for message in failures:
        log.error("%s", message)
    assert not failures, f"{len(failures)} checks failed, first: {failures[0]}"
