# Containment release tests

import logging
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge, with_timeout
from cocotbext.pcie.core.tlp import Tlp

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_error_model import ERR_LINK_DOWN, ERR_SW_TRIGGER, ERROR_CODES, ErrorModel  # noqa: E402
from odr_rx_driver import Message  # noqa: E402
from odr_device import (COMPLETION, CREDIT_TYPES, DATA_RANGE, DW_PER_BEAT, HDR_RANGE, MEMORY_READS,  # noqa: E402
                        NON_POSTED, POSTED, Answer, credit_need, credit_type, wire_to_bytes)
from odr_watch import WriteWatch, port_signals  # noqa: E402
from test_contain import (ALL_CODES, LOG_VALID, OKAY, SLVERR, TIMEOUT_US, ContainBench,  # noqa: E402
                          answer_data, axi_base, dma_base, make_completion, make_mrd, pcie_base)
from test_error_counts import CountBench, wait_for  # noqa: E402
from test_errors import MSG_ERR_FATAL  # noqa: E402
from test_tx_credits import LIMIT_REGISTERS, USED_REGISTERS, CreditLedger  # noqa: E402

log = logging.getLogger("cocotb.odr.release")

# Release takes effect in the second cycle after the access phase of the RELEASE write
RELEASE_CYCLES = 2
SETTLE_CYCLES = 8
OFFSETS = range(-2, 5)
ROUND_TRIES = 6


class ReleaseWatch(WriteWatch):
    """Access phase of every CONTAIN_CTRL write of one port with RELEASE set."""

    def __init__(self, env, port):
        super().__init__(env, "CONTAIN_CTRL", port, mask=env.regs.field("CONTAIN_CTRL", "RELEASE", port)[1])


class ReleaseBench(CountBench):
    async def ctrl(self, **fields):
        await self.env.reg_write_fields("CONTAIN_CTRL", self.port, **fields)
        await self.env.wait_cycles(RELEASE_CYCLES + 2)
        return await self.status(self.port)

    def released(self):
        port = self.port
        self.tx[port].close()
        self.dma[port].trigger = None
        self.ledger.release(port)
        self.errors.release(port)

    def expect(self, status, where, **fields):
        wrong = {name: status[name] for name, value in fields.items() if status[name] != value}
        self.check(not wrong, f"{where}: CONTAIN_STATUS {status}, expected {fields}")
        log.info("%s: CONTAINED %d ARMED %d DRAINED %d LINK_UP %d%s", where, status["CONTAINED"], status["ARMED"],
                 status["DRAINED"], status["LINK_UP"], "" if not wrong else ", not as expected")


# ARM only while contained, RELEASE judged on ARMED before the write, every RELEASE clears ARMED
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_release_register_rules(dut):
    bench = ReleaseBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    await bench.begin_round()
    triggers = 0

    bench.expect(await bench.ctrl(ARM=1), "ARM while not contained", CONTAINED=0, ARMED=0)
    triggers += 1
    bench.expect(await bench.ctrl(TRIGGER=1), "TRIGGER", CONTAINED=1, ARMED=0)
    bench.expect(await bench.ctrl(RELEASE=1), "RELEASE without ARMED", CONTAINED=1, ARMED=0)
    bench.expect(await bench.ctrl(ARM=1, RELEASE=1), "ARM and RELEASE without ARMED", CONTAINED=1, ARMED=0)
    bench.expect(await bench.ctrl(ARM=1), "ARM while contained", CONTAINED=1, ARMED=1)
    bench.expect(await bench.ctrl(ARM=1, RELEASE=1), "ARM and RELEASE with ARMED", CONTAINED=0, ARMED=0)
    bench.released()
    bench.expect(await bench.ctrl(ARM=1), "ARM after the release", CONTAINED=0, ARMED=0)

    # A TRIGGER in the RELEASE write itself keeps the port contained
    triggers += 1
    bench.expect(await bench.ctrl(TRIGGER=1), "TRIGGER again", CONTAINED=1)
    bench.expect(await bench.ctrl(ARM=1), "ARM", CONTAINED=1, ARMED=1)
    triggers += 1
    bench.expect(await bench.ctrl(TRIGGER=1, RELEASE=1), "TRIGGER and RELEASE in one write", CONTAINED=1, ARMED=0)

    # RELEASE with the link down is ignored and clears ARMED
    bench.expect(await bench.ctrl(ARM=1), "ARM before the link goes down", CONTAINED=1, ARMED=1)
    await bench.link_down(port)
    await env.wait_cycles(20)
    bench.expect(await bench.ctrl(RELEASE=1), "RELEASE with the link down", CONTAINED=1, ARMED=0, LINK_UP=0)
    await bench.link_up(port)
    bench.expect(await bench.ctrl(RELEASE=1), "RELEASE after the link came up, not armed again", CONTAINED=1,
                 ARMED=0, LINK_UP=1)
    bench.expect(await bench.ctrl(ARM=1), "ARM", CONTAINED=1, ARMED=1)
    bench.expect(await bench.ctrl(RELEASE=1), "RELEASE", CONTAINED=0, ARMED=0)
    bench.released()

    # RELEASE while a DMA read is still owed is ignored
    ram = env.dma[port]
    ram.read_if.r_channel.pause = True
    ars = bench.dma[port].ar_count
    env.rx[port].send(make_mrd(dma_base(port) + 0x6000, 8, tag=9), start=0)
    bench.check(await wait_for(env, lambda: bench.dma[port].ar_count > ars, 400), "the DMA read was never issued")
    triggers += 1
    bench.expect(await bench.ctrl(TRIGGER=1), "TRIGGER with a DMA read owed", CONTAINED=1, DRAINED=0)
    bench.expect(await bench.ctrl(ARM=1), "ARM with a DMA read owed", CONTAINED=1, ARMED=1, DRAINED=0)
    bench.expect(await bench.ctrl(RELEASE=1), "RELEASE with a DMA read owed", CONTAINED=1, ARMED=0, DRAINED=0)
    ram.read_if.r_channel.pause = False
    drained = await bench.wait_status(port, "DRAINED")
    bench.check(drained is not None, "DRAINED not set after the DMA read data was taken")
    bench.expect(await bench.ctrl(ARM=1), "ARM once drained", CONTAINED=1, ARMED=1, DRAINED=1)
    bench.expect(await bench.ctrl(RELEASE=1), "RELEASE once drained", CONTAINED=0, ARMED=0)
    bench.released()

    # Every TRIGGER write and the link fall are counted
    counts = {code: await env.reg_read(f"ERR_COUNT{code}", port) for code in (ERR_SW_TRIGGER, ERR_LINK_DOWN)}
    bench.check(counts == {ERR_SW_TRIGGER: triggers, ERR_LINK_DOWN: 1},
                f"ERR_COUNT13 and ERR_COUNT14 {counts}, expected {triggers} and 1")
    await bench.check_writes_land(port)
    bench.finish()


