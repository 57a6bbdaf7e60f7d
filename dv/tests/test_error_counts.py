# Error counting and logging tests

import copy
import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiResp
from cocotbext.pcie.core.tlp import CplStatus, Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

from odr_device import MEMORY_READS  # noqa: E402
from odr_error_model import (CHECK_LAG, CLASS_RESET, ERR_AXI, ERR_CA_CPL, ERR_COR_MSG, ERR_CPL_TIMEOUT,  # noqa: E402
                             ERR_CRS_CPL, ERR_FATAL_MSG, ERR_LINK_DOWN, ERR_MALFORMED, ERR_POISONED, ERR_STALL,
                             ERR_SW_TRIGGER, ERR_UNEXPECTED_CPL, ERR_UNSUPPORTED, ERR_UR_CPL, ERROR_CODES, REPORT_LAG,
                             TRIGGER_RESET, ErrorModel, ReadShape, Undecided)
from odr_rx_driver import Message, tlp_to_dws  # noqa: E402
from test_contain import (ALL_CODES, LOG_VALID, SLVERR, TIMEOUT_US, WBeats, answer_data, axi_base,  # noqa: E402
                          dma_base, make_completion, make_mrd, make_mwr)
from test_errors import MSG_ERR_COR, MSG_ERR_FATAL, STALL_TIMEOUT_US, TICK_CYCLES, ErrorBench  # noqa: E402

log = logging.getLogger("cocotb.odr.counts")

LOG_CODE_MASK = 0xF
HAS_HEADER = 1 << 8

# Errors reach the log and the counters 2 cycles after their error cycle, so this is ample
SETTLE_CYCLES = 40

# Long enough that no read of these tests times out
CPL_TIMEOUT_US = 4000

# A timeout of 0 fails a request at the first tick after its send, plus up to 66 cycles
ZERO_TIMEOUT_SLACK = 66

# The specification leaves open whether these logs carry the request's header
HEADER_OPTIONAL = (ERR_AXI, ERR_CPL_TIMEOUT)

DISTANCES = range(1, 6)
ROUND_TRIES = 6


class RxBeats:
    """Handshakes of one receive stream: the cycle of every TLP start and end and of every beat shared by two TLPs."""

    def __init__(self, env, port):
        self.env = env
        dut = env.dut
        self.signals = {name: getattr(dut, f"p{port}_rx_{name}")
                        for name in ("valid", "ready", "sop", "sop_pos", "eop", "eop_dw")}
        self.starts = []
        self.ends = []
        self.shared = []
        self.callbacks = {}
        env.cycle_listeners.append(self.sample)

    def at_end(self, index, callback):
        self.callbacks[index] = callback

    def sample(self, cycle):
        if self.env.in_reset:
            return
        value = {name: int(signal.value) for name, signal in self.signals.items()}
        if not (value["valid"] and value["ready"]):
            return
        if value["sop"]:
            self.starts.append(cycle)
        if value["eop"]:
            callback = self.callbacks.pop(len(self.ends), None)
            self.ends.append(cycle)
            if callback:
                callback(cycle)
        if value["sop"] and value["sop_pos"] and value["eop"] and value["eop_dw"] < 4:
            self.shared.append(cycle)


class CountBench(ErrorBench):
    """Error bench that keeps the error model and records the cycle of every trigger it sees."""

    def __init__(self, dut):
        super().__init__(dut)
        self.errors = ErrorModel(self.env.num_ports)
        self.beats = RxBeats(self.env, self.port)
        self.software_triggers = []

    def triggered(self, port, cycle, label):
        if label == "software trigger":
            self.software_triggers.append(cycle)
        super().triggered(port, cycle, label)

    async def start(self):
        await super().start()
        await self.env.reg_write("CPL_TIMEOUT", CPL_TIMEOUT_US)

    async def begin_round(self, trigger=TRIGGER_RESET):
        env = self.env
        port = self.port
        await env.reg_write("ERR_TRIGGER", trigger, port)
        await env.reg_write("ERR_STATUS", ALL_CODES, port)
        await env.reg_write("ERR_LOG", LOG_VALID, port)
        for code in range(ERROR_CODES):
            await env.reg_write(f"ERR_COUNT{code}", 0, port)
        self.errors.clear(port)
        self.errors.set_trigger(port, trigger)
        self.arming = bool(trigger)

    async def compare(self, where):
        """Compare ERR_STATUS, every ERR_COUNT, ERR_LOG and CONTAINED with the error model."""
        env = self.env
        port = self.port
        model = self.errors
        await env.wait_cycles(SETTLE_CYCLES)
        ok = True
        try:
            expected = model.log(port)
        except Undecided as reason:
            return self.check(False, f"{where}: the model cannot give ERR_LOG, {reason}")
        status = await env.reg_read("ERR_STATUS", port)
        ok &= self.check(status == model.status(port), f"{where}: ERR_STATUS {status:#06x}, expected "
                                                       f"{model.status(port):#06x}")
        counts = [await env.reg_read(f"ERR_COUNT{code}", port) for code in range(ERROR_CODES)]
        wrong = {code: (seen, model.count(port, code)) for code, seen in enumerate(counts)
                 if seen != model.count(port, code)}
        ok &= self.check(not wrong, f"{where}: ERR_COUNT (seen, expected) {wrong}")
        word = await env.reg_read("ERR_LOG", port)
        header = [await env.reg_read(f"ERR_LOG_HDR{index}", port) for index in range(4)]
        if expected is None:
            ok &= self.check(not word & LOG_VALID, f"{where}: ERR_LOG {word:#010x}, expected empty")
        else:
            code, sent = expected
            ok &= self.check(word & LOG_VALID and word & LOG_CODE_MASK == code,
                             f"{where}: ERR_LOG {word:#010x}, expected VALID with code {code}")
            optional = code in HEADER_OPTIONAL and not word & HAS_HEADER
            if sent is None and not optional:
                ok &= self.check(not word & HAS_HEADER, f"{where}: ERR_LOG {word:#010x} has a header for code "
                                                        f"{code}")
            elif not optional:
                ok &= self.check(word & HAS_HEADER and header[:len(sent)] == sent[:4],
                                 f"{where}: ERR_LOG {word:#010x} header {[hex(dw) for dw in header]}, expected "
                                 f"the header {[hex(dw) for dw in sent[:4]]}")
        contained = (await self.status(port))["CONTAINED"]
        expected_contained = int(model.contain_cycle(port) is not None)
        ok &= self.check(contained == expected_contained, f"{where}: CONTAINED {contained}, expected "
                                                          f"{expected_contained}")
        log.info("%s: ERR_STATUS %#06x, counts %s, ERR_LOG %#010x, CONTAINED %d, %s", where, status,
                 {code: count for code, count in enumerate(counts) if count}, word, contained,
                 "as the model" if ok else "differs from the model")
        return ok

    async def end_round(self):
        """Release the port if the round contained it, and clear the model."""
        await self.quiet()
        if (await self.status(self.port))["CONTAINED"]:
            await self.release(self.port)
        self.errors.release(self.port)
        self.tx[self.port].close()
        self.ledger.release(self.port)

    def header_of(self, tlp):
        return tlp_to_dws(tlp)[:tlp.get_header_size_dw()]


# TLP pairs for a shared beat, the first starting at DW4 and ending in DW0 to DW3 of the next beat
def stray_completion(tag, dws, requester_id=0x0100):
    tlp = Tlp()
    tlp.fmt_type = TlpType.CPL_DATA
    tlp.completer_id = PcieId.from_int(0x0200)
    tlp.requester_id = PcieId.from_int(requester_id)
    tlp.tag = tag
    tlp.status = CplStatus.SC
    tlp.byte_count = 4 * dws
    tlp.length = dws
    tlp.data = bytearray(range(4 * dws))
    return tlp


def fetch_add(tag):
    tlp = Tlp()
    tlp.fmt_type = TlpType.FETCH_ADD_64
    tlp.requester_id = PcieId.from_int(0x0100)
    tlp.tag = tag
    tlp.length = 1
    tlp.first_be = 0xF
    tlp.address = 0x1_0000_0040 + 8 * tag
    tlp.data = bytearray(4)
    return tlp


def malformed_pair(bench):
    # Crosses a 4 KB boundary, then a 4-DW write with Last BE 0000
    first = make_mwr(bench.rng, dma_base(0) + 0x1FF8, 4)
    second = make_mwr(bench.rng, dma_base(0) + 0x2400, 4)
    second.last_be = 0
    return first, second


def length_then_header_pair(bench):
    # A DW count above the header's length shows only at the end, a 4 KB crossing shows in the header
    first = make_mwr(bench.rng, dma_base(0) + 0x2800, 2)
    second = make_mwr(bench.rng, dma_base(0) + 0x2FF8, 4)
    return (first, tlp_to_dws(first) + [0x5A5A5A5A]), second


