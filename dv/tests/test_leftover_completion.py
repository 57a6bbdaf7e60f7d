# Leftover completion of a reused tag

import itertools
import logging
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.pcie.core.tlp import Tlp

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import test_reads as reads  # noqa: E402
from odr_device import Answer, wire_to_bytes  # noqa: E402
from odr_error_model import CHECK_LAG, ERROR_CODES, REPORT_LAG, ErrorModel, Undecided  # noqa: E402
from odr_model import OKAY, RESPONSE_NAMES, SLVERR  # noqa: E402
from odr_rx_driver import tlp_to_dws  # noqa: E402
from test_corner import ReadBeats, RxEnds, TxGate, clear_errors, error_counts, failure_log, wait_until  # noqa: E402
from test_error_counts import IRQ_LAG, IrqRises  # noqa: E402

log = logging.getLogger("cocotb.odr.leftover")

TIMEOUT_US = 600
PORT = 0
TAGS = 64
TAG_INDEX = TAGS - 1
HELD = TAGS - 1
READ_BYTES = 32
DW_PER_BEAT = 8
CPL_HEADER_DWS = 3
ERR_CPL_TIMEOUT = reads.ERR_CPL_TIMEOUT
ERR_CPL_UNEXP = reads.ERR_CPL_UNEXP

# Idle cycles between the two copies of the final CplD, and the runs allowed to reach each
GAPS = (0, 1, 2, 4, 8)
TRIES = 3

# Cycles from the new MRd's offer to the copy's queueing, while the MRd is held until the copy is in
OFFER_LEADS = (0, 8)

# New read against the old one: the same bytes, other bytes with the same bits 6:0, and other bits 6:0
TARGETS = {"same address": 0x0, "other address": 0x800, "other lower address": 0x820}

# Held reads keep IDs of their own, so that no R beat of the two reads under test waits behind them
HELD_IDS = 14
OLD_ID = 14
NEW_ID = 15
HELD_BASE = 0x80_0000

# Completion delays from the MRd. The old read's is long enough for the new read to queue behind it for a tag.
OLD_DELAY = 40
NEW_DELAY = 40
HELD_DELAY = 1 << 30

# A tick in every cycle, so that the timeout cycle follows from the send cycle and the examination phase alone
CPL_TIMEOUT_TICKS = 1200
STALL_TIMEOUT_TICKS = 50000

# Place a send so that its timeout cycle comes this many cycles after the (CPL_TIMEOUT + 1)th tick, far from
# either end of the examination period
WINDOW_MIDDLE = 32

SETTLE_CYCLES = 40
WAIT_CYCLES = 4000


@dataclass
class Case:
    number: int
    gap: int
    target: str
    at_timeout: bool
    lead: int = None
    after_offer: int = None
    offered: int = None
    held: list = field(default_factory=list)
    old: object = None
    new: object = None
    repeated: bool = False
    sent: int = 0
    holds: int = None
    timeout: int = None

    @property
    def label(self):
        if self.after_offer is None:
            timing = f"{self.gap} idle cycles"
        else:
            timing = f"copy {self.after_offer} cycles after the new MRd's offer"
        placed = ", own CplD in its timeout cycle" if self.at_timeout else ""
        return f"case {self.number} ({self.target}, {timing}{placed})"

    @property
    def gated(self):
        return self.at_timeout or self.after_offer is not None