async def message_around_release(bench, watch, lead, index):
    """Start a RELEASE write and send an ERR_FATAL message lead cycles later (ahead of the write if negative).

    Returns the message's last beat minus the access phase of the RELEASE write.
    """
    env = bench.env
    rx = env.rx[bench.port]
    message = Message(MSG_ERR_FATAL, requester_id=0x0600 + index % 256)
    ends = len(bench.beats.ends)
    releases = len(watch.cycles)
    if lead >= 0:
        write = cocotb.start_soon(env.reg_write_fields("CONTAIN_CTRL", bench.port, RELEASE=1))
        await env.wait_cycles(lead)
        rx.send(message, start=0)
        await write
    else:
        rx.send(message, start=0)
        await env.wait_cycles(-lead)
        await env.reg_write_fields("CONTAIN_CTRL", bench.port, RELEASE=1)
    await wait_for(env, lambda: len(bench.beats.ends) > ends and len(watch.cycles) > releases, 400)
    if not bench.check(len(bench.beats.ends) > ends and len(watch.cycles) > releases,
                       "the message or the RELEASE write was not seen"):
        return None
    return bench.beats.ends[ends] - watch.cycles[-1]


# A trigger in the cycle of the RELEASE write or the cycle after it keeps the port contained
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_trigger_around_release(dut):
    bench = ReleaseBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    watch = ReleaseWatch(env, port)
    reached = set()
    offset = None
    index = 0
    for target in OFFSETS:
        lead = target if offset is None else target - offset
        for _ in range(ROUND_TRIES):
            index += 1
            await bench.begin_round()
            status = await bench.ctrl(TRIGGER=1)
            status = await bench.ctrl(ARM=1)
            if not bench.check(status["ARMED"] == 1 and status["DRAINED"] == 1, f"not armed and drained, {status}"):
                break
            distance = await message_around_release(bench, watch, lead, index)
            if distance is None:
                break
            await env.wait_cycles(SETTLE_CYCLES)
            status = await bench.status(port)
            where = f"ERR_FATAL message {distance} cycles after the RELEASE write"
            expected = 0 if distance < 0 else 1
            bench.expect(status, where, CONTAINED=expected)
            reached.add(distance)

            # Leave the port released for the next round
            if status["CONTAINED"]:
                await bench.release(port)
            bench.released()
            offset = distance - lead
            if distance == target:
                break
            lead += target - distance
    missing = set(OFFSETS) - reached
    log.info("message minus RELEASE access phase reached %s", sorted(reached))
    bench.check(not missing, f"offsets {sorted(missing)} were not reached")
    bench.finish()


class HeldCompleter:
    """Answer host MRds of one port with one CplD each, or hold them while hold is set, and note every tag."""

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        self.hold = False
        self.tags = []
        bench.env.devices[port].np_listeners.append(self.request)

    def request(self, port, record):
        tlp = record.tlp
        if port != self.port or tlp.fmt_type not in MEMORY_READS:
            return
        self.tags.append(tlp.tag)
        if not self.hold:
            data = answer_data(tlp.address, 4 * tlp.length)
            self.bench.env.rx[port].send(make_completion(tlp, data), start=0)


TAG_INDEX = 0x3F
GENERATION_SHIFT = 6


# Tags run in index order after reset and after release, and every request that was sent advances the
# generation of its tag once, as it stops waiting
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_tag_order_after_release(dut):
    bench = ReleaseBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    completer = HeldCompleter(bench, port)

    async def reads(count, base):
        for index in range(count):
            result = await env.host_read(axi_base(port) + base + 0x40 * index, 32, arid=index % 16)
            bench.check(int(result.resp) == OKAY, f"read at {base + 0x40 * index:#x} answered {result.resp}")

    # Six reads one at a time, then three held, all after reset
    await reads(6, 0x1000)
    completer.hold = True
    held = [cocotb.start_soon(env.host_read(axi_base(port) + 0x2000 + 0x40 * index, 32, arid=index))
            for index in range(3)]
    await wait_for(env, lambda: len(completer.tags) >= 9, 400)
    before = list(completer.tags)
    indices = [tag & TAG_INDEX for tag in before]
    log.info("tags after reset: %s", [f"{tag:#04x}" for tag in before])
    bench.check(indices == list(range(9)), f"tag indices after reset {indices}, expected 0 to 8 in order")

    # Contain, which fails the three held reads, then release and read again
    await bench.begin_round()
    await bench.ctrl(TRIGGER=1)
    for task in held:
        result = await task
        bench.check(int(result.resp) == SLVERR, f"held read answered {result.resp} in containment")
    completer.hold = False
    await bench.quiet()
    await bench.release(port)
    bench.released()
    await reads(10, 0x3000)
    after = completer.tags[9:]
    log.info("tags after release: %s", [f"{tag:#04x}" for tag in after])
    bench.check([tag & TAG_INDEX for tag in after] == list(range(10)),
                f"tag indices after release {[tag & TAG_INDEX for tag in after]}, expected 0 to 9 in order")
    for index, tag in enumerate(after[:9]):
        generation = tag >> GENERATION_SHIFT
        old = before[index] >> GENERATION_SHIFT
        expected = (old + 1) % 4
        bench.check(generation == expected, f"index {index}: generation {generation} after the release, "
                                            f"{old} before, expected {expected}")
    tags = await env.reg_read_fields("TAG_STATUS", port)
    bench.check(tags["IN_USE"] == 0, f"TAG_STATUS {tags} with every read answered")
    bench.finish()