def cor_pair(bench):
    return Message(MSG_ERR_COR, requester_id=0x0300, td=True), Message(MSG_ERR_COR, requester_id=0x0301, td=True)


def unexpected_pair(bench):
    return stray_completion(0x2A, 2), stray_completion(0x2B, 3)


def poisoned_pair(bench):
    return (make_mwr(bench.rng, dma_base(0) + 0x3000, 2, ep=True),
            make_mwr(bench.rng, dma_base(0) + 0x3100, 4, ep=True))


def unsupported_pair(bench):
    return fetch_add(7), fetch_add(8)


SHARED_CASES = [
    ("malformed, trigger cleared", ERR_MALFORMED, TRIGGER_RESET & ~(1 << ERR_MALFORMED), malformed_pair),
    ("malformed by length then by header, trigger cleared", ERR_MALFORMED, TRIGGER_RESET & ~(1 << ERR_MALFORMED),
     length_then_header_pair),
    ("malformed by length then by header, trigger set", ERR_MALFORMED, TRIGGER_RESET, length_then_header_pair),
    ("ERR_COR messages", ERR_COR_MSG, TRIGGER_RESET, cor_pair),
    ("unexpected completions", ERR_UNEXPECTED_CPL, TRIGGER_RESET, unexpected_pair),
    ("poisoned MWrs", ERR_POISONED, TRIGGER_RESET, poisoned_pair),
    ("unsupported requests", ERR_UNSUPPORTED, TRIGGER_RESET, unsupported_pair),
]


# Two TLPs of one beat with the same error code are both counted, and the older one is logged
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_shared_beat_same_code(dut):
    bench = CountBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    for label, code, trigger, make in SHARED_CASES:
        await bench.begin_round(trigger)
        first, second = make(bench)
        first, dws = first if isinstance(first, tuple) else (first, None)
        shared = len(bench.beats.shared)
        ends = len(bench.beats.ends)
        rx.send(first, start=4, dws=dws)
        rx.send(second, start=4)
        await rx.wait_idle()
        await env.wait_cycles(8)
        if not bench.check(len(bench.beats.shared) == shared + 1 and len(bench.beats.ends) == ends + 2,
                           f"{label}: the two TLPs did not share a beat"):
            continue
        cycle = bench.beats.ends[ends]
        log.info("%s: first TLP ends in the beat of cycle %d, where the second starts at DW4", label, cycle)
        if bench.errors.contain_cycle(port) is None and trigger >> code & 1:
            bench.triggered(port, cycle, label)
        bench.errors.error(port, code, cycle, bench.header_of(first), order=0)
        bench.errors.error(port, code, bench.beats.ends[ends + 1], bench.header_of(second), order=1)
        await bench.compare(label)
        await bench.end_round()
    bench.finish()


class ErrorResponses:
    """Fail the next B and the next R of a DMA master, and record the handshakes of error responses."""

    def __init__(self, bench, port):
        self.env = bench.env
        dut = bench.env.dut
        prefix = f"p{port}_m_axi_"
        self.signals = {name: getattr(dut, prefix + name)
                        for name in ("bvalid", "bready", "bresp", "rvalid", "rready", "rresp")}
        ram = bench.env.dma[port]
        self.b_channel = ram.write_if.b_channel
        self.r_channel = ram.read_if.r_channel
        self.fail_b = False
        self.fail_r = False
        self.b_errors = []
        self.r_errors = []
        self._wrap(self.b_channel, "bresp", "fail_b")
        self._wrap(self.r_channel, "rresp", "fail_r")
        self.env.cycle_listeners.append(self.sample)

    def _wrap(self, channel, field, flag):
        send = channel.send

        async def failing_send(beat):
            if getattr(self, flag):
                setattr(beat, field, AxiResp.SLVERR)
                setattr(self, flag, False)
            await send(beat)

        channel.send = failing_send

    def sample(self, cycle):
        if self.env.in_reset:
            return
        value = {name: int(signal.value) for name, signal in self.signals.items()}
        if value["bvalid"] and value["bready"] and value["bresp"]:
            self.b_errors.append(cycle)
        if value["rvalid"] and value["rready"] and value["rresp"]:
            self.r_errors.append(cycle)


async def wait_for(env, condition, cycles):
    start = env.cycle
    while env.cycle - start < cycles:
        if condition():
            return True
        await RisingEdge(env.dut.clk)
    return condition()


# A B error and an R error on the DMA master in one cycle are both counted
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_axi_errors_one_cycle(dut):
    bench = CountBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    responses = ErrorResponses(bench, port)
    for trigger, label in ((TRIGGER_RESET & ~(1 << ERR_AXI), "trigger cleared"), (TRIGGER_RESET, "trigger set")):
        met = False
        for skew in (0, 1, -1, 2, -2, 3):
            await bench.begin_round(trigger)
            bench.arming = False
            responses.b_channel.pause = True
            responses.r_channel.pause = True
            responses.fail_b = responses.fail_r = True
            b_seen = len(responses.b_errors)
            r_seen = len(responses.r_errors)

            # The read goes first, because a DMA read is issued only after every earlier write has its BRESP
            rx.send(make_mrd(dma_base(0) + 0x4000 + 0x40 * (skew + 3), 8, tag=skew + 3), start=0)
            rx.send(make_mwr(bench.rng, dma_base(0) + 0x5000 + 0x40 * (skew + 3), 8), start=0)
            queued = await wait_for(env, lambda: responses.b_channel.count() and responses.r_channel.count(), 400)
            if not bench.check(queued, f"{label}: B or R of the DMA master never queued"):
                break

            # Let both go in one cycle, or skewed by the given number of cycles
            if skew >= 0:
                responses.r_channel.pause = False
                await env.wait_cycles(skew)
                responses.b_channel.pause = False
            else:
                responses.b_channel.pause = False
                await env.wait_cycles(-skew)
                responses.r_channel.pause = False
            await wait_for(env, lambda: len(responses.b_errors) > b_seen and len(responses.r_errors) > r_seen, 200)
            if not bench.check(len(responses.b_errors) == b_seen + 1 and len(responses.r_errors) == r_seen + 1,
                               f"{label}: {len(responses.b_errors) - b_seen} B and {len(responses.r_errors) - r_seen} "
                               "R error handshakes, expected one each"):
                break
            b_cycle = responses.b_errors[-1]
            r_cycle = responses.r_errors[-1]
            log.info("%s, skew %d: B error at cycle %d, R error at cycle %d", label, skew, b_cycle, r_cycle)
            for cycle in sorted({b_cycle, r_cycle}):
                if trigger >> ERR_AXI & 1 and bench.errors.contain_cycle(port) is None:
                    bench.arming = True
                    bench.triggered(port, cycle, "inbound AXI error")
            bench.errors.error(port, ERR_AXI, b_cycle)
            bench.errors.error(port, ERR_AXI, r_cycle)
            await bench.compare(f"{label}, B and R errors {r_cycle - b_cycle} cycles apart")
            await bench.end_round()
            if b_cycle == r_cycle:
                met = True
                break
        bench.check(met, f"{label}: no round put the B error and the R error in one cycle")
    bench.finish()


# Completions with each error of the completion checks, and the fault that each one carries
COMPLETION_KINDS = [
    ("unexpected", ERR_UNEXPECTED_CPL),
    ("poisoned", ERR_POISONED),
    ("UR", ERR_UR_CPL),
    ("CA", ERR_CA_CPL),
    ("CRS", ERR_CRS_CPL),
]

STATUS_OF = {"UR": CplStatus.UR, "CA": CplStatus.CA, "CRS": CplStatus.CRS}


def error_completion(kind, request):
    """A single-beat completion that fails the check named by kind for the request."""
    if kind in STATUS_OF:
        return make_completion(request, b"", STATUS_OF[kind])
    data = bytes(4 * request.length)
    completion = make_completion(request, data)
    if kind == "poisoned":
        completion.ep = True
    else:
        # Another generation of the same index is not waiting for a completion
        completion.tag = request.tag ^ 0x80
    return completion


def filler_write(bench, beats, index):
    """An MWr that takes exactly the given number of beats from DW0."""
    return make_mwr(bench.rng, dma_base(0) + 0x8000 + 0x100 * (index % 64), 8 * beats - 3)