class LeftoverBench:
    """Host reads on port 0 with every other tag held, answered by a device that repeats a final CplD."""

    def __init__(self, dut, timeout_ticks=CPL_TIMEOUT_TICKS):
        self.timeout_ticks = timeout_ticks
        self.reads = reads.ReadBench(dut)
        self.env = self.reads.env
        self.rng = self.reads.rng
        self.case = None
        self.plan = []
        self.phase = None
        self.irq_lag = REPORT_LAG + IRQ_LAG
        self.lead_offset = 1
        self.rx_adjust = 0
        self.failures = []
        self.fail = failure_log(self.failures)

    async def start(self):
        env = self.env
        await self.reads.start(cpl_delay=(4, 4))
        self.device = env.devices[PORT]
        self.rx = self.reads.rx[PORT]
        self.rx.gap = 0.0
        self.rx.start = 0
        self.device.plan = lambda request: self.plan.pop(0)(request) if self.plan else None
        self.device.request_listeners.append(self.arrived)
        self.ends = RxEnds(env, PORT)
        self.beats = ReadBeats(env)
        self.irq = IrqRises(env)
        self.gate = TxGate(env, PORT)
        env.cycle_listeners.append(self.repeat)
        await env.reg_write("TICK_PRESCALE", 1)
        await env.reg_write("CPL_TIMEOUT", self.timeout_ticks)
        await env.reg_write("STALL_TIMEOUT", STALL_TIMEOUT_TICKS)
        await clear_errors(env, PORT)
        log.info("completion timeout of %d ticks of one cycle", self.timeout_ticks)

    async def finish(self):
        env = self.env
        await env.reg_write("ERR_IRQ_EN", 0, PORT)
        await env.reg_write("TICK_PRESCALE", 533)
        await env.reg_write("CPL_TIMEOUT", 50000)
        await env.reg_write("STALL_TIMEOUT", 1000)
        await self.reads.finish()
        assert not self.failures, f"{len(self.failures)} checks failed, first: {self.failures[0]}"

    def check(self, condition, text):
        if not condition:
            self.fail(text)
        return condition

    async def tags_in_use(self):
        return (await self.env.reg_read_fields("TAG_STATUS", PORT))["IN_USE"]

    async def quiet(self):
        """Wait until the device owes no completion and the receive stream is idle."""
        await wait_until(self.env, lambda: self.device.completions_idle() and not self.rx.busy, WAIT_CYCLES, step=4)
        await ClockCycles(self.env.dut.clk, SETTLE_CYCLES)

    # Requests as the device receives them
    def arrived(self, port, request):
        case = self.case
        if case is None or port != PORT:
            return
        if len(case.held) < HELD:
            case.held.append(request)
        elif case.old is None:
            case.old = request

            # Change the polled bytes once the old read has taken them, so that the new read has data of its own
            for offset in range(READ_BYTES):
                self.device.memory[request.tlp.address + offset] = self.rng.getrandbits(8)
            if case.gated:
                self.gate.close()
        elif case.new is None:
            case.new = request

    def answer_new(self, request):
        case = self.case
        if not case.at_timeout:
            return Answer(delay=NEW_DELAY)

        # Aim the own CplD's first beat at the timeout cycle, with the receive lag of the old read's CplD
        case.timeout = self.timeout_cycle(request.tlp.tag & TAG_INDEX, request.cycle)
        rx_lag = self.ends.starts[0] - case.old.cycle - OLD_DELAY + self.rx_adjust
        return Answer(delay=case.timeout - request.cycle - rx_lag)

    def repeat(self, cycle):
        case = self.case
        if case is None or case.repeated or case.old is None or not case.old.sent_cycles:
            return

        # Queue the copy with the original for back-to-back beats, a set lead after the original's last beat, or a
        # set lead after the new MRd is offered
        if case.after_offer is not None:
            if case.offered is None and self.gate.waiting():
                case.offered = cycle
            if case.offered is None or cycle < case.offered + case.after_offer:
                return
        elif case.lead is not None:
            ends = self.ends.ends
            if not ends or cycle < ends[0] + case.lead:
                return
        self.rx.send(case.old.completions[0], start=0)
        case.repeated = True

    # Timeout cycle from the tick and examination rules
    def timeout_cycle(self, index, sent):
        """Give the first examination of the index after the (CPL_TIMEOUT + 1)th tick that follows the send."""
        earliest = max(sent + self.timeout_ticks + 2, sent + 3)
        return earliest + (self.phase + index + 1 - earliest) % TAGS

    def placed_send(self, index, earliest):
        """Give the first send cycle from earliest whose timeout cycle is WINDOW_MIDDLE cycles after the tick."""
        return earliest + (self.phase + index - self.timeout_ticks - WINDOW_MIDDLE - earliest) % TAGS

    def offered_tag(self):
        data = int(self.gate.data.value)
        dws = [(data >> (32 * index)) & 0xFFFFFFFF for index in range(DW_PER_BEAT)]
        return Tlp.unpack_header(wire_to_bytes(dws)[0]).tag

    def pass_at(self, send):
        """Let the waiting MRd through the gate so that its end beat is in the send cycle."""
        def release(cycle):
            if cycle >= send - 1:
                self.gate.allow = 1
                self.gate.hooks.remove(release)

        self.gate.hooks.append(release)

    async def lone_read(self, answer, address, arid, placed=False, length=READ_BYTES):
        """Start a read on its own, and return it with its MRd, the MRd placed in its examination window if asked."""
        env = self.env
        count = len(self.device.requests)
        self.plan.append(lambda request: answer)
        if placed:
            self.gate.close()
        read = self.reads.read(address, length, arid=arid)
        if placed:
            if not await wait_until(env, self.gate.waiting, WAIT_CYCLES):
                self.fail(f"read at {address:#x}: no MRd offered")
                return read, None
            send = self.placed_send(self.offered_tag() & TAG_INDEX, env.cycle + 4)
            self.pass_at(send)
        if not await wait_until(env, lambda: len(self.device.requests) > count, WAIT_CYCLES):
            self.fail(f"read at {address:#x}: MRd not received")
            return read, None
        self.gate.open()
        request = self.device.requests[-1]
        if placed:
            self.check(request.cycle == send, f"read at {address:#x}: MRd sent in cycle {request.cycle}, placed in "
                                              f"cycle {send}")
        return read, request

    async def measured_timeout(self, read, request, where):
        """Wait out a read without completion, and return the timeout cycle that err_irq gives."""
        env = self.env
        await wait_until(env, read.done, self.timeout_ticks + 4 * TAGS, step=4)
        await ClockCycles(env.dut.clk, SETTLE_CYCLES)
        if not self.check(read.done(), f"{where}: no answer to a read without completion"):
            return None
        counts = await error_counts(env, PORT, range(ERROR_CODES))
        response = read.result().resp
        self.check(response == SLVERR and counts == {code: int(code == ERR_CPL_TIMEOUT) for code in counts},
                   f"{where}: {RESPONSE_NAMES[response]} with counts {counts}, expected SLVERR and one timeout")
        rise = self.irq.after(request.cycle)
        await clear_errors(env, PORT)
        if not self.check(rise is not None, f"{where}: err_irq never rose"):
            return None
        return rise - self.irq_lag - 1

    async def calibrate(self):
        """Take the err_irq lag and the examination phase from reads of their own, and check the timeout rule."""
        env = self.env
        self.reads.preload(PORT, 0x8000, 0x100)
        base = reads.axi_base(PORT) + 0x8000

        # Measure err_irq on a repeated completion, whose error cycle is its first beat
        await env.reg_write("ERR_IRQ_EN", 1 << ERR_CPL_UNEXP, PORT)
        read, request = await self.lone_read(Answer(delay=8), base, 0)
        if request is None:
            return False
        response = await read
        self.beats.take(0)
        await self.quiet()
        self.ends.starts.clear()
        self.rx.send(request.completions[0], start=0)
        await wait_until(env, lambda: self.ends.starts and self.irq.after(self.ends.starts[0] - 1) is not None, 400)
        await ClockCycles(env.dut.clk, SETTLE_CYCLES)
        rise = self.irq.after(self.ends.starts[0] - 1) if self.ends.starts else None
        counts = await error_counts(env, PORT, range(ERROR_CODES))
        measured = None if rise is None else rise - self.ends.starts[0]
        log.info("clean read %s, err_irq %s cycles after the first beat of its repeated CplD, counts %s",
                 RESPONSE_NAMES[response.resp], measured, {code: count for code, count in counts.items() if count})
        if not self.check(response.resp == OKAY and measured == self.irq_lag and
                          counts == {code: int(code == ERR_CPL_UNEXP) for code in counts},
                          f"repeated completion: read {RESPONSE_NAMES[response.resp]}, err_irq {measured} cycles "
                          f"after the first beat with counts {counts}, expected OKAY, {self.irq_lag} cycles and one "
                          "unexpected completion"):
            return False
        await clear_errors(env, PORT)

        # Take the examination phase from a read without completion
        await env.reg_write("ERR_IRQ_EN", 1 << ERR_CPL_TIMEOUT, PORT)
        read, request = await self.lone_read(Answer(drop_all=True), base + 0x20, 0)
        if request is None:
            return False
        index = request.tlp.tag & TAG_INDEX
        timeout = await self.measured_timeout(read, request, f"tag {request.tlp.tag:#04x} without completion")
        if timeout is None:
            return False
        self.phase = (timeout - index - 1) % TAGS
        predicted = self.timeout_cycle(index, request.cycle)
        log.info("tag %#04x sent in cycle %d timed out from cycle %d, %d cycles after the send, examination phase %d",
                 request.tlp.tag, request.cycle, timeout, timeout - request.cycle, self.phase)
        if not self.check(timeout == predicted, f"tag {request.tlp.tag:#04x} sent in cycle {request.cycle}: timeout "
                                                f"cycle {timeout}, expected the first examination after the tick, "
                                                f"{predicted}"):
            return False

        # Check the rule on a read placed in the middle of its examination window
        read, request = await self.lone_read(Answer(drop_all=True), base + 0x40, 0, placed=True)
        if request is None:
            return False
        predicted = self.timeout_cycle(request.tlp.tag & TAG_INDEX, request.cycle)
        timeout = await self.measured_timeout(read, request, f"placed tag {request.tlp.tag:#04x} without completion")
        log.info("placed tag %#04x sent in cycle %d timed out from cycle %s, predicted %d", request.tlp.tag,
                 request.cycle, timeout, predicted)
        await env.reg_write("ERR_IRQ_EN", 0, PORT)
        in_use = await self.tags_in_use()
        return (self.check(timeout == predicted, f"placed tag {request.tlp.tag:#04x}: timeout cycle {timeout}, "
                                                 f"expected {predicted}") and
                self.check(in_use == 0, f"TAG_STATUS {in_use} after the calibration reads, expected 0"))

    # One read answered twice, with its tag index given to the next read at once
    async def run_case(self, case):
        """Run one case, and return the idle cycles seen between the copies and whether the own CplD was placed."""
        env = self.env
        device = self.device
        page = 0x10000 + 0x1000 * case.number
        old_address = reads.axi_base(PORT) + page + 0x40
        new_address = old_address + TARGETS[case.target]
        self.reads.preload(PORT, page, 0x1000)
        await clear_errors(env, PORT)
        self.check(not self.plan, f"{case.label}: {len(self.plan)} answers left from before")
        self.plan.clear()
        self.ends.starts.clear()
        self.ends.ends.clear()
        case.sent = len(self.rx.sent)
        self.case = case
        log.info("%s: old read at %#x, new read at %#x", case.label, old_address, new_address)

        # Hold every other tag
        self.plan.extend([lambda request: Answer(delay=HELD_DELAY)] * HELD)
        held = [self.reads.read(reads.axi_base(PORT) + HELD_BASE + 0x40 * index, READ_BYTES, arid=index % HELD_IDS)
                for index in range(HELD)]
        if not await wait_until(env, lambda: len(case.held) == HELD, WAIT_CYCLES):
            self.fail(f"{case.label}: {len(case.held)} of {HELD} held reads reached the device")
            return None
        before = await self.tags_in_use()
        self.check(before == HELD, f"{case.label}: TAG_STATUS {before} with the held reads sent, expected {HELD}")

        # Start the old read, and the new one while the old one holds the last tag
        self.plan.append(lambda request: Answer(delay=OLD_DELAY))
        self.plan.append(self.answer_new)
        old_read = self.reads.read(old_address, READ_BYTES, arid=OLD_ID)
        if not await wait_until(env, lambda: case.old is not None, WAIT_CYCLES):
            self.fail(f"{case.label}: old MRd not received")
            return None
        new_read = self.reads.read(new_address, READ_BYTES, arid=NEW_ID)

        # Wait for the new read to take the freed index, and for a copy sent after that to be received
        if case.gated:
            taken = await wait_until(env, self.gate.waiting, WAIT_CYCLES)
            tag = self.offered_tag() if taken else None
        else:
            taken = await wait_until(env, lambda: case.new is not None, WAIT_CYCLES)
            tag = case.new.tlp.tag if taken else None
        if not self.check(taken, f"{case.label}: the new read never took a tag"):
            return None
        case.holds = env.cycle
        if case.after_offer is not None:
            received = await wait_until(env, lambda: len(self.ends.starts) >= 2, WAIT_CYCLES)
            if not self.check(received, f"{case.label}: copy not received"):
                return None

        # Answer the held reads once both copies are in
        during = await self.tags_in_use()
        device.answer_now(case.held, env.cycle)
        self.check(during == TAGS, f"{case.label}: TAG_STATUS {during} with the new read on the freed index, "
                                   f"expected {TAGS}")
        self.check((tag & TAG_INDEX) == (case.old.tlp.tag & TAG_INDEX),
                   f"{case.label}: new tag {tag:#04x} on another index than old tag {case.old.tlp.tag:#04x}, the "
                   "only one free")

        # Pass the new MRd, in the timeout cases so that its timeout cycle is well inside its examination window
        if case.gated:
            send = self.placed_send(tag & TAG_INDEX, env.cycle + 4) if case.at_timeout else env.cycle + 2
            self.pass_at(send)
            await wait_until(env, lambda: case.new is not None, 2 * TAGS)
            self.gate.open()
            if not self.check(case.new is not None, f"{case.label}: new MRd not received"):
                return None
            self.check(case.new.cycle == send, f"{case.label}: new MRd sent in cycle {case.new.cycle}, placed in "
                                               f"cycle {send}")

        # Wait for every answer
        tasks = [old_read, new_read, *held]
        limit = WAIT_CYCLES + (self.timeout_ticks + 2 * TAGS if case.at_timeout else 0)
        done = await wait_until(env, lambda: all(task.done() for task in tasks), limit, step=4)
        if not self.check(done, f"{case.label}: {sum(not task.done() for task in tasks)} reads unanswered"):
            return None
        await self.quiet()
        self.case = None
        return await self.judge(case, old_read.result(), new_read.result(), [task.result() for task in held])

    async def judge(self, case, old_response, new_response, held_responses):
        env = self.env
        label = case.label
        old, new = case.old, case.new
        copy = old.completions[0]
        own = new.completions[0]

        # Find each TLP's first beat by its place in the receive stream
        sent = [entry[0] for entry in self.rx.sent[case.sent:]]
        starts, ends = self.ends.starts, self.ends.ends
        if not self.check(len(starts) == len(sent) == len(ends),
                          f"{label}: {len(sent)} TLPs sent, {len(starts)} starts and {len(ends)} ends received"):
            return None
        copies = [position for position, tlp in enumerate(sent) if tlp is copy]
        owned = [position for position, tlp in enumerate(sent) if tlp is own]
        if not self.check(len(copies) == 2 and len(owned) == 1,
                          f"{label}: {len(copies)} copies of the old CplD and {len(owned)} own CplDs received"):
            return None
        first, second = (starts[position] for position in copies)
        own_first = starts[owned[0]]
        idle = second - ends[copies[0]] - 1
        taken = case.holds - second
        log.info("%s: old tag %#04x, new tag %#04x, copy first beats %d and %d, %d idle cycles, new read on the "
                 "index %d cycles after the copy's first beat, own CplD first beat %d", label, old.tlp.tag,
                 new.tlp.tag, first, second, idle, taken, own_first)

        # Give the error model every completion of the two reads in receive order. The original gets its earliest
        # check cycle, because every later one also leaves the copy unexpected.
        model = ErrorModel(env.num_ports)
        model.request(PORT, "old")
        model.request(PORT, "new")
        header = tlp_to_dws(copy)[:CPL_HEADER_DWS]
        model.completion(PORT, "old", first, header, judged=first + CHECK_LAG)
        model.completion(PORT, "old", second, header)
        if case.at_timeout:
            model.timeout(PORT, "new", case.timeout + 1, case.timeout)
        model.completion(PORT, "new", own_first, tlp_to_dws(own)[:CPL_HEADER_DWS])
        applied = not case.at_timeout or own_first <= case.timeout
        placed = not case.at_timeout or own_first == case.timeout
        if case.at_timeout:
            self.check(placed, f"{label}: own CplD first beat in cycle {own_first}, timeout cycle {case.timeout}")
            self.rx_adjust += own_first - case.timeout
        if case.after_offer is not None:
            self.check(case.offered < second < new.cycle, f"{label}: copy's first beat in cycle {second}, expected "
                                                          f"after the new MRd's offer in cycle {case.offered} and "
                                                          f"before its end beat in cycle {new.cycle}")

        # Check the host side of both reads, and that the held reads got their data
        old_beats = self.beats.take(OLD_ID)
        new_beats = self.beats.take(NEW_ID)
        for identifier in range(HELD_IDS):
            self.beats.take(identifier)
        self.check(old_response.resp == OKAY and old_response.data == old.data,
                   f"{label}: old read {RESPONSE_NAMES[old_response.resp]} with {old_response.data.hex()}, expected "
                   f"OKAY with {old.data.hex()}")
        self.check(new.data != old.data, f"{label}: both reads have the data {new.data.hex()}, so stale data "
                                         "cannot be seen")
        expected = OKAY if applied else SLVERR
        self.check(new_response.resp == expected, f"{label}: new read {RESPONSE_NAMES[new_response.resp]}, expected "
                                                  f"{RESPONSE_NAMES[expected]}")
        if applied and new_response.data != new.data:
            stale = " (the old read's data)" if new_response.data == old.data else ""
            self.fail(f"{label}: new read returned {new_response.data.hex()}{stale}, expected its own "
                      f"{new.data.hex()}")
        for name, beats in (("old", old_beats), ("new", new_beats)):
            self.check(len(beats) == 1 and beats[0][3], f"{label}: {name} read answered with {len(beats)} R beats "
                                                        f"and {sum(beat[3] for beat in beats)} RLAST, expected one")
        failed = [index for index, response in enumerate(held_responses) if response.resp != OKAY]
        self.check(not failed, f"{label}: held reads {failed} failed")

        # Compare the counts, status and log with the model
        counts = await error_counts(env, PORT, range(ERROR_CODES))
        status = await env.reg_read("ERR_STATUS", PORT)
        logged = await env.reg_read_fields("ERR_LOG", PORT)
        logged_header = [await env.reg_read(f"ERR_LOG_HDR{index}", PORT) for index in range(CPL_HEADER_DWS)]
        in_use = await self.tags_in_use()
        expected_counts = {code: model.count(PORT, code) for code in range(ERROR_CODES)}
        try:
            expected_log = model.log(PORT)
        except Undecided as reason:
            log.info("%s: ERR_LOG not compared, because %s", label, reason)
            expected_log = None
        log.info("%s: old read %s, new read %s, counts %s, ERR_STATUS %#06x, ERR_LOG %s, header %s, TAG_STATUS %d",
                 label, RESPONSE_NAMES[old_response.resp], RESPONSE_NAMES[new_response.resp],
                 {code: count for code, count in counts.items() if count}, status, logged,
                 [f"{word:#010x}" for word in logged_header], in_use)
        wrong = {code: (counts[code], expected_counts[code]) for code in counts
                 if counts[code] != expected_counts[code]}
        self.check(not wrong, f"{label}: ERR_COUNT (seen, expected) {wrong}")
        self.check(status == model.status(PORT), f"{label}: ERR_STATUS {status:#06x}, expected "
                                                 f"{model.status(PORT):#06x}")
        if expected_log is not None:
            code, logged_expected = expected_log
            self.check(logged["VALID"] and logged["CODE"] == code and logged["HAS_HEADER"],
                       f"{label}: ERR_LOG {logged}, expected code {code} with its header")
            self.check(logged_header == logged_expected[:CPL_HEADER_DWS],
                       f"{label}: logged header {[hex(word) for word in logged_header]}, expected "
                       f"{[hex(word) for word in logged_expected]}")
        self.check(in_use == 0, f"{label}: TAG_STATUS {in_use} with every read answered")
        return idle, placed

    async def sweep_offers(self):
        numbers = itertools.count()
        for target in TARGETS:
            for at_timeout in (False, True):
                for lead in OFFER_LEADS:
                    case = Case(next(numbers), None, target, at_timeout, after_offer=lead)
                    if await self.run_case(case) is None:
                        self.fail(f"{case.label}: stopped, because the case could not be run to its end")
                        return

    async def sweep(self, at_timeout):
        numbers = itertools.count()
        for target in TARGETS:
            reached = set()
            for gap in GAPS:
                for _ in range(TRIES):
                    case = Case(next(numbers), gap, target, at_timeout,
                                lead=None if gap == 0 else max(0, gap - self.lead_offset))
                    outcome = await self.run_case(case)
                    if outcome is None:
                        self.fail(f"{case.label}: stopped, because the case could not be run to its end")
                        return
                    idle, placed = outcome
                    if placed:
                        reached.add(idle)
                    if case.lead is not None:
                        self.lead_offset = idle - case.lead
                    if idle == gap and placed:
                        break
            missing = [gap for gap in GAPS if gap not in reached]
            log.info("%s: idle cycles between the copies reached %s", target, sorted(reached))
            self.check(not missing, f"{target}: no case with {missing} idle cycles between the copies")


# A repeated final CplD never counts against the read that reuses its tag index
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_leftover_completion(dut):
    bench = LeftoverBench(dut)
    await bench.start()
    await bench.sweep(at_timeout=False)
    await bench.finish()


# The same with the new read's own CplD in its timeout cycle, so that the read lives only through the hold
@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_leftover_completion_at_timeout(dut):
    bench = LeftoverBench(dut)
    await bench.start()
    if await bench.calibrate():
        await bench.sweep(at_timeout=True)
    await bench.finish()


# A copy received after the new read has taken the index and before its MRd is sent, which can answer only the old
# read, with the own CplD early or in the timeout cycle
@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_leftover_completion_before_send(dut):
    bench = LeftoverBench(dut)
    await bench.start()
    if await bench.calibrate():
        await bench.sweep_offers()
    await bench.finish()
