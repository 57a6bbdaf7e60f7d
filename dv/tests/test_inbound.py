# Inbound path tests

import json
import logging
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotb_coverage.coverage import CoverPoint, coverage_db, coverage_section
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

ROOT = Path(__file__).resolve().parents[2]
for folder in ("dv/tb", "dv/model"):
    if str(ROOT / folder) not in sys.path:
        sys.path.insert(0, str(ROOT / folder))

from odr_env import OdrEnv, seed_from_env  # noqa: E402
from odr_inbound_model import (  # noqa: E402
    AXI_BURST_INCR,
    AXI_READ_SEGMENT,
    AXI_SIZE_32B,
    DMA_ARID,
    ERR_FATAL_MSG,
    ERR_MALFORMED,
    MSG_ERR_COR,
    MSG_ERR_FATAL,
    MSG_ERR_NONFATAL,
    InboundModel,
    byte_enables,
    fmt_type,
    type_name,
)
from odr_rx_driver import RX_NP_DEPTH, Message, dws_to_tlp, tlp_to_dws  # noqa: E402
from odr_tlp import memory_read, memory_write  # noqa: E402

MAX_LOGGED_ERRORS = 40
ERROR_CODES = 16

# Keep malformed and ERR_FATAL traffic from containing the port
TRIGGER_CLEARED = (1 << ERR_MALFORMED) | (1 << ERR_FATAL_MSG)

MSG_PM_PME = 0x18
MSG_ASSERT_INTA = 0x20
MSG_VENDOR_TYPE1 = 0x7F

log = logging.getLogger("cocotb.odr.inbound")


# Coverage

LENGTH_BINS = [(1, 1), (2, 7), (8, 8), (9, 63), (64, 64), (65, 127), (128, 128)]
OUTCOMES = ["write", "truncated", "zero_length", "poisoned", "malformed", "read", "unsupported",
            "completion", "message"]


def be_class(tlp):
    if tlp.length == 1:
        if tlp.first_be == 0:
            return "zero"
        if tlp.first_be == 0xF:
            return "full"
        return "contiguous" if tlp.first_be in (0x1, 0x2, 0x4, 0x8, 0x3, 0x6, 0xC, 0x7, 0xE) \
            else "sparse"
    if tlp.first_be == 0xF and tlp.last_be == 0xF:
        return "full"
    if tlp.first_be in (0xF, 0xE, 0xC, 0x8) and tlp.last_be in (0xF, 0x7, 0x3, 0x1):
        return "contiguous"
    return "sparse"


request_cover = coverage_section(
    CoverPoint("inbound.header_dws", xf=lambda info: info["header"], bins=[3, 4]),
    CoverPoint("inbound.start_dw", xf=lambda info: info["start"], bins=[0, 4]),
    CoverPoint("inbound.alignment", xf=lambda info: info["align"], bins=list(range(8))),
    CoverPoint("inbound.length", xf=lambda info: info["length"], bins=LENGTH_BINS,
               rel=lambda value, span: span[0] <= value <= span[1]),
    CoverPoint("inbound.be_class", xf=lambda info: info["be"],
               bins=["zero", "full", "contiguous", "sparse"]),
    CoverPoint("inbound.digest", xf=lambda info: info["digest"], bins=[False, True]),
    CoverPoint("inbound.poisoned", xf=lambda info: info["poisoned"], bins=[False, True]),
)


@request_cover
def sample_request(info):
    pass


@CoverPoint("inbound.outcome", xf=lambda outcome: outcome, bins=OUTCOMES)
def sample_outcome(outcome):
    pass


def report_coverage():
    log.info("coverage of this run:")
    bins = {}
    for name in sorted(coverage_db):
        if name.count(".") != 1 or not name.startswith("inbound."):
            continue
        point = coverage_db[name]
        missed = [str(key) for key, hits in point.detailed_coverage.items() if hits == 0]
        log.info("  %-22s %5.1f %%  %s", name, point.cover_percentage,
                 "missing " + ", ".join(missed) if missed else "")
        bins[name] = {repr(key): hits for key, hits in point.detailed_coverage.items()}

    # Leave the bins in the run folder for the session summary
    Path("coverage.json").write_text(json.dumps(bins, indent=1))


# TLP builders

def make_mwr(rng, address, length, first_be=0xF, last_be=0xF, td=False, ep=False,
             requester_id=0x0100):
    return memory_write(rng, address, length, requester_id, first_be, last_be, td, ep)


def make_mrd(address, length, tag, first_be=0xF, last_be=0xF, requester_id=0x0100):
    return memory_read(address, length, tag, requester_id, first_be, last_be)


def make_np_other(kind, tag, requester_id=0x0100, last_be=0):
    tlp = Tlp()
    tlp.fmt_type = kind
    tlp.requester_id = PcieId.from_int(requester_id)
    tlp.tag = tag
    tlp.length = 1
    tlp.first_be = 0xF
    tlp.last_be = last_be
    tlp.address = 0x10
    if kind in (TlpType.IO_WRITE, TlpType.CFG_WRITE_0):
        tlp.data = bytearray(4)
    return tlp


def make_atomic(rng, kind, address, tag, length=1, requester_id=0x0100):
    tlp = Tlp()
    tlp.fmt_type = kind
    tlp.requester_id = PcieId.from_int(requester_id)
    tlp.address = address & ~0x3
    tlp.tag = tag
    tlp.length = length
    tlp.first_be = 0xF
    tlp.last_be = 0 if length == 1 else 0xF
    tlp.data = bytearray(rng.randbytes(4 * length))
    return tlp


def with_fmt(rng, tlp, fmt):
    """Return a copy of a request under another Fmt, with stream DWs that agree with it.

    A header grown to 4 DWs gets a zero DW2, as a 64-bit address would, so the
    TLP is malformed by its Fmt and Type alone and never by its DW count.
    """
    words = tlp_to_dws(tlp)
    size = tlp.get_header_size_dw()
    header, payload = words[:size], words[size:]
    altered = Tlp(tlp)
    altered.fmt = fmt

    # Resize the header
    if altered.get_header_size_dw() > size:
        header.insert(2, 0)
    elif altered.get_header_size_dw() < size:
        del header[2]
    header[0] = (header[0] & ~(0x7 << 29)) | fmt << 29

    # Match the payload to the data bit
    if not altered.has_data():
        altered.data = bytearray()
        payload = []
    elif not payload:
        altered.data = bytearray(rng.randbytes(4 * tlp.length))
        payload = [int.from_bytes(altered.data[i:i + 4], "little")
                   for i in range(0, len(altered.data), 4)]
    return altered, header + payload


def locked_read(address, tag):
    tlp = make_mrd(address, 2, tag)
    tlp.fmt_type = TlpType.MEM_READ_LOCKED
    return tlp