async def completion_then_trigger(bench, kind, code, trigger, lead, index):
    """Fail a host read with a completion error, then trigger containment a few cycles after its end.

    lead steers the distance: the number of filler beats before an ERR_FATAL message, or the cycles between
    sending the completion and starting the TRIGGER write.
    """
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    requests = []
    listener = (lambda _, record: requests.append(record)
                if record.tlp.fmt_type in MEMORY_READS and not requests else None)
    env.devices[port].np_listeners.append(listener)
    read = cocotb.start_soon(env.host_read(axi_base(port) + 0x6000 + 0x40 * (index % 64), 32, arid=index % 16))
    sent = await wait_for(env, lambda: requests, 400)
    env.devices[port].np_listeners.remove(listener)
    if not bench.check(sent, f"{kind}: MRd of the host read never reached the device"):
        return None
    request = requests[0].tlp
    completion = error_completion(kind, request)
    ends = len(bench.beats.ends)
    triggers = len(bench.software_triggers)

    if trigger == ERR_FATAL_MSG:
        message = Message(MSG_ERR_FATAL, requester_id=0x0400 + index % 256)
        count = 3 if lead else 2
        bench.beats.at_end(ends + count - 1, lambda cycle: bench.triggered(port, cycle, "ERR_FATAL message"))
        rx.send(completion, start=0)
        if lead:
            rx.send(filler_write(bench, lead, index), start=0)
        rx.send(message, start=0)
        await wait_for(env, lambda: len(bench.beats.ends) >= ends + count, 400)
        if not bench.check(len(bench.beats.ends) >= ends + count,
                           f"{kind}: the completion and the message did not both end"):
            return None
        end = bench.beats.ends[ends]
        trigger_cycle = bench.beats.ends[ends + count - 1]
        header = tlp_to_dws(message)[:4]
    else:
        # Start the TRIGGER write ahead of the completion for a negative lead
        if lead >= 0:
            rx.send(completion, start=0)
            await env.wait_cycles(lead)
            await bench.software_trigger(port)
        else:
            write = cocotb.start_soon(bench.software_trigger(port))
            await env.wait_cycles(-lead)
            rx.send(completion, start=0)
            await write
        await wait_for(env, lambda: len(bench.beats.ends) > ends and len(bench.software_triggers) > triggers, 400)
        if not bench.check(len(bench.beats.ends) > ends and len(bench.software_triggers) > triggers,
                           f"{kind}: the completion or the trigger was not seen"):
            return None
        end = bench.beats.ends[ends]
        trigger_cycle = bench.software_triggers[-1]
        header = None

    result = await read
    distance = trigger_cycle - end
    bench.check(int(result.resp) == SLVERR, f"{kind}: host read answered {result.resp}, expected SLVERR")
    bench.errors.error(port, code, end, bench.header_of(completion))
    bench.errors.error(port, trigger, trigger_cycle, header)
    return distance


async def completion_before_trigger(dut, trigger):
    bench = CountBench(dut)
    await bench.start()
    reached = {}
    index = 0
    name = "software trigger" if trigger == ERR_SW_TRIGGER else "ERR_FATAL message"

    # Calibrate the lead for one cycle of distance, then steer each round by what it measured
    for kind, code in COMPLETION_KINDS:
        offset = None
        for target in DISTANCES:
            lead = target - 1 if offset is None else target - offset
            if trigger == ERR_FATAL_MSG:
                lead = max(0, lead)
            for _ in range(ROUND_TRIES):
                await bench.begin_round()
                index += 1
                distance = await completion_then_trigger(bench, kind, code, trigger, lead, index)
                if distance is None:
                    await bench.end_round()
                    break
                where = f"{kind} completion {distance} cycles before the {name}"
                if 1 <= distance <= 5:
                    await bench.compare(where)
                    reached.setdefault(kind, set()).add(distance)
                else:
                    log.info("%s: outside 1 to 5 cycles, not compared", where)
                await bench.end_round()
                offset = distance - lead
                if distance == target:
                    break
                lead += target - distance
                if trigger == ERR_FATAL_MSG:
                    lead = max(0, lead)
    for kind, _ in COMPLETION_KINDS:
        missing = set(DISTANCES) - reached.get(kind, set())
        log.info("%s completion: distances reached %s", kind, sorted(reached.get(kind, set())))
        bench.check(not missing, f"{kind} completion: no round at {sorted(missing)} cycles before the {name}")
    bench.finish()


# A completion error 1 to 5 cycles before another trigger is still counted and logged
@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_completion_error_before_software_trigger(dut):
    await completion_before_trigger(dut, ERR_SW_TRIGGER)


@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_completion_error_before_fatal_message(dut):
    await completion_before_trigger(dut, ERR_FATAL_MSG)


# Unexpected completions that only the completion checks find, by the rule of the check that fails
CHECK_KINDS = ("request type", "ended", "timed out")
CHECK_OFFSETS = range(1, 5)
CHECK_TRIES = 8

# err_irq follows ERR_STATUS by a cycle, and a status bit shows in the cycle after its error is taken
IRQ_LAG = 2

# Each tag's deadline is checked once per 64 cycles, in index order. The timeout rounds use this only to aim a
# completion at the cycle of a timeout, and a wrong aim costs a retry, never a wrong expectation.
DEADLINE_PERIOD = 64
DEADLINE_SLACK = 20


class IrqRises:
    """Every cycle in which err_irq is seen high after a cycle low."""

    def __init__(self, env):
        self.env = env
        self.irq = env.dut.err_irq
        self.high = False
        self.rises = []
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        high = bool(int(self.irq.value)) and not self.env.in_reset
        if high and not self.high:
            self.rises.append(cycle)
        self.high = high

    def after(self, cycle):
        return next((rise for rise in self.rises if rise > cycle), None)


async def watched_read(bench, address, length, arid, label):
    """Start a host read, and return it with its start cycle and the record of the MRd that the device received."""
    env = bench.env
    records = []

    def listener(_, record):
        if record.tlp.fmt_type in MEMORY_READS and not records:
            records.append(record)

    env.devices[bench.port].np_listeners.append(listener)
    start = env.cycle
    read = cocotb.start_soon(env.host_read(address, length, arid=arid))
    await wait_for(env, lambda: records, 400)
    env.devices[bench.port].np_listeners.remove(listener)
    if not bench.check(records, f"{label}: MRd never reached the device"):
        return read, start, None
    return read, start, records[0]


async def read_with_request(bench, index, offset=0):
    """Start a 32-byte host read, and return it with its start cycle and the MRd that the device received."""
    address = axi_base(bench.port) + 0x9000 + 0x40 * ((2 * index + offset) % 64)
    return await watched_read(bench, address, 32, index % 16, f"read {index}")


def good_completion(request):
    return make_completion(request, answer_data(request.address, 4 * request.length))


async def wait_until(env, cycle):
    if env.cycle < cycle:
        await env.wait_cycles(cycle - env.cycle)


async def time_out_first(bench, aim, index):
    """Let one read time out to find the phase of the deadline checks, then start a second read and aim at its timeout.

    Return the second read, its MRd and the cycle in which its completion is to be handed to the receive driver, or
    None.
    """
    env = bench.env
    port = bench.port
    model = bench.errors
    irq = aim["irq"]

    # Time out the first read and take the timeout's cycle from err_irq
    read, start, record = await read_with_request(bench, index)
    if record is None:
        return None
    await wait_for(env, lambda: irq.after(start) is not None, 400)
    rise = irq.after(start)
    if not bench.check(rise is not None, f"read {index}: no timeout within 400 cycles with CPL_TIMEOUT 0"):
        return None
    timeout = rise - IRQ_LAG - REPORT_LAG
    model.request(port, (index, 0))
    model.timeout(port, (index, 0), timeout)
    result = await read
    bench.check(int(result.resp) == SLVERR, f"read {index}: timed-out read answered {result.resp}")
    log.info("read %d: tag %#04x sent in cycle %d, timed out in cycle %d", index, record.tlp.tag, record.end_cycle,
             timeout)
    await env.reg_write("ERR_STATUS", 1 << ERR_CPL_TIMEOUT, port)
    model.clear_status(port, 1 << ERR_CPL_TIMEOUT)

    # Start the second read so that its MRd leaves a little after a deadline check of the next tag index
    first_tag = record.tlp.tag & 0x3F
    send_lag = record.end_cycle - start
    sent = env.cycle + send_lag
    sent += (timeout + 1 + DEADLINE_SLACK - sent) % DEADLINE_PERIOD
    await wait_until(env, sent - send_lag)
    read, _, record = await read_with_request(bench, index, offset=1)
    if record is None:
        return None
    deadline = timeout + (record.tlp.tag - first_tag) % DEADLINE_PERIOD
    while deadline < record.end_cycle + DEADLINE_SLACK // 2:
        deadline += DEADLINE_PERIOD
    aim["deadline"] = deadline
    return read, record, deadline - aim["rx_lag"]