# A link fall in the cycle after the RELEASE write, or later, keeps or makes the port contained
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_down_around_release(dut):
    bench = ReleaseBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    device = env.devices[port]
    watch = ReleaseWatch(env, port)
    falls = {}
    for delay in range(1, 5):
        await bench.begin_round()
        await bench.ctrl(TRIGGER=1)
        status = await bench.ctrl(ARM=1)
        if not bench.check(status["ARMED"] == 1, f"not armed, {status}"):
            break

        # Drive link_up low so that it is first sampled low delay cycles after the access phase
        releases = len(watch.cycles)
        write = cocotb.start_soon(env.reg_write_fields("CONTAIN_CTRL", port, RELEASE=1))
        await wait_for(env, lambda: len(watch.cycles) > releases, 40)
        access = watch.cycles[-1]
        while env.cycle < access + delay - 1:
            await RisingEdge(dut.clk)
        device.link_up.value = 0
        device.link = False
        await RisingEdge(dut.clk)
        falls[delay] = env.cycle - access
        await write
        bench.triggered(port, env.cycle, "link down")
        await env.wait_cycles(8)
        device.take_link_down()
        await env.wait_cycles(SETTLE_CYCLES)
        status = await bench.status(port)
        bench.expect(status, f"link_up first low {falls[delay]} cycles after the RELEASE write", CONTAINED=1,
                     LINK_UP=0)
        await bench.link_up(port)
        await bench.release(port)
        bench.released()
    log.info("link falls after the RELEASE access phase: %s", falls)
    bench.check(sorted(falls.values()) == list(range(1, 5)), f"link falls reached {falls}")
    bench.finish()


# Falls of link_up at every offset from a transmit start, then a release and a known sequence under small limits
MAX_HOLD = 6
MAX_GAP = 8
BLIP_OFFSETS = range(11)
BLIP_DURATIONS = (1, 2, 3)
BLIP_KINDS = (POSTED, NON_POSTED)
AIM_TRIES = 8
RANDOM_ROUNDS = 10

BLIP_MPS = 1
BLIP_WCB_HOLD = 16
RETURN_DELAY = 8
CPL_DELAY = (2, 12)
LARGEST_NEED = (128 << BLIP_MPS) // 16
R_STAGE_BEATS = 2

# Address plan of one round inside the port's window
ROUND_STRIDE = 0x10000
ROUND_SLOTS = 240
BACKGROUND_SPAN = 0x4000
SEQUENCE_OFFSET = 0x8000
READ_OFFSET = 0xC000
READ_STRIDE = 0x100

BACKGROUND_WRITE_BYTES = 256
BACKGROUND_READ_BYTES = 32
BACKGROUND_IN_FLIGHT = 3
NEIGHBOUR_WRITE_BYTES = 128
NEIGHBOUR_IN_FLIGHT = 2

SEQUENCE_WRITES = 64
SEQUENCE_READS = 16
SEQUENCE_WRITE_BYTES = 128
SEQUENCE_READ_BYTES = 64
HOST_IDS = 16

# Testbench bounds in cycles
WARM_TLPS = 6
AIM_CYCLES = 3000
AR_CYCLES = 400
SETTLE_CYCLES = 600
SEQUENCE_US = 200
QUIET_CYCLES = 100
DRAIN_CYCLES = 8000

# Limits of the first link period, and of the later ones in turn, as (header, data) with no field infinite.
# The later limits are small, so that one credit lost or given back twice changes what may be sent.
FIRST_CREDITS = {POSTED: (8, 128), NON_POSTED: (4, 4), COMPLETION: (8, 64)}
BLIP_CREDITS = (
    {POSTED: (3, 40), NON_POSTED: (2, 3), COMPLETION: (4, 32)},
    {POSTED: (2, 36), NON_POSTED: (3, 2), COMPLETION: (6, 48)},
)


