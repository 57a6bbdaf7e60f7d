# System test of all traffic at once

import json
import logging
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, Lock, RisingEdge
from cocotb_coverage.coverage import CoverPoint, coverage_db
from cocotbext.axi import AxiResp
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_device import CREDIT_TYPES, MEMORY_READS, MEMORY_WRITES, Answer, credit_type  # noqa: E402
from odr_env import OdrEnv, pause_pattern, seed_from_env  # noqa: E402
from odr_inbound_model import InboundModel, axi_reads, completion_boundary, dma_completions  # noqa: E402
from odr_model import CONTAIN_DECODE_CYCLES, ReadModel  # noqa: E402
from odr_rx_driver import Message  # noqa: E402
from odr_tlp import memory_write  # noqa: E402
from odr_watch import port_signals  # noqa: E402
from test_contain import START_BOUND, ApbWatch, TxWatch, WBeats, check_credit_state  # noqa: E402

log = logging.getLogger("cocotb.odr.system")

TIMEOUT_US = 1500
MAX_LOGGED_ERRORS = 40

WINDOW_LOG2 = 24
HOST_SPAN = 0x10000
DOORBELL_OFFSET = 0x8000
DOORBELL_STRIDE_LOG2 = 3
DOORBELL_COUNT = 16
DOORBELL_SPAN = DOORBELL_COUNT << DOORBELL_STRIDE_LOG2
HOT_DOORBELLS = 4
BARRIER_CACHE = 0b0010
DECODE_MISS = 0x10_0000_0000

DMA_SPAN = 0x10000
MSI_BASE = 0xFEE0_0000
MSI_MASK = 0xFFFF_FFFF_FFFF_F000
PARTNER_ID = 0x0800

# Timers run on a tick of 8 cycles, so a completion timeout takes 1600 cycles and a stall 2000
TICK_CYCLES = 8
CPL_TIMEOUT_US = 200
STALL_TIMEOUT_US = 250
STALL_CYCLES = TICK_CYCLES * STALL_TIMEOUT_US

# Two ticks of rounding, the credit update path and the CONTAIN_STATUS poll
STALL_SLACK = 2 * TICK_CYCLES + 32

# Bounds of a write's entry into its buffer after the W handshake, and of a line's commit after its deadline
WRITE_ENTRY_CYCLES = 8
COMMIT_CYCLES = 8

# Starvation and completion holds stay well inside the stall limit and the completion timeout
STARVE_CYCLES = (100, 500)
TAG_HOLD_CYCLES = 400

# Values kept per host byte address that a new write to it avoids
RECENT_VALUES = 8

# Beats of a narrow host burst, so that a byte-wide burst does not hold the W channel for long
MAX_BEATS = 8

ALL_CODES = 0xFFFF
LOG_VALID = 1 << 31
LOG_CODE_MASK = 0xF
DRAIN_CYCLES = 6000
END_CYCLES = 8000

ERROR_NAMES = ["malformed", "fatal_message", "nonfatal_message", "cor_message", "axi_error", "stall",
               "completion_timeout", "unexpected_completion", "poisoned", "ur_completion", "ca_completion",
               "crs_completion", "unsupported_request", "software_trigger", "link_down", "other_message"]
CONTAINING = {0, 1, 4, 5, 13, 14}
MSG_CODES = {1: 0x33, 2: 0x31, 3: 0x30, 15: 0x18}
STATUS_ANSWERS = {9: "UR", 10: "CA", 11: "CRS"}

TRAFFIC_BINS = ["host_write", "doorbell", "host_read", "config", "dma_write", "dma_read", "msi", "tx_tlp"]
HOST_KINDS = ["write", "full_cover", "partial", "several", "barrier", "read", "config_read", "config_write",
              "decode_miss"]
INBOUND_KINDS = ["dma_write", "dma_read", "zero_length_read", "msi", "dropped"]
TAG_BINS = ["0-15", "16-47", "48-63", "64"]


def axi_base(port):
    return 0x4000_0000 + (port << WINDOW_LOG2)


def pcie_base(port):
    # Odd ports sit above 4 GB so that both header sizes are sent
    return (0x20_0000_0000 if port % 2 else 0x9000_0000) + (port << WINDOW_LOG2)


def config_base(port):
    return 0x7000_0000 + (port << 20)


def doorbell_address(port, number):
    return axi_base(port) + DOORBELL_OFFSET + (number << DOORBELL_STRIDE_LOG2)


def dma_read_base(port):
    return 0x1_0000_0000 + (port << WINDOW_LOG2)


def dma_write_base(port):
    return 0x1_0080_0000 + (port << WINDOW_LOG2)


# Cover points
@CoverPoint("system.contain.traffic", xf=lambda kind: kind, bins=TRAFFIC_BINS)
def sample_contain_traffic(kind):
    pass


@CoverPoint("system.error.type", xf=lambda code: ERROR_NAMES[code], bins=ERROR_NAMES)
def sample_error(code):
    pass


@CoverPoint("system.starve.type", xf=lambda kind: kind, bins=list(CREDIT_TYPES))
def sample_starve(kind):
    pass


@CoverPoint("system.supersede.backpressure", xf=lambda state: state, bins=["tx_ready_low", "posted_starved",
                                                                           "free"])
def sample_supersede(state):
    pass


@CoverPoint("system.tags.in_use", xf=lambda level: level, bins=TAG_BINS)
def sample_tags(level):
    pass


@CoverPoint("system.host.kind", xf=lambda kind: kind, bins=HOST_KINDS)
def sample_host(kind):
    pass


@CoverPoint("system.inbound.kind", xf=lambda kind: kind, bins=INBOUND_KINDS)
def sample_inbound(kind):
    pass


def report_coverage():
    bins = {}
    for name in sorted(coverage_db):
        item = coverage_db[name]
        if name.startswith("system.") and name.count(".") == 2:
            log.info("  %-30s %3d of %3d bins  %5.1f %%", name, item.coverage, item.size, item.cover_percentage)
            bins[name] = {repr(key): hits for key, hits in item.detailed_coverage.items()}
    Path("coverage.json").write_text(json.dumps(bins, indent=1))


# Received TLP builders
def make_mwr(rng, address, length, first_be=0xF, last_be=0xF, ep=False):
    return memory_write(rng, address, length, PARTNER_ID, first_be, last_be, ep=ep)


def make_mrd(address, count, tag):
    tlp = Tlp()
    tlp.set_addr_be(address, count)
    tlp.fmt_type = TlpType.MEM_READ_64 if address >> 32 else TlpType.MEM_READ
    tlp.requester_id = PcieId.from_int(PARTNER_ID)
    tlp.tag = tag
    return tlp


def make_io_read(tag):
    tlp = Tlp()
    tlp.fmt_type = TlpType.IO_READ
    tlp.requester_id = PcieId.from_int(PARTNER_ID)
    tlp.tag = tag
    tlp.length = 1
    tlp.first_be = 0xF
    tlp.address = 0x10
    return tlp


def make_stray_completion(rng, requester_id, tag):
    tlp = Tlp()
    tlp.fmt_type = TlpType.CPL_DATA
    tlp.completer_id = PcieId.from_int(PARTNER_ID)
    tlp.requester_id = PcieId.from_int(requester_id)
    tlp.tag = tag
    tlp.status = CplStatus.SC
    tlp.byte_count = 4
    tlp.length = 1
    tlp.data = bytearray(rng.randbytes(4))
    return tlp


def random_be(rng, length):
    if length == 1:
        return rng.choice([0x1, 0x3, 0x6, 0xF, 0xC, 0x8, 0xF]), 0
    return rng.choice([0xF, 0xE, 0xC, 0x8, 0xF]), rng.choice([0xF, 0x7, 0x3, 0x1, 0xF])


class RxEnds:
    """Count TLP ends on one receive stream and call back at the end of a chosen TLP."""

    def __init__(self, env, port):
        self.env = env
        self.valid, self.ready, self.eop = port_signals(env.dut, port, "rx", "valid", "ready", "eop")
        self.ends = 0
        self.callbacks = {}
        env.cycle_listeners.append(self.sample)

    def at_end(self, index, callback):
        self.callbacks[index] = callback

    def sample(self, cycle):
        if self.env.in_reset:
            return
        if int(self.valid.value) and int(self.ready.value) and int(self.eop.value):
            callback = self.callbacks.pop(self.ends, None)
            self.ends += 1
            if callback:
                callback(cycle)


