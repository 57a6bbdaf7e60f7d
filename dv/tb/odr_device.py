# Downstream link partner of one port

import bisect
import logging
import struct
from dataclasses import dataclass, field

from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

DW_PER_BEAT = 8
HDR_RANGE = 1 << 8
DATA_RANGE = 1 << 12

CREDIT_UPDATE_LAG = 8

FIRST_BE_LEGAL = {0xF, 0xE, 0xC, 0x8}
LAST_BE_LEGAL = {0xF, 0x7, 0x3, 0x1}

POSTED = "p"
NON_POSTED = "np"
COMPLETION = "cpl"
CREDIT_TYPES = (POSTED, NON_POSTED, COMPLETION)

MEMORY_WRITES = {TlpType.MEM_WRITE, TlpType.MEM_WRITE_64}
MEMORY_READS = {TlpType.MEM_READ, TlpType.MEM_READ_64}
COMPLETIONS = {TlpType.CPL, TlpType.CPL_DATA, TlpType.CPL_LOCKED, TlpType.CPL_LOCKED_DATA}
CONFIG_REQUESTS = {TlpType.CFG_READ_0, TlpType.CFG_WRITE_0}
ANSWERED = MEMORY_READS | CONFIG_REQUESTS

STATUS_CODES = {"SC": CplStatus.SC, "UR": CplStatus.UR, "CA": CplStatus.CA, "CRS": CplStatus.CRS}


def credit_type(tlp):
    if tlp.fmt_type in MEMORY_WRITES or tlp.type & 0x18 == 0x10:
        return POSTED
    if tlp.fmt_type in COMPLETIONS:
        return COMPLETION
    return NON_POSTED


def credit_need(tlp):
    data = (tlp.length + 3) // 4 if tlp.has_data() else 0
    return 1, data


def fits(limit, consumed, need, size):
    return (limit - (consumed + need)) % size <= size // 2


def byte_enables(tlp):
    enables = []
    for index in range(tlp.length):
        if index == 0:
            enables.append(tlp.first_be)
        elif index == tlp.length - 1:
            enables.append(tlp.last_be)
        else:
            enables.append(0xF)
    return enables


def wire_to_bytes(dws):
    header_dws = 4 if (dws[0] >> 29) & 1 else 3
    header = b"".join(struct.pack(">I", dw) for dw in dws[:header_dws])
    payload = b"".join(struct.pack("<I", dw) for dw in dws[header_dws:])
    return header + payload, header_dws


