# Containment tests

import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_device import MEMORY_READS, MEMORY_WRITES  # noqa: E402
from odr_env import OdrEnv, pause_pattern, seed_from_env  # noqa: E402
from odr_tlp import memory_read, memory_write  # noqa: E402
from odr_watch import port_signals  # noqa: E402

log = logging.getLogger("cocotb.odr.contain")

TIMEOUT_US = 600
MAX_LOGGED_ERRORS = 40

OKAY = 0
SLVERR = 2
DECERR = 3
ALL_ONES = (1 << 256) - 1

ERROR_CODES = 16
ALL_CODES = (1 << ERROR_CODES) - 1
LOG_VALID = 1 << 31
ERR_MALFORMED = 0
ERR_FATAL_MSG = 1
ERR_AXI = 4
ERR_STALL = 5
ERR_SW_TRIGGER = 13
ERR_LINK_DOWN = 14
TRIGGER_RESET = 0x6033
TRIGGER_ALWAYS = 0x6000

# A TLP may start up to the third cycle after the trigger edge, never from the fourth on
START_BOUND = 4
READ_ANSWER_BOUND = 64

# Read shapes of the latency tests
READ_IDS = 16
BEAT_BYTES = 32
SEGMENT_BEATS = 8
PORT_TAGS = 64
LOAD_STEP = 4

WINDOW_LOG2 = 24
DRAIN_CYCLES = 4000


class TargetMissed(AssertionError):
    """A measured figure short of its target, raised after every other check of the test has passed.

    The runner finds the class by its name in results.xml, so that a known-issue mark can expect this failure alone.
    """


def axi_base(port):
    return 0x4000_0000 + (port << WINDOW_LOG2)


def pcie_base(port):
    return 0x9000_0000 + (port << WINDOW_LOG2)


def dma_base(port):
    return 0x1000_0000 + (port << WINDOW_LOG2)


def port_of(address):
    offset = address - 0x4000_0000
    if 0 <= offset < (8 << WINDOW_LOG2):
        return offset >> WINDOW_LOG2
    return None


# TLP builders
def make_mwr(rng, address, length, ep=False, requester_id=0x0100):
    return memory_write(rng, address, length, requester_id, ep=ep)


def make_mrd(address, length, tag, requester_id=0x0100):
    return memory_read(address, length, tag, requester_id)


def make_completion(request, data, status=CplStatus.SC, completer_id=0x0200):
    """Answer one host MRd with a single completion."""
    tlp = Tlp()
    tlp.fmt_type = TlpType.CPL_DATA if data else TlpType.CPL
    tlp.completer_id = PcieId.from_int(completer_id)
    tlp.requester_id = request.requester_id
    tlp.tag = request.tag
    tlp.status = status
    tlp.lower_address = request.address & 0x7F
    if data:
        tlp.length = len(data) // 4
        tlp.byte_count = len(data)
        tlp.data = bytearray(data)
    else:
        tlp.byte_count = 4 * request.length
    return tlp


def answer_data(address, length):
    return bytes((address + index) * 7 & 0xFF for index in range(length))


class TxWatch:
    """Transmit stream of one port against the containment start bound."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.valid, self.ready, self.sop, self.eop, self.nullify = port_signals(env.dut, port, "tx", "valid", "ready",
                                                                                "sop", "eop", "nullify")
        self.offered = None
        self.in_tlp = False
        self.trigger = None
        self.label = ""
        self.after = 0
        self.ended = False
        self.last_start = None
        self.last_sop = None
        self.nullified = 0
        self.errors = []
        self.figures = []
        env.cycle_listeners.append(self.sample)

    def error(self, text):
        text = f"port {self.port} {self.label}: {text}"
        if len(self.errors) < MAX_LOGGED_ERRORS:
            log.error(text)
        self.errors.append(text)

    def arm(self, cycle, label):
        self.close()
        self.trigger = cycle
        self.label = label
        self.after = 0
        self.ended = False
        self.last_start = None

    def close(self):
        """Record the latest start of the finished containment period."""
        if self.trigger is not None:
            self.figures.append((self.label, self.last_start, self.in_tlp))
        self.trigger = None

    def sample(self, cycle):
        if self.env.in_reset:
            self.offered = None
            self.in_tlp = False
            return
        valid = int(self.valid.value)
        if valid and self.offered is None:
            self.offered = cycle
        if not (valid and int(self.ready.value)):
            return
        offered = self.offered
        self.offered = None
        sop = int(self.sop.value)
        eop = int(self.eop.value)
        nullify = int(self.nullify.value)
        self.nullified += eop and nullify
        if self.trigger is not None:
            delay = cycle - self.trigger
            if delay >= START_BOUND:
                self.after += 1
                if self.ended:
                    self.error(f"beat {delay} cycles after the trigger, past the nullified end")
                elif not (eop and nullify):
                    self.error(f"beat {delay} cycles after the trigger without tx_eop and tx_nullify "
                               f"(sop {sop} eop {eop} nullify {nullify})")
                self.ended = self.ended or bool(eop and nullify)
                if sop and offered - self.trigger >= START_BOUND:
                    self.error(f"TLP offered {offered - self.trigger} cycles after the trigger")
            elif sop and delay > 0:
                self.last_start = delay
        if sop:
            self.in_tlp = True
            self.last_sop = cycle
        if eop:
            self.in_tlp = False


class HostLedger:
    """Every host AXI transaction answered exactly once, by ID order, with its response checked."""

    def __init__(self, env):
        self.env = env
        self.writes = {}
        self.reads = {}
        self.contained = {}
        self.all_ones = False
        self.errors = []
        self.latencies = []
        env.monitor.aw_listeners.append(self.aw)
        env.monitor.b_listeners.append(self.b)
        env.monitor.ar_listeners.append(self.ar)
        env.monitor.r_listeners.append(self.r)

    def error(self, text):
        if len(self.errors) < MAX_LOGGED_ERRORS:
            log.error(text)
        self.errors.append(text)

    def contain(self, port, cycle):
        self.contained[port] = cycle

    def release(self, port):
        self.contained.pop(port, None)

    def after_trigger(self, port, cycle, bound=START_BOUND):
        trigger = self.contained.get(port)
        return trigger is not None and cycle - trigger >= bound

    def aw(self, cycle, awid, address, length, size, burst, cache):
        port = port_of(address)
        entry = dict(cycle=cycle, address=address, port=port, new=self.after_trigger(port, cycle),
                     owed=port in self.contained)
        self.writes.setdefault(awid, []).append(entry)

    def b(self, cycle, bid, bresp):
        queue = self.writes.get(bid)
        if not queue:
            self.error(f"cycle {cycle}: B of ID {bid} with no write outstanding")
            return
        entry = queue.pop(0)
        port = entry["port"]
        where = f"cycle {cycle}: write of ID {bid} to {entry['address']:#x}"
        if port is None:
            if bresp != DECERR:
                self.error(f"{where}: BRESP {bresp} for a decode miss")
            return
        expected = OKAY if self.all_ones else SLVERR
        if entry["new"] and bresp != expected:
            self.error(f"{where}: BRESP {bresp} for a write issued in containment, expected {expected}")
        elif port in self.contained and bresp not in (OKAY, expected):
            self.error(f"{where}: BRESP {bresp} during containment")
        elif port not in self.contained and not entry["owed"] and bresp != OKAY:
            self.error(f"{where}: BRESP {bresp} outside containment")

    def ar(self, cycle, arid, address, length, size, burst):
        port = port_of(address)
        entry = dict(cycle=cycle, address=address, port=port, beats=length + 1, seen=0,
                     owed=port in self.contained)
        self.reads.setdefault(arid, []).append(entry)

    def r(self, cycle, rid, data, rresp, last):
        queue = self.reads.get(rid)
        if not queue:
            self.error(f"cycle {cycle}: R of ID {rid} with no read outstanding")
            return
        entry = queue[0]
        entry["seen"] += 1
        port = entry["port"]
        where = f"cycle {cycle}: read of ID {rid} at {entry['address']:#x}, beat {entry['seen']}"
        if port in self.contained:
            if self.all_ones and (rresp != OKAY or data != ALL_ONES):
                self.error(f"{where}: RRESP {rresp} data {data:#x}, expected all-ones with OKAY")
            if not self.all_ones and rresp != SLVERR:
                self.error(f"{where}: RRESP {rresp}, expected SLVERR in containment")
        if bool(last) != (entry["seen"] == entry["beats"]):
            self.error(f"{where}: RLAST {int(last)} on beat {entry['seen']} of {entry['beats']}")
        if last or entry["seen"] >= entry["beats"]:
            queue.pop(0)
            if port in self.contained and self.contained[port] != float("inf"):
                self.latencies.append((rid, cycle - max(self.contained[port], entry["cycle"])))

    def outstanding(self):
        return sum(len(queue) for queue in self.writes.values()) + sum(len(queue) for queue in self.reads.values())


class DmaWatch:
    """DMA master of one port: beats of writes, strobes after a trigger, AW, W and B counts."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        prefix = f"p{port}_m_axi_"
        names = "awvalid awready awlen wvalid wready wstrb wlast bvalid bready arvalid arready rvalid rready rlast"
        self.signals = {name: getattr(env.dut, prefix + name) for name in names.split()}
        self.trigger = None
        self.offered = None
        self.owed = []
        self.early = []
        self.aw_count = 0
        self.b_count = 0
        self.ar_count = 0
        self.r_last_count = 0
        self.strobed_after = 0
        self.owed_at_trigger = 0
        self.on_error_b = None
        self.errors = []
        env.cycle_listeners.append(self.sample)

    def value(self, name):
        return int(self.signals[name].value)

    def sample(self, cycle):
        if self.env.in_reset:
            self.offered = None
            self.owed.clear()
            self.early.clear()
            return
        if self.value("awvalid") and self.value("awready"):
            self.aw_count += 1
            self.owed.append(self.value("awlen") + 1)
            self.match_early(cycle)
        if self.value("bvalid") and self.value("bready"):
            self.b_count += 1
            if self.on_error_b and int(getattr(self.env.dut, f"p{self.port}_m_axi_bresp").value):
                self.on_error_b(cycle)
        if self.value("arvalid") and self.value("arready"):
            self.ar_count += 1
        if self.value("rvalid") and self.value("rready") and self.value("rlast"):
            self.r_last_count += 1
        if not self.value("wvalid"):
            return
        if self.offered is None:
            self.offered = cycle
        if not self.value("wready"):
            return
        offered = self.offered
        self.offered = None
        if self.trigger is not None and offered - self.trigger >= START_BOUND and self.value("wstrb"):
            self.strobed_after += 1
            self.errors.append(f"port {self.port} cycle {cycle}: W beat offered {offered - self.trigger} cycles "
                               f"after the trigger with strobes {self.value('wstrb'):#x}")
        # Keep a W beat taken before its AW until the AW arrives, since AXI lets a slave do so
        self.early.append((cycle, self.value("wlast")))
        self.match_early(cycle)

    def match_early(self, cycle):
        while self.owed and self.early:
            beat_cycle, last = self.early.pop(0)
            self.owed[0] -= 1
            if bool(last) != (self.owed[0] == 0):
                self.errors.append(f"port {self.port} cycle {beat_cycle}: WLAST {last} with {self.owed[0]} beats "
                                   f"left, matched to its AW in cycle {cycle}")
            if self.owed[0] <= 0:
                self.owed.pop(0)

    def check_finished(self):
        if self.owed:
            self.errors.append(f"port {self.port}: {len(self.owed)} DMA writes still owe W beats")
        if self.early:
            self.errors.append(f"port {self.port}: {len(self.early)} W beats without an AW")
        if self.aw_count != self.b_count:
            self.errors.append(f"port {self.port}: {self.aw_count} DMA AWs, {self.b_count} Bs")