def wrong_fmt_requests(rng, port, tag):
    """Non-posted Types under a Fmt that no such TLP has, and one posted control."""
    base = read_base(port) + 0x3000
    fetch_add = make_atomic(rng, TlpType.FETCH_ADD, base, tag)
    swap = make_atomic(rng, TlpType.SWAP_64, base + 0x10, tag)
    cas = make_atomic(rng, TlpType.CAS, base + 0x20, tag, 2)
    cases = [
        ("CfgWr0 with a 4-DW header", make_np_other(TlpType.CFG_WRITE_0, tag), 0b011, True),
        ("CfgRd0 with a 4-DW header", make_np_other(TlpType.CFG_READ_0, tag), 0b001, True),
        ("IORd with a 4-DW header", make_np_other(TlpType.IO_READ, tag), 0b001, True),
        ("IOWr with a 4-DW header", make_np_other(TlpType.IO_WRITE, tag), 0b011, True),
        ("FetchAdd without data", fetch_add, 0b000, True),
        ("Swap without data, 4-DW header", swap, 0b001, True),
        ("CAS without data", cas, 0b000, True),
        ("Type 00001 with data", locked_read(base + 0x40, tag), 0b010, False),
    ]
    return [(name, *with_fmt(rng, tlp, fmt), nonposted) for name, tlp, fmt, nonposted in cases]


def make_cpl(rng, tag, with_data, td=False):
    tlp = Tlp()
    tlp.fmt_type = TlpType.CPL_DATA if with_data else TlpType.CPL
    tlp.completer_id = PcieId.from_int(0x0200)
    tlp.requester_id = PcieId.from_int(0x0000)
    tlp.tag = tag
    tlp.status = CplStatus.SC
    tlp.td = td
    tlp.byte_count = 4
    if with_data:
        tlp.length = 1
        tlp.data = bytearray(rng.randbytes(4))
    return tlp


def make_message(rng, code, td=False):
    if code == MSG_VENDOR_TYPE1:
        return Message(code, TlpType.MSG_DATA_ID, data=rng.randbytes(8), td=td)
    routing = TlpType.MSG_LOCAL if code == MSG_ASSERT_INTA else TlpType.MSG_TO_RC
    return Message(code, routing, td=td)


def write_base(port, header):
    if header == 4:
        return 0x0000_0040_0000_0000 + (port << 32)
    return 0x1000_0000 + (port << 24)


def read_base(port):
    return 0x2000_0000 + (port << 24)


def random_address(rng, port, header, length, align=None, pages=64):
    page = write_base(port, header) + rng.randrange(pages) * 0x1000
    offset = rng.randrange(0, 0x1000 - 4 * length + 1) & ~0x3
    if align is not None:
        offset = (offset & ~0x1F) | (align << 2)
        while offset + 4 * length > 0x1000:
            offset -= 0x20
    return page + offset


def random_be(rng, length):
    if length == 1:
        return rng.randrange(1, 16), 0
    return rng.randrange(1, 16), rng.randrange(1, 16)


def resized(rng, tlp):
    """Return the stream DWs of an MWr with DWs added or taken away."""
    words = tlp_to_dws(tlp)
    payload = tlp.length + int(tlp.td)
    change = rng.choice((-1, -1, -3, -9, 1, 5))
    if change < 0:
        change = max(change, 1 - payload)
    if change < 0:
        return words[:change]
    return words + [rng.getrandbits(32) for _ in range(change)]