class PeriodLedger(CreditLedger):
    """The partner's credit ledger, with each TLP placed in the link period in which it was granted.

    A beat first offered in a cycle was granted in an earlier cycle, so a TLP offered no later than the cycle in
    which link_up rose was granted in or before a cycle with link_up low. The partner has forgotten that period. Such
    a TLP may be nullified after the rise, or end while the link is down, but it must not reach the partner whole in
    the new period, because the new period has no credits for it.
    """

    def __init__(self, env, port):
        self.offered = None
        self.early_starts = set()
        super().__init__(env, port)

    def sample(self, cycle):
        if self.env.in_reset:
            self.offered = None
        elif int(self.tx["valid"].value) and self.offered is None:
            self.offered = cycle
        super().sample(cycle)
        if int(self.tx["valid"].value) and int(self.tx["ready"].value):
            self.offered = None

    def granted_now(self, offered):
        """Whether a beat first offered in that cycle was granted in the current up period."""
        return not self.falls or self.falls[-1][1] is not None and offered > self.falls[-1][1]

    def beat(self, cycle):
        eop = int(self.tx["eop"].value)
        nullify = int(self.tx["nullify"].value)
        if int(self.tx["sop"].value):
            data = int(self.tx["data"].value)
            dws = [(data >> (32 * index)) & 0xFFFFFFFF for index in range(DW_PER_BEAT)]
            header = Tlp.unpack_header(wire_to_bytes(dws[:4 if (dws[0] >> 29) & 1 else 3])[0])
            kind = credit_type(header)
            need = credit_need(header)
            if eop and nullify:
                self.open = None
                return
            current = self.granted_now(self.offered)
            if self.up and not current:
                self.early_starts.add(cycle)
            self.open = (kind, need, self.period if current else None, header.fmt_type.name)
            if self.up and current:
                self.take(cycle, kind, need, header)
        if not eop or self.open is None:
            return
        kind, need, period, name = self.open
        self.open = None
        if nullify and period == self.period:
            self.consumed[kind][0] = (self.consumed[kind][0] - need[0]) % HDR_RANGE
            self.consumed[kind][1] = (self.consumed[kind][1] - need[1]) % DATA_RANGE
        elif not nullify and period != self.period and self.up:
            fall, rise = self.falls[-1]
            self.error(f"cycle {cycle}: {name} granted before link_up fell in cycle {fall} reached the partner "
                       f"whole after link_up rose in cycle {rise}")

    def available(self, kind):
        limits = self.limits[kind]
        if limits is None:
            return 0, 0
        return tuple((limit - used) % size for limit, used, size in zip(limits, self.consumed[kind],
                                                                        (HDR_RANGE, DATA_RANGE)))


@dataclass
class BlipPlan:
    kind: str
    offset: int
    duration: int
    hold: int
    credits: dict
    fall: int = None
    chosen: int = None
    waiting: bool = None
    beats: list = field(default_factory=list)

    def label(self):
        return f"{self.kind} start held {self.hold} cycles, link_up low for {self.duration} from {self.offset} " \
               "cycles after its offer"


def start_kind(data):
    dws = [(data >> (32 * index)) & 0xFFFFFFFF for index in range(4)]
    header = Tlp.unpack_header(wire_to_bytes(dws[:4 if (dws[0] >> 29) & 1 else 3])[0])
    return credit_type(header)


class StartHold:
    """tx_ready of one port, held low for 0 to MAX_HOLD cycles at every TLP start, with a link drop aimed at one
    start of the armed plan.

    A start is known only in the cycle in which it is first offered, so a drop at offset 0 is aimed at the end of a
    TLP of the plan's kind while only that kind can start, plus the gap to the next start of that kind seen most
    often so far. The plan is met only when a start of its kind is offered in the aimed cycle. Every start before
    it is held for the longest time, so that the next TLP is ready when the held one ends.
    """

    def __init__(self, env, port, rng, on_fall, only_start):
        self.env = env
        self.valid, self.ready, self.sop, self.eop, self.nullify, self.data = port_signals(
            env.dut, port, "tx", "valid", "ready", "sop", "eop", "nullify", "data")
        self.rng = rng
        self.on_fall = on_fall
        self.only_start = only_start
        self.plan = None
        self.forced = None
        self.tracked = None
        self.in_tlp = False
        self.offered = None
        self.last_end = None
        self.offer_kind = None
        self.tlp_kind = None
        self.gaps = {}
        self.draw()
        env.cycle_listeners.append(self.sample)

    def draw(self):
        self.hold_forced = self.forced is not None
        self.hold = self.forced if self.hold_forced else self.rng.randint(0, MAX_HOLD)
        self.waited = 0

    def arm(self, plan):
        # Hold every start before an aimed one for the longest time, so that the next TLP is ready behind it
        self.plan = plan
        self.forced = MAX_HOLD if plan.offset == 0 else plan.hold
        if not self.in_tlp and self.offered is None:
            self.draw()
            self.ready.value = int(self.hold == 0)

    def usual_gap(self, kind):
        """Cycles from the end of a TLP of kind to the offer of the next one that have been seen most often."""
        counts = self.gaps.get((kind, kind))
        return max(counts, key=counts.get) if counts else 1

    def aim(self, cycle):
        plan = self.plan
        plan.fall = cycle
        self.forced = None
        self.on_fall(plan)

    def start_offered(self, cycle):
        kind = self.offer_kind = start_kind(int(self.data.value))
        if self.last_end is not None and cycle - self.last_end <= MAX_GAP:
            counts = self.gaps.setdefault((self.tlp_kind, kind), {})
            counts[cycle - self.last_end] = counts.get(cycle - self.last_end, 0) + 1
        plan = self.plan
        if plan is None or plan.chosen is not None or not self.hold_forced:
            return
        if plan.offset == 0 and plan.fall != cycle:
            return
        if kind != plan.kind:
            return
        plan.chosen = cycle
        self.tracked = plan
        if plan.offset:
            self.aim(cycle + plan.offset)

    def sample(self, cycle):
        if self.env.in_reset:
            self.in_tlp = False
            self.offered = None
            self.tracked = None
            self.draw()
            self.ready.value = int(self.hold == 0)
            return
        valid = int(self.valid.value)
        ready = int(self.ready.value)
        plan = self.plan
        if valid and self.offered is None:
            self.offered = cycle
            if int(self.sop.value):
                self.start_offered(cycle)
        if plan is not None and plan.fall == cycle:
            plan.waiting = bool(valid and not ready)
        if valid and ready:
            self.offered = None
            eop = int(self.eop.value)
            if int(self.sop.value):
                self.tlp_kind = self.offer_kind
            if self.tracked is not None:
                self.tracked.beats.append((cycle, int(self.sop.value), eop, int(self.nullify.value)))
                if eop:
                    self.tracked = None
            self.in_tlp = not eop
            if eop:
                self.last_end = cycle
                aimed = plan is not None and plan.offset == 0 and plan.fall is None \
                    and self.tlp_kind == plan.kind and self.only_start(plan.kind)
                if aimed:
                    self.forced = plan.hold
                self.draw()
                if aimed:
                    self.aim(cycle + self.usual_gap(plan.kind))
        elif valid:
            self.waited += 1

        # Override the device's tx_ready, because listeners run after its drive
        self.ready.value = int(self.in_tlp or self.waited >= self.hold)