async def check_error_round(bench, kind, lead, index, aim):
    """Send one completion that only the checks can fail, and a TRIGGER write lead cycles after it.

    Return the trigger's distance from the completion's first beat, whether the completion was an error for the
    completion checks alone and whether the model could give the outcome, or None when the round could not run.
    """
    env = bench.env
    port = bench.port
    model = bench.errors
    rx = env.rx[port]
    irq = aim["irq"]
    await bench.begin_round()
    await env.reg_write("ERR_IRQ_EN", 1 << (ERR_CPL_TIMEOUT if kind == "timed out" else ERR_UNEXPECTED_CPL), port)

    # Build the completions, the last of which is the one under test
    if kind == "timed out":
        planned = await time_out_first(bench, aim, index)
        if planned is None:
            return None
        read, record, send_at = planned
        key = (index, 1)
        model.request(port, key)
        completion = good_completion(record.tlp)
        completions = [completion]
        await wait_until(env, send_at)
    else:
        read, _, record = await read_with_request(bench, index)
        if record is None:
            return None
        key = (index, 0)
        model.request(port, key)
        completion = good_completion(record.tlp)
        if kind == "request type":
            completion.byte_count += 4
            completions = [completion]
        else:
            completions = [good_completion(record.tlp), completion]

    # Send them, then the TRIGGER write
    starts = len(bench.beats.starts)
    triggers = len(bench.software_triggers)
    sent_at = env.cycle
    for tlp in completions:
        rx.send(tlp, start=0)
    await env.wait_cycles(lead)
    await bench.software_trigger(port)
    await wait_for(env, lambda: len(bench.beats.starts) >= starts + len(completions) and
                   len(bench.software_triggers) > triggers, 400)
    if not bench.check(len(bench.beats.starts) >= starts + len(completions) and
                       len(bench.software_triggers) > triggers, f"{kind}: the completions or the trigger not seen"):
        return None
    received = bench.beats.starts[starts:starts + len(completions)]
    first_beat = received[-1]
    trigger = bench.software_triggers[-1]
    aim["rx_lag"] = received[0] - sent_at
    result = await read
    bench.check(int(result.resp) == SLVERR, f"{kind}: host read answered {result.resp}, expected SLVERR")
    await env.wait_cycles(40)

    # Give the model the cycles that the specification leaves open, as err_irq shows them
    rise = irq.after(first_beat - 1 if kind != "timed out" else record.end_cycle)
    model.error(port, ERR_SW_TRIGGER, trigger)
    try:
        if kind == "timed out":
            timeout = None if rise is None else rise - IRQ_LAG - REPORT_LAG
            log.info("%s: deadline aimed at cycle %d, timeout in cycle %s, first beat in cycle %d, trigger in "
                     "cycle %d", kind, aim["deadline"], timeout, first_beat, trigger)
            if timeout is not None:
                model.timeout(port, key, timeout)
            codes = model.completion(port, key, first_beat, bench.header_of(completion))
            checks_only = timeout is not None and first_beat <= timeout <= trigger and codes == [ERR_UNEXPECTED_CPL]
        else:
            judged = None if rise is None else rise - IRQ_LAG - REPORT_LAG
            log.info("%s: first beat in cycle %d, trigger in cycle %d, judged in cycle %s", kind, first_beat,
                     trigger, judged)
            if judged is not None:
                bench.check(judged - first_beat >= CHECK_LAG, f"{kind}: completion judged {judged - first_beat} "
                                                              f"cycles after its first beat, expected {CHECK_LAG} or "
                                                              "more")
            for tlp, beat in zip(completions[:-1], received[:-1]):
                model.completion(port, key, beat, bench.header_of(tlp))
            codes = model.completion(port, key, first_beat, bench.header_of(completion), judged=judged,
                                     fits=kind != "request type")
            checks_only = judged is not None and codes == [ERR_UNEXPECTED_CPL]
    except Undecided as reason:
        log.info("%s: not compared, because %s", kind, reason)
        return trigger - first_beat, False, False
    return trigger - first_beat, checks_only, True


# An unexpected completion that only the completion checks find is counted even when a software trigger comes
# 1 to 4 cycles after its first beat, before the checks judge it
@cocotb.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
async def test_check_error_before_software_trigger(dut):
    bench = CountBench(dut)
    await bench.start()
    env = bench.env
    aim = {"irq": IrqRises(env), "rx_lag": 1}
    reached = {}
    index = 0
    offset = None
    for kind in CHECK_KINDS:
        # Time out a read at the first deadline check after its send, with the stall timers off
        if kind == "timed out":
            await env.reg_write("TICK_PRESCALE", 1)
            await env.reg_write("CPL_TIMEOUT", 0)
            await env.reg_write("STALL_TIMEOUT", 0)
        for target in CHECK_OFFSETS:
            lead = target - 1 if offset is None else target - offset
            for _ in range(CHECK_TRIES):
                index += 1
                measured = await check_error_round(bench, kind, max(0, lead), index, aim)
                if measured is None:
                    await bench.end_round()
                    break
                distance, checks_only, decided = measured
                if decided:
                    await bench.compare(f"{kind} completion, trigger {distance} cycles after its first beat")
                await bench.end_round()
                if checks_only and distance in CHECK_OFFSETS:
                    reached.setdefault(kind, set()).add(distance)
                offset = distance - max(0, lead)
                if distance == target and checks_only:
                    break
                lead += target - distance
    await env.reg_write("TICK_PRESCALE", TICK_CYCLES)
    await env.reg_write("CPL_TIMEOUT", CPL_TIMEOUT_US)
    await env.reg_write("STALL_TIMEOUT", STALL_TIMEOUT_US)
    for kind in CHECK_KINDS:
        missing = set(CHECK_OFFSETS) - reached.get(kind, set())
        log.info("%s: offsets reached %s", kind, sorted(reached.get(kind, set())))
        bench.check(not missing, f"{kind}: no round with the trigger {sorted(missing)} cycles after the first beat")
    bench.finish()


# Split and long completions around a software trigger
SPLIT_BYTES = 128
SPLIT_OFFSETS = range(-4, 5)
LONG_BYTES = 256
LONG_OFFSETS = range(0, 5)
LONG_MPS = 1


async def read_of(bench, address, length, arid):
    """Start a host read of one segment, and return it with the MRd that the device received."""
    read, _, record = await watched_read(bench, address, length, arid, f"read of {length} bytes at {address:#x}")
    return read, None if record is None else record.tlp


def split_completions(request, pieces):
    """Answer an MRd with CplDs of the given byte counts in address order, each ending on an RCB boundary."""
    data = answer_data(request.address, 4 * request.length)
    completions = []
    done = 0
    for size in pieces:
        tlp = make_completion(request, data[done:done + size])
        tlp.lower_address = (request.address + done) & 0x7F
        tlp.byte_count = len(data) - done
        completions.append(tlp)
        done += size
    return completions


async def send_and_trigger(bench, completions, lead):
    """Hand the completions to the receive driver and write TRIGGER lead cycles later, or earlier for a negative lead."""
    env = bench.env
    port = bench.port
    if lead < 0:
        trigger = cocotb.start_soon(bench.software_trigger(port))
        await env.wait_cycles(-lead)
    for tlp in completions:
        env.rx[port].send(tlp, start=0)
    if lead < 0:
        await trigger
    else:
        await env.wait_cycles(lead)
        await bench.software_trigger(port)


async def trigger_round(bench, index, address, length, pieces, lead, trigger=TRIGGER_RESET, release=False):
    """Run one round that answers a read with the given completions and writes TRIGGER lead cycles after them.

    The round starts with ERR_TRIGGER set to trigger, and with release, ARM and RELEASE follow the TRIGGER write back
    to back. The read must end with SLVERR. Return the first beat cycle of every completion, the trigger cycle and
    the completions, or None when the round could not run.
    """
    env = bench.env
    port = bench.port
    await bench.begin_round(trigger)
    read, request = await read_of(bench, address, length, index % 16)
    if request is None:
        return None
    completions = split_completions(request, pieces)
    starts = len(bench.beats.starts)
    triggers = len(bench.software_triggers)
    await send_and_trigger(bench, completions, lead)
    if release:
        await env.reg_write_fields("CONTAIN_CTRL", port, ARM=1)
        await env.reg_write_fields("CONTAIN_CTRL", port, RELEASE=1)
    await wait_for(env, lambda: len(bench.beats.starts) >= starts + len(completions) and
                   len(bench.software_triggers) > triggers, 400)
    if not bench.check(len(bench.beats.starts) >= starts + len(completions) and
                       len(bench.software_triggers) > triggers, "the completions or the trigger not seen"):
        return None
    result = await read
    bench.check(int(result.resp) == SLVERR, f"round {index}: host read answered {result.resp}, expected SLVERR")
    return bench.beats.starts[starts:starts + len(completions)], bench.software_triggers[-1], completions


def model_round(bench, key, low_address, length, received, trigger, completions):
    """Give the model the trigger and the completions, and return the codes that the completions report.

    Only the address bits below the RCB and the lower address field matter to the checks, so the request is given
    from its lower address.
    """
    model = bench.errors
    port = bench.port
    model.request(port, key, ReadShape(low_address, low_address + length))
    model.error(port, ERR_SW_TRIGGER, trigger)
    codes = []
    for tlp, beat in zip(completions, received):
        codes += model.completion(port, key, beat, bench.header_of(tlp),
                                  shape=(tlp.byte_count, tlp.lower_address, tlp.length))
    return codes