class ApbWatch:
    """Edge of every CONTAIN_CTRL write with TRIGGER set."""

    def __init__(self, env, on_trigger):
        self.env = env
        self.on_trigger = on_trigger
        self.addresses = {env.regs.address("CONTAIN_CTRL", port): port for port in range(env.num_ports)}
        self.shift, self.mask = env.regs.field("CONTAIN_CTRL", "TRIGGER", 0)
        dut = env.dut
        self.psel, self.penable, self.pwrite = dut.apb_psel, dut.apb_penable, dut.apb_pwrite
        self.paddr, self.pwdata = dut.apb_paddr, dut.apb_pwdata
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        if not (int(self.psel.value) and int(self.penable.value) and int(self.pwrite.value)):
            return
        port = self.addresses.get(int(self.paddr.value) & ~0x3)
        if port is not None and int(self.pwdata.value) & self.mask:
            self.on_trigger(port, cycle, "software trigger")


class Completer:
    """Answer host MRds on chosen ports with one CplD each, data from answer_data."""

    def __init__(self, bench, ports, status=CplStatus.SC, delay=4):
        self.bench = bench
        self.ports = set(ports)
        self.status = status
        self.delay = delay
        self.answered = 0
        for port in self.ports:
            bench.env.devices[port].np_listeners.append(self.request)

    def request(self, port, record):
        tlp = record.tlp
        if port not in self.ports or tlp.fmt_type not in MEMORY_READS:
            return
        data = answer_data(tlp.address, 4 * tlp.length) if self.status == CplStatus.SC else b""
        self.answered += 1
        self.bench.env.rx[port].send(make_completion(tlp, data, self.status), start=0)