class BlipBench(ContainBench):
    def __init__(self, dut, seed_offset, random_port=False):
        super().__init__(dut, seed_offset=seed_offset, mps=BLIP_MPS, hold=BLIP_WCB_HOLD)
        env = self.env
        self.port = self.rng.randrange(env.num_ports) if random_port else env.num_ports - 1
        self.neighbour = (self.port + 1) % env.num_ports
        self.device = env.devices[self.port]
        for kind, credits in FIRST_CREDITS.items():
            env.set_credits(self.port, kind, *credits)
        self.credit_ledger = PeriodLedger(env, self.port)
        self.error_model = ErrorModel(env.num_ports)
        listeners = env.monitor.r_listeners
        listeners[listeners.index(self.ledger.r)] = self.r_beat
        self.gate = StartHold(env, self.port, random.Random(self.rng.getrandbits(32)), self.plan_drop,
                              self.only_start)
        self.actions = {}
        env.cycle_listeners.append(self.run_actions)
        self.rise = None
        self.halt = False
        self.only = None
        self.reads = []
        self.background = []
        self.rounds = 0
        self.reached = set()
        self.whole_after_rise = 0
        self.waiting_falls = 0

    async def start(self):
        await super().start()
        env = self.env
        device = self.device
        device.attach_completer(env.rx[self.port])
        device.completer_id = env.model.settings[self.port].sec_bus << 8
        device.cpl_delay = CPL_DELAY
        device.return_delay = RETURN_DELAY
        device.plan = self.answer
        device.listeners.append(self.stale_return)
        log.info("port %d blips, port %d carries writes beside it, MPS %d, WCB_HOLD %d", self.port, self.neighbour,
                 128 << BLIP_MPS, BLIP_WCB_HOLD)

    # Actions in the listener of a given cycle, so that a signal written there is sampled at the next edge
    def at(self, cycle, action):
        self.actions.setdefault(cycle, []).append(action)

    def run_actions(self, cycle):
        for action in self.actions.pop(cycle, ()):
            action(cycle)

    def owed_bytes(self):
        return sum(len(table) for table in self.env.model.ports[self.port].outstanding.values())

    def only_start(self, kind):
        """Whether a TLP of kind has credits and work waiting and no TLP of the other kind can start."""
        ledger = self.credit_ledger
        writes = self.owed_bytes() > 0
        if kind == POSTED:
            hdr, data = ledger.available(POSTED)
            reads = ledger.available(NON_POSTED)[0] and not all(task.done() for task in self.reads)
            return writes and hdr >= 1 and data >= LARGEST_NEED and not reads
        return not writes and ledger.available(NON_POSTED)[0] >= 1

    def r_beat(self, cycle, rid, data, rresp, last):
        # Up to two R beats already in the slave's output stage at the trigger keep their data and response
        ledger = self.ledger
        trigger = ledger.contained.get(self.port)
        if trigger is not None and cycle <= trigger + R_STAGE_BEATS and rresp == OKAY:
            del ledger.contained[self.port]
            ledger.r(cycle, rid, data, rresp, last)
            ledger.contained[self.port] = trigger
            return
        ledger.r(cycle, rid, data, rresp, last)

    # The partner drops a request and its completions while the link is down
    def answer(self, request):
        return None if self.device.link else Answer(drop_all=True)

    def stale_return(self, port, record):
        # The partner never counted a TLP granted before link_up rose, so it takes back its count and returns nothing
        device = self.device
        if self.rise is None or record.end_cycle < self.rise:
            return
        # The ledger samples this cycle after the device, so it still holds the offer cycle of a one-beat TLP
        ledger = self.credit_ledger
        offered = record.cycle if ledger.offered is None else ledger.offered
        single = record.cycle == record.end_cycle and offered <= self.rise
        if record.cycle >= self.rise and record.cycle not in ledger.early_starts and not single:
            return
        self.whole_after_rise += 1
        log.info("cycle %d: %s granted before link_up rose at cycle %d ended whole", record.end_cycle,
                 record.tlp.fmt_type.name, self.rise)
        if record.cycle >= self.rise:
            state = device.credit[credit_type(record.tlp)]
            hdr, data = credit_need(record.tlp)
            state.hdr_consumed = (state.hdr_consumed - hdr) % HDR_RANGE
            state.data_consumed = (state.data_consumed - data) % DATA_RANGE
        if device.auto_return and device.pending_returns:
            device.pending_returns.pop()

    def plan_drop(self, plan):
        device = self.device
        port = self.port
        fall = plan.fall

        def down(cycle):
            device.link_up.value = 0
            device.link = False
            for queue in device.pending_updates.values():
                queue.clear()
            device.pending_returns.clear()
            device.withhold_types.clear()
            device.withhold_completions = True
            device.cpl_queue.clear()
            device.forget_outstanding()
            self.env.rx[port].clear()
            self.triggered(port, fall, f"link down for {plan.duration} cycles")
            self.env.model.contain(port)
            self.error_model.link_down(port, fall)

        def up(cycle):
            device.bring_link_up()
            device.withhold_completions = False
            self.rise = fall + plan.duration

        self.at(fall - 1, down)
        self.at(fall + plan.duration - 1, up)

    # Host traffic that keeps the transmit stream busy until halt is set
    async def run_traffic(self, base, write_bytes, in_flight, reads):
        """Writes and, when reads is set, reads in turn, each kind with up to in_flight outstanding. Each kind waits
        only on its own, so that reads held for credits never stop the writes."""
        env = self.env
        queues = {POSTED: [], NON_POSTED: []}
        if reads:
            self.reads = queues[NON_POSTED]
        index = 0
        while not self.halt:
            address = base + (index * write_bytes) % BACKGROUND_SPAN
            kind = NON_POSTED if reads and self.only != POSTED and (index % 2 or self.only == NON_POSTED) else POSTED
            if kind == NON_POSTED:
                task = cocotb.start_soon(env.host_read(address, BACKGROUND_READ_BYTES, arid=index % HOST_IDS))
            else:
                task = env.host_write_nowait(address, self.rng.randbytes(write_bytes), awid=index % HOST_IDS)
            queues[kind].append(task)
            index += 1
            if len(queues[kind]) >= in_flight:
                await queues[kind].pop(0)
        for task in queues[POSTED] + queues[NON_POSTED]:
            await task

    def start_traffic(self, base):
        self.halt = False
        neighbour_base = axi_base(self.neighbour) + (base - axi_base(self.port))
        self.background = [
            cocotb.start_soon(self.run_traffic(base, BACKGROUND_WRITE_BYTES, BACKGROUND_IN_FLIGHT, True)),
            cocotb.start_soon(self.run_traffic(neighbour_base, NEIGHBOUR_WRITE_BYTES, NEIGHBOUR_IN_FLIGHT, False)),
        ]

    async def stop_traffic(self):
        self.halt = True
        for task in self.background:
            await task
        self.background = []

    async def settle(self):
        await self.quiet()
        await wait_for(self.env, lambda: self.device.completions_idle() and not self.env.rx[self.port].busy, 2000)
        await self.env.wait_cycles(16)

    async def clear_round(self):
        env = self.env
        for port in (self.port, self.neighbour):
            await env.reg_write("ERR_STATUS", ALL_CODES, port)
            await env.reg_write("ERR_LOG", LOG_VALID, port)
            for code in range(ERROR_CODES):
                await env.reg_write(f"ERR_COUNT{code}", 0, port)
            self.error_model.clear(port)

    async def check_credits(self, where):
        """CREDIT_*_USED and CREDIT_*_LIMIT against the partner's ledger."""
        env = self.env
        ledger = self.credit_ledger
        for kind in CREDIT_TYPES:
            used = await env.reg_read_fields(USED_REGISTERS[kind], self.port)
            limit = await env.reg_read_fields(LIMIT_REGISTERS[kind], self.port)
            seen = (used["HDR"], used["DATA"])
            self.check(seen == ledger.used(kind), f"{where}: {USED_REGISTERS[kind]} {seen}, the partner counts "
                                                  f"{ledger.used(kind)}")
            limits = ledger.limits[kind]
            if not self.check(limits is not None, f"{where}: no {kind} credit update since link_up rose"):
                continue
            expected = {"INIT": 1, "HDR_INF": 0, "DATA_INF": 0, "HDR": limits[0], "DATA": limits[1]}
            seen = {name: limit[name] for name in expected}
            self.check(seen == expected, f"{where}: {LIMIT_REGISTERS[kind]} {seen}, expected {expected}")

    async def check_errors(self, where, contained):
        """ERR_STATUS, every ERR_COUNT and ERR_LOG against the error model, on the port and the one beside it."""
        env = self.env
        for port in (self.port, self.neighbour):
            status = await env.reg_read("ERR_STATUS", port)
            counts = [await env.reg_read(f"ERR_COUNT{code}", port) for code in range(ERROR_CODES)]
            logged = await env.reg_read_fields("ERR_LOG", port)
            model = self.error_model
            self.check(status == model.status(port), f"{where}: port {port} ERR_STATUS {status:#06x}, expected "
                                                     f"{model.status(port):#06x}")
            wrong = {code: count for code, count in enumerate(counts) if count != model.count(port, code)}
            self.check(not wrong, f"{where}: port {port} ERR_COUNT {wrong}, expected "
                                  f"{ {code: model.count(port, code) for code in wrong} }")
            entry = model.log(port)
            expected = {"VALID": 0} if entry is None else {"VALID": 1, "CODE": entry[0],
                                                           "HAS_HEADER": int(entry[1] is not None)}
            seen = {name: logged[name] for name in expected}
            self.check(seen == expected, f"{where}: port {port} ERR_LOG {seen}, expected {expected}")
            contain = await env.reg_read_fields("CONTAIN_STATUS", port)
            expected = {"CONTAINED": int(contained and port == self.port), "LINK_UP": 1}
            seen = {name: contain[name] for name in expected}
            self.check(seen == expected, f"{where}: port {port} CONTAIN_STATUS {seen}, expected {expected}")