async def aim_offsets(bench, offsets, play):
    """Run play(lead, index) until every offset of the trigger from the aimed first beat has been met."""
    reached = set()
    index = 0
    shift = None
    for target in offsets:
        lead = target if shift is None else target - shift
        for _ in range(CHECK_TRIES):
            index += 1
            distance = await play(lead, index)
            await bench.end_round()
            if distance is None:
                break
            reached.add(distance)
            shift = distance - lead
            if distance == target:
                break
            lead += target - distance
    return reached


async def check_offsets(bench, offsets, play, what, after):
    """Aim the rounds of play at every offset, and fail for each offset that no round met."""
    reached = await aim_offsets(bench, offsets, play)
    log.info("offsets reached %s", sorted(reached))
    missing = set(offsets) - reached
    bench.check(not missing, f"no round with {what} {sorted(missing)} cycles after {after}")


# A read answered by two CplDs at the RCB counts no error when a software trigger meets the second's first beat,
# because every completion judged after the trigger advances its request's expected byte count and address
@cocotb.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
async def test_split_completion_at_software_trigger(dut):
    bench = CountBench(dut)
    await bench.start()
    port = bench.port

    async def play(lead, index):
        address = axi_base(port) + 0xA000 + SPLIT_BYTES * (index % 32)
        outcome = await trigger_round(bench, index, address, SPLIT_BYTES, (64, 64), lead)
        if outcome is None:
            return None
        received, trigger, completions = outcome
        distance = trigger - received[-1]
        log.info("round %d: CplDs first beats in cycles %s, trigger in cycle %d, %d cycles after the second", index,
                 received, trigger, distance)
        codes = model_round(bench, index, completions[0].lower_address, SPLIT_BYTES, received, trigger, completions)
        log.info("round %d: the model expects %s from the completions", index, codes or "no error")
        await bench.compare(f"split read, trigger {distance} cycles after the second CplD's first beat")
        return distance

    await check_offsets(bench, SPLIT_OFFSETS, play, "the trigger", "the second CplD's first beat")
    bench.finish()


# A 9-beat CplD met by a software trigger is judged before the port drains, so ARM and RELEASE written right after
# the trigger never judge it against the released port's tags
@cocotb.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
async def test_release_after_trigger_on_long_completion(dut):
    bench = CountBench(dut)
    bench.mps = LONG_MPS
    await bench.start()
    env = bench.env
    port = bench.port
    trigger_mask = TRIGGER_RESET | 1 << ERR_UNEXPECTED_CPL

    async def play(lead, index):
        address = axi_base(port) + 0xC000 + LONG_BYTES * (index % 16)
        outcome = await trigger_round(bench, index, address, LONG_BYTES, (LONG_BYTES,), lead, trigger_mask,
                                      release=True)
        if outcome is None:
            return None
        received, trigger, completions = outcome
        distance = trigger - received[0]
        await env.wait_cycles(SETTLE_CYCLES)

        # Release again where the first RELEASE found the port not drained
        status = await bench.status(port)
        log.info("round %d: CplD first beat in cycle %d, trigger in cycle %d, CONTAIN_STATUS after ARM and RELEASE "
                 "%s", index, received[0], trigger, status)
        if status["CONTAINED"]:
            await bench.release(port)
        bench.ledger.release(port)
        bench.tx[port].close()
        bench.dma[port].trigger = None
        codes = model_round(bench, index, completions[0].lower_address, LONG_BYTES, received, trigger, completions)
        bench.errors.release(port)
        log.info("round %d: the model expects %s from the completion", index, codes or "no error")
        await bench.compare(f"long CplD, trigger {distance} cycles after its first beat, ARM and RELEASE at once")
        return distance

    await check_offsets(bench, LONG_OFFSETS, play, "the trigger", "the CplD's first beat")
    bench.finish()


# DRAINED is not shown before a completion received in the trigger cycle has been judged
@cocotb.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
async def test_drained_after_long_completion_judged(dut):
    bench = CountBench(dut)
    bench.mps = LONG_MPS
    await bench.start()
    env = bench.env
    port = bench.port
    seen = []

    async def play(lead, index):
        await bench.begin_round()
        address = axi_base(port) + 0xC000 + LONG_BYTES * (index % 16)
        read, request = await read_of(bench, address, LONG_BYTES, index % 16)
        if request is None:
            return None
        completion = split_completions(request, (LONG_BYTES,))[0]
        starts = len(bench.beats.starts)
        triggers = len(bench.software_triggers)
        await send_and_trigger(bench, [completion], lead)

        # Poll DRAINED as fast as the register port allows
        drained_at = []
        for _ in range(64):
            status = await bench.status(port)
            if status["DRAINED"]:
                drained_at.append(env.cycle)
                break
        await read
        if not bench.check(len(bench.beats.starts) > starts and len(bench.software_triggers) > triggers,
                           f"round {index}: the completion or the trigger not seen"):
            return None
        first_beat = bench.beats.starts[starts]
        trigger = bench.software_triggers[-1]
        distance = trigger - first_beat
        log.info("round %d: CplD first beat in cycle %d, trigger in cycle %d, DRAINED read back in cycle %s", index,
                 first_beat, trigger, drained_at or "none")
        if distance >= 0 and drained_at:
            seen.append(distance)
            bench.check(drained_at[0] >= first_beat + CHECK_LAG,
                        f"round {index}: DRAINED read back in cycle {drained_at[0]}, before the checks can judge the "
                        f"CplD received in cycle {first_beat}")
        bench.errors.error(port, ERR_SW_TRIGGER, trigger)
        return distance

    await check_offsets(bench, LONG_OFFSETS, play, "the trigger", "the CplD's first beat")
    log.info("DRAINED read at offsets %s", sorted(set(seen)))
    bench.finish()


# A CplD that fails its MRd check, with a malformed MWr ending 2 to 8 cycles after the CplD's first beat
LOG_ORDER_OFFSETS = range(2, 9)
LOG_ORDER_BYTES = 16


@cocotb.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
async def test_check_error_log_order(dut):
    bench = CountBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    irq = IrqRises(env)

    async def play(beats, index):
        await bench.begin_round()
        await env.reg_write("ERR_IRQ_EN", 1 << ERR_UNEXPECTED_CPL, port)
        address = axi_base(port) + 0xE000 + 0x40 * (index % 64)
        read, request = await read_of(bench, address, LOG_ORDER_BYTES, index % 16)
        if request is None:
            return None

        # Send a one-beat CplD with its byte count 4 too high, then an MWr of the given beats with one DW too many
        completion = good_completion(request)
        completion.byte_count += 4
        write = make_mwr(bench.rng, dma_base(0) + 0x20000 + 0x400 * (index % 64), 8 * max(1, beats) - 4)
        starts = len(bench.beats.starts)
        ends = len(bench.beats.ends)
        bench.beats.at_end(ends + 1, lambda cycle: bench.triggered(port, cycle, "malformed MWr"))
        rx.send(completion, start=0)
        rx.send(write, start=0, dws=tlp_to_dws(write) + [0x5A5A5A5A])
        await wait_for(env, lambda: len(bench.beats.ends) >= ends + 2, 400)
        if not bench.check(len(bench.beats.ends) >= ends + 2, f"round {index}: the CplD and the MWr did not both end"):
            return None
        first_beat = bench.beats.starts[starts]
        trigger = bench.beats.ends[ends + 1]
        result = await read
        bench.check(int(result.resp) == SLVERR, f"round {index}: host read answered {result.resp}, expected SLVERR")
        await env.wait_cycles(SETTLE_CYCLES)

        # Check the report delay that err_irq shows, where err_irq rises IRQ_LAG cycles after the error is taken
        rise = irq.after(first_beat - 1)
        earliest = first_beat + CHECK_LAG + REPORT_LAG + IRQ_LAG
        bench.check(rise is not None, f"round {index}: err_irq never rose for the unexpected completion")
        if rise is not None:
            bench.check(rise >= earliest, f"round {index}: err_irq rose {rise - first_beat} cycles after the CplD's "
                                          f"first beat, expected {earliest - first_beat} or more")
        judged = None if rise is None else rise - IRQ_LAG - REPORT_LAG
        log.info("round %d: CplD first beat in cycle %d, MWr ends in cycle %d, err_irq rises in cycle %s", index,
                 first_beat, trigger, rise)

        # Leave the check cycle open where the specification's bound decides the log, else take it from err_irq
        shape = (completion.byte_count, completion.lower_address, completion.length)
        for given in (None, judged):
            model = copy.deepcopy(bench.errors)
            model.request(port, index, ReadShape(completion.lower_address,
                                                 completion.lower_address + LOG_ORDER_BYTES))
            model.error(port, ERR_MALFORMED, trigger, bench.header_of(write))
            codes = model.completion(port, index, first_beat, bench.header_of(completion), judged=given,
                                     shape=shape)
            try:
                logged = model.log(port)
                break
            except Undecided:
                logged = None
        bench.errors = model
        log.info("round %d: the model expects %s from the CplD and ERR_LOG code %s, check cycle %s", index,
                 codes or "no error", logged and logged[0], "left open" if given is None else given)
        await bench.compare(f"CplD failing its check {trigger - first_beat} cycles before a malformed MWr")
        return trigger - first_beat

    await check_offsets(bench, LOG_ORDER_OFFSETS, play, "the MWr ending", "the CplD's first beat")
    bench.finish()