class ContainBench:
    def __init__(self, dut, seed_offset=0, mps=0, hold=32, combine=True, credits=None):
        self.dut = dut
        self.env = OdrEnv(dut, seed_from_env() + 211 + seed_offset)
        for port, kinds in (credits or {}).items():
            for kind, (hdr, data) in kinds.items():
                self.env.set_credits(port, kind, hdr, data)
        self.rng = self.env.rng
        self.ports = list(range(self.env.num_ports))
        self.mps = mps
        self.hold = hold
        self.combine = combine
        self.tx = [TxWatch(self.env, port) for port in self.ports]
        self.dma = [DmaWatch(self.env, port) for port in self.ports]
        self.ledger = HostLedger(self.env)
        self.apb_watch = ApbWatch(self.env, self.triggered)
        self.failures = []
        self.traffic = {}
        self.stop = set()

    def check(self, condition, text):
        if not condition:
            log.error("%s", text)
            self.failures.append(text)
        return condition

    async def start(self, rx=True):
        env = self.env
        await env.start()
        for port in self.ports:
            await env.setup_port(port, mps=self.mps)
            await env.setup_memory_window(port, axi_base(port), pcie_base(port), WINDOW_LOG2, combine=self.combine)
            await env.set_hold(port, self.hold)
        if rx:
            env.attach_rx_drivers(gap=0.0, start=0)
        await self.clear_errors()
        log.info("%d ports up, MPS %d bytes, hold %d cycles", len(self.ports), 128 << self.mps, self.hold)

    async def clear_errors(self, ports=None):
        for port in self.ports if ports is None else ports:
            await self.env.reg_write("ERR_STATUS", ALL_CODES, port)
            await self.env.reg_write("ERR_LOG", LOG_VALID, port)

    # Trigger bookkeeping shared by every trigger type
    def triggered(self, port, cycle, label):
        log.info("cycle %d: port %d %s", cycle, port, label)
        self.tx[port].arm(cycle, label)
        self.dma[port].trigger = cycle
        self.dma[port].owed_at_trigger = sum(self.dma[port].owed)
        self.ledger.contain(port, cycle)

    async def software_trigger(self, port):
        await self.env.reg_write_fields("CONTAIN_CTRL", port, TRIGGER=1)

    async def link_down(self, port):
        """Drop link_up, and forget the partner's credits only once no TLP may start any more.

        The block may still start a TLP in the first cycles after the trigger, and that start must be
        checked against the credits that the link had.
        """
        device = self.env.devices[port]
        await RisingEdge(self.dut.clk)
        device.link_up.value = 0
        device.link = False
        for queue in device.pending_updates.values():
            queue.clear()
        device.pending_returns.clear()
        self.triggered(port, self.env.cycle + 1, "link down")
        await self.env.wait_cycles(START_BOUND)
        device.take_link_down()

    async def link_up(self, port):
        await RisingEdge(self.dut.clk)
        self.env.devices[port].bring_link_up()
        await self.env.wait_cycles(8)

    async def status(self, port):
        return await self.env.reg_read_fields("CONTAIN_STATUS", port)

    async def wait_status(self, port, field, value=1, cycles=DRAIN_CYCLES):
        start = self.env.cycle
        while self.env.cycle - start < cycles:
            status = await self.status(port)
            if status[field] == value:
                return self.env.cycle - start
        return None

    async def release(self, port, expect=True):
        """ARM then RELEASE, and check the outcome in CONTAIN_STATUS."""
        env = self.env
        drained = await self.wait_status(port, "DRAINED")
        self.check(drained is not None, f"port {port}: DRAINED not set within {DRAIN_CYCLES} cycles")
        await env.reg_write_fields("CONTAIN_CTRL", port, ARM=1)
        status = await self.status(port)
        self.check(status["ARMED"] == 1, f"port {port}: ARMED not set after ARM, status {status}")
        await env.reg_write_fields("CONTAIN_CTRL", port, RELEASE=1)
        await env.wait_cycles(4)
        status = await self.status(port)
        if expect:
            self.check(status["CONTAINED"] == 0, f"port {port}: still contained after ARM and RELEASE, {status}")
            self.tx[port].close()
            self.dma[port].trigger = None
            self.ledger.release(port)
            log.info("cycle %d: port %d released after %s cycles to drain", env.cycle, port, drained)
        else:
            self.check(status["CONTAINED"] == 1, f"port {port}: released although it must stay contained, {status}")
        return status

    # Background host traffic
    def start_writes(self, port, size=256, in_flight=4, barrier_every=0):
        self.stop.discard(port)
        self.traffic[port] = cocotb.start_soon(self._writes(port, size, in_flight, barrier_every))

    async def _writes(self, port, size, in_flight, barrier_every):
        env = self.env
        offset = 0
        count = 0
        tasks = []
        while port not in self.stop:
            address = axi_base(port) + (offset % (1 << 20))
            offset += size
            count += 1
            cache = 0b0010 if barrier_every and count % barrier_every == 0 else 0b0011
            tasks.append(env.host_write_nowait(address, self.rng.randbytes(size), awid=(port * 4 + count) % 16,
                                               cache=cache))
            if len(tasks) >= in_flight:
                await tasks.pop(0)
        for task in tasks:
            await task

    async def stop_writes(self, port=None):
        for key in list(self.traffic) if port is None else [port]:
            self.stop.add(key)
            await self.traffic.pop(key)

    async def wait_tlps(self, port, count, cycles=4000):
        device = self.env.devices[port]
        target = device.tlps + device.nullified + count
        start = self.env.cycle
        while device.tlps + device.nullified < target and self.env.cycle - start < cycles:
            await RisingEdge(self.dut.clk)
        return device.tlps + device.nullified >= target

    async def wait_offered(self, port, cycles=4000):
        """Wait for a cycle in which a beat of the port is waiting for tx_ready."""
        watch = self.tx[port]
        start = self.env.cycle
        while self.env.cycle - start < cycles:
            await RisingEdge(self.dut.clk)
            if int(watch.valid.value) and not int(watch.ready.value):
                return True
        return False

    async def wait_mid_tlp(self, port, cycles=4000):
        watch = self.tx[port]
        start = self.env.cycle
        while self.env.cycle - start < cycles:
            await RisingEdge(self.dut.clk)
            if watch.in_tlp:
                return True
        return False

    async def quiet(self, cycles=20000):
        """Wait until the host has nothing outstanding and every rx driver is idle."""
        start = self.env.cycle
        while self.env.cycle - start < cycles:
            rx_busy = any(driver.busy for driver in getattr(self.env, "rx", []))
            if self.env.host_idle() and not rx_busy and self.ledger.outstanding() == 0:
                await self.env.wait_cycles(16)
                return True
            await RisingEdge(self.dut.clk)
        self.check(False, f"host or receive traffic still busy after {cycles} cycles, "
                          f"{self.ledger.outstanding()} transactions unanswered")
        return False

    async def check_writes_land(self, port, count=16, size=64):
        """Write fresh data to the port, fence it with a barrier and compare the device memory."""
        env = self.env
        base = axi_base(port) + 0x80_0000 + self.rng.randrange(64) * 0x1000
        expected = {}
        for index in range(count):
            data = self.rng.randbytes(size)
            address = base + index * size
            cache = 0b0010 if index == count - 1 else 0b0011
            result = await env.host_write(address, data, awid=index % 16, cache=cache)
            self.check(int(result.resp) == OKAY, f"port {port}: write at {address:#x} answered {result.resp}")
            expected[address] = data
        await env.wait_cycles(200)
        device = env.devices[port]
        for address, data in expected.items():
            seen = device.read_memory(address - axi_base(port) + pcie_base(port), len(data))
            if not self.check(seen == data, f"port {port}: write at {address:#x} not received after release"):
                break

    def finish(self):
        errors = list(self.failures)
        for watch in self.tx:
            errors.extend(watch.errors)
            for label, delay, _ in watch.figures:
                log.info("port %d %s: latest TLP start %s cycles after the trigger", watch.port, label,
                         "none" if delay is None else delay)
        for watch in self.dma:
            errors.extend(watch.errors)
            if watch.early:
                errors.append(f"port {watch.port}: {len(watch.early)} W beats taken with no AW by the end")
        errors.extend(self.ledger.errors)
        for device in self.env.devices:
            errors.extend(device.errors)
        for driver in getattr(self.env, "rx", []):
            errors.extend(driver.errors)
        log.info("simulated %d cycles, %d TLPs received and %d nullified", self.env.cycle,
                 sum(device.tlps for device in self.env.devices), sum(device.nullified for device in self.env.devices))
        if errors:
            raise AssertionError(f"{len(errors)} checks failed, first: {errors[0]}")


# Software trigger during a stream of long TLPs, tx_ready high and low at the trigger
async def trigger_during_stream(dut, all_ones, ready_low):
    bench = ContainBench(dut, mps=1)
    env = bench.env
    await bench.start()
    await env.set_error_mode(all_ones)
    bench.ledger.all_ones = all_ones
    bench.start_writes(0)
    bench.start_writes(1)
    bench.check(await bench.wait_tlps(0, 8), "port 0: no TLPs before the trigger")

    # Stop tx_ready on a waiting beat or trigger in the middle of a TLP
    if ready_low:
        env.set_tx_ready(0.0, ports=[0])
        bench.check(await bench.wait_offered(0), "port 0: no beat waiting for tx_ready")
    else:
        bench.check(await bench.wait_mid_tlp(0), "port 0: no TLP in progress")
    await bench.software_trigger(0)
    await env.wait_cycles(40)
    env.set_tx_ready(1.0, ports=[0])
    await env.wait_cycles(200)

    # The beat that waited through the trigger leaves once, as a nullified end
    if ready_low:
        bench.check(bench.tx[0].after == 1 and bench.tx[0].ended,
                    f"port 0: {bench.tx[0].after} beats accepted after tx_ready returned, expected one nullified end")

    status = await bench.status(0)
    bench.check(status["CONTAINED"] == 1, f"port 0 not contained after the trigger, status {status}")
    bench.check((await bench.status(1))["CONTAINED"] == 0, "port 1 contained by a trigger of port 0")
    await bench.stop_writes()
    await bench.quiet()
    await bench.release(0)
    await bench.check_writes_land(0)
    await bench.check_writes_land(1)
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_trigger_tx_ready_high(dut):
    await trigger_during_stream(dut, all_ones=False, ready_low=False)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_trigger_tx_ready_low(dut):
    await trigger_during_stream(dut, all_ones=False, ready_low=True)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_trigger_all_ones(dut):
    await trigger_during_stream(dut, all_ones=True, ready_low=True)


# Every host transaction of the port answered once in both response modes
async def answered_once(dut, all_ones):
    bench = ContainBench(dut)
    env = bench.env
    await bench.start()
    await env.set_error_mode(all_ones)
    bench.ledger.all_ones = all_ones
    env.set_host_backpressure(w_gap=0.2, b_stall=0.0)

    # Keep reads unanswered, writes flowing and a burst of both in flight at the trigger
    reads = [cocotb.start_soon(env.host_read(axi_base(0) + 0x1000 * index, 64 * (1 + index % 4), arid=index))
             for index in range(12)]
    bench.start_writes(0, size=128, in_flight=6)
    await env.wait_cycles(300)
    await bench.software_trigger(0)
    late = [cocotb.start_soon(env.host_read(axi_base(0) + 0x20000 + 0x100 * index, 32, arid=index))
            for index in range(8)]
    await env.wait_cycles(100)
    late_writes = [await env.host_write(axi_base(0) + 0x30000 + 0x40 * index, bench.rng.randbytes(64),
                                        awid=index) for index in range(8)]
    await bench.stop_writes()
    for task in reads + late:
        await task
    expected = OKAY if all_ones else SLVERR
    for result in late_writes:
        bench.check(int(result.resp) == expected, f"write in containment answered {result.resp}, "
                                                  f"expected {expected}")
    await bench.quiet()
    bench.check(env.monitor.aw_count == env.monitor.b_count,
                f"{env.monitor.aw_count} AW handshakes, {env.monitor.b_count} B handshakes")
    await bench.release(0)
    await bench.check_writes_land(0)
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_answered_once_slverr(dut):
    await answered_once(dut, all_ones=False)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_answered_once_all_ones(dut):
    await answered_once(dut, all_ones=True)