def sequence_shape(rng, randomized):
    """Offsets and sizes of the known sequence, 64 writes and 16 reads, inside a round's slot."""
    writes = []
    offset = SEQUENCE_OFFSET
    for _ in range(SEQUENCE_WRITES):
        size = rng.choice((32, 64, 128, 256)) if randomized else SEQUENCE_WRITE_BYTES
        offset = (offset + size - 1) // size * size
        writes.append((offset, size))
        offset += size
    reads = []
    for index in range(SEQUENCE_READS):
        size = rng.choice((4, 16, 32, 64)) if randomized else SEQUENCE_READ_BYTES
        start = rng.randrange(0, READ_STRIDE - size + 1, 4) if randomized else 0
        reads.append((READ_OFFSET + READ_STRIDE * index + start, size))
    return writes, reads


async def known_sequence(bench, base, where, randomized):
    """Reads and then writes with every credit return withheld, the credit window checked, and then every access
    answered and delivered once the returns flow."""
    env = bench.env
    port = bench.port
    device = bench.device
    ledger = bench.credit_ledger
    released = env.cycle
    nullified = device.nullified
    starts = len(ledger.starts)
    available = {kind: ledger.available(kind) for kind in CREDIT_TYPES}
    writes, reads = sequence_shape(bench.rng, randomized)
    pcie_offset = pcie_base(port) - axi_base(port)

    # Issue every read first, so that no read has to wait behind a write whose B it follows
    device.withhold = True
    expected = []
    for offset, size in reads:
        data = bench.rng.randbytes(size)
        for index, value in enumerate(data):
            device.memory[base + offset + pcie_offset + index] = value
        expected.append(data)
    taken = []

    def ar_taken(cycle, *fields):
        taken.append(cycle)

    env.monitor.ar_listeners.append(ar_taken)
    read_tasks = [cocotb.start_soon(env.host_read(base + offset, size, arid=index % HOST_IDS))
                  for index, (offset, size) in enumerate(reads)]
    bench.check(await wait_for(env, lambda: len(taken) >= len(reads), AR_CYCLES),
                f"{where}: {len(taken)} of {len(reads)} read ARs taken within {AR_CYCLES} cycles")
    env.monitor.ar_listeners.remove(ar_taken)
    write_data = [bench.rng.randbytes(size) for _, size in writes]
    write_tasks = [env.host_write_nowait(base + offset, data, awid=index % HOST_IDS)
                   for index, ((offset, _), data) in enumerate(zip(writes, write_data))]
    await env.wait_cycles(SETTLE_CYCLES)

    # Check that the limits were used and never passed while every return was withheld
    sent = {kind: ledger.sent_since(kind, released) for kind in CREDIT_TYPES}
    tlps = sum(sent.values())
    left = {kind: ledger.available(kind) for kind in CREDIT_TYPES}
    log.info("%s: %s TLPs sent on the credits available at the release %s, %s left", where, sent, available, left)
    bench.check(sent[NON_POSTED] == min(len(reads), available[NON_POSTED][0]),
                f"{where}: {sent[NON_POSTED]} MRds sent with returns withheld, {available[NON_POSTED][0]} NP header "
                f"credits available at the release and {len(reads)} reads waiting")
    bench.check(sent[POSTED] >= 1 and not (left[POSTED][0] >= 1 and left[POSTED][1] >= LARGEST_NEED),
                f"{where}: {sent[POSTED]} posted TLPs sent with returns withheld, posted credits {left[POSTED]} "
                "left unused with writes waiting")
    await bench.check_credits(f"{where}, returns withheld")

    # Let the returns flow and wait for every answer
    device.release_credits()
    for index, task in enumerate(read_tasks):
        response = await with_timeout(task, SEQUENCE_US, "us")
        bench.check(int(response.resp) == OKAY and bytes(response.data) == expected[index],
                    f"{where}: read {index} answered {response.resp} with "
                    f"{'its' if bytes(response.data) == expected[index] else 'other'} data")
    for index, task in enumerate(write_tasks):
        response = await with_timeout(task, SEQUENCE_US, "us")
        bench.check(int(response.resp) == OKAY, f"{where}: write {index} answered {response.resp}")
    sent = await wait_for(env, lambda: not bench.owed_bytes() and env.tx_idle(), DRAIN_CYCLES)
    bench.check(sent, f"{where}: {bench.owed_bytes()} written bytes not at the device {DRAIN_CYCLES} cycles after "
                      "the last B")
    await bench.settle()
    await env.wait_cycles(QUIET_CYCLES)
    finished = env.cycle
    for index, ((offset, size), data) in enumerate(zip(writes, write_data)):
        seen = device.read_memory(base + offset + pcie_offset, size)
        if not bench.check(seen == data, f"{where}: write {index} at {base + offset:#x} not at the device"):
            break

    # Every TLP since the release started in this link period and arrived whole
    late = [start for start in ledger.starts[starts:] if start[2] != ledger.period]
    bench.check(not late, f"{where}: TLP started at cycle {late[0][0] if late else 0} in an earlier link period")
    bench.check(device.nullified == nullified, f"{where}: {device.nullified - nullified} TLPs nullified after the "
                                               "release")
    await bench.check_credits(f"{where}, after the sequence")
    return finished - released, tlps