class DmaMaster:
    """DMA master of one port against the inbound model: AW and W of every write, AR after its fence."""

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        names = ("awvalid awready awaddr awlen awsize awburst awid wvalid wready wdata wstrb wlast bvalid bready "
                 "bresp arvalid arready araddr arlen arsize arburst arid")
        self.signals = {name: getattr(bench.dut, f"p{port}_m_axi_{name}") for name in names.split()}
        self.writes = deque()
        self.active = deque()
        self.early = deque()
        self.reads = []
        self.b_cycles = []
        self.aw_count = 0
        self.trigger = None
        self.offered = None
        self.on_error_b = None
        bench.env.cycle_listeners.append(self.sample)

    def error(self, text):
        self.bench.error(f"port {self.port} DMA: {text}")

    def value(self, name):
        return int(self.signals[name].value)

    def expect_write(self, write):
        write.lenient = False
        self.writes.append(write)

    def expect_read(self, tlp, writes_before, msi_before, label):
        for start, stop in axi_reads(tlp):
            self.reads.append(dict(start=start, stop=stop, writes=writes_before, msi=msi_before, label=label,
                                   optional=False))

    def contain(self, cycle):
        self.trigger = cycle
        for write in self.writes:
            write.lenient = True
        for entry in self.active:
            if entry[0] is not None:
                entry[0].lenient = True
        for read in self.reads:
            read["optional"] = True

    def release(self):
        self.trigger = None
        self.writes = deque(write for write in self.writes if not write.lenient)
        self.reads = [read for read in self.reads if not read["optional"]]

    def owed(self):
        return [write for write in self.writes if not write.lenient] + \
            [read for read in self.reads if not read["optional"]]

    def busy(self):
        return bool(self.owed()) or bool(self.active) or self.aw_count != len(self.b_cycles)

    def sample(self, cycle):
        if self.bench.env.in_reset:
            return
        if self.value("bvalid") and self.value("bready"):
            self.b_cycles.append(cycle)
            if self.value("bresp") and self.on_error_b:
                callback, self.on_error_b = self.on_error_b, None
                callback(cycle)
        if self.value("awvalid") and self.value("awready"):
            self._aw(cycle)
        if self.value("wvalid"):
            if self.offered is None:
                self.offered = cycle
            if self.value("wready"):
                beat = (self.value("wdata"), self.value("wstrb"), self.value("wlast"), self.offered, cycle)
                self.offered = None
                if self.active:
                    self._beat(*beat)
                else:
                    self.early.append(beat)
        if self.value("arvalid") and self.value("arready"):
            self._ar(cycle)

    def _aw(self, cycle):
        address = self.value("awaddr")
        awlen = self.value("awlen")
        self.aw_count += 1
        match = next((index for index, write in enumerate(list(self.writes)[:16]) if write.addr == address), None)
        if match is None:
            self.error(f"cycle {cycle}: AW addr {address:#x} len {awlen} matches no received MWr")
            self.active.append([None, 0, awlen])
        else:
            for _ in range(match):
                skipped = self.writes.popleft()
                if not skipped.lenient:
                    self.error(f"{skipped.label}: no AXI write before the next one")
            write = self.writes.popleft()
            seen = (address, awlen, self.value("awsize"), self.value("awburst"), self.value("awid"))
            want = (write.addr, write.awlen, write.awsize, write.awburst, write.awid)
            if seen != want:
                self.error(f"{write.label}: AW {seen}, expected {want}")
            self.active.append([write, 0, awlen])
        while self.early and self.active:
            self._beat(*self.early.popleft())

    def _beat(self, data, strobe, last, offered, cycle):
        write, beat, awlen = self.active[0]
        self.active[0][1] += 1
        if self.trigger is not None and offered > self.trigger and strobe:
            self.error(f"cycle {cycle}: W beat offered {offered - self.trigger} cycles after the trigger with "
                       f"strobes {strobe:#x}")
        if write is not None and beat < len(write.strobes):
            expected = write.strobes[beat]
            if strobe != expected and not (write.lenient and strobe == 0):
                self.error(f"{write.label}: beat {beat} WSTRB {strobe:#010x}, expected {expected:#010x}")
            lanes = data.to_bytes(32, "little")
            wrong = [lane for lane in range(32) if strobe >> lane & 1 and lanes[lane] != write.data[beat][lane]]
            if wrong:
                self.error(f"{write.label}: beat {beat} data differs on lanes {wrong[:8]}")
        elif write is not None:
            self.error(f"{write.label}: beat {beat} past the end of the write")
        if bool(last) != (beat == awlen):
            self.error(f"cycle {cycle}: WLAST {last} on beat {beat} of AWLEN {awlen}")
        if last or beat >= awlen:
            self.active.popleft()

    def _ar(self, cycle):
        address = self.value("araddr")
        arlen = self.value("arlen")
        if (self.value("arid"), self.value("arsize"), self.value("arburst")) != (0, 5, 1):
            self.error(f"cycle {cycle}: AR {address:#x} with ID, size and burst {self.value('arid')}, "
                       f"{self.value('arsize')}, {self.value('arburst')}")
        match = next((read for read in self.reads if read["start"] & ~0x1F == address & ~0x1F
                      and ((read["stop"] - 1) >> 5) - (read["start"] >> 5) == arlen), None)
        if match is None:
            self.error(f"cycle {cycle}: AR {address:#x} len {arlen} matches no received MRd")
            return
        self.reads.remove(match)
        if len(self.b_cycles) < match["writes"]:
            self.error(f"cycle {cycle}: {match['label']} AR with {len(self.b_cycles)} BRESPs, "
                       f"{match['writes']} earlier writes")
        accepted = len(self.bench.msi.accepted[self.port])
        if accepted < match["msi"]:
            self.error(f"cycle {cycle}: {match['label']} AR with {accepted} MSI-X writes accepted, "
                       f"{match['msi']} received before it")


class MsiPort:
    """Interrupt messages against the MSI-X writes received, with msi_ready drawn at random."""

    def __init__(self, bench):
        self.bench = bench
        self.dut = bench.dut
        self.expected = [deque() for _ in bench.ports]
        self.accepted = [[] for _ in bench.ports]
        self.ready_probability = 0.7
        self.rng = random.Random(bench.env.seed * 7 + 3)
        self.offered = False
        bench.env.cycle_listeners.append(self.sample)

    def expect(self, port, tlp, writes_before, label):
        data = int.from_bytes(bytes(tlp.data[:4]), "little")
        self.expected[port].append(dict(addr=tlp.address, data=data, writes=writes_before, label=label,
                                        optional=False))

    def contain(self, port):
        for entry in self.expected[port]:
            entry["optional"] = True

    def release(self, port):
        self.expected[port] = deque(entry for entry in self.expected[port] if not entry["optional"])

    def owed(self, port):
        return [entry for entry in self.expected[port] if not entry["optional"]]

    def sample(self, cycle):
        if self.bench.env.in_reset:
            return
        if int(self.dut.msi_valid.value):
            port = int(self.dut.msi_port.value)
            seen = (int(self.dut.msi_addr.value), int(self.dut.msi_data.value))
            queue = self.expected[port] if port < len(self.expected) else deque()
            while queue and queue[0]["optional"] and (queue[0]["addr"], queue[0]["data"]) != seen:
                queue.popleft()
            if not queue:
                self.bench.error(f"cycle {cycle}: MSI-X {seen[0]:#x} {seen[1]:#x} on port {port} matches no "
                                 "received MSI-X write")
            else:
                head = queue[0]
                bresps = len(self.bench.dma[port].b_cycles)
                if not self.offered and bresps < head["writes"]:
                    self.bench.error(f"cycle {cycle}: {head['label']} offered with {bresps} BRESPs, "
                                     f"{head['writes']} earlier writes")
                self.offered = True
                if (head["addr"], head["data"]) != seen:
                    self.bench.error(f"cycle {cycle}: {head['label']} seen as {seen[0]:#x} {seen[1]:#x}")
                if int(self.dut.msi_ready.value):
                    queue.popleft()
                    self.accepted[port].append(cycle)
                    self.offered = False
        self.dut.msi_ready.value = int(self.rng.random() < self.ready_probability)


class CompletionPort:
    """Every completion of a DMA read or UR request against the inbound model."""

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        self.pending = {}
        self.received = 0
        bench.env.devices[port].np_listeners.append(self.record)

    def expect(self, tlp, completions, label, kind="read"):
        if tlp.tag in self.pending and not self.pending[tlp.tag]["optional"]:
            self.bench.error(f"port {self.port}: tag {tlp.tag} reused while {self.pending[tlp.tag]['label']} waits")
        self.pending[tlp.tag] = dict(completions=list(completions), label=label, kind=kind, optional=False)

    def contain(self):
        for state in self.pending.values():
            state["optional"] = True

    def release(self):
        self.pending = {tag: state for tag, state in self.pending.items() if not state["optional"]}

    def owed(self):
        return [state for state in self.pending.values() if not state["optional"]]

    def record(self, port, record):
        cpl = record.tlp
        if cpl.fmt_type not in (TlpType.CPL, TlpType.CPL_DATA):
            return
        self.received += 1
        state = self.pending.get(cpl.tag)
        where = f"port {port} cycle {record.cycle}"
        if state is None:
            self.bench.error(f"{where}: completion with tag {cpl.tag} matches no received request")
            return
        label = state["label"]
        completer = self.bench.env.model.settings[port].requester_id
        if int(cpl.completer_id) != completer or int(cpl.requester_id) != PARTNER_ID:
            self.bench.error(f"{where}: {label}: completer ID {int(cpl.completer_id):#06x} requester ID "
                             f"{int(cpl.requester_id):#06x}")
        if state["kind"] == "ur":
            if cpl.fmt_type != TlpType.CPL or cpl.status != CplStatus.UR or cpl.byte_count != 4:
                self.bench.error(f"{where}: {label}: {cpl.fmt_type.name} {cpl.status.name} byte count "
                                 f"{cpl.byte_count}, expected a UR completion of byte count 4")
            del self.pending[cpl.tag]
            return
        if not state["completions"]:
            self.bench.error(f"{where}: {label}: completion past the last one expected")
            return
        expected = state["completions"].pop(0)
        if cpl.fmt_type != TlpType.CPL_DATA or cpl.status != CplStatus.SC:
            self.bench.error(f"{where}: {label}: {cpl.fmt_type.name} {cpl.status.name}, expected CplD")
        seen = (cpl.byte_count, cpl.lower_address, cpl.length)
        want = (expected.byte_count, expected.lower_address, expected.length)
        if seen != want:
            self.bench.error(f"{where}: {label}: CplD (byte count, lower address, length) {seen}, expected {want}")
        elif expected.data is not None:
            skip = expected.lower_address & 3
            if bytes(cpl.data[skip:skip + expected.size]) != expected.data:
                self.bench.error(f"{where}: {label}: CplD data differs")
        if not state["completions"]:
            del self.pending[cpl.tag]


class CompleterTap:
    """Stand between a device and its receive driver to note what each completion was received behind."""

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        self.driver = bench.env.rx[port]

    def send(self, tlp, *args, **kwargs):
        bench = self.bench
        port = self.port
        bench.behind[id(tlp)] = (bench.epoch[port], bench.writes_sent[port], bench.msi_sent[port])
        return self.driver.send(tlp, *args, **kwargs)


async def combining_port(dut, seed_offset, credits=None, rx=False):
    """Bring up port 0 with a combining window, its posted credits and receive drivers as asked for."""
    env = OdrEnv(dut, seed_from_env() + seed_offset)
    if credits:
        env.set_credits(0, "p", *credits)
    await env.start()
    if rx:
        env.attach_rx_drivers(gap=0.0, start=0)
    await env.setup_port(0)
    await env.setup_memory_window(0, axi_base(0), pcie_base(0), WINDOW_LOG2, combine=True)
    return env


def fail_next_b(ram):
    """Answer the next B of a DMA master with SLVERR, then put the channel back."""
    channel = ram.write_if.b_channel
    send = channel.send

    async def failing_send(beat):
        beat.bresp = AxiResp.SLVERR
        channel.send = send
        await send(beat)

    channel.send = failing_send