# Trigger while inbound writes are mid-burst on the DMA master
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_dma_mid_burst(dut):
    bench = ContainBench(dut, mps=1)
    env = bench.env
    await bench.start()
    ram = env.dma[0]
    ram.write_if.w_channel.set_pause_generator(pause_pattern(bench.rng, 0.5, 3))
    ram.write_if.aw_channel.set_pause_generator(pause_pattern(bench.rng, 0.3, 2))

    sent = []
    for index in range(24):
        tlp = make_mwr(bench.rng, dma_base(0) + index * 0x400, 64)
        env.rx[0].send(tlp)
        sent.append(tlp)
    await env.wait_cycles(60)
    bench.check(bench.dma[0].aw_count > 0, "no DMA write issued before the trigger")
    await bench.software_trigger(0)

    # Send more writes while contained, which must never reach host memory
    late = []
    for index in range(8):
        tlp = make_mwr(bench.rng, dma_base(0) + 0x10000 + index * 0x400, 32)
        env.rx[0].send(tlp)
        late.append(tlp)
    await env.wait_cycles(600)
    ram.write_if.w_channel.set_pause_generator(None)
    ram.write_if.aw_channel.set_pause_generator(None)
    ram.write_if.w_channel.pause = False
    ram.write_if.aw_channel.pause = False
    await bench.quiet()
    bench.check(bench.dma[0].owed_at_trigger > 0, "no DMA write was mid-burst at the trigger")
    log.info("%d W beats owed by issued DMA writes at the trigger", bench.dma[0].owed_at_trigger)
    bench.dma[0].check_finished()
    for tlp in late:
        bench.check(ram.read(tlp.address, 4 * tlp.length) == bytes(4 * tlp.length),
                    f"host memory at {tlp.address:#x} written by an MWr received in containment")
    log.info("%d DMA writes issued, %d W beats offered after the bound had strobes", bench.dma[0].aw_count,
             bench.dma[0].strobed_after)
    await bench.release(0)

    # Check that DMA writes land again after the release
    tlp = make_mwr(bench.rng, dma_base(0) + 0x20000, 16)
    env.rx[0].send(tlp)
    await env.wait_cycles(300)
    bench.check(ram.read(tlp.address, 64) == bytes(tlp.data), "DMA write after the release not in host memory")
    bench.finish()


# Trigger while DMA read data is still owed
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_dma_read_owed(dut):
    bench = ContainBench(dut)
    env = bench.env
    await bench.start()
    ram = env.dma[0]
    ram.read_if.r_channel.set_pause_generator(pause_pattern(bench.rng, 0.7, 4))
    for index in range(12):
        env.rx[0].send(make_mrd(dma_base(0) + index * 0x200, 64, tag=index))
    await env.wait_cycles(80)
    await bench.software_trigger(0)
    await env.wait_cycles(400)
    ram.read_if.r_channel.set_pause_generator(None)
    ram.read_if.r_channel.pause = False
    await bench.quiet()
    watch = bench.dma[0]
    bench.check(watch.ar_count == watch.r_last_count, f"{watch.ar_count} DMA reads, {watch.r_last_count} "
                                                      "finished by RLAST")
    await wait_released(bench, 0)
    bench.check(env.rx[0].np_released == env.rx[0].np_sent,
                f"{env.rx[0].np_sent} MRds sent, {env.rx[0].np_released} rx_np_release pulses")
    await bench.release(0)
    bench.finish()


# Link down while a combined line is mid-TLP, then retrain and release
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_down_mid_tlp(dut):
    bench = ContainBench(dut, mps=2, hold=64)
    env = bench.env
    await bench.start()
    env.set_tx_ready(0.6, stall_length=3, ports=[0])
    bench.start_writes(0, size=256, in_flight=4)
    bench.start_writes(1, size=256, in_flight=4)
    bench.check(await bench.wait_tlps(0, 6), "port 0: no TLPs before the link went down")
    bench.check(await bench.wait_mid_tlp(0), "port 0: no TLP in progress")
    await bench.link_down(0)
    await env.wait_cycles(100)
    status = await bench.status(0)
    bench.check(status["CONTAINED"] == 1 and status["LINK_UP"] == 0, f"port 0 after link down: {status}")
    errors = await env.reg_read("ERR_STATUS", 0)
    bench.check(errors >> ERR_LINK_DOWN & 1, f"port 0: ERR_STATUS {errors:#06x} without the link-down bit")
    await bench.stop_writes()
    await bench.quiet()

    # Release needs the link up
    await bench.release(0, expect=False)
    await bench.link_up(0)
    env.set_tx_ready(1.0, ports=[0])
    await bench.release(0)
    await bench.check_writes_land(0)
    await bench.check_writes_land(1)
    bench.finish()


# Drain status, release order and re-entry
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_release_and_reentry(dut):
    bench = ContainBench(dut)
    env = bench.env
    await bench.start()

    # Release without ARM, or ARM without RELEASE, keeps the port contained
    for cycle in range(3):
        bench.start_writes(0, size=128)
        await bench.wait_tlps(0, 4)
        await bench.software_trigger(0)
        await env.wait_cycles(20)
        await bench.stop_writes()
        await bench.quiet()
        await env.reg_write_fields("CONTAIN_CTRL", 0, RELEASE=1)
        status = await bench.status(0)
        bench.check(status["CONTAINED"] == 1, f"round {cycle}: RELEASE without ARM released the port")
        status = await bench.status(0)
        bench.check(status["DRAINED"] == 1, f"round {cycle}: not drained with nothing outstanding, {status}")
        await bench.release(0)
        errors = await env.reg_read("ERR_STATUS", 0)
        bench.check(errors >> ERR_SW_TRIGGER & 1, f"round {cycle}: ERR_STATUS {errors:#06x} lost the trigger bit "
                                                  "over the release")
        await bench.clear_errors([0])
        await bench.check_writes_land(0)
    bench.finish()


# Reset of the block while a port is contained and traffic runs
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_contain_reset_under_traffic(dut):
    bench = ContainBench(dut)
    env = bench.env
    await bench.start()
    bench.start_writes(0, size=128)
    bench.start_writes(1, size=128)
    await bench.wait_tlps(0, 4)
    await bench.software_trigger(0)
    await env.wait_cycles(50)
    bench.stop.update({0, 1})
    for task in bench.traffic.values():
        task.cancel()
    bench.traffic.clear()

    # Reset drops every outstanding host transaction, so the ledger starts again
    await env.reset()
    bench.ledger.writes.clear()
    bench.ledger.reads.clear()
    bench.ledger.release(0)
    bench.tx[0].close()
    bench.dma[0].trigger = None
    for port in bench.ports:
        status = await bench.status(port)
        bench.check(status["CONTAINED"] == 0, f"port {port} contained after reset, {status}")
        bench.check(await env.reg_read("ERR_STATUS", port) == 0, f"port {port}: ERR_STATUS not cleared by reset")
    await env.bring_links_up()
    for port in bench.ports:
        await env.setup_port(port)
        await env.setup_memory_window(port, axi_base(port), pcie_base(port), WINDOW_LOG2)
    await bench.check_writes_land(0)
    await bench.check_writes_land(1)
    bench.finish()