async def blip_round(bench, plan, randomized=False):
    env = bench.env
    port = bench.port
    number = bench.rounds
    bench.rounds += 1
    where = f"round {number}, {plan.label()}"
    base = axi_base(port) + ROUND_STRIDE * (number % ROUND_SLOTS)
    log.info("%s", where)
    await bench.clear_round()
    for kind, credits in plan.credits.items():
        env.set_credits(port, kind, *credits)

    # Keep the stream busy, choose a start and drop the link at its offset
    bench.start_traffic(base)
    bench.check(await bench.wait_tlps(port, WARM_TLPS), f"{where}: no TLPs before the drop")

    # Issue only the chosen kind for a drop in the cycle of the offer, and starve the reads already issued of NP
    # credits. Writes cannot be starved instead, because a read whose AR follows a write's B waits for that write.
    if plan.offset == 0:
        bench.only = plan.kind
        if plan.kind == POSTED:
            bench.device.withhold_types.add(NON_POSTED)
    bench.gate.arm(plan)
    fell = await wait_for(env, lambda: plan.fall is not None and env.cycle > plan.fall + plan.duration, AIM_CYCLES)
    bench.gate.plan = None
    bench.gate.forced = None
    bench.only = None
    if not bench.check(fell, f"{where}: no {plan.kind} start within {AIM_CYCLES} cycles"):
        bench.device.release_credits()
        await bench.stop_traffic()
        return None
    met = plan.chosen is not None and plan.fall - plan.chosen == plan.offset
    await bench.stop_traffic()
    await bench.settle()

    # Contained with the link up again, and the registers as a link down leaves them
    await bench.check_errors(f"{where}, before the release", contained=True)
    await bench.check_credits(f"{where}, before the release")
    drained = await bench.wait_status(port, "DRAINED")
    await bench.release(port)
    env.model.release(port)
    bench.device.forget_outstanding()
    cycles, tlps = await known_sequence(bench, base, where, randomized)
    await bench.check_errors(f"{where}, after the sequence", contained=False)

    beats = [(cycle - plan.chosen, sop, eop, nullify) for cycle, sop, eop, nullify in plan.beats] \
        if plan.chosen is not None else []
    log.info("%s: %s, beat %swaiting in the fall cycle, chosen TLP beats (cycle from its offer, sop, eop, nullify) "
             "%s, drained %s cycles after the settle, %d TLPs on the withheld credits, sequence done %d cycles after "
             "the release", where, "met" if met else "missed, no start of the kind offered in the fall cycle",
             "" if plan.waiting else "not ", beats, drained, tlps, cycles)
    if met:
        bench.reached.add((plan.kind, plan.offset, plan.duration))
        bench.waiting_falls += bool(plan.waiting)
    return met