def tlp_to_wire(tlp):
    raw = bytes(tlp.pack())
    header_dws = tlp.get_header_size_dw()
    dws = [struct.unpack(">I", raw[4 * index : 4 * index + 4])[0] for index in range(header_dws)]
    dws += [struct.unpack("<I", raw[4 * index : 4 * index + 4])[0] for index in range(header_dws, len(raw) // 4)]
    return dws


@dataclass
class CreditState:
    hdr_limit: int = 0
    data_limit: int = 0
    hdr_infinite: bool = True
    data_infinite: bool = True
    hdr_consumed: int = 0
    data_consumed: int = 0
    hdr_withheld: int = 0
    data_withheld: int = 0
    initialized: bool = False


@dataclass
class Answer:
    """How the device answers one request: status, poisoned and dropped completions, delay.

    short maps a completion index to the payload DWs sent before its early end beat. The cut must run past the
    first beat, because the receive path drops a TLP that ends in its first beat whole and fails nothing.
    """

    status: str = "SC"
    delay: int = None
    poison: set = field(default_factory=set)
    drop: set = field(default_factory=set)
    drop_all: bool = False
    gaps: list = None
    late: bool = False
    short: dict = field(default_factory=dict)


@dataclass
class Request:
    tlp: Tlp
    cycle: int
    serial: int
    data: bytes = b""
    answer: Answer = None
    completions: list = field(default_factory=list)
    sent_cycles: list = field(default_factory=list)


def completion_chunks(start, count, rcb, mps, split=1.0, rng=None):
    """Byte ranges of the completions of a read, cut only at RCB boundaries and never above MPS."""
    chunks = []
    address = start
    end = start + count
    chunk_start = start
    while address < end:
        boundary = min(end, (address // rcb + 1) * rcb)
        address = boundary
        if address >= end:
            break
        too_long = address + rcb - chunk_start > mps
        wanted = rng.random() < split if rng is not None else split >= 1.0
        if too_long or wanted:
            chunks.append((chunk_start, address - chunk_start))
            chunk_start = address
    chunks.append((chunk_start, end - chunk_start))
    return chunks


@dataclass
class ReceivedTlp:
    tlp: Tlp
    cycle: int
    end_cycle: int
    dws: list
    nullified: bool = False
    bytes_written: list = field(default_factory=list)


class OdrDevice:
    def __init__(self, dut, port, rng, log=None):
        self.port = port
        self.rng = rng
        self.log = log or logging.getLogger(f"cocotb.odr.device{port}")
        prefix = f"p{port}_"
        self.tx_valid = getattr(dut, prefix + "tx_valid")
        self.tx_ready = getattr(dut, prefix + "tx_ready")
        self.tx_data = getattr(dut, prefix + "tx_data")
        self.tx_sop = getattr(dut, prefix + "tx_sop")
        self.tx_eop = getattr(dut, prefix + "tx_eop")
        self.tx_eop_dw = getattr(dut, prefix + "tx_eop_dw")
        self.tx_nullify = getattr(dut, prefix + "tx_nullify")
        self.link_up = getattr(dut, prefix + "link_up")
        self.fc = {
            kind: (
                getattr(dut, f"{prefix}fc_{kind}_valid"),
                getattr(dut, f"{prefix}fc_{kind}_hdr"),
                getattr(dut, f"{prefix}fc_{kind}_data"),
            )
            for kind in CREDIT_TYPES
        }

        self.requester_id = 0
        self.mps_bytes = 128
        self.ready_probability = 1.0
        self.stall_length = 1
        self.stall_left = 0
        self.return_delay = 0
        self.auto_return = True
        self.withhold = False
        self.withhold_types = set()

        self.memory = {}
        self.config_space = {}
        self.completer = None
        self.completer_id = 0
        self.rcb_bytes = 64
        self.split = 1.0
        self.cpl_delay = (4, 40)
        self.reorder = False
        self.withhold_completions = False
        self.plan = None
        self.outstanding = {}
        self.requests = []
        self.request_listeners = []
        self.cpl_queue = []
        self.cpl_sent = 0
        self.received = []
        self.errors = []
        self.listeners = []
        self.np_listeners = []
        self.credit = {kind: CreditState() for kind in CREDIT_TYPES}
        self.initial = {kind: (0, 0) for kind in CREDIT_TYPES}
        self.pending_updates = {kind: [] for kind in CREDIT_TYPES}
        self.pending_returns = []
        self.busy_cycles = 0
        self.short_until = 0
        self.idle_cycles = 0
        self.idle_log = []
        self.idle_first = None
        self.short = False
        self.return_cycles = []
        self.return_idle = []
        self.beats = 0
        self.tlps = 0
        self.nullified = 0
        self.link = False
        self.credit_period = 0
        self.current_period = 0
        self.payload_runs = []
        self._run = None
        self.reset_stream()

    # Stream state
    def reset_stream(self):
        self.current = None
        self.current_cycle = 0

    def drive_idle(self):
        self.tx_ready.value = 0
        self.link_up.value = 0
        for valid, hdr, data in self.fc.values():
            valid.value = 0
            hdr.value = 0
            data.value = 0

    def error(self, message):
        text = f"port {self.port}: {message}"
        self.errors.append(text)
        self.log.error(text)

    # Credit setup and control
    def set_credits(self, kind, hdr, data):
        self.initial[kind] = (hdr, data)

    def bring_link_up(self):
        self.link_up.value = 1
        self.link = True
        self.credit_period += 1
        for kind in CREDIT_TYPES:
            hdr, data = self.initial[kind]
            state = CreditState(hdr_limit=hdr, data_limit=data, hdr_infinite=hdr == 0, data_infinite=data == 0)
            state.initialized = True
            self.credit[kind] = state
            self.pending_updates[kind].append((hdr, data))
        self.pending_returns.clear()

    def restart_credits(self):
        """Forget the credit state while link_up stays high, as a reset of the block alone does."""
        self.credit_period += 1
        for kind in CREDIT_TYPES:
            self.credit[kind] = CreditState(hdr_infinite=False, data_infinite=False)
            self.pending_updates[kind].clear()
        self.pending_returns.clear()

    def take_link_down(self):
        self.link_up.value = 0
        self.link = False
        self.credit_period += 1
        for kind in CREDIT_TYPES:
            self.credit[kind] = CreditState(hdr_infinite=False, data_infinite=False)
            self.pending_updates[kind].clear()
        self.pending_returns.clear()

    def release_credits(self, kinds=None):
        if kinds is None:
            self.withhold = False
        self.withhold_types -= set(CREDIT_TYPES if kinds is None else kinds)
        for kind, state in self.credit.items():
            if kinds is not None and kind not in kinds:
                continue
            if state.hdr_withheld or state.data_withheld:
                self._grant(kind, state.hdr_withheld, state.data_withheld)
                state.hdr_withheld = 0
                state.data_withheld = 0

    def _grant(self, kind, hdr, data):
        state = self.credit[kind]
        if state.hdr_infinite and state.data_infinite:
            return

        # Keep an infinite field at zero so that a merged first update still reads as infinite
        if not state.hdr_infinite:
            state.hdr_limit = (state.hdr_limit + hdr) % HDR_RANGE
        if not state.data_infinite:
            state.data_limit = (state.data_limit + data) % DATA_RANGE
        self.pending_updates[kind].append((state.hdr_limit, state.data_limit))

    def available(self, kind):
        state = self.credit[kind]
        hdr = HDR_RANGE if state.hdr_infinite else (state.hdr_limit - state.hdr_consumed) % HDR_RANGE
        data = DATA_RANGE if state.data_infinite else (state.data_limit - state.data_consumed) % DATA_RANGE
        return hdr, data

    # Idle cycles of the transmit stream, neither valid nor short of posted credits
    def idle_at(self, cycle):
        if self.idle_first is None or cycle < self.idle_first:
            return 0
        index = min(cycle - self.idle_first, len(self.idle_log) - 1)
        return self.idle_log[index]

    def idle_at_return(self, after, until):
        """Idle count at the latest posted credit return in (after, until], or 0 if there was none."""
        index = bisect.bisect_right(self.return_cycles, until) - 1
        if index < 0 or self.return_cycles[index] <= after:
            return 0
        return self.return_idle[index]

    def _log_idle(self, cycle):
        if self.idle_first is None:
            self.idle_first = cycle
        while self.idle_first + len(self.idle_log) <= cycle:
            self.idle_log.append(self.idle_cycles)

    # Per-cycle sample and drive, called right after the clock edge
    def sample(self, cycle, in_reset):
        if in_reset:
            self.reset_stream()
            self._log_idle(cycle)
            return

        valid = bool(self.tx_valid.value)
        ready = bool(self.tx_ready.value)

        # Count a few cycles past a credit shortage, because the block sees a returned credit only after
        # the update has crossed its input registers
        hdr, data = self.available(POSTED)
        short = self.link and (hdr < 1 or data < self.mps_bytes // 16)
        if short:
            self.short_until = cycle + CREDIT_UPDATE_LAG
        if valid or cycle <= self.short_until:
            self.busy_cycles += 1

        # Mark each credit return and count idle cycles
        if self.short and not short:
            self.return_cycles.append(cycle)
            self.return_idle.append(self.idle_cycles)
        self.short = short
        if not valid and not short:
            self.idle_cycles += 1
        self._log_idle(cycle)
        if valid and ready:
            self._beat(cycle)

    def drive(self, cycle):
        # Return credits whose delay has run out
        while self.pending_returns and self.pending_returns[0][0] <= cycle:
            _, kind, hdr, data = self.pending_returns.pop(0)
            if self.withhold or kind in self.withhold_types:
                self.credit[kind].hdr_withheld += hdr
                self.credit[kind].data_withheld += data
            else:
                self._grant(kind, hdr, data)

        if self.cpl_queue and not self.withhold_completions:
            self._send_completions(cycle)

        # Offer one update per type and cycle
        for kind, (valid, hdr_signal, data_signal) in self.fc.items():
            queue = self.pending_updates[kind]
            if queue and self.link:
                hdr, data = queue.pop(0)
                while queue:
                    hdr, data = queue.pop(0)
                valid.value = 1
                hdr_signal.value = hdr
                data_signal.value = data
            else:
                valid.value = 0

        # Randomize tx_ready in stall bursts
        if self.stall_left > 0:
            self.stall_left -= 1
            self.tx_ready.value = 0
        elif self.ready_probability < 1.0 and self.rng.random() > self.ready_probability:
            self.stall_left = self.rng.randint(0, self.stall_length - 1) if self.stall_length > 1 else 0
            self.tx_ready.value = 0
        else:
            self.tx_ready.value = 1

    # Beat reassembly and stream format
    def _beat(self, cycle):
        self.beats += 1
        data = int(self.tx_data.value)
        sop = bool(self.tx_sop.value)
        eop = bool(self.tx_eop.value)
        eop_dw = int(self.tx_eop_dw.value)
        nullify = bool(self.tx_nullify.value)
        dws = [(data >> (32 * index)) & 0xFFFFFFFF for index in range(DW_PER_BEAT)]

        if sop and self.current is not None:
            self.error(f"cycle {cycle}: sop inside a TLP that started at cycle {self.current_cycle}")
            self.reset_stream()
        if not sop and self.current is None:
            self.error(f"cycle {cycle}: beat without sop outside a TLP")
            return
        if sop:
            self.current = []
            self.current_cycle = cycle
            self._credit_check(dws)

        if eop:
            if any(dws[eop_dw + 1 :]):
                self.error(f"cycle {cycle}: non-zero DWs above eop_dw {eop_dw}: {[hex(dw) for dw in dws]}")
            self.current.extend(dws[: eop_dw + 1])
            self._tlp_done(self.current, self.current_cycle, cycle, nullify)
            self.reset_stream()
        else:
            self.current.extend(dws)

    def _header_dws(self, dw0):
        return 4 if (dw0 >> 29) & 1 else 3

    def _credit_check(self, dws):
        try:
            raw, _ = wire_to_bytes(dws[: self._header_dws(dws[0])])
            tlp = Tlp.unpack_header(raw)
        except Exception:
            return
        kind = credit_type(tlp)
        hdr, data = credit_need(tlp)
        state = self.credit[kind]
        self.current_period = self.credit_period
        if not state.initialized:
            self.error(f"{kind} TLP sent before any credit update: {tlp!r}")
        if not state.hdr_infinite and not fits(state.hdr_limit, state.hdr_consumed, hdr, HDR_RANGE):
            self.error(f"{kind} header credits exceeded: limit {state.hdr_limit} consumed {state.hdr_consumed}")
        if not state.data_infinite and not fits(state.data_limit, state.data_consumed, data, DATA_RANGE):
            self.error(
                f"{kind} data credits exceeded: limit {state.data_limit} consumed {state.data_consumed} need {data}"
            )
        state.hdr_consumed = (state.hdr_consumed + hdr) % HDR_RANGE
        state.data_consumed = (state.data_consumed + data) % DATA_RANGE

    # Give back the credits of a nullified TLP only within the link period that counted them
    def _refund(self, tlp):
        if self.current_period != self.credit_period:
            return
        kind = credit_type(tlp)
        hdr, data = credit_need(tlp)
        state = self.credit[kind]
        state.hdr_consumed = (state.hdr_consumed - hdr) % HDR_RANGE
        state.data_consumed = (state.data_consumed - data) % DATA_RANGE

    # TLP decode and checks
    def _tlp_done(self, dws, start, end, nullified):
        if len(dws) < 3:
            self.error(f"cycle {end}: TLP of {len(dws)} DWs")
            return
        header_dws = self._header_dws(dws[0])
        try:
            raw, _ = wire_to_bytes(dws)
            tlp = Tlp.unpack(raw)
        except Exception as exc:
            self.error(f"cycle {end}: undecodable TLP {[hex(dw) for dw in dws]}: {exc}")
            return

        # Drop a nullified TLP before the length check, because containment may cut it short
        record = ReceivedTlp(tlp, start, end, list(dws), nullified)
        if nullified:
            self.nullified += 1
            self._refund(tlp)
            self.log.info("port %d: nullified TLP %s dropped", self.port, tlp.fmt_type.name)
            return

        expected = header_dws + (tlp.length if tlp.has_data() else 0)
        if len(dws) != expected:
            self.error(f"cycle {end}: TLP has {len(dws)} DWs, header says {expected}: {tlp!r}")

        self.tlps += 1
        self._check_request(tlp, header_dws, end)
        kind = credit_type(tlp)
        hdr, data = credit_need(tlp)
        if self.auto_return:
            self.pending_returns.append((end + self.return_delay, kind, hdr, data))

        if tlp.fmt_type in MEMORY_WRITES:
            self._apply_write(tlp, record, end)
            self._track_run(tlp)
        else:
            if self.completer is not None and tlp.fmt_type in ANSWERED:
                self._request(tlp, end)
            for listener in self.np_listeners:
                listener(self.port, record)
        self.received.append(record)
        for listener in self.listeners:
            listener(self.port, record)

    def _check_request(self, tlp, header_dws, cycle):
        where = f"cycle {cycle} {tlp.fmt_type.name} addr {tlp.address:#x}"
        if int(tlp.tc) or int(tlp.attr) or tlp.th or tlp.td or int(tlp.at) or tlp.ln:
            self.error(f"{where}: TC {int(tlp.tc)} attr {int(tlp.attr)} TH {tlp.th} TD {tlp.td} AT {int(tlp.at)}")
        if tlp.fmt_type in COMPLETIONS:
            return
        if int(tlp.requester_id) != self.requester_id:
            self.error(f"{where}: requester ID {int(tlp.requester_id):#06x}, expected {self.requester_id:#06x}")
        if tlp.fmt_type not in MEMORY_WRITES | MEMORY_READS:
            return

        if tlp.address >> 32 and header_dws != 4:
            self.error(f"{where}: 3-DW header for an address above 4 GB")
        if not tlp.address >> 32 and header_dws != 3:
            self.error(f"{where}: 4-DW header for an address below 4 GB")
        if (tlp.address & 0xFFF) + 4 * tlp.length > 0x1000:
            self.error(f"{where}: {tlp.length} DWs cross a 4 KB boundary")

        if tlp.fmt_type not in MEMORY_WRITES:
            return
        if tlp.ep:
            self.error(f"{where}: poisoned MWr")
        if tlp.tag:
            self.error(f"{where}: MWr tag {tlp.tag}, expected 0")
        if 4 * tlp.length > self.mps_bytes:
            self.error(f"{where}: payload of {4 * tlp.length} bytes exceeds MPS {self.mps_bytes}")
        if tlp.length == 1:
            if tlp.last_be:
                self.error(f"{where}: 1-DW MWr with Last BE {tlp.last_be:04b}")
            if not tlp.first_be:
                self.error(f"{where}: 1-DW MWr with First BE 0000")
        else:
            if tlp.first_be not in FIRST_BE_LEGAL:
                self.error(f"{where}: {tlp.length}-DW MWr with First BE {tlp.first_be:04b}")
            if tlp.last_be not in LAST_BE_LEGAL:
                self.error(f"{where}: {tlp.length}-DW MWr with Last BE {tlp.last_be:04b}")

    def _apply_write(self, tlp, record, cycle):
        written = []
        for index, enables in enumerate(byte_enables(tlp)):
            for lane in range(4):
                if enables >> lane & 1:
                    address = tlp.address + 4 * index + lane
                    value = tlp.data[4 * index + lane]
                    self.memory[address] = value
                    written.append((address, value))
        record.bytes_written = written

    # Runs of fully enabled MWr TLPs that follow one another in address and in stream order
    def _track_run(self, tlp):
        full = tlp.first_be == 0xF and (tlp.length == 1 or tlp.last_be == 0xF)
        run = self._run
        if run is not None and full and tlp.address == run[0] + run[1]:
            run[1] += 4 * tlp.length
            run[2].append(tlp.length)
            return
        self._close_run()
        if full:
            self._run = [tlp.address, 4 * tlp.length, [tlp.length]]

    def _close_run(self):
        if self._run is not None and self._run[1] >= 128:
            self.payload_runs.append(tuple(self._run))
        self._run = None

    def fewest_tlps(self, address, length):
        count = 0
        end = address + length
        while address < end:
            boundary = (address | 0xFFF) + 1
            address = min(end, boundary, address + self.mps_bytes)
            count += 1
        return count

    def payload_report(self):
        """Log how runs of full lines were cut into MWr TLPs, against the fewest that MPS and 4 KB allow."""
        self._close_run()
        if not self.payload_runs:
            return
        best = [run for run in self.payload_runs if len(run[2]) == self.fewest_tlps(run[0], run[1])]
        self.log.info("port %d: %d of %d runs of full lines went out in the fewest MWr TLPs for MPS %d",
                      self.port, len(best), len(self.payload_runs), self.mps_bytes)
        for address, length, lengths in [run for run in self.payload_runs if run not in best][:4]:
            self.log.info("port %d:   %d bytes at %#x sent as DW lengths %s, fewest %d TLPs", self.port, length,
                          address, lengths, self.fewest_tlps(address, length))

    # Completer for host reads and configuration accesses
    def attach_completer(self, rx):
        self.completer = rx

    def config_read(self, bus, device, function, register):
        key = (bus, device, function, register)
        if key not in self.config_space:
            self.config_space[key] = self.rng.getrandbits(32)
        return self.config_space[key]

    def _check_np(self, tlp, where):
        if tlp.fmt_type in CONFIG_REQUESTS:
            if tlp.length != 1 or tlp.last_be or not tlp.first_be:
                self.error(f"{where}: configuration request length {tlp.length} BE {tlp.first_be:04b}/"
                           f"{tlp.last_be:04b}")
            return
        if tlp.length == 1 and tlp.last_be:
            self.error(f"{where}: 1-DW MRd with Last BE {tlp.last_be:04b}")
        if tlp.length > 1 and (tlp.first_be not in FIRST_BE_LEGAL or tlp.last_be not in LAST_BE_LEGAL):
            self.error(f"{where}: {tlp.length}-DW MRd with BE {tlp.first_be:04b}/{tlp.last_be:04b}")

    def _request(self, tlp, cycle):
        where = f"cycle {cycle} {tlp.fmt_type.name} tag {tlp.tag}"
        self._check_np(tlp, where)
        if tlp.tag in self.outstanding:
            first = self.outstanding[tlp.tag]
            self.error(f"{where}: tag still outstanding since cycle {first.cycle}")
        request = Request(tlp, cycle, len(self.requests))
        self.requests.append(request)
        request.answer = (self.plan(request) if self.plan else None) or Answer()

        # Take the data at arrival, the ordering point of the read at the device
        if tlp.fmt_type in MEMORY_READS:
            request.data = self.read_memory(tlp.address, 4 * tlp.length)
        elif tlp.fmt_type == TlpType.CFG_READ_0:
            value = self.config_read(*self._config_key(tlp))
            request.data = value.to_bytes(4, "little")
        else:
            key = self._config_key(tlp)
            value = bytearray(self.config_read(*key).to_bytes(4, "little"))
            for lane in range(4):
                if tlp.first_be >> lane & 1:
                    value[lane] = tlp.data[lane]
            if request.answer.status == "SC" and not request.answer.drop_all:
                self.config_space[key] = int.from_bytes(value, "little")
        for listener in self.request_listeners:
            listener(self.port, request)

        if request.answer.drop_all:
            self.log.info("port %d: %s dropped without completion", self.port, where)
            return
        self.outstanding[tlp.tag] = request
        self._build_completions(request)
        delay = request.answer.delay
        if delay is None:
            low, high = self.cpl_delay if isinstance(self.cpl_delay, tuple) else (self.cpl_delay, self.cpl_delay)
            delay = self.rng.randint(low, high)
        gaps = request.answer.gaps or [0] * len(request.completions)
        due = cycle + delay
        for index, completion in enumerate(request.completions):
            due += gaps[index] if index < len(gaps) else 0
            if index in request.answer.drop:
                continue
            self.cpl_queue.append([due, request.serial, index, completion, request])

    @staticmethod
    def _config_key(tlp):
        target = int(tlp.completer_id)
        return target >> 8, (target >> 3) & 0x1F, target & 0x7, (tlp.address & 0xFFC) >> 2

    def _build_completions(self, request):
        tlp = request.tlp
        status = STATUS_CODES[request.answer.status]
        if tlp.fmt_type in CONFIG_REQUESTS or status != CplStatus.SC:
            has_data = tlp.fmt_type != TlpType.CFG_WRITE_0 and status == CplStatus.SC
            completer = PcieId.from_int(self.completer_id)
            if tlp.fmt_type in CONFIG_REQUESTS:
                completer = tlp.completer_id
            completion = Tlp.create_completion_for_tlp(tlp, completer, has_data, status)
            completion.byte_count = 4 if tlp.fmt_type in CONFIG_REQUESTS else self._byte_count(tlp)
            completion.lower_address = 0 if tlp.fmt_type in CONFIG_REQUESTS else \
                (tlp.address + tlp.get_first_be_offset()) & 0x7F
            if has_data:
                completion.set_data(request.data)
            completion.ep = 0 in request.answer.poison
            request.completions = [completion]
            return

        # Split a memory read at RCB boundaries, byte count and lower address per completion
        start = tlp.address + tlp.get_first_be_offset()
        count = self._byte_count(tlp)
        zero_length = tlp.length == 1 and tlp.first_be == 0
        chunks = [(tlp.address, 1)] if zero_length else \
            completion_chunks(start, count, self.rcb_bytes, self.mps_bytes, self.split, self.rng)
        remaining = count
        for index, (address, size) in enumerate(chunks):
            completion = Tlp.create_completion_data_for_tlp(tlp, PcieId.from_int(self.completer_id))
            completion.byte_count = remaining
            completion.lower_address = address & 0x7F
            first_dw = address & ~3
            last_dw = (address + size - 1) & ~3
            offset = first_dw - tlp.address
            completion.set_data(request.data[offset:offset + last_dw - first_dw + 4])
            completion.ep = index in request.answer.poison
            request.completions.append(completion)
            remaining -= size

    @staticmethod
    def _byte_count(tlp):
        if tlp.length == 1 and tlp.first_be == 0:
            return 1
        return tlp.get_be_byte_count()

    def _send_completions(self, cycle):
        due = [entry for entry in self.cpl_queue if entry[0] <= cycle]
        if not due:
            return

        # Keep each tag in address order, and pick among tags at random when reordering
        heads = {}
        for entry in due:
            if entry[1] not in heads:
                heads[entry[1]] = entry
        heads = [entry for entry in heads.values()
                 if min(item[2] for item in self.cpl_queue if item[1] == entry[1]) == entry[2]]
        if not heads:
            return
        entry = self.rng.choice(heads) if self.reorder else min(heads, key=lambda item: (item[0], item[1]))
        self.cpl_queue.remove(entry)
        _, serial, index, completion, request = entry
        last = all(item[1] != serial for item in self.cpl_queue)
        if last and self.outstanding.get(request.tlp.tag) is request:
            del self.outstanding[request.tlp.tag]
        self.send_completion(request, index, cycle)

    def send_completion(self, request, index, cycle, start=None):
        """Hand one completion of a request to the receive stream, cut short where its answer says so."""
        completion = request.completions[index]
        cut = request.answer.short.get(index)
        dws = None
        if cut is not None:
            header_dws = completion.get_header_size_dw()
            dws = tlp_to_wire(completion)[:header_dws + cut]
        self.cpl_sent += 1
        request.sent_cycles.append(cycle)
        position = self.completer.send(completion, start=start, dws=dws)
        if cut is not None and position + len(dws) <= DW_PER_BEAT:
            self.error(f"cycle {cycle}: completion {index} of tag {request.tlp.tag:#04x} cut after {cut} payload DWs "
                       f"ends in its first beat, which the receive path drops whole")
        return position

    def take_completions(self, request):
        """Remove the queued completions of a request, for a test that sends them itself."""
        taken = [entry for entry in self.cpl_queue if entry[4] is request]
        self.cpl_queue = [entry for entry in self.cpl_queue if entry[4] is not request]
        return [entry[2] for entry in taken]

    def release_completions(self):
        self.withhold_completions = False

    def answer_now(self, requests, cycle):
        """Bring the queued completions of some requests forward to a cycle, for requests planned with a long delay."""
        serials = {request.serial for request in requests}
        for entry in self.cpl_queue:
            if entry[1] in serials:
                entry[0] = min(entry[0], cycle)

    def forget_outstanding(self):
        """Stop checking tag reuse of requests left unanswered, after a timeout or containment."""
        self.outstanding.clear()

    def completions_idle(self):
        return not self.cpl_queue

    # Host-side helpers
    def read_memory(self, address, length):
        return bytes(self.memory.get(address + offset, 0) for offset in range(length))

    def idle(self):
        return self.current is None