def posted_tlp(rng, port, mps_bytes, tag):
    """Draw one TLP that needs no completion, with its stream DWs if they are altered."""
    choice = rng.random()
    header = rng.choice((3, 4))
    limit = min(128, mps_bytes // 4)
    length = rng.choice((1, 2, 8, rng.randrange(1, limit + 1), limit))
    address = random_address(rng, port, header, length)
    td = rng.random() < 0.2

    if choice < 0.62:
        return make_mwr(rng, address, length, *random_be(rng, length), td=td), None
    if choice < 0.66:
        return make_mwr(rng, address, 1, 0, 0, td=td), None
    if choice < 0.70:
        return make_mwr(rng, address, length, *random_be(rng, length), td=td, ep=True), None
    if choice < 0.76:
        length = max(length, 2)
        address = random_address(rng, port, header, length)
        tlp = make_mwr(rng, address, length, *random_be(rng, length), td=td)
        return tlp, resized(rng, tlp)
    if choice < 0.80:
        # Pick one header fault
        fault = rng.randrange(3)
        if fault == 0:
            length = min(1024, mps_bytes // 4 + rng.randrange(1, 9))
            address = random_address(rng, port, header, min(length, 1024))
            return make_mwr(rng, address & ~0xFFF, length, td=td), None
        if fault == 1:
            page = write_base(port, header) + rng.randrange(64) * 0x1000
            return make_mwr(rng, page + 0xFF8, min(limit, 4), td=td), None
        return make_mwr(rng, address, max(length, 2), 0, 0xF, td=td), None
    if choice < 0.88:
        code = rng.choice((MSG_ERR_COR, MSG_ERR_NONFATAL, MSG_ERR_FATAL, MSG_PM_PME,
                           MSG_ASSERT_INTA, MSG_VENDOR_TYPE1))
        return make_message(rng, code, td), None
    if choice < 0.94:
        return make_cpl(rng, tag, rng.random() < 0.6, td), None

    # Malformed NP requests need no completion but still release their credit
    fault = rng.randrange(3)
    if fault == 0:
        page = read_base(port) + rng.randrange(4) * 0x1000
        return make_mrd(page + 0xFF0, 8, tag), None
    if fault == 1:
        return make_mrd(read_base(port), 4, tag, 0x0, 0xF), None
    kind = rng.choice((TlpType.CFG_READ_0, TlpType.IO_READ, TlpType.IO_WRITE))
    return make_np_other(kind, tag, last_be=rng.randrange(1, 16)), None


# DMA master checker

class DmaChecker:
    """Compare every AW, W and AR handshake of one DMA master with the model."""

    def __init__(self, bench, port):
        self.bench = bench
        self.port = port
        dut = bench.dut
        self.names = ("awvalid", "awready", "awaddr", "awlen", "awsize", "awburst", "awid",
                      "wvalid", "wready", "wdata", "wstrb", "wlast", "bvalid", "bready",
                      "arvalid", "arready", "araddr", "arlen", "arsize", "arburst", "arid")
        self.sig = {name: getattr(dut, f"p{port}_m_axi_{name}") for name in self.names}
        self.errors = []
        self.clear()
        cocotb.start_soon(self._run())

    def clear(self):
        self.expected = deque()
        self.active = deque()
        self.early = deque()
        self.aw_count = 0
        self.b_count = 0
        self.w_cycles = []
        self.w_stalls = []
        self.ar_count = 0
        self.max_outstanding = 0

    def error(self, text):
        if len(self.errors) < MAX_LOGGED_ERRORS:
            log.error("port %d: %s", self.port, text)
        self.errors.append(text)

    def expect(self, write):
        self.expected.append(write)

    @property
    def missing(self):
        return [write for write in self.expected if not write.optional]

    @property
    def idle(self):
        return not self.missing and not self.active and self.b_count == self.aw_count

    def _value(self, name):
        return int(self.sig[name].value)

    def _aw(self):
        addr = self._value("awaddr")
        awlen = self._value("awlen")
        self.aw_count += 1

        # Resynchronise on the address so one stray write does not fail every later one
        match = next((index for index, write in enumerate(list(self.expected)[:16])
                      if write.addr == addr), None)
        if match is None:
            self.error(f"unexpected AW addr {addr:#x} len {awlen}")
            self.active.append([None, 0, awlen])
        else:
            for _ in range(match):
                skipped = self.expected.popleft()
                if not skipped.optional:
                    self.error(f"{skipped.label}: no AXI write before the next one")
            write = self.expected.popleft()
            seen = (addr, awlen, self._value("awsize"), self._value("awburst"),
                    self._value("awid"))
            want = (write.addr, write.awlen, write.awsize, write.awburst, write.awid)
            if seen != want:
                self.error(f"{write.label}: AW (addr, len, size, burst, id) expected "
                           f"({want[0]:#x}, {want[1]}, {want[2]}, {want[3]}, {want[4]}), seen "
                           f"({seen[0]:#x}, {seen[1]}, {seen[2]}, {seen[3]}, {seen[4]})")
            self.active.append([write, 0, awlen])

        while self.early and self.active:
            self._check_beat(*self.early.popleft())

    def _check_beat(self, data, strobe, last):
        write, beat, awlen = self.active[0]
        self.active[0][1] += 1
        if write is None:
            if last or beat >= awlen:
                self.active.popleft()
            return

        if beat >= len(write.strobes):
            self.error(f"{write.label}: beat {beat} past the end of the write")
        else:
            if strobe != write.strobes[beat]:
                self.error(f"{write.label}: beat {beat} WSTRB expected "
                           f"{write.strobes[beat]:#010x}, seen {strobe:#010x}")
            lanes = data.to_bytes(32, "little")
            expected = write.data[beat]
            wrong = [lane for lane in range(32)
                     if (write.strobes[beat] >> lane & 1) and lanes[lane] != expected[lane]]
            if wrong:
                self.error(f"{write.label}: beat {beat} data wrong on lanes {wrong[:8]}")
        final = beat == awlen
        if bool(last) != final:
            self.error(f"{write.label}: beat {beat} WLAST {last} with AWLEN {awlen}")
        if final or last:
            self.active.popleft()

    def _ar(self):
        addr = self._value("araddr")
        arlen = self._value("arlen")
        self.ar_count += 1
        first = addr & ~0x1F
        end = first + 32 * (arlen + 1) - 1
        if (self._value("arid"), self._value("arsize"), self._value("arburst")) != \
                (DMA_ARID, AXI_SIZE_32B, AXI_BURST_INCR):
            self.error(f"AR addr {addr:#x} has id/size/burst {self._value('arid')}/"
                       f"{self._value('arsize')}/{self._value('arburst')}")
        if first // AXI_READ_SEGMENT != end // AXI_READ_SEGMENT:
            self.error(f"AR addr {addr:#x} len {arlen} crosses a 256-byte boundary")

    async def _run(self):
        clock = self.bench.dut.clk
        reset_n = self.bench.dut.rst_n
        while True:
            await RisingEdge(clock)
            if not reset_n.value:
                self.clear()
                continue

            if self._value("awvalid") and self._value("awready"):
                self._aw()

            if self._value("wvalid") and not self._value("wready"):
                self.w_stalls.append(self.bench.cycle)
            elif self._value("wvalid"):
                self.w_cycles.append(self.bench.cycle)
                beat = (self._value("wdata"), self._value("wstrb"), self._value("wlast"))
                if self.active:
                    self._check_beat(*beat)
                else:
                    self.early.append(beat)
                    if len(self.early) > 256:
                        self.error("W beats without an AW")
                        self.early.clear()

            if self._value("bvalid") and self._value("bready"):
                self.b_count += 1

            if self._value("arvalid") and self._value("arready"):
                self._ar()

            self.max_outstanding = max(self.max_outstanding, self.aw_count - self.b_count)


# Completion checker on the device side of the transmit stream

class CompletionChecker:
    """Match every non-MWr TLP that the device receives to an inbound NP request."""

    def __init__(self, bench, port):
        self.port = port
        self.completer_id = 0
        self.strict = True
        self.errors = []
        self.clear()
        bench.env.devices[port].np_listeners.append(self._record)

    def clear(self):
        self.pending = {}
        self.received = 0

    def error(self, text):
        if len(self.errors) < MAX_LOGGED_ERRORS:
            log.error("port %d: %s", self.port, text)
        self.errors.append(text)

    def expect_read(self, tlp, data, label):
        offset = tlp.get_first_be_offset()
        count = tlp.get_be_byte_count()
        enables = byte_enables(tlp)[offset:offset + count]
        self.pending[tlp.tag] = dict(kind="read", tlp=tlp, label=label, next=tlp.address + offset,
                                     remaining=count, data=data, enables=enables,
                                     collected=bytearray())

    def expect_ur(self, tlp, label):
        self.pending[tlp.tag] = dict(kind="ur", tlp=tlp, label=label)

    @property
    def idle(self):
        return not self.pending

    def _record(self, port, record):
        self.received += 1
        self._completion(record.tlp)

    def _completion(self, cpl):
        if cpl.fmt_type not in (TlpType.CPL, TlpType.CPL_DATA):
            self.error(f"unexpected transmit TLP {cpl.fmt_type.name}")
            return
        state = self.pending.get(cpl.tag)
        if state is None:
            if self.strict:
                self.error(f"completion with tag {cpl.tag} matches no request")
            return
        request = state["tlp"]
        label = state["label"]
        if int(cpl.requester_id) != int(request.requester_id):
            self.error(f"{label}: completion requester ID {int(cpl.requester_id):#06x}")
        if int(cpl.completer_id) != self.completer_id:
            self.error(f"{label}: completer ID expected {self.completer_id:#06x}, "
                       f"seen {int(cpl.completer_id):#06x}")

        if state["kind"] == "ur":
            if cpl.fmt_type != TlpType.CPL or cpl.status != CplStatus.UR:
                self.error(f"{label}: expected a UR completion, seen {cpl.fmt_type.name} "
                           f"status {cpl.status.name}")
            del self.pending[cpl.tag]
            return

        if cpl.fmt_type != TlpType.CPL_DATA or cpl.status != CplStatus.SC:
            self.error(f"{label}: expected CplD SC, seen {cpl.fmt_type.name} {cpl.status.name}")
            del self.pending[cpl.tag]
            return
        remaining = state["remaining"]
        if cpl.byte_count != remaining:
            self.error(f"{label}: byte count expected {remaining}, seen {cpl.byte_count}")
        if cpl.lower_address != state["next"] & 0x7F:
            self.error(f"{label}: lower address expected {state['next'] & 0x7F:#x}, "
                       f"seen {cpl.lower_address:#x}")
        skip = cpl.lower_address & 0x3
        take = min(cpl.length * 4 - skip, remaining)
        if (skip + take + 3) // 4 != cpl.length:
            self.error(f"{label}: CplD length {cpl.length} DW for {take} bytes")
        state["collected"] += bytes(cpl.data[skip:skip + take])
        state["remaining"] -= take
        state["next"] += take
        if state["remaining"] <= 0:
            # Compare only enabled bytes, because a completer need not return the others
            wrong = [index for index, enabled in enumerate(state["enables"])
                     if enabled and state["collected"][index] != state["data"][index]]
            if wrong:
                self.error(f"{label}: read data differs from memory at byte {wrong[0]}")
            del self.pending[cpl.tag]


# Testbench

class InboundBench:
    def __init__(self, dut, seed, gap=0.0, start="random", pause=0.0, completions=True):
        self.dut = dut
        self.seed = seed_from_env() + seed
        self.rng = random.Random(self.seed)
        self.env = OdrEnv(dut, self.seed)
        self.num_ports = self.env.num_ports
        self.ports = list(range(self.num_ports))
        self.mps_code = 5
        self.labels = 0
        self.single_beat_mismatches = 0
        self.host_quiet = True
        self.host_errors = []
        self.started = False

        self.drivers = self.env.attach_rx_drivers(gap=gap, start=start)
        self.rams = self.env.dma
        self.dma = [DmaChecker(self, port) for port in self.ports]
        self.cpl = [CompletionChecker(self, port) for port in self.ports]
        self.completions = completions
        for checker in self.cpl:
            checker.strict = completions
        self.failures = []
        self.models = [InboundModel(port, self.mps_code) for port in self.ports]
        self.env.cycle_listeners.append(self._watch_host)
        self.pause = pause

    @property
    def cycle(self):
        return self.env.cycle

    def _watch_host(self, cycle):
        # Inbound TLPs alone must never reach the host read or interrupt outputs
        if not self.host_quiet or self.env.in_reset:
            return
        for name in ("s_axi_rvalid", "msi_valid"):
            if int(getattr(self.dut, name).value) and len(self.host_errors) < MAX_LOGGED_ERRORS:
                text = f"cycle {cycle}: {name} asserted with no host read or MSI outstanding"
                log.error(text)
                self.host_errors.append(text)

    def set_pause(self, probability):
        def pattern(seed):
            rng = random.Random(seed)
            while True:
                yield rng.random() < probability

        for port, ram in enumerate(self.rams):
            base = self.seed * 64 + port * 8
            ram.write_if.aw_channel.set_pause_generator(pattern(base + 1))
            ram.write_if.w_channel.set_pause_generator(pattern(base + 2))
            ram.write_if.b_channel.set_pause_generator(pattern(base + 3))
            ram.read_if.ar_channel.set_pause_generator(pattern(base + 4))
            ram.read_if.r_channel.set_pause_generator(pattern(base + 5))
        self.env.set_tx_ready(1.0 - probability, stall_length=3)

    async def start(self, mps_code=5):
        """Reset the block, bring every link up and program the ports."""
        self.mps_code = mps_code
        if self.started:
            for port in self.ports:
                self.drivers[port].clear()
                self.cpl[port].clear()
            await self.env.reset(cycles=6)
            await self.env.bring_links_up()
        else:
            await self.env.start()
            self.started = True
            if self.pause:
                self.set_pause(self.pause)

        # Program the ports and clear what link-up may have logged
        for port in self.ports:
            requester = 0x0008 + (port << 8)
            await self.env.setup_port(port, requester_id=requester, mps=mps_code)
            trigger = self.env.regs.reset("ERR_TRIGGER", port) & ~TRIGGER_CLEARED
            await self.env.reg_write("ERR_TRIGGER", trigger, port)
            await self.env.reg_write("ERR_STATUS", (1 << ERROR_CODES) - 1, port)
            self.cpl[port].completer_id = requester
            self.models[port] = InboundModel(port, mps_code)
        log.info("links up on %d ports, MPS %d bytes", self.num_ports, 128 << mps_code)

    def preload(self, port, address, length):
        data = self.rng.randbytes(length)
        self.rams[port].write(address, data)
        for index, value in enumerate(data):
            self.models[port].memory[address + index] = value

    def send(self, port, tlp, start=None, dws=None, label=None):
        """Queue one TLP on a port and record what the model expects of it."""
        self.labels += 1
        kind = type_name(tlp)
        label = label or f"#{self.labels} {kind} addr {tlp.address:#x} len {tlp.length} " \
                         f"be {tlp.first_be:x}/{tlp.last_be:x}"
        words = dws if dws is not None else tlp_to_dws(tlp)
        model = self.models[port]

        # Queue first, because the outcome of a wrong DW count depends on the start position
        position = self.drivers[port].send(tlp, start=start, dws=words)
        outcome = model.expect(tlp, dw_count=len(words), label=label, start=position)
        if len(words) != model.expected_dws(tlp) and model.ends_in_first_beat(len(words), position):
            self.single_beat_mismatches += 1

        if outcome.write is not None:
            self.dma[port].expect(outcome.write)
        elif self.completions and outcome.kind == "read":
            size = tlp.get_be_byte_count()
            first = tlp.address + tlp.get_first_be_offset()
            self.cpl[port].expect_read(tlp, model.read_bytes(first, size), label)
        elif self.completions and outcome.kind == "unsupported":
            self.cpl[port].expect_ur(tlp, label)

        sample_outcome(outcome.kind)
        if outcome.kind == "truncated":
            log.info("port %d: %s sent as %d DWs from DW%d, header asks for %d", port, label,
                     len(words), position, model.expected_dws(tlp))
        if fmt_type(tlp) in (TlpType.MEM_WRITE, TlpType.MEM_WRITE_64, TlpType.MEM_READ,
                             TlpType.MEM_READ_64):
            sample_request(dict(header=tlp.get_header_size_dw(), start=position,
                                align=(tlp.address >> 2) & 0x7, length=tlp.length,
                                be=be_class(tlp), digest=tlp.td, poisoned=tlp.ep))
        return outcome

    async def settle_releases(self, phase, quiet=64, limit=4000):
        """Wait for the receive streams to empty and compare releases with NP requests."""
        start = self.cycle
        while any(self.drivers[port].busy for port in self.ports) and self.cycle - start < limit:
            await ClockCycles(self.dut.clk, 16)
        await ClockCycles(self.dut.clk, quiet)
        for port in self.ports:
            driver = self.drivers[port]
            log.info("port %d, after %s: %d NP requests sent, %d rx_np_release pulses", port,
                     phase, driver.np_sent, driver.np_released)
            if driver.np_released != driver.np_sent:
                self.failures.append(f"port {port}, after {phase}: {driver.np_sent} NP requests "
                                     f"sent, {driver.np_released} rx_np_release pulses")

    def busy(self):
        for port in self.ports:
            if self.drivers[port].busy or not self.dma[port].idle or not self.cpl[port].idle:
                return True
        return False

    def progress(self):
        return sum(self.drivers[port].beats_sent + len(self.dma[port].w_cycles)
                   + self.dma[port].b_count + self.cpl[port].received for port in self.ports)

    async def drain(self, stall=4000, quiet=64):
        """Wait until every port is idle, then a few more cycles for stray traffic."""
        start = self.cycle
        last = (self.progress(), self.cycle)
        while self.busy():
            await ClockCycles(self.dut.clk, 16)
            if self.progress() != last[0]:
                last = (self.progress(), self.cycle)
            elif self.cycle - last[1] > stall:
                log.error("no progress for %d cycles", stall)
                break
        await ClockCycles(self.dut.clk, quiet)
        for port in self.ports:
            driver, dma, cpl = self.drivers[port], self.dma[port], self.cpl[port]
            if driver.busy:
                dma.error(f"receive stream still busy with rx_ready {int(driver.rx_ready.value)} "
                          f"and {driver.np_credits} NP credits")
            missing = dma.missing
            if missing:
                dma.error(f"{len(missing)} AXI writes missing, first {missing[0].label}")
            if dma.active:
                dma.error(f"{len(dma.active)} AXI writes without all their W beats")
            if dma.aw_count != dma.b_count:
                dma.error(f"{dma.aw_count - dma.b_count} writes without BRESP")
            for state in cpl.pending.values():
                cpl.error(f"{state['label']}: completion missing")
        log.info("drained after %d cycles", self.cycle - start)

    def summary(self, port):
        model, driver, dma = self.models[port], self.drivers[port], self.dma[port]
        log.info("port %d: %d writes, %d AW, %d B, %d AR, %d NP requests, %d completions, "
                 "%d receive beats, %d shared beats, peak %d writes outstanding", port,
                 len(model.writes), dma.aw_count, dma.b_count, dma.ar_count, driver.np_sent,
                 self.cpl[port].received, driver.beats_sent, driver.packer.shared,
                 dma.max_outstanding)

    async def check(self):
        """Finish the test with the data path of every port checked against its model."""
        await self.drain()
        failures = list(self.host_errors) + self.failures
        for port in self.ports:
            model = self.models[port]
            driver = self.drivers[port]
            failures += [f"port {port}: {text}" for text in self.dma[port].errors]
            failures += [f"port {port}: {text}" for text in self.cpl[port].errors]
            failures += driver.errors

            # Count NP releases
            if driver.np_released != driver.np_sent or driver.np_sent != model.np_requests:
                failures.append(f"port {port}: {model.np_requests} NP requests modelled, "
                                f"{driver.np_sent} sent, {driver.np_released} rx_np_release "
                                f"pulses")

            # Compare host memory with the image
            wrong = self.compare_memory(port)
            if wrong:
                failures.append(f"port {port}: {len(wrong)} memory bytes differ, first at "
                                f"{wrong[0]:#x}")
            self.summary(port)

        # Stray TLPs on the transmit stream show up in the device and downstream model
        self.env.model.final_check(self.env.devices)
        failures += self.env.errors()
        self.finish(failures)

    async def check_error_status(self):
        """Finish the test with ERR_STATUS of every port compared with the model."""
        await self.drain()
        failures = []
        for port in self.ports:
            status = await self.env.reg_read("ERR_STATUS", port)
            expected = sum(1 << code for code in self.models[port].errors)
            log.info("port %d: ERR_STATUS %#06x, model %#06x", port, status, expected)
            for code in range(ERROR_CODES):
                if (status ^ expected) >> code & 1:
                    failures.append(f"port {port}: ERR_STATUS bit {code} expected "
                                    f"{expected >> code & 1}, seen {status >> code & 1}")
        self.finish(failures)

    def finish(self, failures):
        report_coverage()
        for text in failures[:MAX_LOGGED_ERRORS]:
            log.error(text)
        assert not failures, f"{len(failures)} failures, first: {failures[0]}"

    def compare_memory(self, port):
        memory = self.models[port].memory
        ram = self.rams[port]
        wrong = []
        addresses = sorted(memory)
        index = 0
        while index < len(addresses):
            end = index
            while end + 1 < len(addresses) and addresses[end + 1] == addresses[end] + 1:
                end += 1
            base = addresses[index]
            seen = ram.read(base, end - index + 1)
            for offset, value in enumerate(seen):
                if value != memory[base + offset]:
                    wrong.append(base + offset)
            index = end + 1
        return wrong


# Stimulus shared by data-path and error-status tests

async def digest_poisoned_traffic(dut):
    bench = InboundBench(dut, seed=14, gap=0.2)
    await bench.start()
    rng = bench.rng

    for port in bench.ports:
        log.info("port %d: digest, poisoned and zero-length writes", port)
        for index in range(120):
            header = rng.choice((3, 4))
            length = rng.randrange(1, 33)
            address = random_address(rng, port, header, length)
            choice = index % 4
            if choice == 0:
                tlp = make_mwr(rng, address, length, *random_be(rng, length), td=True)
            elif choice == 1:
                tlp = make_mwr(rng, address, length, *random_be(rng, length),
                               td=rng.random() < 0.5, ep=True)
            elif choice == 2:
                tlp = make_mwr(rng, address, 1, 0, 0, td=rng.random() < 0.5)
            else:
                tlp = make_mwr(rng, address, length, *random_be(rng, length))
            bench.send(port, tlp)
    return bench


async def malformed_traffic(dut):
    bench = InboundBench(dut, seed=15, gap=0.1)
    await bench.start(mps_code=0)
    rng = bench.rng

    for port in bench.ports:
        def good():
            length = rng.randrange(1, 33)
            header = rng.choice((3, 4))
            address = random_address(rng, port, header, length)
            bench.send(port, make_mwr(rng, address, length, *random_be(rng, length)))

        for header in (3, 4):
            base = write_base(port, header) + 0x80000
            cases = []

            # Build payloads above MPS
            cases.append(("above MPS", make_mwr(rng, base, 33), None, "malformed"))
            cases.append(("above MPS", make_mwr(rng, base + 0x1000, 64), None, "malformed"))

            # Build 4 KB crossings
            cases.append(("4 KB crossing", make_mwr(rng, base + 0x2FFC, 2), None, "malformed"))
            cases.append(("4 KB crossing", make_mwr(rng, base + 0x3FC4, 16), None, "malformed"))

            # Build bad byte enables
            tlp = make_mwr(rng, base + 0x4000, 1, 0xF)
            tlp.last_be = 0x3
            cases.append(("1 DW with Last BE", tlp, None, "malformed"))
            cases.append(("zero First BE", make_mwr(rng, base + 0x5000, 4, 0x0, 0xF), None,
                          "malformed"))
            cases.append(("zero Last BE", make_mwr(rng, base + 0x6000, 4, 0xF, 0x0), None,
                          "malformed"))
            cases.append(("zero First and Last BE", make_mwr(rng, base + 0x6100, 2, 0, 0), None,
                          "malformed"))

            # Build DW counts that disagree with the header
            tlp = make_mwr(rng, base + 0x7000, 8)
            cases.append(("extra DW", tlp, tlp_to_dws(tlp) + [0x12345678], "truncated"))
            tlp = make_mwr(rng, base + 0x7100, 13, 0xE, 0x7)
            cases.append(("5 extra DWs", tlp, tlp_to_dws(tlp) + [0xA5A5A5A5] * 5, "truncated"))
            tlp = make_mwr(rng, base + 0x8000, 8)
            cases.append(("missing DW", tlp, tlp_to_dws(tlp)[:-1], "truncated"))
            tlp = make_mwr(rng, base + 0x8104, 24, 0xC, 0x3)
            cases.append(("11 missing DWs", tlp, tlp_to_dws(tlp)[:-11], "truncated"))
            tlp = make_mwr(rng, base + 0x8200, 2)
            cases.append(("no payload", tlp, tlp_to_dws(tlp)[:-2], "malformed"))
            tlp = make_mwr(rng, base + 0x9000, 8, td=True)
            cases.append(("missing digest", tlp, tlp_to_dws(tlp)[:-1], "truncated"))
            tlp = make_mwr(rng, base + 0x9114, 6, 0x8, 0xF, td=True)
            cases.append(("extra DW with digest", tlp, tlp_to_dws(tlp) + [0x0BADF00D],
                          "truncated"))
            tlp = make_mwr(rng, base + 0x9200, 8, ep=True)
            cases.append(("poisoned, missing DW", tlp, tlp_to_dws(tlp)[:-1], "malformed"))

            for name, tlp, words, kind in cases:
                log.info("port %d: malformed, %s, %d-DW header", port, name, header)
                good()
                outcome = bench.send(port, tlp, dws=words, label=f"malformed {name}")
                assert outcome.kind == kind, f"model gave {outcome.kind} for {name}"
                good()
    return bench


async def malformed_nonposted_traffic(dut):
    # Check releases and credits only, because completions have their own test
    bench = InboundBench(dut, seed=26, gap=0.1, completions=False)
    await bench.start()
    rng = bench.rng
    tag = 0

    for port in bench.ports:
        bench.preload(port, read_base(port), 0x1000)

    def good(port):
        length = rng.randrange(1, 33)
        address = random_address(rng, port, rng.choice((3, 4)), length)
        bench.send(port, make_mwr(rng, address, length, *random_be(rng, length)))

    def ordinary(port, tag):
        choice = rng.randrange(4)
        if choice == 0:
            length = rng.randrange(1, 17)
            return make_mrd(read_base(port) + 0x40 * rng.randrange(48), length, tag)
        if choice == 1:
            kind = rng.choice((TlpType.CFG_READ_0, TlpType.CFG_WRITE_0, TlpType.IO_READ,
                               TlpType.IO_WRITE))
            return make_np_other(kind, tag)
        kind = rng.choice((TlpType.FETCH_ADD, TlpType.SWAP, TlpType.CAS))
        length = 2 if kind == TlpType.CAS else 1
        return make_atomic(rng, kind, read_base(port) + 0x3800 + 8 * rng.randrange(64), tag, length)

    # Send each fault alone between writes
    for port in bench.ports:
        log.info("port %d: wrong-Fmt NP requests one at a time", port)
        for name, tlp, words, nonposted in wrong_fmt_requests(rng, port, tag):
            for start in (0, 4):
                good(port)
                outcome = bench.send(port, tlp, start=start, dws=words, label=name)
                assert outcome.kind == "malformed", f"model gave {outcome.kind} for {name}"
                good(port)
            tag = (tag + 1) % 256
    await bench.settle_releases("single wrong-Fmt requests")

    # Send a full queue of faults and then ordinary NP requests
    for port in bench.ports:
        log.info("port %d: %d wrong-Fmt NP requests in a row, then %d ordinary ones", port,
                 RX_NP_DEPTH, RX_NP_DEPTH // 2)
        faults = [case for case in wrong_fmt_requests(rng, port, tag) if case[3]]
        for index in range(RX_NP_DEPTH):
            name, tlp, words, _ = rng.choice(faults)
            bench.send(port, tlp, dws=words, label=f"{name}, {index + 1} of {RX_NP_DEPTH}")
        for index in range(RX_NP_DEPTH // 2):
            bench.send(port, ordinary(port, tag))
            tag = (tag + 1) % 256
    await bench.settle_releases("a full queue of wrong-Fmt requests")

    for port in bench.ports:
        driver = bench.drivers[port]
        log.info("port %d: NP credit fell to %d, %d cycles an NP request waited for credit",
                 port, driver.min_credits, driver.credit_waits)
        if driver.min_credits == 0:
            bench.failures.append(f"port {port}: NP credit ran out, an NP request waited "
                                  f"{driver.credit_waits} cycles")
    return bench


async def posted_random_traffic(dut, count=400):
    bench = InboundBench(dut, seed=21, gap=0.15, pause=0.15)
    await bench.start(mps_code=1)
    rng = bench.rng
    tag = 0
    per_port = count if bench.num_ports <= 2 else max(100, count * 2 // bench.num_ports)

    for index in range(per_port * bench.num_ports):
        port = rng.choice(bench.ports)
        tlp, words = posted_tlp(rng, port, 128 << bench.mps_code, tag)
        tag = (tag + 1) % 256
        bench.send(port, tlp, dws=words)
        if index % 200 == 199:
            log.info("queued %d TLPs", index + 1)

    # Make sure the mix still holds wrong DW counts that end in their first beat
    log.info("%d TLPs with a wrong DW count end in the beat that starts them",
             bench.single_beat_mismatches)
    assert bench.single_beat_mismatches, "no single-beat DW count mismatch was generated"
    return bench


# Data-path tests

@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_alignment_and_byte_enables(dut):
    """Every addr[4:2], every legal First and Last BE, both header sizes."""
    bench = InboundBench(dut, seed=11, gap=0.2)
    await bench.start()
    rng = bench.rng

    for port in bench.ports:
        for header in (3, 4):
            for align in range(8):
                log.info("port %d, %d-DW header, addr[4:2] %d", port, header, align)

                # Send 1-DW writes with every First BE
                for first_be in range(16):
                    address = random_address(rng, port, header, 1, align)
                    bench.send(port, make_mwr(rng, address, 1, first_be, 0))

                # Send longer writes with every First BE and every Last BE
                for be in range(1, 16):
                    length = rng.randrange(2, 20)
                    address = random_address(rng, port, header, length, align)
                    bench.send(port, make_mwr(rng, address, length, be, rng.randrange(1, 16)))
                    length = rng.randrange(2, 20)
                    address = random_address(rng, port, header, length, align)
                    bench.send(port, make_mwr(rng, address, length, rng.randrange(1, 16), be))
                await bench.drivers[port].wait_idle()
    await bench.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_lengths(dut):
    """Lengths 1 to 128 DW and 256-byte writes at every alignment."""
    bench = InboundBench(dut, seed=12, gap=0.1)
    await bench.start(mps_code=2)
    rng = bench.rng

    for port in bench.ports:
        log.info("port %d: lengths 1 to 128 DW", port)
        for length in range(1, 129):
            header = rng.choice((3, 4))
            address = random_address(rng, port, header, length, rng.randrange(8))
            first_be, last_be = random_be(rng, length)
            bench.send(port, make_mwr(rng, address, length, first_be, last_be))

        log.info("port %d: 256-byte writes", port)
        for align in range(8):
            for header in (3, 4):
                address = random_address(rng, port, header, 64, align)
                bench.send(port, make_mwr(rng, address, 64))
    await bench.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_start_positions(dut):
    """DW0 and DW4 starts, with TLPs ending in DW0..3 followed by a DW4 start."""
    bench = InboundBench(dut, seed=13)
    await bench.start()
    rng = bench.rng

    for port in bench.ports:
        for pattern in ("dw0", "dw4", "alternate", "shared"):
            log.info("port %d: start pattern %s", port, pattern)
            for index in range(48):
                header = (3, 4)[index % 2]
                td = index % 3 == 0
                if pattern == "shared":
                    # Size the TLP to end in DW0..3 of a beat that starts at DW0
                    end_dw = (index // 2) % 4
                    total = 8 * rng.randrange(1, 5) + end_dw + 1
                    length = total - header - int(td)
                    start = 0 if index % 2 == 0 else 4
                else:
                    length = rng.randrange(1, 40)
                    start = {"dw0": 0, "dw4": 4}.get(pattern, 4 * (index % 2))
                address = random_address(rng, port, header, length)
                tlp = make_mwr(rng, address, length, *random_be(rng, length), td=td)
                bench.send(port, tlp, start=start)
            await bench.drivers[port].wait_idle()

        shared = bench.drivers[port].packer.shared
        log.info("port %d: %d beats carried the end of one TLP and the start of the next",
                 port, shared)
        assert shared > 0, "no shared beats were generated"
    await bench.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_digest_poisoned_zero_length(dut):
    """Digests are stripped, poisoned and zero-length writes issue no AXI write."""
    bench = await digest_poisoned_traffic(dut)
    await bench.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_malformed(dut):
    """Header faults and one-beat size faults are dropped, longer ones written as received."""
    bench = await malformed_traffic(dut)
    await bench.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_malformed_nonposted(dut):
    """Non-posted Types with a wrong Fmt release their credit, also a full queue of them."""
    bench = await malformed_nonposted_traffic(dut)
    await bench.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_single_beat_length_mismatch(dut):
    """MWr whose wrong DW count ends in the beat that starts it is dropped."""
    bench = InboundBench(dut, seed=25, gap=0.1)
    await bench.start(mps_code=0)
    rng = bench.rng

    for port in bench.ports:
        def good():
            length = rng.randrange(9, 33)
            address = random_address(rng, port, 3, length)
            bench.send(port, make_mwr(rng, address, length, *random_be(rng, length)))

        for header in (3, 4):
            for start in (0, 4):
                room = 8 - start - header
                base = write_base(port, header) + 0xC0000 + (start << 12)
                cases = []

                # Build short and long TLPs that fit in one beat
                tlp = make_mwr(rng, base + 0x30C, 1, 0xF, 0)
                cases.append(("no payload", tlp, tlp_to_dws(tlp)[:-1]))
                if room >= 1:
                    tlp = make_mwr(rng, base + 0x10, room + 1, 0xF, 0xF)
                    cases.append(("missing DW", tlp, tlp_to_dws(tlp)[:-1]))
                    tlp = make_mwr(rng, base + 0x114, room, 0xE, 0xF, td=True)
                    cases.append(("missing digest", tlp, tlp_to_dws(tlp)[:-1]))
                if room >= 2:
                    tlp = make_mwr(rng, base + 0x208, room - 1, 0xC, 0x7)
                    cases.append(("extra DW", tlp, tlp_to_dws(tlp) + [0x5A5A5A5A]))

                for name, tlp, words in cases:
                    log.info("port %d: %s in one beat, %d-DW header from DW%d", port, name,
                             header, start)
                    good()
                    outcome = bench.send(port, tlp, start=start, dws=words,
                                         label=f"{name} in one beat")
                    assert outcome.kind == "malformed", f"model gave {outcome.kind} for {name}"
                    good()
    await bench.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_nonposted_and_completions(dut):
    """NP requests and completions are consumed, with one release per NP request."""
    bench = InboundBench(dut, seed=16, gap=0.1)
    await bench.start()
    rng = bench.rng
    tag = 0

    for port in bench.ports:
        bench.preload(port, read_base(port), 0x4000)

    for port in bench.ports:
        log.info("port %d: reads after writes", port)
        for index in range(8):
            length = rng.randrange(1, 40)
            address = random_address(rng, port, 3, length)
            bench.send(port, make_mwr(rng, address, length))
            bench.send(port, make_mrd(address, length, tag))
            tag = (tag + 1) % 256

        log.info("port %d: %d mixed NP requests and completions", port, 100)
        for index in range(100):
            choice = rng.randrange(6)
            if choice < 3:
                length = rng.randrange(1, 65)
                address = read_base(port) + (rng.randrange(0, 0x4000 - 4 * length) & ~0x3)
                while (address & 0xFFF) + 4 * length > 0x1000:
                    address -= 0x40
                first_be, last_be = random_be(rng, length)
                bench.send(port, make_mrd(address, length, tag, first_be, last_be))
            elif choice == 3:
                kind = rng.choice((TlpType.CFG_READ_0, TlpType.CFG_WRITE_0, TlpType.IO_READ,
                                   TlpType.IO_WRITE))
                bench.send(port, make_np_other(kind, tag))
            elif choice == 4:
                bench.send(port, make_cpl(rng, tag, rng.random() < 0.5))
            else:
                length = rng.randrange(1, 33)
                address = random_address(rng, port, 4, length)
                bench.send(port, make_mwr(rng, address, length, *random_be(rng, length)))
            tag = (tag + 1) % 256
    await bench.check()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_both_ports_backpressure(dut):
    """Writes and reads on every port at once with backpressure on every AXI channel."""
    bench = InboundBench(dut, seed=17, gap=0.3, pause=0.4)
    await bench.start(mps_code=2)
    rng = bench.rng

    for port in bench.ports:
        bench.preload(port, read_base(port), 0x2000)

    # Count tags per port, because a counter shared by eight ports wraps while older reads are still queued
    tags = [0] * bench.num_ports
    for index in range(300):
        for port in bench.ports:
            choice = rng.random()
            if choice < 0.8:
                header = rng.choice((3, 4))
                length = rng.choice((1, 2, rng.randrange(1, 129), 64))
                address = random_address(rng, port, header, length)
                tlp = make_mwr(rng, address, length, *random_be(rng, length),
                               td=rng.random() < 0.2, ep=rng.random() < 0.05)
                if rng.random() < 0.05:
                    tlp = make_mwr(rng, address, 1, 0, 0)
            else:
                length = rng.randrange(1, 65)
                address = read_base(port) + (rng.randrange(0, 0x2000 - 4 * length) & ~0x3)
                while (address & 0xFFF) + 4 * length > 0x1000:
                    address -= 0x40
                tlp = make_mrd(address, length, tags[port])
                tags[port] = (tags[port] + 1) % 256
            bench.send(port, tlp)
        if index % 100 == 99:
            log.info("queued %d TLPs per port", index + 1)
    await bench.check()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_posted_backpressure(dut):
    """TLPs that need no completion on every port at once, every AXI channel stalled."""
    bench = InboundBench(dut, seed=22, gap=0.3, pause=0.4)
    await bench.start(mps_code=2)
    rng = bench.rng
    per_port = 300 if bench.num_ports <= 2 else 120

    tag = 0
    for index in range(per_port):
        for port in bench.ports:
            tlp, words = posted_tlp(rng, port, 128 << bench.mps_code, tag)
            tag = (tag + 1) % 256
            bench.send(port, tlp, dws=words)
        if index % 100 == 99:
            log.info("queued %d TLPs per port", index + 1)
    await bench.check()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_reset_under_traffic(dut):
    """Reset in the middle of traffic, then run clean traffic and check it exactly."""
    bench = InboundBench(dut, seed=18, gap=0.1, pause=0.2)
    await bench.start()
    rng = bench.rng

    for port in bench.ports:
        for index in range(200):
            length = rng.randrange(1, 65)
            address = random_address(rng, port, 4, length)
            bench.send(port, make_mwr(rng, address, length))
    await ClockCycles(dut.clk, 300 + rng.randrange(200))

    log.info("reset under traffic at cycle %d", bench.cycle)
    await bench.start()

    log.info("clean traffic after reset")
    for port in bench.ports:
        for index in range(150):
            length = rng.randrange(1, 65)
            address = random_address(rng, port, 3, length)
            bench.send(port, make_mwr(rng, address, length, *random_be(rng, length),
                                      td=rng.random() < 0.3))
    await bench.check()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_random_mix(dut):
    """Random writes, reads and completions, random start positions and gaps."""
    bench = InboundBench(dut, seed=19, gap=0.15, pause=0.15)
    await bench.start(mps_code=1)
    rng = bench.rng
    tag = 0

    for port in bench.ports:
        bench.preload(port, read_base(port), 0x1000)

    for index in range(400):
        port = rng.choice(bench.ports)
        choice = rng.random()
        if choice < 0.85:
            header = rng.choice((3, 4))
            length = rng.randrange(1, 65)
            address = random_address(rng, port, header, length)
            bench.send(port, make_mwr(rng, address, length, *random_be(rng, length),
                                      td=rng.random() < 0.25, ep=rng.random() < 0.03))
        elif choice < 0.95:
            length = rng.randrange(1, 33)
            address = read_base(port) + (rng.randrange(0, 0x1000 - 4 * length) & ~0x3)
            bench.send(port, make_mrd(address, length, tag))
            tag = (tag + 1) % 256
        else:
            bench.send(port, make_cpl(rng, tag, True))
            tag = (tag + 1) % 256
    await bench.check()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_posted_random(dut):
    """Random TLPs that need no completion, random start positions, gaps and stalls."""
    bench = await posted_random_traffic(dut)
    await bench.check()


# Error-status tests

@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_poisoned_error_status(dut):
    """Poisoned writes set ERR_STATUS bit 8 and nothing else."""
    bench = await digest_poisoned_traffic(dut)
    await bench.check_error_status()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_malformed_error_status(dut):
    """Malformed TLPs, wrong DW counts included, set ERR_STATUS bit 0."""
    bench = await malformed_traffic(dut)
    await bench.check_error_status()


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_malformed_nonposted_error_status(dut):
    """Wrong-Fmt NP requests set ERR_STATUS bit 0 and unsupported ones bit 12."""
    bench = await malformed_nonposted_traffic(dut)
    await bench.check_error_status()


@cocotb.test(timeout_time=6, timeout_unit="ms")
async def test_posted_random_error_status(dut):
    """Messages, stray completions, poisoned and malformed TLPs set their status bits."""
    bench = await posted_random_traffic(dut)
    await bench.check_error_status()


# Throughput

async def measure_throughput(dut, start, seed):
    bench = InboundBench(dut, seed=seed, gap=0.0, start=start)
    await bench.start(mps_code=1)
    rng = bench.rng
    count = 400
    warmup = 400
    window = 2000

    for port in bench.ports:
        for index in range(count):
            address = write_base(port, 3) + index * 0x100
            bench.send(port, make_mwr(rng, address, 64))

    await ClockCycles(dut.clk, warmup + window + 50)
    figures = []
    for port in bench.ports:
        cycles = bench.dma[port].w_cycles
        if not cycles:
            figures.append((port, 0.0))
            continue
        first = cycles[0] + warmup
        beats = sum(1 for cycle in cycles if first <= cycle < first + window)
        stalls = sum(1 for cycle in bench.dma[port].w_stalls if first <= cycle < first + window)
        log.info("port %d: %d W beats and %d cycles with WREADY low in %d cycles", port, beats,
                 stalls, window)
        figures.append((port, beats / window))

    await bench.check()
    return figures


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_inbound_throughput(dut):
    """256-byte MWr on a packed receive stream at one beat per cycle on every port."""
    figures = await measure_throughput(dut, "dense", seed=20)
    for port, figure in figures:
        log.info("inbound throughput port %d: %.3f W beats per cycle", port, figure)
    slow = [port for port, figure in figures if figure < 0.90]
    assert not slow, f"ports {slow} below 0.90 W beats per cycle"


async def report_throughput(dut, start, seed):
    figures = await measure_throughput(dut, start, seed=seed)
    for port, figure in figures:
        log.info("inbound throughput port %d, DW%d starts: %.3f W beats per cycle", port, start, figure)
    assert all(figure > 0 for _, figure in figures), "a port wrote nothing"


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_inbound_throughput_dw0(dut):
    """The same load with every TLP starting at DW0, reported for information."""
    await report_throughput(dut, 0, seed=23)


@cocotb.test(timeout_time=4, timeout_unit="ms")
async def test_inbound_throughput_dw4(dut):
    """The same load with every TLP starting at DW4, reported for information."""
    await report_throughput(dut, 4, seed=24)