def finish_blips(bench, expected):
    missing = sorted(expected - bench.reached)
    log.info("%d rounds, %d of %d planned drops met, %d with a beat waiting in the fall cycle, %d TLPs granted "
             "before a fall ended whole after the rise, %d cycles", bench.rounds, len(expected & bench.reached),
             len(expected), bench.waiting_falls, bench.whole_after_rise, bench.env.cycle)
    log.info("cycles from a TLP end to the next offer, by the kinds of the end and the start: %s",
             sorted((key, sorted(counts.items())) for key, counts in bench.gate.gaps.items()))
    bench.check(not missing, f"{len(missing)} planned drops never met, first {missing[:1]}")
    bench.failures.extend(bench.credit_ledger.errors)
    bench.env.model.final_check(bench.env.devices)
    bench.failures.extend(bench.env.model.errors)
    bench.finish()


def sweep_hold(offset, duration):
    """Hold of the chosen start: none, until link_up rises or the longest, in turn, so that every offset meets all
    three across the durations."""
    return (0, min(offset + duration, MAX_HOLD), MAX_HOLD)[(offset + duration) % 3]


async def link_blip_sweep(dut, kind):
    bench = BlipBench(dut, seed_offset=BLIP_KINDS.index(kind))
    await bench.start()
    expected = set()
    for offset in BLIP_OFFSETS:
        for duration in BLIP_DURATIONS:
            hold = sweep_hold(offset, duration)
            expected.add((kind, offset, duration))
            # Try a missed drop again, but not one whose start never came
            for _ in range(AIM_TRIES if offset == 0 else 1):
                credits = BLIP_CREDITS[bench.rounds % len(BLIP_CREDITS)]
                if await blip_round(bench, BlipPlan(kind, offset, duration, hold, credits)) is not False:
                    break
    finish_blips(bench, expected)


def random_credits(rng):
    """Small limits that still let two TLPs of a kind go out back to back, which a drop at offset 0 needs."""
    return {POSTED: (rng.randint(2, 4), rng.randint(2 * LARGEST_NEED, 48)),
            NON_POSTED: (rng.randint(2, 4), rng.randint(1, 4)),
            COMPLETION: (rng.randint(1, 8), rng.randint(8, 64))}


# Drops of 1 to 3 cycles at every offset from 0 to 10 cycles after an MWr or an MRd start
@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_link_blip_sweep_posted(dut):
    await link_blip_sweep(dut, POSTED)


@cocotb.test(timeout_time=8000, timeout_unit="us")
async def test_link_blip_sweep_nonposted(dut):
    await link_blip_sweep(dut, NON_POSTED)


# Drops, holds, limits and sequence shapes drawn from the seed, on a port drawn from it
@cocotb.test(timeout_time=4000, timeout_unit="us")
async def test_link_blip_random(dut):
    bench = BlipBench(dut, seed_offset=len(BLIP_KINDS), random_port=True)
    rng = bench.rng
    await bench.start()
    expected = set()
    for _ in range(RANDOM_ROUNDS):
        plan = BlipPlan(rng.choice(BLIP_KINDS), rng.choice(BLIP_OFFSETS), rng.choice(BLIP_DURATIONS),
                        rng.randint(0, MAX_HOLD), random_credits(rng))
        expected.add((plan.kind, plan.offset, plan.duration))
        for _ in range(AIM_TRIES if plan.offset == 0 else 1):
            if await blip_round(bench, plan, randomized=True) is not False:
                break
            plan = BlipPlan(plan.kind, plan.offset, plan.duration, plan.hold, random_credits(rng))
    finish_blips(bench, expected)