# Error register writes under traffic disturb neither port
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_register_changes_under_traffic(dut):
    bench = ContainBench(dut)
    env = bench.env
    await bench.start()
    bench.start_writes(0, size=64)
    bench.start_writes(1, size=64)
    for _ in range(20):
        for port in bench.ports:
            trigger = bench.rng.getrandbits(16)
            irq_enable = bench.rng.getrandbits(16)
            errclass = bench.rng.getrandbits(16)
            await env.reg_write("ERR_TRIGGER", trigger, port)
            await env.reg_write("ERR_IRQ_EN", irq_enable, port)
            await env.reg_write("ERR_CLASS", errclass, port)
            seen = await env.reg_read("ERR_TRIGGER", port)
            bench.check(seen == trigger | TRIGGER_ALWAYS, f"port {port}: ERR_TRIGGER {seen:#06x} after writing "
                                                          f"{trigger:#06x}")
            bench.check(await env.reg_read("ERR_IRQ_EN", port) == irq_enable, f"port {port}: ERR_IRQ_EN read back")
            bench.check(await env.reg_read("ERR_CLASS", port) == errclass, f"port {port}: ERR_CLASS read back")
    await bench.stop_writes()
    await bench.quiet()
    for port in bench.ports:
        status = await bench.status(port)
        bench.check(status["CONTAINED"] == 0, f"port {port} contained by register writes alone, {status}")
        bench.check(await env.reg_read("ERR_STATUS", port) == 0, f"port {port}: error raised by register writes")
        await bench.check_writes_land(port)
    bench.finish()


def reads_sent(device):
    return sum(1 for record in device.received if record.tlp.fmt_type in MEMORY_READS)


async def wait_reads_sent(bench, count, cycles):
    """Wait for count MRds on port 0, for about cycles at most, and return how many were sent."""
    env = bench.env
    device = env.devices[0]
    start = env.cycle
    while reads_sent(device) < count:
        await RisingEdge(bench.dut.clk)
        if env.cycle - start > cycles:
            break
    return reads_sent(device)


# Containment latency with 16 single-beat reads, one per ID
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_answer_latency(dut):
    bench = ContainBench(dut)
    env = bench.env
    await bench.start()
    reads = [cocotb.start_soon(env.host_read(axi_base(0) + 0x100 * index, 32, arid=index)) for index in range(16)]

    # Wait for all 16 MRds on the stream, so that every read holds a tag
    sent = await wait_reads_sent(bench, 16, 4000)
    bench.check(sent == 16, f"{sent} of 16 MRds sent before the trigger")
    await bench.software_trigger(0)
    for task in reads:
        await task
    worst = max((latency for _, latency in bench.ledger.latencies), default=None)
    log.info("16 single-beat reads answered at most %s cycles after the trigger, bound %d", worst,
             READ_ANSWER_BOUND)
    bench.check(len(bench.ledger.latencies) == 16, f"{len(bench.ledger.latencies)} of 16 reads answered")
    bench.check(worst is not None and worst <= READ_ANSWER_BOUND,
                f"reads answered up to {worst} cycles after the trigger, bound {READ_ANSWER_BOUND}")
    await bench.quiet()
    await bench.release(0)
    bench.finish()


# Containment latency with all 64 tags out on 256-byte segments
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_answer_latency_full(dut):
    bench = ContainBench(dut)
    env = bench.env
    await bench.start()
    reads = [cocotb.start_soon(env.host_read(axi_base(0) + 0x1000 * index, 1024, arid=index))
             for index in range(16)]
    sent = await wait_reads_sent(bench, 64, 8000)
    tags = await env.reg_read_fields("TAG_STATUS", 0)
    log.info("%d MRds sent, TAG_STATUS %s", sent, tags)
    bench.check(sent == 64, f"{sent} of 64 MRds sent before the trigger")
    await bench.software_trigger(0)
    for task in reads:
        await task
    worst = max((latency for _, latency in bench.ledger.latencies), default=None)
    owed = 16 * 1024 // BEAT_BYTES
    log.info("64 tags of 256 bytes (%d R beats) answered at most %s cycles after the trigger, target %d", owed, worst,
             READ_ANSWER_BOUND)
    bench.check(len(bench.ledger.latencies) == 16, f"{len(bench.ledger.latencies)} of 16 reads answered")
    await bench.quiet()
    await bench.release(0)
    bench.finish()

    # Compare with the target only once every other check has passed, since this load misses it as a known issue
    if worst > READ_ANSWER_BOUND:
        raise TargetMissed(f"16 reads on 64 tags ({owed} R beats) answered up to {worst} cycles after the trigger, "
                           f"target {READ_ANSWER_BOUND}")