async def arm_and_release(env):
    """Wait up to 200 reads for DRAINED on port 0, then write ARM and RELEASE."""
    for _ in range(200):
        if (await env.reg_read_fields("CONTAIN_STATUS", 0))["DRAINED"]:
            break
    await env.reg_write_fields("CONTAIN_CTRL", 0, ARM=1)
    await env.reg_write_fields("CONTAIN_CTRL", 0, RELEASE=1)
    await ClockCycles(env.dut.clk, 4)


class SystemBench:
    def __init__(self, dut):
        self.dut = dut
        self.env = OdrEnv(dut, seed_from_env() + 977)
        env = self.env
        self.rng = env.rng
        self.ports = list(range(env.num_ports))
        self.error_ports = [1] if env.num_ports == 2 else [1, 4, 6]
        self.clean_ports = [port for port in self.ports if port not in self.error_ports]
        self.failures = []
        self.stop = False
        self.paused = set()
        self.inbound_paused = set()
        self.contained = {}
        self.in_episode = set()
        self.starving = {}
        self.epoch = [0] * len(self.ports)
        self.writes_sent = [0] * len(self.ports)
        self.msi_sent = [0] * len(self.ports)
        self.behind = {}
        self.r_beats = {}
        self.plans = [[] for _ in self.ports]
        self.image = [{} for _ in self.ports]
        self.tags = [0] * len(self.ports)
        self.counts = {"host": {}, "inbound": {}, "episodes": {}, "checked_order": 0}
        self.all_ones = env.seed % 3 == 1
        self.pending_trigger = {}
        self.suspect_inbound = set()
        self.recent = {}
        self.lane_ports = {}
        self.apb_lock = Lock()
        self.stall_load = {}
        self.releasing = set()
        self.supersedes = {}
        self.sent_log = [[] for _ in self.ports]
        self.port_writes = [[] for _ in self.ports]
        env.monitor.aw_listeners.append(self.record_write)

    def record_write(self, *channel):
        # Take the write that the model has just opened, because this listener runs after the model's
        write = self.env.model.writes_waiting_w[-1]
        if write.port is not None and write.kind == "memory":
            self.port_writes[write.port].append(write)

    def error(self, text):
        if len(self.failures) < MAX_LOGGED_ERRORS:
            log.error("%s", text)
        self.failures.append(text)

    # Register access, one at a time because the APB master pairs concurrent reads with the wrong answers
    async def reg_read(self, name, port=None):
        async with self.apb_lock:
            return await self.env.reg_read(name, port)

    async def reg_read_fields(self, name, port=None):
        return self.env.regs.decode(name, await self.reg_read(name, port), port)

    async def reg_write(self, name, value, port=None):
        async with self.apb_lock:
            await self.env.reg_write(name, value, port)

    async def reg_write_fields(self, name, port=None, **fields):
        await self.reg_write(name, self.env.regs.encode(name, port, **fields), port)

    async def reg_write_address(self, name_prefix, address, port=None):
        await self.reg_write(name_prefix + "_LO", address & 0xFFFFFFFF, port)
        await self.reg_write(name_prefix + "_HI", address >> 32, port)

    def check(self, condition, text):
        if not condition:
            self.error(text)
        return condition

    def count(self, group, kind):
        self.counts[group][kind] = self.counts[group].get(kind, 0) + 1

    # Bring-up
    async def start(self):
        env = self.env
        rng = self.rng
        for port in self.ports:
            env.set_credits(port, "p", rng.choice([0, 8, 16]), rng.choice([0, 64, 128]))
            env.set_credits(port, "np", rng.choice([8, 16, 32]), 0)
            env.set_credits(port, "cpl", rng.choice([0, 16]), rng.choice([0, 256]))
            env.devices[port].return_delay = rng.randint(0, 40)
        await env.start()
        env.attach_rx_drivers(gap=0.05, start="random")
        self.reads = ReadModel(env.model, env.devices).attach(env)
        self.reads.listeners.append(self.read_done)
        env.monitor.r_listeners.insert(0, self.r_beat)
        env.monitor.aw_listeners.append(self.aw_seen)
        env.model.write_listeners.append(self.write_seen)
        self.models = []
        self.boundary = []
        self.rx_ends = [RxEnds(env, port) for port in self.ports]
        self.dma = [DmaMaster(self, port) for port in self.ports]
        self.cpl = [CompletionPort(self, port) for port in self.ports]
        self.msi = MsiPort(self)
        self.tx = [TxWatch(env, port) for port in self.ports]
        ApbWatch(env, self.software_trigger_seen)

        for port in self.ports:
            mps = rng.choice([0, 1, 2])
            rcb128 = rng.randrange(2)
            code = rng.randrange(4)
            await env.setup_port(port, mps=mps, rcb128=rcb128, cpl_boundary=code)
            combine = not (env.num_ports > 2 and port in (2, 5)) and not (port == 1 and env.seed % 2)
            await env.setup_memory_window(port, axi_base(port), pcie_base(port), WINDOW_LOG2, combine=combine)
            await env.setup_config_window(port, config_base(port))
            await env.setup_doorbells(port, axi_base(port) + DOORBELL_OFFSET, DOORBELL_STRIDE_LOG2, DOORBELL_COUNT)
            await env.set_hold(port, rng.choice([16, 64, 256]))
            model = InboundModel(port, mps, MSI_BASE, MSI_MASK)
            self.models.append(model)
            self.boundary.append(completion_boundary(code, rcb128, mps))
            device = env.devices[port]
            device.attach_completer(CompleterTap(self, port))
            device.completer_id = env.model.settings[port].sec_bus << 8
            device.rcb_bytes = 128 if rcb128 else 64
            device.cpl_delay = (2, 80)
            device.reorder = True
            device.split = 0.5
            device.plan = (lambda queue: lambda request: queue.pop(0) if queue else None)(self.plans[port])
            for offset in range(HOST_SPAN):
                device.memory[pcie_base(port) + offset] = rng.randrange(256)
            data = rng.randbytes(DMA_SPAN)
            env.dma[port].write(dma_read_base(port), data)
            for index, value in enumerate(data):
                model.memory[dma_read_base(port) + index] = value
            log.info("port %d: MPS %d, RCB %d, completion boundary %d, combine %s, hold %d, credits %s", port,
                     128 << mps, 128 if rcb128 else 64, self.boundary[port], combine,
                     env.model.settings[port].hold, env.devices[port].initial)

        await self.reg_write_address("MSI_BASE", MSI_BASE)
        await self.reg_write_address("MSI_MASK", MSI_MASK)
        await env.set_error_mode(self.all_ones, msi_enable=True)
        await self.reg_write("TICK_PRESCALE", TICK_CYCLES)
        await self.reg_write("CPL_TIMEOUT", CPL_TIMEOUT_US)
        await self.reg_write("STALL_TIMEOUT", STALL_TIMEOUT_US)
        for port in self.ports:
            for code in range(16):
                await self.reg_write(f"ERR_COUNT{code}", 0, port)
            await self.reg_write("ERR_IRQ_EN", ALL_CODES, port)
            for name in ("CNT_DB_WRITE", "CNT_SUPERSEDE", "CNT_DB_TLP", "CNT_MWR_TLP", "CNT_MERGE", "CNT_NP_REQ"):
                await self.reg_write(name, 0, port)
        env.model.clear_counts()

        # Backpressure on every host and DMA channel
        env.set_tx_ready(0.8, stall_length=4)
        env.set_host_backpressure(w_gap=0.1, b_stall=0.2)
        env.host.read_if.r_channel.set_pause_generator(pause_pattern(rng, 0.2, 3))
        for ram in env.dma:
            for channel in (ram.write_if.aw_channel, ram.write_if.w_channel, ram.write_if.b_channel,
                            ram.read_if.ar_channel, ram.read_if.r_channel):
                channel.set_pause_generator(pause_pattern(random.Random(rng.random()), 0.15, 3))
        log.info("%d ports up, error ports %s, error mode %s", len(self.ports), self.error_ports,
                 "all-ones" if self.all_ones else "SLVERR")

    # Host side
    def host_port(self):
        ports = [port for port in self.ports if port not in self.paused]
        return self.rng.choice(ports) if ports else None

    async def host_lane(self, lane):
        env = self.env
        rng = random.Random(self.rng.random())
        while not self.stop:
            port = self.host_port()
            if port is None:
                await ClockCycles(self.dut.clk, 20)
                continue
            self.lane_ports[lane] = port
            kind = rng.choices(HOST_KINDS, weights=[30, 14, 4, 3, 5, 28, 6, 6, 2])[0]
            sample_host(kind)
            self.count("host", kind)
            awid = rng.randrange(16)
            if kind == "write":
                size = rng.randrange(6)
                offset = rng.randrange(HOST_SPAN)
                length = max(1, min(rng.randint(1, 256), 0x1000 - (offset & 0xFFF), MAX_BEATS << size))

                # Keep plain writes off the doorbells, for the same reason as the partial writes below
                if offset < DOORBELL_OFFSET + DOORBELL_SPAN and offset + length > DOORBELL_OFFSET:
                    offset = DOORBELL_OFFSET + DOORBELL_SPAN
                strobes = None
                if rng.random() < 0.1:
                    strobes = [rng.getrandbits(32) for _ in range(256)]
                await env.host_write(axi_base(port) + offset, self.fresh(rng, axi_base(port) + offset, length),
                                     awid=awid, size=size, strobes=strobes)
            elif kind == "full_cover":
                number = rng.randrange(HOT_DOORBELLS) if rng.random() < 0.7 else rng.randrange(DOORBELL_COUNT)
                address = doorbell_address(port, number)
                await env.host_write(address, self.fresh(rng, address, 4), awid=awid, size=2)
            elif kind == "partial":
                # Send writes that raise the floor as barriers, because the model cannot see the commits of reads
                # and DMA completions and would otherwise place later rings in the partial write's line
                number = rng.randrange(HOT_DOORBELLS)
                width = rng.choice([1, 2])
                lane_offset = rng.randrange(0, 4, width)
                address = doorbell_address(port, number) + lane_offset
                await env.host_write(address, self.fresh(rng, address, width), awid=awid, size=width.bit_length() - 1,
                                     cache=BARRIER_CACHE)
            elif kind == "several":
                address = doorbell_address(port, 2 * rng.randrange(HOT_DOORBELLS // 2))
                await env.host_write(address, self.fresh(rng, address, 16), awid=awid, size=4, cache=BARRIER_CACHE)
            elif kind == "barrier":
                address = axi_base(port) + (rng.randrange(HOST_SPAN) & ~3)
                await env.host_write(address, self.fresh(rng, address, 4), awid=awid, size=2, cache=BARRIER_CACHE)
            elif kind == "read":
                size = rng.randrange(6)
                offset = rng.randrange(HOST_SPAN)
                length = max(1, min(rng.randint(1, 512), 0x1000 - (offset & 0xFFF), 2 * MAX_BEATS << size))
                await env.host.read(axi_base(port) + offset, length, arid=awid, size=size)
            elif kind in ("config_read", "config_write"):
                device = 0 if rng.random() < 0.9 else rng.randrange(1, 32)
                address = config_base(port) + (device << 15 | rng.randrange(8) << 12 | rng.randrange(1024) << 2)
                if kind == "config_read":
                    await env.host.read(address, 4, arid=awid, size=2)
                else:
                    await env.host_write(address, rng.randbytes(4), awid=awid, size=2)
            else:
                if rng.random() < 0.5:
                    await env.host.read(DECODE_MISS + rng.randrange(0x1000) * 4, 4, arid=awid, size=2)
                else:
                    await env.host_write(DECODE_MISS + rng.randrange(0x1000) * 4, rng.randbytes(4), awid=awid, size=2)
            self.lane_ports.pop(lane, None)
            if rng.random() < 0.1:
                await ClockCycles(self.dut.clk, rng.randint(1, 40))

    def fresh(self, rng, address, length):
        """Bytes that differ from the latest values written to each address, so that the device side can tell
        which write every byte came from."""
        data = bytearray(length)
        for index in range(length):
            recent = self.recent.setdefault(address + index, deque(maxlen=RECENT_VALUES))
            value = rng.randrange(256)
            while value in recent:
                value = rng.randrange(256)
            recent.append(value)
            data[index] = value
        return bytes(data)

    def host_outstanding(self, port):
        writes = sum(1 for waiting in self.env.model.outstanding_b.values() for write in waiting if write.port == port)
        reads = sum(1 for waiting in self.reads.by_id.values() for read in waiting if read.port == port)
        return writes + reads

    # Monitor hooks
    def aw_seen(self, cycle, awid, address, length, size, burst, cache):
        # A write decoded in containment must get the error response
        waiting = self.env.model.outstanding_b.get(awid)
        write = waiting[-1] if waiting else None
        if write is None or write.port is None:
            return
        trigger = self.contained.get(write.port)
        if trigger is not None and write.port not in self.releasing and cycle - trigger >= CONTAIN_DECODE_CYCLES:
            write.expected = {self.env.model.error_response()}
            write.in_containment = True
        elif trigger is not None or write.port in self.reads.suspect or write.port in self.releasing:
            write.expected = None

    def write_seen(self, write):
        if write.port is None or write.kind != "memory":
            return
        counts = self.env.model.counts[write.port]
        total = counts["supersede"] + counts["supersede_maybe"]
        if total > self.supersedes.get(write.port, 0):
            self.supersedes[write.port] = total
            device = self.env.devices[write.port]
            if self.starving.get(write.port) == "p":
                sample_supersede("posted_starved")
            elif device.ready_probability < 1.0:
                sample_supersede("tx_ready_low")
            else:
                sample_supersede("free")

    def r_beat(self, cycle, rid, rdata, rresp, rlast):
        self.r_beats.setdefault(rid, []).append(cycle)

    def read_done(self, read):
        beats = self.r_beats.get(read.arid, [])
        cycles, self.r_beats[read.arid] = beats[:read.received], beats[read.received:]
        port = read.port
        if port is None or read.lenient or read.expect != "data" or port in self.contained:
            return
        dma = self.dma[port]
        for segment in read.segments:
            request = segment.request
            if request is None or not request.completions:
                continue
            answer = request.answer
            if answer.status != "SC" or answer.poison or answer.drop or answer.drop_all:
                continue
            behind = self.behind.get(id(request.completions[-1]))
            if behind is None or behind[0] != self.epoch[port]:
                continue
            _, writes, messages = behind
            first = next((beat for beat in range(len(cycles)) if self.reads._segment_of(read, beat) is segment),
                         0 if read.kind == "config" else None)
            if first is None:
                continue
            seen = cycles[first]
            self.counts["checked_order"] += 1
            if writes and (len(dma.b_cycles) < writes or dma.b_cycles[writes - 1] >= seen):
                self.error(f"port {port} cycle {seen}: {read.label} data returned before the BRESP of inbound "
                           f"write {writes} received ahead of its completion")
            accepted = self.msi.accepted[port]
            if messages and (len(accepted) < messages or accepted[messages - 1] >= seen):
                self.error(f"port {port} cycle {seen}: {read.label} data returned before MSI-X {messages} "
                           "received ahead of its completion was accepted")

    # Inbound side
    def next_tag(self, port):
        self.tags[port] = (self.tags[port] + 1) % 256
        return self.tags[port]

    def send_inbound(self, port, tlp, label, dws=None):
        """Queue a TLP and register what it must produce, or nothing while the port is contained."""
        env = self.env
        driver = env.rx[port]
        if port in self.contained:
            self.count("inbound", "dropped")
            sample_inbound("dropped")
            if tlp.fmt_type in MEMORY_WRITES:
                self.sent_log[port].append((tlp.address, tlp.address + 4 * tlp.length, self.env.cycle, "dropped",
                                            label))
            driver.send(tlp, dws=dws)
            return len(driver.sent) - 1
        model = self.models[port]
        outcome = model.expect(tlp) if dws is None else None
        kind = outcome.kind if outcome else "malformed"
        if kind == "write":
            write = outcome.write
            write.label = f"port {port} {label}"
            self.dma[port].expect_write(write)
            self.writes_sent[port] += 1
            image = self.image[port]
            write.previous = {}
            for beat, strobe in enumerate(write.strobes):
                base = (write.addr & ~0x1F) + 32 * beat
                for lane in range(32):
                    if strobe >> lane & 1:
                        write.previous[base + lane] = image.get(base + lane, {0})
                        image[base + lane] = {write.data[beat][lane]}
        elif kind == "msi":
            self.msi.expect(port, tlp, self.writes_sent[port], f"port {port} {label}")
            self.msi_sent[port] += 1
        elif kind == "read":
            completions = dma_completions(tlp, self.boundary[port], model.read_bytes)
            self.cpl[port].expect(tlp, completions, f"port {port} {label}")
            self.dma[port].expect_read(tlp, self.writes_sent[port], self.msi_sent[port], f"port {port} {label}")
        elif kind == "unsupported":
            self.cpl[port].expect(tlp, [], f"port {port} {label}", kind="ur")
        if port in self.suspect_inbound:
            self.loosen_inbound(port)
        driver.send(tlp, dws=dws)
        if tlp.fmt_type in MEMORY_WRITES:
            self.sent_log[port].append((tlp.address, tlp.address + 4 * tlp.length, self.env.cycle, kind, label))
        return len(driver.sent) - 1

    async def inbound_lane(self, port):
        env = self.env
        rng = random.Random(self.rng.random())
        driver = env.rx[port]
        serial = 0
        while not self.stop:
            if port in self.inbound_paused or len(driver.packer.beats) > 24:
                await ClockCycles(self.dut.clk, 8)
                continue
            serial += 1
            kind = rng.choices(["dma_write", "dma_read", "zero_length_read", "msi"], weights=[40, 30, 3, 15])[0]
            if port not in self.contained:
                sample_inbound(kind)
                self.count("inbound", kind)
            if kind == "dma_write":
                length = rng.choice([1, 2, 4, 8, 16, 32, rng.randint(1, 64)])
                length = min(length, (128 << self.models[port].mps_code) // 4)
                offset = rng.randrange(DMA_SPAN - 4 * length) & ~3
                address = dma_write_base(port) + offset
                if (address & 0xFFF) + 4 * length > 0x1000:
                    address -= (address & 0xFFF) + 4 * length - 0x1000
                first_be, last_be = random_be(rng, length)
                tlp = make_mwr(rng, address, length, first_be, last_be)
                self.send_inbound(port, tlp, f"#{serial} MWr {address:#x} len {length}")
            elif kind in ("dma_read", "zero_length_read"):
                count = 0 if kind == "zero_length_read" else rng.randint(1, 512)
                offset = rng.randrange(DMA_SPAN - 0x1000)
                count = min(count, 0x1000 - (offset & 0xFFF))
                tlp = make_mrd(dma_read_base(port) + offset, count, self.next_tag(port))
                self.send_inbound(port, tlp, f"#{serial} MRd {tlp.address:#x} len {tlp.length} tag {tlp.tag}")
            else:
                tlp = make_mwr(rng, MSI_BASE + 4 * rng.randrange(1024), 1)
                self.send_inbound(port, tlp, f"#{serial} MSI-X {tlp.address:#x}")
            await ClockCycles(self.dut.clk, rng.randint(1, 24))

    # Backpressure and starvation
    async def backpressure_lane(self, port):
        env = self.env
        rng = random.Random(self.rng.random())
        device = env.devices[port]
        while not self.stop:
            await ClockCycles(self.dut.clk, rng.randint(200, 700))
            if port in self.in_episode or self.stop:
                continue
            device.ready_probability = rng.choice([1.0, 0.9, 0.7, 0.5])
            device.stall_length = rng.randint(1, 6)
            if rng.random() < 0.35:
                kind = rng.choice(CREDIT_TYPES)
                await self.starve(port, kind, rng.randint(*STARVE_CYCLES))
            elif rng.random() < 0.3:
                await self.exhaust_tags(port)

    async def starve(self, port, kind, cycles):
        env = self.env
        device = env.devices[port]
        self.starving[port] = kind
        device.withhold_types.add(kind)

        # Ring one doorbell again and again while the posted credits are held back
        rings = []
        if kind == "p":
            address = doorbell_address(port, self.rng.randrange(HOT_DOORBELLS))
            rings = [env.host_write_nowait(address, self.fresh(self.rng, address, 4), awid=index, size=2)
                     for index in range(4)]
        reached = False
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            hdr, data = device.available(kind)
            reached = reached or hdr == 0 or (kind != "np" and data < device.mps_bytes // 16)
        device.release_credits([kind])
        for task in rings:
            await task
        self.starving.pop(port, None)
        if reached:
            sample_starve(kind)

    async def exhaust_tags(self, port):
        """Hold every completion of the port while reads take all its tags."""
        env = self.env
        device = env.devices[port]
        if port in self.paused:
            return
        self.starving[port] = "tags"
        device.withhold_completions = True
        reads = [cocotb.start_soon(env.host.read(axi_base(port) + 0x1000 * (index % 16), 1024,
                                                 arid=self.rng.randrange(16))) for index in range(20)]
        await ClockCycles(self.dut.clk, TAG_HOLD_CYCLES)

        # Every request at the link partner holds its tag, because no completion has been sent
        waiting = len(device.outstanding)
        in_use = (await self.reg_read_fields("TAG_STATUS", port))["IN_USE"]
        device.release_completions()
        sample_tags("64" if in_use >= 64 else "48-63" if in_use >= 48 else "16-47" if in_use >= 16 else "0-15")
        log.info("cycle %d: port %d has %d tags in use with its completions held", env.cycle, port, in_use)
        self.check(waiting <= in_use <= 64, f"port {port}: TAG_STATUS {in_use} with {waiting} requests unanswered "
                                             "at the link partner")
        for task in reads:
            await task
        self.starving.pop(port, None)

    # Containment bookkeeping
    def software_trigger_seen(self, port, cycle, label):
        if self.pending_trigger.get(port) == "software":
            self.contain(port, cycle, label)

    def contain(self, port, cycle, label):
        if port in self.contained:
            return
        log.info("cycle %d: port %d contained by %s", cycle, port, label)
        env = self.env
        self.contained[port] = cycle
        self.pending_trigger.pop(port, None)

        # Sample what the trigger met on the port
        model = env.model
        writes = [write for waiting in model.outstanding_b.values() for write in waiting if write.port == port]
        reads = [read for waiting in self.reads.by_id.values() for read in waiting if read.port == port]
        doorbells = env.model.settings[port].doorbells
        met = set()
        if any(write.kind == "memory" and doorbells.index(write.address) is None for write in writes):
            met.add("host_write")
        if any(doorbells.index(write.address) is not None for write in writes):
            met.add("doorbell")
        if any(read.kind == "memory" for read in reads):
            met.add("host_read")
        if any(item.kind == "config" for item in writes + reads):
            met.add("config")
        if self.dma[port].busy():
            met.add("dma_write")
        if self.cpl[port].pending:
            met.add("dma_read")
        if self.msi.expected[port]:
            met.add("msi")
        if self.tx[port].in_tlp:
            met.add("tx_tlp")
        for kind in met:
            sample_contain_traffic(kind)
        self.counts["episodes"].setdefault("met", {})
        for kind in met:
            self.counts["episodes"]["met"][kind] = self.counts["episodes"]["met"].get(kind, 0) + 1

        model.contain(port)
        self.reads.contain(port, cycle)
        for waiting in model.outstanding_b.values():
            for write in waiting:
                if write.port == port and write.kind == "config":
                    write.expected = None
        self.tx[port].arm(cycle, label)
        self.loosen_inbound(port)
        self.dma[port].contain(cycle)
        device = env.devices[port]
        device.cpl_queue.clear()
        device.forget_outstanding()

    def loosen_inbound(self, port):
        self.suspect_inbound.add(port)
        dma = self.dma[port]
        for write in dma.writes:
            write.lenient = True
        for entry in dma.active:
            if entry[0] is not None:
                entry[0].lenient = True
        for read in dma.reads:
            read["optional"] = True
        self.cpl[port].contain()
        self.msi.contain(port)
        image = self.image[port]
        for write in list(dma.writes) + [entry[0] for entry in dma.active if entry[0]]:
            for address, previous in write.previous.items():
                image[address] = image[address] | previous

    def release_books(self, port):
        env = self.env
        self.releasing.discard(port)
        self.suspect_inbound.discard(port)
        self.contained.pop(port, None)
        env.model.release(port)
        self.reads.release(port)
        self.tx[port].close()
        self.dma[port].release()
        self.cpl[port].release()
        self.msi.release(port)
        self.epoch[port] += 1
        self.writes_sent[port] = len(self.dma[port].b_cycles)
        self.msi_sent[port] = len(self.msi.accepted[port])
        env.devices[port].forget_outstanding()

    async def wait_for(self, condition, cycles, step=4):
        start = self.env.cycle
        while self.env.cycle - start < cycles:
            if condition():
                return True
            await ClockCycles(self.dut.clk, step)
        return condition()

    async def status(self, port):
        return await self.reg_read_fields("CONTAIN_STATUS", port)

    async def release(self, port, label):
        """Stop the port's traffic, wait for DRAINED, then ARM and RELEASE."""
        env = self.env
        self.paused.add(port)
        self.inbound_paused.add(port)
        driver = env.rx[port]
        quiet = await self.wait_for(lambda: port not in self.lane_ports.values() and self.host_outstanding(port) == 0
                                    and not driver.busy, DRAIN_CYCLES)
        self.check(quiet, f"port {port} {label}: {self.host_outstanding(port)} host requests still open and receive "
                          f"stream busy {driver.busy} after {DRAIN_CYCLES} cycles")
        start = env.cycle
        drained = False
        while env.cycle - start < DRAIN_CYCLES and not drained:
            drained = bool((await self.status(port))["DRAINED"])
        self.check(drained, f"port {port} {label}: DRAINED not set {DRAIN_CYCLES} cycles after the traffic stopped")
        await self.reg_write_fields("CONTAIN_CTRL", port, ARM=1)
        status = await self.status(port)
        self.check(status["ARMED"] == 1 and status["CONTAINED"] == 1, f"port {port} {label}: after ARM {status}")

        # Let a request that meets the release be decoded either way
        self.releasing.add(port)
        self.reads.contained.pop(port, None)
        self.reads.suspect.add(port)
        await self.reg_write_fields("CONTAIN_CTRL", port, RELEASE=1)
        await ClockCycles(self.dut.clk, 4)
        status = await self.status(port)
        self.check(status["CONTAINED"] == 0 and status["ARMED"] == 0,
                   f"port {port} {label}: after RELEASE {status}")
        self.release_books(port)
        log.info("cycle %d: port %d released after %s, drained in %d cycles", env.cycle, port, label,
                 env.cycle - start)
        self.paused.discard(port)
        self.inbound_paused.discard(port)

    # Error episodes
    async def quiesce_inbound(self, port):
        driver = self.env.rx[port]
        self.inbound_paused.add(port)
        idle = await self.wait_for(lambda: not driver.busy and driver.np_released == driver.np_sent, DRAIN_CYCLES)
        self.check(idle, f"port {port}: receive stream busy or {driver.np_sent - driver.np_released} NP releases "
                         "missing before the injection")

    async def host_request(self, port, config=False):
        env = self.env
        if config:
            await env.host.read(config_base(port) + (self.rng.randrange(1024) << 2), 4, arid=self.rng.randrange(16),
                                size=2)
        else:
            await env.host.read(axi_base(port) + self.rng.randrange(HOST_SPAN // 64) * 64, 64,
                                arid=self.rng.randrange(16))

    async def inject(self, port, code):
        """Cause one error of the code on the port, and return the cycle of a known trigger or None."""
        env = self.env
        rng = self.rng
        name = ERROR_NAMES[code]
        if code == 0:
            tlp = make_mwr(rng, dma_write_base(port) + 0xFF0, 8)
            self.pending_trigger[port] = "rx"
            index = self.send_inbound(port, tlp, "malformed MWr across 4 KB")
            self.rx_ends[port].at_end(index, lambda cycle: self.contain(port, cycle, name))
        elif code in MSG_CODES:
            message = Message(MSG_CODES[code], TlpType.MSG_TO_RC, requester_id=PARTNER_ID)
            if code in CONTAINING:
                self.pending_trigger[port] = "rx"
                index = self.send_inbound(port, message, name)
                self.rx_ends[port].at_end(index, lambda cycle: self.contain(port, cycle, name))
            else:
                self.send_inbound(port, message, name)
        elif code == 4:
            fail_next_b(env.dma[port])
            self.pending_trigger[port] = "b"
            self.dma[port].on_error_b = lambda cycle: self.contain(port, cycle, name)
            self.send_inbound(port, make_mwr(rng, dma_write_base(port) + 0x40 * rng.randrange(64), 8),
                              "MWr answered with SLVERR")
        elif code == 5:
            device = env.devices[port]
            self.reads.suspect_port(port)
            for waiting in env.model.outstanding_b.values():
                for write in waiting:
                    if write.port == port:
                        write.expected = None
            self.pending_trigger[port] = "stall"
            state = device.credit["p"]
            kind = "p" if not (state.hdr_infinite and state.data_infinite) else "np"
            device.withhold_types.add(kind)

            # Use up the withheld credits, so that the source is left with work it cannot send
            for index in range(4 * self.env.wcb_lines):
                address = axi_base(port) + 0x20000 + 0x40 * index
                load = self.stall_load.setdefault(port, [])
                if kind == "p":
                    load.append(env.host_write_nowait(address, self.fresh(rng, address, 64), awid=rng.randrange(16)))
                else:
                    load.append(cocotb.start_soon(env.host.read(address, 64, arid=rng.randrange(16))))
            start = env.cycle
            seen = None
            while env.cycle - start < 4 * STALL_CYCLES and seen is None:
                # Loosen the inbound checks just before the limit, because the trigger cycle cannot be seen
                if port not in self.suspect_inbound and env.cycle - start >= STALL_CYCLES - 2 * TICK_CYCLES:
                    self.loosen_inbound(port)
                if (await self.status(port))["CONTAINED"]:
                    seen = env.cycle
            device.release_credits([kind])
            self.check(seen is not None, f"port {port}: no stall containment {4 * STALL_CYCLES} cycles after the "
                                         f"{kind} credits stopped")
            if seen is not None:
                # Bound each source's last grant by the start of its last TLP and the end of the TLP before it,
                # because grants are made at TLP boundaries and a start can wait for tx_ready. Any source with work
                # waiting may raise the stall, and completions and requests wait behind the held posted lines too.
                records = device.received
                idle = []
                for source in CREDIT_TYPES:
                    last = max((index for index, record in enumerate(records) if credit_type(record.tlp) == source),
                               default=None)
                    idle.append(None if last is None else seen - (records[last - 1].end_cycle if last else
                                                                  records[last].cycle))
                    if source == kind:
                        latest = records[last].cycle if last is not None else start

                # Start the posted timer no later than the commit of the first write accepted after the last MWr,
                # because the posted source has no work while its buffer is empty and its timer does not run then.
                # A combinable write commits by its line's deadline, a non-combinable one as it enters the buffer.
                # Bytes of an older write still unsent mean that the source had work from its last grant on.
                measured = "the start of the last"
                outstanding = env.model.ports[port].outstanding
                held = any(id(entry) in outstanding.get(entry.chain, {}) for write in self.port_writes[port]
                           if write.last_w_cycle < latest for entry in write.entries)
                if kind == "p" and not held:
                    hold = env.model.settings[port].hold
                    after = [write for write in self.port_writes[port]
                             if write.received_beats == write.beats and write.last_w_cycle >= latest]
                    commits = [write.last_w_cycle + WRITE_ENTRY_CYCLES + (hold + COMMIT_CYCLES if write.combinable
                                                                          else 0) for write in after]
                    if commits and min(commits) > latest:
                        latest = min(commits)
                        measured = "the latest commit of the first write after the last"

                    # Count the posted idle time from that write's last beat, since the source had no work before it
                    if after:
                        idle[CREDIT_TYPES.index(kind)] = seen - min(write.last_w_cycle for write in after)
                log.info("cycle %d: port %d stall seen %d cycles after %s %s TLP, sources idle for %s cycles", seen,
                         port, seen - latest, measured, kind, idle)
                in_time = (None in idle or max(idle) >= STALL_CYCLES - TICK_CYCLES) and \
                    seen - latest <= STALL_CYCLES + STALL_SLACK
                self.check(in_time, f"port {port}: stall containment {seen - latest} cycles after {measured} "
                                    f"{kind} TLP, sources idle for at most {idle} cycles, limit {STALL_CYCLES}")
                self.contain(port, seen, name)
        elif code == 6:
            self.plans[port].append(Answer(drop_all=True))
            await self.host_request(port)
        elif code == 7:
            requester = env.model.settings[port].requester_id ^ 0x0400
            self.send_inbound(port, make_stray_completion(rng, requester, rng.randrange(256)), name)
        elif code == 8:
            self.send_inbound(port, make_mwr(rng, dma_write_base(port) + 0x40 * rng.randrange(64), 4, ep=True),
                              "poisoned MWr")
        elif code in STATUS_ANSWERS:
            self.plans[port].append(Answer(status=STATUS_ANSWERS[code]))
            await self.host_request(port, config=code == 11)
        elif code == 12:
            self.send_inbound(port, make_io_read(self.next_tag(port)), "IO read")
        elif code == 13:
            self.pending_trigger[port] = "software"
            await self.reg_write_fields("CONTAIN_CTRL", port, TRIGGER=1)
        elif code == 14:
            await self.quiesce_inbound(port)
            device = env.devices[port]
            await RisingEdge(self.dut.clk)
            device.link_up.value = 0
            device.link = False
            for queue in device.pending_updates.values():
                queue.clear()
            device.pending_returns.clear()
            self.contain(port, env.cycle + 1, name)
            await ClockCycles(self.dut.clk, START_BOUND)

            # Keep the partner's credit state until a beat that waited through the trigger has left
            await self.wait_for(lambda: device.current is None and not int(device.tx_valid.value), 400, step=1)
            device.take_link_down()
            await ClockCycles(self.dut.clk, rng.randint(40, 200))
            status = await self.status(port)
            self.check(status["LINK_UP"] == 0 and status["CONTAINED"] == 1, f"port {port} with the link down: "
                                                                            f"{status}")
            await RisingEdge(self.dut.clk)
            device.bring_link_up()
            await ClockCycles(self.dut.clk, 8)
            self.inbound_paused.discard(port)

    async def episode(self, port, code):
        env = self.env
        name = ERROR_NAMES[code]
        self.in_episode.add(port)
        device = env.devices[port]
        while self.starving.get(port):
            await ClockCycles(self.dut.clk, 8)
        await self.reg_write("ERR_STATUS", ALL_CODES, port)
        await self.reg_write("ERR_LOG", LOG_VALID, port)
        before = await self.reg_read(f"ERR_COUNT{code}", port)
        start = env.cycle
        log.info("cycle %d: port %d injects %s", start, port, name)
        await self.inject(port, code)

        # Wait for the status bit, or for the timeout of the dropped completion
        limit = 3 * CPL_TIMEOUT_US * TICK_CYCLES if code == 6 else 2000
        status = 0
        while env.cycle - start < limit and not status >> code & 1:
            status = await self.reg_read("ERR_STATUS", port)
        await ClockCycles(self.dut.clk, 20)
        status = await self.reg_read("ERR_STATUS", port)
        count = await self.reg_read(f"ERR_COUNT{code}", port)
        word = await self.reg_read("ERR_LOG", port)
        irq = await self.reg_read("ODR_IRQ_STATUS")
        ok = self.check(status == 1 << code, f"port {port} {name}: ERR_STATUS {status:#06x}, expected "
                                             f"{1 << code:#06x}")
        ok &= self.check(count == before + 1, f"port {port} {name}: ERR_COUNT{code} {count}, expected {before + 1}")
        ok &= self.check(word & LOG_VALID and word & LOG_CODE_MASK == code,
                         f"port {port} {name}: ERR_LOG {word:#010x}, expected code {code}")
        ok &= self.check(irq >> port & 1, f"port {port} {name}: ODR_IRQ_STATUS {irq:#x} without the port's bit")
        if status >> code & 1:
            sample_error(code)
        contained = (await self.status(port))["CONTAINED"]
        expected = code in CONTAINING
        self.check(contained == int(expected), f"port {port} {name}: CONTAINED {contained}, expected {int(expected)}")
        if contained and port not in self.contained:
            self.error(f"port {port} {name}: contained without a trigger that the bench saw")
            self.contain(port, env.cycle, name)
        for other in self.clean_ports:
            if other in self.contained:
                self.error(f"port {other} contained by an error of port {port}")
        self.counts["episodes"][name] = self.counts["episodes"].get(name, 0) + 1

        for task in self.stall_load.pop(port, []):
            await task
        if port in self.contained:
            await ClockCycles(self.dut.clk, self.rng.randint(100, 400))
            await self.release(port, name)
        await self.reg_write("ERR_STATUS", ALL_CODES, port)
        await self.reg_write("ERR_LOG", LOG_VALID, port)
        self.in_episode.discard(port)

    async def error_lane(self, port, end):
        rng = random.Random(self.rng.random())
        codes = []
        while self.env.cycle < end:
            await ClockCycles(self.dut.clk, rng.randint(150, 500))
            if not codes:
                codes = list(range(16))
                rng.shuffle(codes)
            await self.episode(port, codes.pop())

    # End of test
    def inbound_busy(self):
        for port in self.ports:
            if self.env.rx[port].busy or self.dma[port].busy() or self.cpl[port].owed() or self.msi.owed(port):
                return True
        return False

    def report_open(self):
        for awid, waiting in self.env.model.outstanding_b.items():
            for write in waiting[:2]:
                self.error(f"write {write.serial} (ID {awid} addr {write.address:#x}, AW at cycle {write.cycle}, "
                           f"{write.received_beats} of {write.beats} beats) has no B")
        for arid, waiting in self.reads.by_id.items():
            for read in waiting[:2]:
                requests = [segment.request for segment in read.segments]
                sent = [None if request is None else (request.cycle, request.answer.status, request.sent_cycles[:2])
                        for request in requests]
                self.error(f"{read.label} (AR at cycle {read.cycle}) has {read.received} of {read.beats} R beats, "
                           f"requests at the link partner {sent}")

    async def finish(self):
        env = self.env
        if not await self.wait_for(env.host_idle, END_CYCLES, step=16):
            self.error(f"host transactions still open {END_CYCLES} cycles after the end of traffic")
            self.report_open()
        await env.drain(END_CYCLES)
        idle = await self.wait_for(lambda: not self.inbound_busy(), END_CYCLES, step=16)
        self.check(idle, "inbound traffic still busy at the end")
        await ClockCycles(self.dut.clk, 200)

        # Inbound outcomes
        for port in self.ports:
            driver = env.rx[port]
            for item in self.dma[port].owed()[:4]:
                self.error(f"port {port}: {item['label'] if isinstance(item, dict) else item.label} never reached "
                           "the DMA master")
            for state in self.cpl[port].owed()[:4]:
                self.error(f"port {port}: {state['label']}: {len(state['completions'])} completions missing")
            for entry in self.msi.owed(port)[:4]:
                self.error(f"port {port}: {entry['label']} never reached the interrupt output")
            self.check(driver.np_released == driver.np_sent,
                       f"port {port}: {driver.np_sent} NP requests received, {driver.np_released} rx_np_release pulses")
            for text in driver.errors:
                self.error(text)
            wrong = []
            ram = env.dma[port]
            for address, allowed in sorted(self.image[port].items()):
                if ram.read(address, 1)[0] not in allowed:
                    wrong.append(address)
            if wrong:
                address = wrong[0]
                allowed = ", ".join(f"{value:#04x}" for value in sorted(self.image[port][address]))
                self.error(f"port {port}: {len(wrong)} host memory bytes differ from the inbound writes, first "
                           f"{address:#x} = {ram.read(address, 1)[0]:#04x}, expected one of {allowed}")
                for start, stop, cycle, kind, label in self.sent_log[port]:
                    if start <= address < stop:
                        log.info("  %s sent at cycle %d as %s", label, cycle, kind)
            log.info("port %d: %d inbound TLPs, %d DMA writes, %d completions, %d MSI-X, %d NP released, %d bytes of "
                     "host memory compared", port, len(driver.sent), len(self.dma[port].b_cycles),
                     self.cpl[port].received, len(self.msi.accepted[port]), driver.np_released,
                     len(self.image[port]))

        # Registers at rest
        for port in self.ports:
            status = await self.status(port)
            self.check(status["CONTAINED"] == 0, f"port {port} still contained at the end: {status}")
            tags = (await self.reg_read_fields("TAG_STATUS", port))["IN_USE"]
            self.check(tags == 0, f"port {port}: TAG_STATUS {tags} at rest")
            await check_credit_state(self, port, self.reg_read_fields)
        for port in self.clean_ports:
            errors = await self.reg_read("ERR_STATUS", port)
            self.check(errors == 0, f"port {port}: ERR_STATUS {errors:#06x} on a port without injected errors")
            await self.check_counters(port)

        self.reads.final_check()
        env.model.errors.extend(self.reads.errors)
        stats = self.reads.stats
        log.info("%d host reads, %d segments, %d configuration reads, %d R beats, %d error beats", stats["reads"],
                 stats["segments"], stats["config"], stats["beats"], stats["errors"])
        log.info("host operations %s", dict(sorted(self.counts["host"].items())))
        log.info("inbound operations %s", dict(sorted(self.counts["inbound"].items())))
        log.info("error episodes %s", {key: value for key, value in sorted(self.counts["episodes"].items())
                                       if key != "met"})
        log.info("traffic met by containment %s", self.counts["episodes"].get("met", {}))
        log.info("%d read segments checked behind inbound writes and MSI-X", self.counts["checked_order"])
        report_coverage()
        for watch in self.tx:
            self.failures.extend(watch.errors)
        try:
            env.finish()
        except AssertionError as exc:
            self.failures.append(str(exc))
        if self.failures:
            raise AssertionError(f"{len(self.failures)} checks failed, first: {self.failures[0]}")

    async def check_counters(self, port):
        env = self.env
        model = env.model
        device = env.devices[port]
        received = [record for record in device.received]
        mwr = sum(1 for record in received if record.tlp.fmt_type in MEMORY_WRITES)
        np_sent = sum(1 for record in received if record.tlp.fmt_type in MEMORY_READS
                      or record.tlp.fmt_type in (TlpType.CFG_READ_0, TlpType.CFG_WRITE_0))
        seen = {name: await self.reg_read(name, port) for name in
                ("CNT_DB_WRITE", "CNT_SUPERSEDE", "CNT_DB_TLP", "CNT_MWR_TLP", "CNT_MERGE", "CNT_NP_REQ")}
        self.check(seen["CNT_MWR_TLP"] == mwr, f"port {port}: CNT_MWR_TLP {seen['CNT_MWR_TLP']}, device received "
                                               f"{mwr} MWr")
        self.check(seen["CNT_NP_REQ"] == np_sent, f"port {port}: CNT_NP_REQ {seen['CNT_NP_REQ']}, device received "
                                                  f"{np_sent} NP requests")
        self.check(model.count_matches(port, "db_write", seen["CNT_DB_WRITE"]),
                   f"port {port}: CNT_DB_WRITE {seen['CNT_DB_WRITE']}, model {model.count_text(port, 'db_write')}")

        # Reads and completions commit lines that the model keeps open, so its count is an upper bound
        for name, key in (("CNT_SUPERSEDE", "supersede"), ("CNT_MERGE", "merge"), ("CNT_DB_TLP", "db_tlp")):
            low, high = model.count_range(port, key)
            self.check(seen[name] <= high, f"port {port}: {name} {seen[name]}, model allows at most {high}")
        log.info("port %d counters %s, model supersede %s merge %s", port, seen, model.count_text(port, "supersede"),
                 model.count_text(port, "merge"))


async def run_system(dut, traffic_cycles):
    bench = SystemBench(dut)
    env = bench.env
    await bench.start()
    end = env.cycle + traffic_cycles
    lanes = [cocotb.start_soon(bench.host_lane(lane)) for lane in range(6 + len(bench.ports) // 2)]
    lanes += [cocotb.start_soon(bench.inbound_lane(port)) for port in bench.ports]
    lanes += [cocotb.start_soon(bench.backpressure_lane(port)) for port in bench.ports]
    errors = [cocotb.start_soon(bench.error_lane(port, end)) for port in bench.error_ports]
    while env.cycle < end:
        await ClockCycles(dut.clk, 1000)
        log.info("cycle %d: %d host writes, %d reads, %d failures so far", env.cycle, env.model.stats["writes"],
                 bench.reads.stats["reads"], len(bench.failures))
    for task in errors:
        await task
    bench.stop = True
    done = await bench.wait_for(lambda: all(task.done() for task in lanes), END_CYCLES, step=16)
    if not done:
        bench.error(f"{sum(not task.done() for task in lanes)} traffic lanes still waiting {END_CYCLES} cycles "
                    f"after the end of traffic, on ports {sorted(set(bench.lane_ports.values()))}")
        bench.report_open()
        for port in sorted(set(bench.lane_ports.values())):
            registers = {name: await bench.reg_read(name, port) for name in
                         ("CONTAIN_STATUS", "TAG_STATUS", "ERR_STATUS", "CREDIT_NP_LIMIT", "CREDIT_NP_USED")}
            log.info("port %d: %s", port, {name: hex(value) for name, value in registers.items()})
        env.devices[port].release_credits()
        env.devices[port].release_completions()
    env.set_tx_ready(1.0)
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_system_random(dut):
    cycles = 26000 if int(dut.tb_num_ports.value) == 2 else 6000
    await run_system(dut, cycles)


# Containment while combinable writes merge into the open line
MERGE_ROUNDS = 24


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_contain_during_merge(dut):
    env = await combining_port(dut, 5)
    rng = env.rng
    await env.set_hold(0, 4000)
    failures = []
    for round_number in range(MERGE_ROUNDS):
        stop = []

        # Keep single-DW writes to one line in flight, so that a merge is always on its way
        async def stream(line):
            tasks = []
            index = 0
            while not stop:
                tasks.append(env.host_write_nowait(line + 4 * (index % 16), rng.randbytes(4), awid=index % 4, size=2))
                index += 1
                if len(tasks) >= 8:
                    await tasks.pop(0)
            for task in tasks:
                await task

        line = axi_base(0) + 0x40 * round_number
        writer = cocotb.start_soon(stream(line))
        await ClockCycles(dut.clk, rng.randint(16, 64))
        await env.reg_write_fields("CONTAIN_CTRL", 0, TRIGGER=1)
        await ClockCycles(dut.clk, rng.randint(4, 40))
        stop.append(True)
        await writer
        await env.wait_host()

        # Release, then check that a fresh write of the line reaches the device
        await arm_and_release(env)
        status = await env.reg_read_fields("CONTAIN_STATUS", 0)
        if status["CONTAINED"]:
            failures.append(f"round {round_number}: still contained after ARM and RELEASE, {status}")
        data = rng.randbytes(64)
        response = await env.host_write(line, data, cache=BARRIER_CACHE)
        seen = env.devices[0].read_memory(pcie_base(0) + 0x40 * round_number, 64)
        if int(response.resp) or seen != data:
            failures.append(f"round {round_number}: barrier write after the release answered {response.resp}, "
                            f"line at the device {seen.hex()}, written {data.hex()}")
        await env.reg_write("ERR_STATUS", ALL_CODES, 0)
        log.info("round %d: trigger during merges, released", round_number)
    errors = failures + [text for device in env.devices for text in device.errors]
    assert not errors, f"{len(errors)} checks failed, first: {errors[0]}"


# DMA W strobes in the cycles after a containment trigger
STROBE_ROUNDS = 8


async def strobes_after_trigger(dut, how):
    env = OdrEnv(dut, seed_from_env() + 9)
    rng = env.rng
    await env.start()
    await env.setup_port(0, mps=2)
    rx = env.attach_rx_drivers(gap=0.0, start=0)[0]
    ram = env.dma[0]
    ram.write_if.w_channel.set_pause_generator(pause_pattern(rng, 0.3, 2))
    watch = WBeats(env, 0)
    ends = RxEnds(env, 0)
    triggers = []
    ApbWatch(env, lambda port, cycle, label: triggers.append(cycle))
    failures = []
    for round_number in range(STROBE_ROUNDS):
        await env.reg_write("ERR_STATUS", ALL_CODES, 0)
        watch.error_b = None
        for index in range(16):
            rx.send(make_mwr(rng, dma_write_base(0) + 0x100 * index, 64))
        await ClockCycles(dut.clk, rng.randint(30, 60))

        # Fail the next B, receive ERR_FATAL or write TRIGGER while W beats stream
        if how == "axi_error":
            fail_next_b(ram)
            while watch.error_b is None:
                await RisingEdge(dut.clk)
            trigger = watch.error_b
        elif how == "fatal_message":
            received = []
            rx.send(Message(MSG_CODES[1], TlpType.MSG_TO_RC, requester_id=PARTNER_ID))
            ends.at_end(len(rx.sent) - 1, received.append)
            while not received:
                await RisingEdge(dut.clk)
            trigger = received[0]
        else:
            await env.reg_write_fields("CONTAIN_CTRL", 0, TRIGGER=1)
            await ClockCycles(dut.clk, 2)
            trigger = triggers[-1]
        await rx.wait_idle()
        await ClockCycles(dut.clk, 200)
        late = [(offered - trigger, strobe) for offered, _, strobe in watch.beats if offered > trigger and strobe]
        log.info("round %d: trigger at cycle %d, W beats with strobes first offered %s cycles after it", round_number,
                 trigger, sorted({offset for offset, _ in late}) or "no")
        if late:
            failures.append(f"round {round_number}: W beat first offered {late[0][0]} cycles after the trigger with "
                            f"WSTRB {late[0][1]:#x}")
        watch.beats.clear()

        # Release for the next round
        await arm_and_release(env)
        if (await env.reg_read_fields("CONTAIN_STATUS", 0))["CONTAINED"]:
            failures.append(f"round {round_number}: still contained after ARM and RELEASE")
    assert not failures, f"{len(failures)} rounds failed, first: {failures[0]}"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_strobes_after_axi_error(dut):
    await strobes_after_trigger(dut, "axi_error")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_strobes_after_fatal_message(dut):
    await strobes_after_trigger(dut, "fatal_message")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_strobes_after_software_trigger(dut):
    await strobes_after_trigger(dut, "software_trigger")


# Host reads and DMA reads commit lines while combinable writes merge into the open line
FLUSH_ROUNDS = 40
FLUSH_HOLD = 16


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_flush_during_merge(dut):
    env = await combining_port(dut, 7, rx=True)
    rng = env.rng
    rx = env.rx[0]
    await env.set_hold(0, FLUSH_HOLD)
    env.devices[0].attach_completer(rx)
    reads = ReadModel(env.model, env.devices).attach(env)
    stop = []

    # Keep single-DW writes to one line in flight, so that a merge is always on its way, each with its own data
    async def stream():
        tasks = []
        index = 0
        while not stop:
            line = axi_base(0) + 0x40 * (index // 64)
            data = bytes((index + lane) & 0xFF for lane in range(4))
            tasks.append(env.host_write_nowait(line + 4 * (index % 16), data, awid=index % 4, size=2))
            index += 1
            if len(tasks) >= 8:
                await tasks.pop(0)
        for task in tasks:
            await task

    writer = cocotb.start_soon(stream())
    for round_number in range(FLUSH_ROUNDS):
        await ClockCycles(dut.clk, rng.randint(1, 24))
        if rng.random() < 0.5:
            await env.host.read(axi_base(0) + 0x8000 + 0x40 * rng.randrange(64), 4, arid=8 + round_number % 8,
                                size=2)
        else:
            rx.send(make_mrd(dma_read_base(0) + 0x40 * rng.randrange(64), 4, round_number))
    stop.append(True)
    await writer
    await env.wait_host()
    await env.drain()
    reads.final_check()
    env.model.errors.extend(reads.errors)
    log.info("%d host reads and %d DMA reads met a stream of merging writes", reads.stats["reads"],
             FLUSH_ROUNDS - reads.stats["reads"])
    env.finish()


# Writes that open lines and writes that merge into the latest one, into a full ring with the posted credits
# withheld and returned in turn
FULL_RING_ROUNDS = 8


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_full_ring_merge(dut):
    env = await combining_port(dut, 11, credits=(8, 64))
    rng = env.rng
    await env.set_hold(0, 64)
    env.set_tx_ready(0.7, stall_length=3)
    device = env.devices[0]
    line = 0
    for round_number in range(FULL_RING_ROUNDS):
        device.withhold_types.add("p")
        writes = []
        for index in range(4 * env.wcb_lines):
            if rng.random() < 0.5:
                line += 1
                writes.append(env.host_write_nowait(axi_base(0) + 0x40 * line, rng.randbytes(64), awid=index % 16))
            else:
                address = axi_base(0) + 0x40 * line + 4 * rng.randrange(16)
                writes.append(env.host_write_nowait(address, rng.randbytes(4), awid=index % 16, size=2))
        await ClockCycles(dut.clk, rng.randint(50, 300))
        device.release_credits(["p"])
        for task in writes:
            await task
        log.info("round %d: %d writes through a full ring, %d MWr TLPs so far", round_number, len(writes),
                 device.tlps)
    await env.host_write(axi_base(0) + 0x8000, rng.randbytes(4), cache=BARRIER_CACHE)
    await env.drain()
    env.finish()


# Host and DMA reads after a release, with MSI-X writes waiting at the trigger
RELEASE_ROUNDS = 4
READ_WAIT_CYCLES = 4000


async def reads_after_release(dut, how):
    env = OdrEnv(dut, seed_from_env() + 13)
    rng = env.rng
    await env.start()
    await env.setup_port(0, mps=2)
    await env.setup_memory_window(0, axi_base(0), pcie_base(0), WINDOW_LOG2, combine=True)
    rx = env.attach_rx_drivers(gap=0.0, start=0)[0]
    device = env.devices[0]
    device.attach_completer(rx)
    reads = ReadModel(env.model, env.devices).attach(env)
    await env.reg_write_address("MSI_BASE", MSI_BASE)
    await env.reg_write_address("MSI_MASK", MSI_MASK)
    await env.set_error_mode(False, msi_enable=True)
    ram = env.dma[0]
    ram.write_if.b_channel.set_pause_generator(pause_pattern(rng, 0.5, 4))
    watch = WBeats(env, 0)
    completions = []
    device.np_listeners.append(lambda port, record: completions.append(record.tlp)
                               if record.tlp.fmt_type == TlpType.CPL_DATA else None)
    failures = []
    for round_number in range(RELEASE_ROUNDS):
        watch.error_b = None

        # Leave MSI-X writes waiting behind the writes' BRESPs and a low msi_ready at the trigger
        dut.msi_ready.value = 0
        for index in range(8):
            rx.send(make_mwr(rng, dma_write_base(0) + 0x100 * index, 16))
            rx.send(make_mwr(rng, MSI_BASE + 4 * index, 1))
        if how == "axi_error":
            fail_next_b(ram)
            while watch.error_b is None:
                await RisingEdge(dut.clk)
        else:
            await ClockCycles(dut.clk, rng.randint(20, 60))
            await env.reg_write_fields("CONTAIN_CTRL", 0, TRIGGER=1)
        await rx.wait_idle()
        await ClockCycles(dut.clk, 100)
        env.model.contain(0)
        await arm_and_release(env)
        status = await env.reg_read_fields("CONTAIN_STATUS", 0)
        env.model.release(0)
        await env.reg_write("ERR_STATUS", ALL_CODES, 0)
        dut.msi_ready.value = 1

        # A host read and a DMA read after the release must both be answered
        host = cocotb.start_soon(env.host.read(axi_base(0) + 0x100 * round_number, 64, arid=round_number))
        before = len(completions)
        rx.send(make_mrd(dma_read_base(0) + 0x40 * round_number, 32, round_number))
        start = env.cycle
        while env.cycle - start < READ_WAIT_CYCLES and not (host.done() and len(completions) > before):
            await RisingEdge(dut.clk)
        tags = (await env.reg_read_fields("TAG_STATUS", 0))["IN_USE"]
        log.info("round %d: released with %s, host read answered %s, %d CplD for the DMA read, TAG_STATUS %d",
                 round_number, status, host.done(), len(completions) - before, tags)
        if status["CONTAINED"]:
            failures.append(f"round {round_number}: still contained after ARM and RELEASE")
        if not host.done():
            failures.append(f"round {round_number}: host read after the release not answered in "
                            f"{READ_WAIT_CYCLES} cycles, TAG_STATUS {tags}")
        if len(completions) == before:
            failures.append(f"round {round_number}: DMA read after the release not answered in "
                            f"{READ_WAIT_CYCLES} cycles")
        if failures:
            break
    assert not failures, f"{len(failures)} checks failed, first: {failures[0]}"
    reads.final_check()
    env.model.errors.extend(reads.errors)
    env.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reads_after_axi_error_release(dut):
    await reads_after_release(dut, "axi_error")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reads_after_software_release(dut):
    await reads_after_release(dut, "software_trigger")


# Two posted stalls in a row, each measured from the last posted grant
STALL_ROUNDS = 3


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_stall_after_release(dut):
    env = await combining_port(dut, 17, credits=(8, 64))
    rng = env.rng
    await env.reg_write("TICK_PRESCALE", TICK_CYCLES)
    await env.reg_write("STALL_TIMEOUT", STALL_TIMEOUT_US)
    env.model.check_id_limit = False
    device = env.devices[0]
    failures = []
    for round_number in range(STALL_ROUNDS):
        device.withhold_types.add("p")
        writes = [env.host_write_nowait(axi_base(0) + 0x40 * (64 * round_number + index), rng.randbytes(64),
                                        awid=index % 16) for index in range(4 * env.wcb_lines)]
        start = env.cycle
        seen = None
        while env.cycle - start < 4 * STALL_CYCLES and seen is None:
            if (await env.reg_read_fields("CONTAIN_STATUS", 0))["CONTAINED"]:
                seen = env.cycle
        device.release_credits(["p"])
        env.model.contain(0)
        for task in writes:
            await task
        posted = [record.cycle for record in device.received if record.tlp.fmt_type in MEMORY_WRITES]
        last = max(posted, default=start)
        log.info("round %d: contained %s cycles after the credits stopped and %s after the last MWr start, limit %d",
                 round_number, None if seen is None else seen - start, None if seen is None else seen - last,
                 STALL_CYCLES)
        if seen is None or seen - last < STALL_CYCLES - TICK_CYCLES:
            failures.append(f"round {round_number}: stall containment {None if seen is None else seen - last} cycles "
                            f"after the last MWr start, limit {STALL_CYCLES}")
        await arm_and_release(env)
        env.model.release(0)
        await env.reg_write("ERR_STATUS", ALL_CODES, 0)

        # Let posted traffic flow for a while before the next stall
        for index in range(16):
            await env.host_write(axi_base(0) + 0x10000 + 0x40 * index, rng.randbytes(64))
        await ClockCycles(dut.clk, rng.randint(100, 1000))
    assert not failures, f"{len(failures)} rounds failed, first: {failures[0]}"


# Reads sent around the completion timeout of a read whose completion is dropped
TIMEOUT_ROUNDS = 4


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reads_around_timeout(dut):
    env = await combining_port(dut, 19, rx=True)
    rng = env.rng
    rx = env.rx[0]
    await env.reg_write("TICK_PRESCALE", TICK_CYCLES)
    await env.reg_write("CPL_TIMEOUT", CPL_TIMEOUT_US)
    device = env.devices[0]
    device.attach_completer(rx)
    plans = []
    device.plan = lambda request: plans.pop(0) if plans else None
    reads = ReadModel(env.model, env.devices).attach(env)
    timeout_cycles = CPL_TIMEOUT_US * TICK_CYCLES
    tasks = []
    for round_number in range(TIMEOUT_ROUNDS):
        plans.append(Answer(drop_all=True))
        dropped = cocotb.start_soon(env.host.read(axi_base(0) + 0x1000 * round_number, 64, arid=0))
        await ClockCycles(dut.clk, timeout_cycles - 100)

        # Keep reads of other IDs going across the timeout
        for index in range(40):
            tasks.append(cocotb.start_soon(env.host.read(axi_base(0) + 0x1000 * round_number + 0x40 * index, 64,
                                                         arid=1 + index % 15)))
            await ClockCycles(dut.clk, 5)
        await dropped
        await ClockCycles(dut.clk, 2 * timeout_cycles)
        answered = sum(task.done() for task in tasks)
        tags = (await env.reg_read_fields("TAG_STATUS", 0))["IN_USE"]
        log.info("round %d: %d of %d reads answered, TAG_STATUS %d", round_number, answered, len(tasks), tags)
        assert answered == len(tasks) and tags == 0, f"round {round_number}: {len(tasks) - answered} reads sent " \
            f"around a completion timeout never answered, TAG_STATUS {tags}"
        await env.reg_write("ERR_STATUS", ALL_CODES, 0)
    reads.final_check()
    env.model.errors.extend(reads.errors)
    env.finish()