# A CplD that fails its MRd check contains the port amid a stream of DMA writes
DELAY_WRITES_BEFORE = (1, 2, 3, 4)
DELAY_WRITES_AFTER = 3
DELAY_TRIES = 3

# A round shows the check cycle only if W beats were first offered within this many cycles after it
DELAY_WINDOW = 2


@cocotb.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
async def test_check_error_report_delay(dut):
    bench = CountBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    irq = IrqRises(env)
    w_beats = WBeats(env, port)
    trigger_mask = TRIGGER_RESET | 1 << ERR_UNEXPECTED_CPL
    covered = 0
    index = 0
    for before in DELAY_WRITES_BEFORE:
        for _ in range(DELAY_TRIES):
            index += 1
            await bench.begin_round(trigger_mask)
            await env.reg_write("ERR_IRQ_EN", 1 << ERR_UNEXPECTED_CPL, port)
            read, request = await read_of(bench, axi_base(port) + 0xF000 + 0x40 * (index % 64), LOG_ORDER_BYTES,
                                          index % 16)
            if request is None:
                await bench.end_round()
                break

            # Send 256-byte MWrs back to back with the failing CplD among them
            completion = good_completion(request)
            completion.byte_count += 4
            writes = [make_mwr(bench.rng, dma_base(0) + 0x40000 + 0x1000 * (index % 16) + 0x100 * number, 64)
                      for number in range(before + DELAY_WRITES_AFTER)]
            starts = len(bench.beats.starts)
            first_w = len(w_beats.beats)
            for tlp in writes[:before] + [completion] + writes[before:]:
                rx.send(tlp, start=0)
            await rx.wait_idle()
            result = await read
            await bench.quiet()
            first_beat = bench.beats.starts[starts + before]
            bench.check(int(result.resp) == SLVERR, f"round {index}: host read answered {result.resp}, expected "
                                                    "SLVERR")

            # Take the check cycle that the report implies, since the error is taken REPORT_LAG cycles after it
            rise = irq.after(first_beat - 1)
            if not bench.check(rise is not None, f"round {index}: err_irq never rose for the unexpected completion"):
                await bench.end_round()
                break
            judged = rise - IRQ_LAG - REPORT_LAG
            lag = judged - first_beat
            bench.check(lag >= CHECK_LAG, f"round {index}: the report implies a check {lag} cycles after the CplD's "
                                          f"first beat, expected {CHECK_LAG} or more")
            bench.triggered(port, judged, "unexpected completion")
            bench.errors.request(port, index, ReadShape(completion.lower_address,
                                                        completion.lower_address + LOG_ORDER_BYTES))
            codes = bench.errors.completion(port, index, first_beat, bench.header_of(completion), judged=judged,
                                            shape=(completion.byte_count, completion.lower_address,
                                                   completion.length))

            # Containment starts in the cycle after the check cycle, so later W beats carry no strobes
            late = [(offered - judged, strobes) for offered, _, strobes in w_beats.beats[first_w:]
                    if offered > judged]
            window = [offset for offset, _ in late if offset <= DELAY_WINDOW]
            strobed = [beat for beat in late if beat[1]]
            log.info("round %d: CplD first beat in cycle %d after %d MWrs, err_irq rises in cycle %d, check cycle %d, "
                     "W beats offered 1 to %d cycles after it %s, strobed beats after it %s, model %s", index,
                     first_beat, before, rise, judged, DELAY_WINDOW, window, strobed, codes)
            bench.check(not strobed, f"round {index}: W beats with strobes first offered (cycles after the check "
                                     f"cycle, strobes) {[(offset, hex(mask)) for offset, mask in strobed]}")
            await bench.compare(f"CplD failing its check after {before} MWrs")
            await bench.end_round()
            if window:
                covered += 1
                break
    log.info("%d rounds offered W beats within %d cycles after the check cycle", covered, DELAY_WINDOW)
    bench.check(covered, f"no round offered a W beat within {DELAY_WINDOW} cycles after the check cycle")
    bench.finish()


async def cut_by_link_down(bench, tlp, label):
    """Drop the link after the third beat of a TLP, and return the cut TLP as the model has it."""
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    starts = len(bench.beats.starts)
    ends = len(bench.beats.ends)
    beats = rx.beats_sent
    rx.send(tlp, start=0)
    await wait_for(env, lambda: len(bench.beats.starts) > starts, 400)
    if not bench.check(len(bench.beats.starts) > starts, f"{label}: the TLP never started on the receive stream"):
        return None
    bench.errors.tlp_start(port, bench.beats.starts[starts], bench.header_of(tlp))
    await env.wait_cycles(2)
    rx.clear()
    await bench.link_down(port)
    bench.check(len(bench.beats.ends) == ends, f"{label}: the TLP ended although the link went down part-way "
                                               "through it")
    log.info("%s: first beat in cycle %d, %d beats taken, link down in cycle %d", label, bench.beats.starts[starts],
             rx.beats_sent - beats, bench.ledger.contained[port])
    return bench.errors.link_down(port, bench.ledger.contained[port])


async def receive_one(bench, tlp, start, label):
    """Send one whole TLP and give it to the model, and return whether it ended on the receive stream."""
    env = bench.env
    rx = env.rx[bench.port]
    starts = len(bench.beats.starts)
    ends = len(bench.beats.ends)
    rx.send(tlp, start=start)
    await rx.wait_idle()
    await wait_for(env, lambda: len(bench.beats.ends) > ends, 400)
    if not bench.check(len(bench.beats.starts) > starts and len(bench.beats.ends) > ends,
                       f"{label}: the TLP did not start and end on the receive stream"):
        return False
    bench.errors.tlp_start(bench.port, bench.beats.starts[starts], bench.header_of(tlp))
    bench.errors.tlp_end(bench.port)
    return True


async def write_lands(bench, tlp, label):
    ram = bench.env.dma[bench.port]
    data = bytes(tlp.data)
    landed = await wait_for(bench.env, lambda: ram.read(tlp.address, len(data)) == data, 400)
    bench.check(landed, f"{label}: MWr at {tlp.address:#x} not in host memory")