def load_shape(beats):
    """Beats of each read for a load, on 16 IDs or a multiple of 16 reads, each read one segment and one tag."""
    reads = READ_IDS * -(-beats // (READ_IDS * SEGMENT_BEATS))
    base, extra = divmod(beats, reads)
    return [base + 1] * extra + [base] * (reads - extra)


async def measure_load(bench, beats, r_beats):
    """Trigger with the load's reads waiting on their tags, check every answer and return the worst latency."""
    env = bench.env
    device = env.devices[0]
    shape = load_shape(beats)
    first = len(bench.ledger.latencies)
    counted = len(r_beats)
    before = reads_sent(device)

    # Issue the reads, the reads of one ID in index order
    addresses = [axi_base(0) + 0x1000 * index for index in range(len(shape))]
    reads = [cocotb.start_soon(env.host_read(address, BEAT_BYTES * length, arid=index % READ_IDS))
             for index, (address, length) in enumerate(zip(addresses, shape))]

    # Wait until every read holds its tag
    sent = await wait_reads_sent(bench, before + len(shape), 8000) - before
    bench.check(sent == len(shape), f"load {beats}: {sent} of {len(shape)} MRds sent before the trigger")
    in_use = (await env.reg_read_fields("TAG_STATUS", 0))["IN_USE"]
    bench.check(in_use == len(shape), f"load {beats}: TAG_STATUS {in_use} before the trigger, expected {len(shape)}")

    await bench.software_trigger(0)

    # Check every answer as the error response with zero data
    for address, length, task in zip(addresses, shape, reads):
        result = await task
        bench.check(int(result.resp) == SLVERR and result.data == bytes(BEAT_BYTES * length),
                    f"load {beats}: read of {length} beats at {address:#x} answered {result.resp}, expected "
                    f"SLVERR with zero data")
    latencies = [latency for _, latency in bench.ledger.latencies[first:]]
    bench.check(len(latencies) == len(shape), f"load {beats}: {len(latencies)} of {len(shape)} reads answered in "
                                              "containment")

    # Check that no beat is answered twice, also while draining and over the release
    await bench.quiet()
    await bench.release(0)
    seen = len(r_beats) - counted
    bench.check(seen == beats, f"load {beats}: {seen} R beats for {beats} owed")
    return max(latencies, default=None), shape


def load_row(beats, shape, worst):
    lengths = sorted(set(shape), reverse=True)
    result = "missed" if worst is None or worst > READ_ANSWER_BOUND else "met"
    return (f"{beats:12d}  {len(shape):5d}  {'/'.join(str(length) for length in lengths):>14}  "
            f"{'none' if worst is None else worst:>11}  {result}")


# Containment latency by the number of R beats owed at a software trigger
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_answer_latency_load(dut):
    bench = ContainBench(dut)
    env = bench.env
    await bench.start()
    r_beats = []
    env.monitor.r_listeners.append(lambda cycle, *_: r_beats.append(cycle))
    figures = {}
    header = "R beats owed  reads  beats per read  last answer  64 cycles"

    async def measure(beats):
        worst, shape = await measure_load(bench, beats, r_beats)
        figures[beats] = (worst, shape)
        log.info("%s", load_row(beats, shape, worst))

    # Sweep 16 single-segment reads, one per ID, from one to eight beats each
    log.info("%s", header)
    for beats in range(READ_IDS, READ_IDS * SEGMENT_BEATS + 1, LOAD_STEP):
        await measure(beats)

    # Add reads of eight beats on every ID up to all 64 tags
    for reads in range(2 * READ_IDS, PORT_TAGS + 1, READ_IDS):
        await measure(reads * SEGMENT_BEATS)

    # Refine the first miss to one beat
    def meets(beats):
        worst = figures[beats][0]
        return worst is not None and worst <= READ_ANSWER_BOUND

    missed = [beats for beats in figures if not meets(beats)]
    below = [beats for beats in figures if meets(beats) and (not missed or beats < min(missed))]
    if missed and below:
        for beats in range(max(below) + 1, min(missed)):
            await measure(beats)

    # Log the whole sweep in load order
    log.info("answer latency after a software trigger, by R beats owed:")
    log.info("%s", header)
    for beats in sorted(figures):
        log.info("%s", load_row(beats, figures[beats][1], figures[beats][0]))
    largest = max((beats for beats in figures if meets(beats)), default=None)
    log.info("64 cycles hold up to %s R beats owed", largest)

    # Check the specified case and every load up to the largest one that meets the bound
    worst = figures[READ_IDS][0]
    bench.check(meets(READ_IDS), f"16 single-beat reads, one per ID, answered up to {worst} cycles after the "
                                 f"trigger, bound {READ_ANSWER_BOUND}")
    late = [beats for beats in sorted(figures) if largest is not None and beats < largest and not meets(beats)]
    bench.check(not late, f"loads of {late} R beats miss {READ_ANSWER_BOUND} cycles although {largest} R beats "
                          "meet it")
    bench.finish()


# Consumed credits of the block against the link partner's own count
async def check_credit_state(bench, port, read_fields=None):
    env = bench.env
    read_fields = read_fields or env.reg_read_fields
    device = env.devices[port]
    for kind, name in (("p", "CREDIT_P_USED"), ("np", "CREDIT_NP_USED"), ("cpl", "CREDIT_CPL_USED")):
        used = await read_fields(name, port)
        state = device.credit[kind]
        bench.check(used["HDR"] == state.hdr_consumed and used["DATA"] == state.data_consumed,
                    f"port {port} {name}: header {used['HDR']} data {used['DATA']}, link partner counts "
                    f"{state.hdr_consumed} and {state.data_consumed}")


FINITE_CREDITS = {"p": (24, 160), "np": (8, 0), "cpl": (16, 128)}


async def start_release_traffic(bench):
    await bench.start()
    bench.env.set_tx_ready(0.7, stall_length=3)
    bench.start_writes(0, size=256)
    bench.start_writes(1, size=128)
    await bench.wait_tlps(0, 10)


async def check_traffic_after_release(bench):
    """Writes after the release must land, and the credit counts must still match the link partner's."""
    bench.start_writes(0, size=256)
    await bench.wait_tlps(0, 40)
    await bench.stop_writes()
    await bench.check_writes_land(0)
    await bench.quiet()
    await bench.env.wait_cycles(100)
    await check_credit_state(bench, 0)


# Release after a software trigger with the link up, then traffic under the credit checker
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_release_after_trigger(dut):
    bench = ContainBench(dut, mps=1, credits={0: FINITE_CREDITS, 1: FINITE_CREDITS})
    env = bench.env
    await start_release_traffic(bench)
    await bench.software_trigger(0)
    await env.wait_cycles(100)
    await bench.stop_writes()
    await bench.quiet()
    await check_credit_state(bench, 0)
    await bench.release(0)
    await check_credit_state(bench, 0)
    await check_traffic_after_release(bench)
    bench.finish()


# Release after a link down with retraining during containment
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_release_after_retrain(dut):
    bench = ContainBench(dut, mps=1, credits={0: FINITE_CREDITS, 1: FINITE_CREDITS})
    env = bench.env
    await start_release_traffic(bench)
    await bench.link_down(0)
    await env.wait_cycles(60)
    await bench.stop_writes()
    await bench.quiet()

    # Retrain with other initial credits while the port stays contained
    env.set_credits(0, "p", 12, 96)
    await bench.link_up(0)
    await env.wait_cycles(50)
    status = await bench.status(0)
    bench.check(status["CONTAINED"] == 1 and status["LINK_UP"] == 1, f"port 0 after retraining: {status}")
    await check_credit_state(bench, 0)
    limit = await env.reg_read_fields("CREDIT_P_LIMIT", 0)
    bench.check(limit["HDR"] == 12 and limit["DATA"] == 96 and limit["INIT"] == 1,
                f"port 0 CREDIT_P_LIMIT {limit} after retraining with 12 and 96")
    await bench.release(0)
    await check_traffic_after_release(bench)
    bench.finish()


async def wait_rx_idle(bench, port, cycles=4000):
    driver = bench.env.rx[port]
    start = bench.env.cycle
    while driver.busy and bench.env.cycle - start < cycles:
        await RisingEdge(bench.dut.clk)
    return not driver.busy


async def wait_released(bench, port, cycles=2000):
    driver = bench.env.rx[port]
    start = bench.env.cycle
    while driver.np_released < driver.np_sent and bench.env.cycle - start < cycles:
        await RisingEdge(bench.dut.clk)


# More MRds than the receive queue holds during containment, then release and reads again
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_nonposted_during_containment(dut):
    bench = ContainBench(dut)
    env = bench.env
    await bench.start()
    driver = env.rx[0]
    ram = env.dma[0]

    # Fill the queue behind a stalled AR channel, then trigger and keep sending
    ram.read_if.ar_channel.set_pause_generator(pause_pattern(bench.rng, 1.0))
    for index in range(20):
        driver.send(make_mrd(dma_base(0) + index * 0x100, 8, tag=index))
    await env.wait_cycles(100)
    await bench.software_trigger(0)
    for index in range(40):
        driver.send(make_mrd(dma_base(0) + 0x4000 + index * 0x100, 8, tag=(20 + index) % 256))
    idle = await wait_rx_idle(bench, 0)
    bench.check(idle, f"receive stream stuck with {driver.np_credits} NP credits left, {driver.np_sent} MRds sent, "
                      f"{driver.np_released} released")
    ram.read_if.ar_channel.set_pause_generator(None)
    ram.read_if.ar_channel.pause = False
    await bench.quiet()
    await wait_released(bench, 0)
    log.info("%d MRds sent in containment, %d rx_np_release pulses", driver.np_sent, driver.np_released)
    bench.check(driver.np_sent == 60 and driver.np_released == driver.np_sent,
                f"{driver.np_sent} MRds sent, {driver.np_released} rx_np_release pulses")
    await bench.release(0)

    # Reads after the release are answered and released one for one
    before = sum(1 for record in env.devices[0].received if record.tlp.fmt_type == TlpType.CPL_DATA)
    for index in range(8):
        driver.send(make_mrd(dma_base(0) + 0x8000 + index * 0x100, 8, tag=100 + index))
    await wait_rx_idle(bench, 0)
    await env.wait_cycles(400)
    await wait_released(bench, 0)
    after = sum(1 for record in env.devices[0].received if record.tlp.fmt_type == TlpType.CPL_DATA)
    bench.check(after - before == 8, f"{after - before} CplD for 8 MRds after the release")
    bench.check(driver.np_released == driver.np_sent == 68,
                f"{driver.np_sent} MRds sent, {driver.np_released} rx_np_release pulses after the release")
    bench.finish()


TICK_CYCLES = 8
STALL_TIMEOUT_US = 24
STALL_CYCLES = TICK_CYCLES * STALL_TIMEOUT_US
STALL_SLACK = 2 * TICK_CYCLES + 16

# A stall has no edge that the bench can see, so the ledger accepts either response from the start
STALL_EDGE_UNKNOWN = float("inf")


async def stall_bench(dut, credits):
    bench = ContainBench(dut, mps=0, credits=credits)
    await bench.start()
    await bench.env.reg_write("TICK_PRESCALE", TICK_CYCLES)
    await bench.env.reg_write("STALL_TIMEOUT", STALL_TIMEOUT_US)
    return bench


async def wait_contained(bench, port, since, cycles):
    """Poll CONTAIN_STATUS and return the cycles from since to containment, or None."""
    env = bench.env
    while env.cycle - since < cycles:
        if (await bench.status(port))["CONTAINED"]:
            return env.cycle - since
    return None


def check_stall_time(bench, port, elapsed, what):
    log.info("port %d contained %s cycles after its last %s grant, stall limit %d cycles", port, elapsed, what,
             STALL_CYCLES)
    bench.check(elapsed is not None and STALL_CYCLES - TICK_CYCLES <= elapsed <= STALL_CYCLES + STALL_SLACK,
                f"port {port} contained {elapsed} cycles after its last {what} grant, limit {STALL_CYCLES}")


async def doorbell_writes(bench, port, base, stop):
    index = 0
    while not stop:
        await bench.env.host_write(base + 4 * (index % 16), bench.rng.randbytes(4), awid=port)
        index += 1


# Posted credits of one port frozen while both ports take doorbells
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_posted_stall_doorbells(dut):
    credits = {"p": (6, 24)}
    bench = await stall_bench(dut, {0: credits, 1: credits})
    env = bench.env
    bases = [axi_base(port) + 0x10000 for port in bench.ports]
    for port in bench.ports:
        await env.setup_doorbells(port, bases[port], 2, 16)
    stop = []
    tasks = [cocotb.start_soon(doorbell_writes(bench, port, bases[port], stop)) for port in bench.ports]
    await bench.wait_tlps(0, 8)

    env.devices[0].withhold = True
    bench.ledger.contain(0, STALL_EDGE_UNKNOWN)
    start = env.cycle
    elapsed = None
    while env.cycle - start < 4 * STALL_CYCLES and elapsed is None:
        if (await bench.status(0))["CONTAINED"]:
            elapsed = env.cycle - bench.tx[0].last_sop
    check_stall_time(bench, 0, elapsed, "posted")
    errors = await env.reg_read("ERR_STATUS", 0)
    bench.check(errors >> ERR_STALL & 1, f"port 0 ERR_STATUS {errors:#06x} without the stall bit")

    # The other port keeps flowing
    received = env.devices[1].tlps
    await env.wait_cycles(300)
    bench.check(env.devices[1].tlps > received, "port 1 sent no doorbell after port 0 stalled")
    bench.check((await bench.status(1))["CONTAINED"] == 0, "port 1 contained by the stall of port 0")
    stop.append(True)
    for task in tasks:
        await task
    env.devices[0].release_credits()
    await bench.quiet()
    await bench.release(0)
    await bench.check_writes_land(0)
    bench.finish()


async def other_port_reads(bench, port, offset, count, what):
    env = bench.env
    for index in range(count):
        address = axi_base(port) + offset + 0x40 * index
        result = await env.host_read(address, 64, arid=8 + index % 8)
        expected = answer_data(pcie_base(port) + offset + 0x40 * index, 64)
        bench.check(int(result.resp) == OKAY and result.data == expected,
                    f"port {port} read at {address:#x} answered {result.resp} while port 0 waits for {what}")
        await env.wait_cycles(20)


async def wait_sent(bench, port, kinds, count, cycles=400):
    device = bench.env.devices[port]
    start = bench.env.cycle
    while bench.env.cycle - start < cycles:
        records = [record for record in device.received if record.tlp.fmt_type in kinds]
        if len(records) >= count:
            break
        await RisingEdge(bench.dut.clk)
    await bench.env.wait_cycles(40)
    return [record for record in device.received if record.tlp.fmt_type in kinds]


async def withheld_bench(dut, credits):
    """Port 0 with its credits withheld and posted writes queued, port 1 answering reads."""
    bench = await stall_bench(dut, {0: credits})
    Completer(bench, [1])
    bench.env.devices[0].withhold = True
    bench.ledger.contain(0, STALL_EDGE_UNKNOWN)
    bench.start_writes(0, size=128, in_flight=2)
    return bench


async def check_stall_beside_reads(bench, sent, offset, grant, credits, reads=()):
    """Port 0 must stall out from its last grant while the reads of port 1 are answered, then release."""
    env = bench.env
    other = cocotb.start_soon(other_port_reads(bench, 1, offset, 12, credits))
    last = max((record.cycle for record in sent), default=env.cycle)
    elapsed = await wait_contained(bench, 0, last, 4 * STALL_CYCLES)
    check_stall_time(bench, 0, elapsed, grant)
    await other
    await bench.stop_writes()
    for task in reads:
        await task
    env.devices[0].release_credits()
    await bench.quiet()
    bench.check((await bench.status(1))["CONTAINED"] == 0, "port 1 contained by the stall of port 0")
    await bench.release(0)


# Non-posted credits withheld while posted credits flow
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_nonposted_stall(dut):
    bench = await withheld_bench(dut, {"np": (4, 0)})
    env = bench.env
    reads = [cocotb.start_soon(env.host_read(axi_base(0) + 0x1000 * index, 32, arid=index)) for index in range(8)]
    sent = await wait_sent(bench, 0, MEMORY_READS, 4)
    bench.check(len(sent) == 4, f"port 0 sent {len(sent)} MRds on 4 NP header credits")

    # Reads of the other port are answered while port 0 waits
    await check_stall_beside_reads(bench, sent, 0x2000, "non-posted", "NP credits", reads)
    bench.finish()


# Completion credits withheld while posted credits flow
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_completion_stall(dut):
    bench = await withheld_bench(dut, {"cpl": (2, 0)})
    env = bench.env
    for index in range(6):
        env.rx[0].send(make_mrd(dma_base(0) + index * 0x100, 4, tag=index))
    completions = await wait_sent(bench, 0, {TlpType.CPL_DATA}, 2)
    bench.check(len(completions) == 2, f"port 0 sent {len(completions)} CplD on 2 completion header credits")
    await check_stall_beside_reads(bench, completions, 0x3000, "completion", "completion credits")
    bench.finish()


# All eight ports carry host and DMA traffic at once, counters against the model
@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_eight_port_smoke(dut):
    bench = ContainBench(dut, hold=4000)
    env = bench.env
    await bench.start()
    env.model.clear_counts()
    rng = bench.rng

    # Host writes to every port, fenced by a barrier per port
    tasks = []
    for index in range(400):
        port = index % env.num_ports
        line = rng.randrange(4) if rng.random() < 0.7 else rng.randrange(0x400)
        address = axi_base(port) + line * 0x40 + rng.randrange(16) * 4
        size = rng.choice([2, 5])
        length = 4 if size == 2 else 32 - (address % 32)
        tasks.append(env.host_write_nowait(address, rng.randbytes(length), awid=rng.randrange(16), size=size))
    for port in bench.ports:
        tasks.append(env.host_write_nowait(axi_base(port) + 0x20000, rng.randbytes(4), awid=port, cache=0b0010))

    # DMA writes on every port at the same time
    inbound = []
    for index in range(24):
        port = index % env.num_ports
        tlp = make_mwr(rng, dma_base(port) + index * 0x200, 16)
        env.rx[port].send(tlp)
        inbound.append((port, tlp))
    for task in tasks:
        await task
    await env.drain()
    await bench.quiet()
    env.finish()

    for port, tlp in inbound:
        bench.check(env.dma[port].read(tlp.address, 64) == bytes(tlp.data),
                    f"port {port}: DMA write at {tlp.address:#x} not in host memory")
    for port in bench.ports:
        sent = sum(1 for record in env.devices[port].received if record.tlp.fmt_type in MEMORY_WRITES)
        seen = await env.reg_read("CNT_MWR_TLP", port)
        bench.check(seen == sent and env.model.count_matches(port, "mwr_tlp", seen),
                    f"port {port} CNT_MWR_TLP {seen}, device received {sent}, model "
                    f"{env.model.count_text(port, 'mwr_tlp')}")
        merged = await env.reg_read("CNT_MERGE", port)
        bench.check(env.model.count_matches(port, "merge", merged),
                    f"port {port} CNT_MERGE {merged}, model {env.model.count_text(port, 'merge')}")
        errors = await env.reg_read("ERR_STATUS", port)
        bench.check(errors == 0, f"port {port} ERR_STATUS {errors:#06x} after clean traffic")
        log.info("port %d: %d MWr TLPs, %d merges", port, seen, merged)
    bench.finish()


class StartLog:
    """Every TLP start on one transmit stream, with the cycle in which its first beat was offered."""

    def __init__(self, env, port):
        self.env = env
        self.valid, self.ready, self.sop = port_signals(env.dut, port, "tx", "valid", "ready", "sop")
        self.offered = None
        self.starts = []
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        if self.env.in_reset:
            self.offered = None
            return
        if not int(self.valid.value):
            return
        if self.offered is None:
            self.offered = cycle
        if int(self.ready.value):
            if int(self.sop.value):
                self.starts.append((self.offered, cycle))
            self.offered = None

    def latest_after(self, trigger, until):
        """Latest cycle after the trigger in which a TLP start was offered, counted from the trigger."""
        delays = [offered - trigger for offered, _ in self.starts if trigger < offered <= until]
        return max(delays, default=None)


def failing_completion(kind, request):
    """A single-beat completion of the host MRd that fails the completion check named by kind."""
    if kind in ("UR", "CA", "CRS"):
        return make_completion(request, b"", CplStatus[kind])
    completion = make_completion(request, answer_data(request.address, 4 * request.length))
    if kind == "poisoned":
        completion.ep = True
    else:
        completion.tag = request.tag ^ 0x80
    return completion


COMPLETION_ERROR_CODES = {"unexpected": 7, "poisoned": 8, "UR": 9, "CA": 10, "CRS": 11}


# A completion error selected in ERR_TRIGGER stops TLP starts from the fourth cycle after the completion's beat
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_completion_error_start_bound(dut):
    bench = ContainBench(dut)
    env = bench.env
    await bench.start()
    await env.reg_write("CPL_TIMEOUT", 4000)
    port = 0
    starts = StartLog(env, port)
    valid, ready, eop = port_signals(dut, port, "rx", "valid", "ready", "eop")
    figures = {}

    for round_number, (kind, code) in enumerate(COMPLETION_ERROR_CODES.items()):
        await env.reg_write("ERR_TRIGGER", TRIGGER_RESET | 1 << code, port)
        await bench.clear_errors([port])
        bench.start_writes(port, size=256, in_flight=6)
        bench.check(await bench.wait_tlps(port, 8), f"{kind}: no TLPs before the completion")

        # Answer the host read with the failing completion, and take its end beat as the trigger
        trigger = []
        requests = []

        def answer(_, record):
            if record.tlp.fmt_type in MEMORY_READS and not requests:
                requests.append(record.tlp)
                env.rx[port].send(failing_completion(kind, record.tlp), start=0)

        def end_beat(cycle):
            if requests and not trigger and int(valid.value) and int(ready.value) and int(eop.value):
                trigger.append(cycle)
                bench.triggered(port, cycle, f"{kind} completion")

        env.devices[port].np_listeners.append(answer)
        env.cycle_listeners.append(end_beat)
        result = await env.host_read(axi_base(port) + 0x4000 + 0x100 * round_number, 32, arid=round_number)
        await env.wait_cycles(100)
        env.devices[port].np_listeners.remove(answer)
        env.cycle_listeners.remove(end_beat)
        bench.check(int(result.resp) == SLVERR, f"{kind}: host read answered {result.resp}, expected SLVERR")
        if not bench.check(trigger, f"{kind}: the completion never ended on the receive stream"):
            await bench.stop_writes()
            break

        latest = starts.latest_after(trigger[0], env.cycle)
        figures[kind] = latest
        log.info("%s completion (code %d): latest TLP start %s cycles after its beat, none allowed from cycle %d",
                 kind, code, "none" if latest is None else latest, START_BOUND)
        bench.check(latest is None or latest < START_BOUND,
                    f"{kind} completion: a TLP started {latest} cycles after its beat, none allowed from cycle "
                    f"{START_BOUND}")
        status = await bench.status(port)
        bench.check(status["CONTAINED"] == 1, f"{kind}: not contained with ERR_TRIGGER bit {code} set, {status}")
        errors = await env.reg_read("ERR_STATUS", port)
        bench.check(errors >> code & 1, f"{kind}: ERR_STATUS {errors:#06x} without bit {code}")
        await bench.stop_writes()
        await bench.quiet()
        await bench.release(port)
    await env.reg_write("ERR_TRIGGER", TRIGGER_RESET, port)
    log.info("latest TLP start after the completion's beat: %s", figures)
    bench.check(len(figures) == len(COMPLETION_ERROR_CODES), f"measured {len(figures)} of "
                                                             f"{len(COMPLETION_ERROR_CODES)} completion errors")
    await bench.check_writes_land(port)
    bench.finish()


class WBeats:
    """Every W handshake on one DMA master, with the cycle in which the beat was first offered and its strobes, and
    the cycle of the first BRESP error since error_b was last cleared."""

    def __init__(self, env, port):
        self.env = env
        prefix = f"p{port}_m_axi_"
        self.signals = {name: getattr(env.dut, prefix + name) for name in
                        ("wvalid", "wready", "wstrb", "bvalid", "bready", "bresp")}
        self.offered = None
        self.beats = []
        self.error_b = None
        env.cycle_listeners.append(self.sample)

    def value(self, name):
        return int(self.signals[name].value)

    def sample(self, cycle):
        if self.env.in_reset:
            self.offered = None
            return
        if self.error_b is None and self.value("bvalid") and self.value("bready") and self.value("bresp"):
            self.error_b = cycle
        if not self.value("wvalid"):
            self.offered = None
            return
        if self.offered is None:
            self.offered = cycle
        if self.value("wready"):
            self.beats.append((self.offered, cycle, self.value("wstrb")))
            self.offered = None


class RxEndCount:
    """Cycle of every TLP end accepted on one receive stream."""

    def __init__(self, env, port):
        self.env = env
        self.valid, self.ready, self.eop = port_signals(env.dut, port, "rx", "valid", "ready", "eop")
        self.ends = []
        self.callbacks = {}
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        if self.env.in_reset:
            return
        if int(self.valid.value) and int(self.ready.value) and int(self.eop.value):
            callback = self.callbacks.pop(len(self.ends), None)
            self.ends.append(cycle)
            if callback:
                callback(cycle)


async def inbound_writes(bench, port, stop, depth=3):
    """Keep a few 128-byte MWrs queued on the receive stream until stop is set."""
    env = bench.env
    index = 0
    while not stop:
        driver = env.rx[port]
        if len(driver.packer.beats) < 4 * depth:
            driver.send(make_mwr(bench.rng, dma_base(port) + 0x80 * (index % 512), 32), start=0)
            index += 1
        await RisingEdge(bench.dut.clk)


# A completion error selected in ERR_TRIGGER zeroes the strobes of every DMA W beat offered from the next cycle on
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_completion_error_dma_strobes(dut):
    bench = ContainBench(dut)
    env = bench.env
    await bench.start()
    await env.reg_write("CPL_TIMEOUT", 4000)
    port = 0
    beats = WBeats(env, port)
    ends = RxEndCount(env, port)
    ram = env.dma[port]
    ram.write_if.w_channel.set_pause_generator(pause_pattern(bench.rng, 0.4, 3))
    reached = 0

    for round_number, (kind, code) in enumerate(COMPLETION_ERROR_CODES.items()):
        await env.reg_write("ERR_TRIGGER", TRIGGER_RESET | 1 << code, port)
        await bench.clear_errors([port])
        stop = []
        writer = cocotb.start_soon(inbound_writes(bench, port, stop))
        await env.wait_cycles(60)

        # Queue the failing completion between inbound writes, and take its end beat as the trigger
        trigger = []

        def answer(_, record):
            if record.tlp.fmt_type in MEMORY_READS and not trigger and len(ends.callbacks) == 0:
                driver = env.rx[port]
                ends.callbacks[len(driver.sent)] = lambda cycle: (trigger.append(cycle),
                                                                  bench.triggered(port, cycle, f"{kind} completion"))
                driver.send(failing_completion(kind, record.tlp), start=0)

        env.devices[port].np_listeners.append(answer)
        result = await env.host_read(axi_base(port) + 0x4000 + 0x100 * round_number, 32, arid=round_number)
        await env.wait_cycles(100)
        stop.append(True)
        await writer
        env.devices[port].np_listeners.remove(answer)
        ends.callbacks.clear()
        bench.check(int(result.resp) == SLVERR, f"{kind}: host read answered {result.resp}, expected SLVERR")
        if not bench.check(trigger, f"{kind}: the completion never ended on the receive stream"):
            break

        # Strobes only on beats offered up to the trigger cycle itself
        late = [(offered - trigger[0], strobe) for offered, _, strobe in beats.beats if offered > trigger[0]]
        strobed = [(delay, strobe) for delay, strobe in late if strobe]
        around = sum(1 for offered, _, _ in beats.beats if abs(offered - trigger[0]) <= 4)
        reached += bool(late)
        log.info("%s completion: %d W beats offered after its beat, %d of them with strobes (first at %s cycles), "
                 "%d beats within 4 cycles of it", kind, len(late), len(strobed),
                 strobed[0][0] if strobed else "none", around)
        bench.check(not strobed, f"{kind} completion: W beat offered {strobed[0][0] if strobed else 0} cycles after "
                                 f"its beat with strobes {strobed[0][1] if strobed else 0:#x}")
        ram.write_if.w_channel.set_pause_generator(None)
        ram.write_if.w_channel.pause = False
        await bench.quiet()
        await bench.release(port)
        beats.beats.clear()
        ram.write_if.w_channel.set_pause_generator(pause_pattern(bench.rng, 0.4, 3))
    ram.write_if.w_channel.set_pause_generator(None)
    ram.write_if.w_channel.pause = False
    await env.reg_write("ERR_TRIGGER", TRIGGER_RESET, port)
    bench.check(reached == len(COMPLETION_ERROR_CODES), f"only {reached} of {len(COMPLETION_ERROR_CODES)} rounds "
                                                        "had W beats offered after the trigger")
    bench.finish()