# A link down ends a TLP that is open on the receive stream without an error of its own, a cut CplD is judged
# from its header, and the next TLP start is an ordinary start, after a release or while still contained
@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_link_down_mid_completion(dut):
    bench = CountBench(dut)
    bench.mps = LONG_MPS
    await bench.start()
    env = bench.env
    port = bench.port
    model = bench.errors
    await bench.begin_round()

    # Cut a 9-beat CplD after its third beat
    read, request = await read_of(bench, axi_base(port) + 0xC000, LONG_BYTES, 3)
    if request is None:
        bench.finish()
        return
    completion = split_completions(request, (LONG_BYTES,))[0]
    cut = await cut_by_link_down(bench, completion, "CplD")
    if cut is None:
        bench.finish()
        return
    model.request(port, "cut", ReadShape(completion.lower_address, completion.lower_address + LONG_BYTES))
    codes = model.completion(port, "cut", cut[0], cut[1],
                             shape=(completion.byte_count, completion.lower_address, completion.length))
    result = await read
    bench.check(int(result.resp) == SLVERR, f"host read answered {result.resp}, expected SLVERR")
    await env.wait_cycles(20)
    await bench.link_up(port)
    log.info("the model expects %s from the cut CplD", codes or "no error")
    await bench.compare("CplD cut by a link down")

    # Release before any TLP arrives, then receive one MWr from DW0
    await bench.release(port)
    model.release(port)
    write = make_mwr(bench.rng, dma_base(port) + 0x2000, 4)
    if await receive_one(bench, write, 0, "MWr after the release"):
        await bench.compare("first TLP after the release")
        await write_lands(bench, write, "first TLP after the release")
    status = await bench.status(port)
    if bench.check(status["CONTAINED"] == 0, f"port contained again after the first TLP, {status}"):
        await bench.check_writes_land(port)
    await bench.end_round()

    # Cut a 9-beat MWr after its third beat, then receive one MWr from DW4 while still contained
    await bench.begin_round()
    if await cut_by_link_down(bench, make_mwr(bench.rng, dma_base(port) + 0x4000, LONG_BYTES // 4), "MWr") is None:
        bench.finish()
        return
    await env.wait_cycles(20)
    await bench.link_up(port)
    await bench.compare("MWr cut by a link down")
    await env.reg_write("ERR_LOG", LOG_VALID, port)
    model.clear_log(port)
    if await receive_one(bench, make_mwr(bench.rng, dma_base(port) + 0x6000, 4), 4, "MWr while contained"):
        await bench.compare("first TLP after retraining, port still contained")

    # Release, and the next MWr from DW4 must land
    await bench.quiet()
    await bench.release(port)
    model.release(port)
    write = make_mwr(bench.rng, dma_base(port) + 0x7000, 4)
    if await receive_one(bench, write, 4, "MWr after the second release"):
        await bench.compare("first TLP after the second release")
        await write_lands(bench, write, "first TLP after the second release")
    await bench.end_round()
    bench.finish()


# A TRIGGER write shows in ERR_STATUS, ERR_COUNT13 and CONTAINED at the next APB access, and in ERR_LOG at the second
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_software_trigger_visibility(dut):
    bench = CountBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    first_reads = ["ERR_STATUS", "ERR_COUNT13", "CONTAIN_STATUS", "ERR_LOG"]
    for round_number, first in enumerate(first_reads):
        await bench.begin_round()
        count = len(bench.software_triggers)
        await bench.software_trigger(port)

        # Read one register first, then the log, then the rest
        order = [first] + [name for name in ("ERR_LOG", "ERR_STATUS", "ERR_COUNT13", "CONTAIN_STATUS")
                           if name != first]
        seen = {}
        for name in order:
            seen[name] = await env.reg_read(name, port)
        where = f"round {round_number}, {first} read first"
        if not bench.check(len(bench.software_triggers) > count, f"{where}: the TRIGGER write was not seen"):
            break
        bench.errors.error(port, ERR_SW_TRIGGER, bench.software_triggers[-1])
        log.info("%s: %s", where, ", ".join(f"{name} {value:#x}" for name, value in seen.items()))
        bench.check(seen["ERR_STATUS"] == 1 << ERR_SW_TRIGGER, f"{where}: ERR_STATUS {seen['ERR_STATUS']:#06x}")
        bench.check(seen["ERR_COUNT13"] == 1, f"{where}: ERR_COUNT13 {seen['ERR_COUNT13']}")
        bench.check(env.regs.decode("CONTAIN_STATUS", seen["CONTAIN_STATUS"], port)["CONTAINED"] == 1,
                    f"{where}: CONTAIN_STATUS {seen['CONTAIN_STATUS']:#x} without CONTAINED")
        if order.index("ERR_LOG") >= 1:
            word = seen["ERR_LOG"]
            bench.check(word & LOG_VALID and word & LOG_CODE_MASK == ERR_SW_TRIGGER and not word & HAS_HEADER,
                        f"{where}: ERR_LOG {word:#010x} at access {order.index('ERR_LOG') + 1} after the write")
        await bench.compare(where)
        await bench.end_round()
    bench.finish()


async def contain_by_software(bench):
    env = bench.env
    port = bench.port
    await bench.begin_round()
    await bench.software_trigger(port)
    await wait_for(env, lambda: bench.software_triggers, 8)
    bench.errors.error(port, ERR_SW_TRIGGER, bench.software_triggers[-1])
    await bench.compare("software trigger")


async def software_trigger_again(bench, where):
    env = bench.env
    count = len(bench.software_triggers)
    await bench.software_trigger(bench.port)
    await wait_for(env, lambda: len(bench.software_triggers) > count, 8)
    bench.errors.error(bench.port, ERR_SW_TRIGGER, bench.software_triggers[-1])
    await bench.compare(where)


async def release_once(bench):
    """One ARM and RELEASE must still release the port, and writes must land again."""
    await bench.end_round()
    status = await bench.status(bench.port)
    bench.check(status["CONTAINED"] == 0, f"port still contained after one ARM and RELEASE, {status}")
    await bench.check_writes_land(bench.port)


# Triggers while contained set their status bits and are counted, and the log keeps the first until it is cleared
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_triggers_while_contained(dut):
    bench = CountBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    model = bench.errors
    await contain_by_software(bench)
    await software_trigger_again(bench, "second software trigger while contained")

    # Link down and up again while contained
    await bench.link_down(port)
    model.error(port, ERR_LINK_DOWN, bench.ledger.contained[port])
    await env.wait_cycles(20)
    await bench.link_up(port)
    await bench.compare("link down while contained")

    # A cleared log takes the next trigger
    await env.reg_write("ERR_LOG", LOG_VALID, port)
    model.clear_log(port)
    await software_trigger_again(bench, "software trigger after the log was cleared")
    await release_once(bench)
    bench.finish()


# Error TLPs received while contained set their status bits and are counted, as further triggers
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_tlp_errors_while_contained(dut):
    bench = CountBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    await contain_by_software(bench)
    await env.reg_write("ERR_LOG", LOG_VALID, port)
    bench.errors.clear_log(port)
    for label, code, tlp in (("ERR_FATAL message", ERR_FATAL_MSG, Message(MSG_ERR_FATAL, requester_id=0x0500)),
                             ("malformed MWr", ERR_MALFORMED, make_mwr(bench.rng, dma_base(0) + 0x1FF8, 4))):
        ends = len(bench.beats.ends)
        rx.send(tlp, start=0)
        await rx.wait_idle()
        await wait_for(env, lambda: len(bench.beats.ends) > ends, 40)
        bench.errors.error(port, code, bench.beats.ends[ends], bench.header_of(tlp))
        await bench.compare(f"{label} while contained")
    await release_once(bench)
    bench.finish()


# A link that is low out of reset raises no error, and every later fall is recorded
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_down_counting(dut):
    bench = CountBench(dut)
    env = bench.env
    port = bench.port
    model = bench.errors
    await env.start(link_up=False)
    await env.wait_cycles(100)
    for index in bench.ports:
        status = await env.reg_read("ERR_STATUS", index)
        count = await env.reg_read(f"ERR_COUNT{ERR_LINK_DOWN}", index)
        bench.check(status == 0 and count == 0, f"port {index} with link_up low out of reset: ERR_STATUS "
                                                f"{status:#06x}, ERR_COUNT14 {count}")
    await env.bring_links_up()
    await env.wait_cycles(20)
    for index in bench.ports:
        status = await env.reg_read("ERR_STATUS", index)
        bench.check(status == 0, f"port {index}: ERR_STATUS {status:#06x} after link_up first rose")
        link = (await bench.status(index))["LINK_UP"]
        bench.check(link == 1, f"port {index}: CONTAIN_STATUS.LINK_UP {link} with link_up high")

    # Three falls, the second while contained and the third after a log clear
    for fall in range(3):
        if fall == 2:
            await env.reg_write("ERR_LOG", LOG_VALID, port)
            model.clear_log(port)
        await bench.link_down(port)
        model.error(port, ERR_LINK_DOWN, bench.ledger.contained[port])
        await env.wait_cycles(20)
        link = (await bench.status(port))["LINK_UP"]
        bench.check(link == 0, f"fall {fall}: CONTAIN_STATUS.LINK_UP {link} with link_up low")
        await bench.compare(f"link fall {fall + 1}")
        await bench.link_up(port)
    other = 1 - port
    status = await env.reg_read("ERR_STATUS", other)
    bench.check(status == 0, f"port {other}: ERR_STATUS {status:#06x} after falls of port {port}")

    await bench.end_round()
    bench.finish()


# ERR_CLASS changes no behaviour: containment follows ERR_TRIGGER alone
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_class_changes_nothing(dut):
    bench = CountBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    inverted = CLASS_RESET ^ ALL_CODES
    for label, code, tlp in (("poisoned MWr", ERR_POISONED, make_mwr(bench.rng, dma_base(0) + 0x3000, 4, ep=True)),
                             ("malformed MWr", ERR_MALFORMED, make_mwr(bench.rng, dma_base(0) + 0x1FF8, 4))):
        await bench.begin_round()
        await env.reg_write("ERR_CLASS", inverted, port)
        ends = len(bench.beats.ends)
        rx.send(tlp, start=0)
        await rx.wait_idle()
        await wait_for(env, lambda: len(bench.beats.ends) > ends, 40)
        if bench.errors.contain_cycle(port) is None and TRIGGER_RESET >> code & 1:
            bench.triggered(port, bench.beats.ends[ends], label)
        bench.errors.error(port, code, bench.beats.ends[ends], bench.header_of(tlp))
        errclass = await env.reg_read("ERR_CLASS", port)
        bench.check(errclass == inverted, f"{label}: ERR_CLASS {errclass:#06x}, written {inverted:#06x}")
        await bench.compare(f"{label} with ERR_CLASS {inverted:#06x}")
        await env.reg_write("ERR_CLASS", CLASS_RESET, port)
        await bench.end_round()
    bench.finish()


# STALL_TIMEOUT 0 turns the stall timers off, and the same stall with a limit raises the error
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_stall_limit_zero(dut):
    bench = CountBench(dut)
    env = bench.env
    port = bench.port
    env.set_credits(port, "p", 8, 64)
    await bench.start()
    device = env.devices[port]
    limit_cycles = STALL_TIMEOUT_US * TICK_CYCLES
    for limit in (0, STALL_TIMEOUT_US):
        await bench.begin_round()
        await env.reg_write("STALL_TIMEOUT", limit)
        bench.start_writes(port, size=128, in_flight=2)
        bench.check(await bench.wait_tlps(port, 4), f"limit {limit}: no TLPs before the credits stopped")
        device.withhold = True
        bench.ledger.contain(port, float("inf"))
        start = env.cycle
        status = 0
        while env.cycle - start < 6 * limit_cycles:
            status = await env.reg_read("ERR_STATUS", port)
            if status >> ERR_STALL & 1:
                break
        elapsed = env.cycle - start
        log.info("STALL_TIMEOUT %d: ERR_STATUS %#06x after %d cycles with posted credits withheld", limit, status,
                 elapsed)
        if limit == 0:
            bench.check(status == 0, f"STALL_TIMEOUT 0: ERR_STATUS {status:#06x} after {elapsed} cycles of stall")
        else:
            bench.check(status >> ERR_STALL & 1, f"STALL_TIMEOUT {limit}: no stall error in {elapsed} cycles")
        bench.stop.add(port)
        device.release_credits()
        await bench.stop_writes()
        await bench.quiet()
        if limit:
            bench.errors.error(port, ERR_STALL, start + limit_cycles)
        await bench.compare(f"STALL_TIMEOUT {limit}")
        await bench.end_round()
        device.withhold = False
    await bench.check_writes_land(port)
    bench.finish()


# CPL_TIMEOUT 0 fails a request at the first tick after its send
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_completion_timeout_zero(dut):
    bench = CountBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    await bench.begin_round()
    await env.reg_write("CPL_TIMEOUT", 0)
    sent = []
    listener = (lambda _, record: sent.append(record) if record.tlp.fmt_type in MEMORY_READS else None)
    env.devices[port].np_listeners.append(listener)
    answers = []
    for index in range(4):
        result = await env.host_read(axi_base(port) + 0x7000 + 0x40 * index, 32, arid=index)
        answers.append((env.cycle, result))
    env.devices[port].np_listeners.remove(listener)
    await env.wait_cycles(20)
    bench.check(len(sent) == 4, f"{len(sent)} of 4 MRds reached the device")
    for index, (cycle, result) in enumerate(answers):
        bench.check(int(result.resp) == SLVERR, f"read {index}: answered {result.resp} with CPL_TIMEOUT 0")
        if index < len(sent):
            latency = cycle - sent[index].end_cycle
            log.info("read %d: answered %d cycles after its MRd was sent, bound %d", index, latency,
                     TICK_CYCLES + ZERO_TIMEOUT_SLACK)
            bench.check(latency <= TICK_CYCLES + ZERO_TIMEOUT_SLACK, f"read {index}: answered {latency} cycles "
                                                                     "after its MRd with CPL_TIMEOUT 0")
            bench.errors.error(port, ERR_CPL_TIMEOUT, sent[index].end_cycle + TICK_CYCLES,
                               tlp_to_dws(sent[index].tlp)[:sent[index].tlp.get_header_size_dw()])
    await env.reg_write("CPL_TIMEOUT", CPL_TIMEOUT_US)
    await bench.compare("four reads with CPL_TIMEOUT 0")
    await bench.end_round()
    bench.finish()


async def check_shared_run(bench, tlps, code, shared, ends, label):
    """Check that the TLPs shared all but one of their end beats, and give the model each error at its end."""
    await bench.env.rx[bench.port].wait_idle()
    await bench.env.wait_cycles(8)
    run = len(bench.beats.shared) - shared
    bench.check(run == len(tlps) - 1, f"{label}: {run} shared beats, expected {len(tlps) - 1}")
    for index, tlp in enumerate(tlps):
        bench.errors.error(bench.port, code, bench.beats.ends[ends + index], bench.header_of(tlp))
    return run


# Long runs of beats that each end one TLP and start the next, every TLP raising the same error
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_backlog(dut):
    bench = CountBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    run_length = 16
    chains = [
        ("4 KB-crossing MWrs", ERR_MALFORMED, TRIGGER_RESET & ~(1 << ERR_MALFORMED),
         lambda index: make_mwr(bench.rng, dma_base(0) + 0x10FF8 + 0x1000 * index, 3)),
        ("poisoned MWrs", ERR_POISONED, TRIGGER_RESET,
         lambda index: make_mwr(bench.rng, dma_base(0) + 0x30000 + 0x40 * index, 2, ep=True)),
    ]
    for label, code, trigger, make in chains:
        await bench.begin_round(trigger)
        shared = len(bench.beats.shared)
        ends = len(bench.beats.ends)
        tlps = [make(index) for index in range(run_length)]
        for index, tlp in enumerate(tlps):
            rx.send(tlp, start=4 if index == 0 else "dense")
        run = await check_shared_run(bench, tlps, code, shared, ends, label)
        log.info("%s: %d TLPs over %d shared beats in a row", label, run_length, run)
        await bench.compare(f"{run_length} {label} in consecutive shared beats")
        await bench.end_round()
    bench.finish()


# The same run with a DW-count fault, seen at the end, and a header fault, seen at the start, in every other beat
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_error_backlog_alternating(dut):
    bench = CountBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]
    run_length = 16
    await bench.begin_round(TRIGGER_RESET & ~(1 << ERR_MALFORMED))
    shared = len(bench.beats.shared)
    ends = len(bench.beats.ends)
    tlps = []
    for index in range(run_length):
        if index % 2 == 0:
            tlp = make_mwr(bench.rng, dma_base(0) + 0x40000 + 0x100 * index, 2)
            rx.send(tlp, start=4 if index == 0 else "dense", dws=tlp_to_dws(tlp) + [0x5A5A5A5A])
        else:
            tlp = make_mwr(bench.rng, dma_base(0) + 0x50FF8 + 0x1000 * index, 3)
            rx.send(tlp, start="dense")
        tlps.append(tlp)
    await check_shared_run(bench, tlps, ERR_MALFORMED, shared, ends, "DW-count and header faults in turn")
    await bench.compare(f"{run_length} malformed MWrs, DW-count and header faults in turn")
    await bench.end_round()
    bench.finish()


# A poisoned completion and a poisoned MWr right after it are both counted, and the completion is logged
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_poisoned_completion_and_write(dut):
    bench = CountBench(dut)
    await bench.start()
    env = bench.env
    port = bench.port
    rx = env.rx[port]

    # A 2-DW CplD from DW4 shares its last beat with the MWr, an 8-DW CplD ends a beat ahead of it
    for label, size in (("2-DW CplD sharing a beat with the MWr", 3), ("8-DW CplD ending a beat before the MWr", 5)):
        await bench.begin_round()
        requests = []
        listener = (lambda _, record: requests.append(record.tlp) if record.tlp.fmt_type in MEMORY_READS else None)
        env.devices[port].np_listeners.append(listener)
        read = cocotb.start_soon(env.host_read(axi_base(port) + 0x6000 + 0x100 * size, 8, arid=3, size=size))
        await wait_for(env, lambda: requests, 400)
        env.devices[port].np_listeners.remove(listener)
        if not bench.check(requests, f"{label}: the host read never reached the device"):
            break
        completion = make_completion(requests[0], bytes(4 * requests[0].length))
        completion.ep = True
        write = make_mwr(bench.rng, dma_base(0) + 0x7000 + 0x100 * size, 2, ep=True)
        shared = len(bench.beats.shared)
        ends = len(bench.beats.ends)
        rx.send(completion, start=4)
        rx.send(write, start=4)
        result = await read
        await rx.wait_idle()
        await env.wait_cycles(8)
        bench.check(int(result.resp) == SLVERR, f"{label}: read returned {result.resp}")
        gap = bench.beats.ends[ends + 1] - bench.beats.ends[ends]
        log.info("%s: CplD of %d DW ends %d cycles before the MWr, %d shared beats", label, completion.length, gap,
                 len(bench.beats.shared) - shared)
        bench.errors.error(port, ERR_POISONED, bench.beats.ends[ends], bench.header_of(completion), order=0)
        bench.errors.error(port, ERR_POISONED, bench.beats.ends[ends + 1], bench.header_of(write), order=1)
        await bench.compare(label)
        await bench.end_round()
    bench.finish()
