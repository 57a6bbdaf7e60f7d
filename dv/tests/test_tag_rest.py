# Tag index rest after a timeout or containment

import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import test_reads as reads  # noqa: E402
from odr_device import Answer  # noqa: E402
from odr_error_model import ERROR_CODES  # noqa: E402
from odr_model import OKAY, RESPONSE_NAMES, SLVERR  # noqa: E402
from odr_rx_driver import tlp_to_dws  # noqa: E402
from test_contain import ApbWatch  # noqa: E402
from test_corner import clear_errors, error_counts, wait_until  # noqa: E402
from test_leftover_completion import HELD_DELAY, LeftoverBench  # noqa: E402
from test_release import RELEASE_CYCLES, ReleaseWatch  # noqa: E402

log = logging.getLogger("cocotb.odr.tag_rest")

TIMEOUT_US = 300
PORT = 0
TAGS = 64
TAG_INDEX = TAGS - 1
IDS = 16
READ_BYTES = 32
LONG_READ_BYTES = 256
CPL_HEADER_DWS = 3
ERR_CPL_TIMEOUT = reads.ERR_CPL_TIMEOUT
ERR_CPL_UNEXP = reads.ERR_CPL_UNEXP
ERR_SW_TRIGGER = reads.REGS.const("ERR_CODE_SW_TRIGGER")

# 32 cycles short of a multiple of the tag count, so that the tick that a rest waits for comes 29 cycles before the
# examination that ends it. The rest must outlast the stream of reads after the timeout and the hold of every other
# index that follows it.
REST_TICKS = 24 * TAGS - 32

# A timed-out request stops waiting in the cycle after the error cycle of its timeout, which follows the timeout cycle
STOP_CYCLES = 2

# A freed index joins the free list in the third cycle after the examination that ends its rest
JOIN_CYCLES = 3

# Testbench allowance from a tag joining the free list to the end beat of the MRd of a read that waits for it
SEND_CYCLES = 16

# Reads 128 bytes apart with the same bits 6:0, so that a CplD of one passes the checks of any other
READ_OFFSET = 0x40
READ_STRIDE = 0x80
STREAM_PAGE = 0x10000
WAITING_PAGE = 0x20000
TIMED_OUT_PAGE = 0x30000
HELD_PAGE = 0x40000
SPAN = 0x40000

# Reads enough for four more requests on a timed-out index without its rest, and the hold of the last one's own CplD
REUSES = 4
LAST_HOLD = 96

# Reads that containment fails, by their place among eight, and the reads after the release, which wait while a late
# CplD of a failed read comes
FAILED_POSITIONS = (1, 3, 4, 6)
WALK_READS = 12
WALK_HOLD = 64

# Reads that wait in the slave's queue for a tag, as many as the queue holds
QUEUED_READS = 4

# A port drains within this many cycles of a trigger when nothing but a resting index is left
DRAIN_CYCLES = 64

WAIT_CYCLES = 4000
SETTLE_CYCLES = 40


class RestBench(LeftoverBench):
    """Host reads on port 0 with a short timeout, the cycles of every trigger and release, and a rule per MRd."""

    def __init__(self, dut):
        super().__init__(dut, timeout_ticks=REST_TICKS)
        self.rule = None
        self.started = {}
        self.triggers = []

    async def start(self):
        await super().start()
        self.device.plan = self.answer
        ApbWatch(self.env, self.triggered)
        self.releases = ReleaseWatch(self.env, PORT)
        self.reads.preload(PORT, STREAM_PAGE, SPAN)
        if not await self.calibrate():
            return False
        log.info("rest of %d ticks, examination phase %d", self.timeout_ticks, self.phase)
        return True

    def answer(self, request):
        if self.plan:
            return self.plan.pop(0)(request)
        return self.rule(request) if self.rule else None

    def triggered(self, port, cycle, label):
        if port == PORT:
            self.triggers.append(cycle)

    # Rests
    def rest_end(self, index, timeout):
        """Give the examination that ends the rest of an index from the timeout cycle of its request.

        The rest waits for the (CPL_TIMEOUT + 1)th tick after the stop cycle, with a tick in every cycle, and ends at
        the first examination of the index after that tick.
        """
        earliest = timeout + STOP_CYCLES + self.timeout_ticks + 2
        return earliest + (self.phase + index + 1 - earliest) % TAGS

    # Reads and their checks
    def address(self, page, number):
        return reads.axi_base(PORT) + page + READ_OFFSET + READ_STRIDE * number

    def start_reads(self, page, count, first_id=0, ids=IDS):
        """Start reads of 32 bytes, and return each with its address and ID."""
        started = []
        for number in range(count):
            address = self.address(page, number)
            arid = (first_id + number) % ids
            started.append((self.reads.read(address, READ_BYTES, arid=arid), address, arid))
        self.started.update({id(task): self.env.cycle for task, _, _ in started})
        return started

    async def answered(self, started, limit=WAIT_CYCLES):
        return self.check(await wait_until(self.env, lambda: all(task.done() for task, _, _ in started), limit,
                                           step=4), f"{sum(not task.done() for task, _, _ in started)} of "
                                                    f"{len(started)} reads unanswered")

    def check_own_data(self, started, label):
        """Check that every read returned the data of its own MRd with OKAY, in one R beat.

        Return the tag indices of the reads in the order of their R beats, which is the order in which the tracker
        freed them.
        """
        requests = {request.tlp.address: request for request in self.device.requests}
        wrong = []
        tags = []
        for task, address, _ in started:
            response = task.result()
            request = requests.get(reads.pcie_base(PORT) + address - reads.axi_base(PORT))
            tags.append(None if request is None else request.tlp.tag & TAG_INDEX)
            if request is None or response.resp != OKAY or response.data != request.data[:READ_BYTES]:
                wrong.append((hex(address), RESPONSE_NAMES[response.resp], response.data.hex()))
        log.info("%s: %d reads answered, %d not OKAY with their own data", label, len(started), len(wrong))
        self.check(not wrong, f"{label}: {len(wrong)} reads without their own data, first (address, response, "
                              f"data) {wrong[:1]}")

        # Pair the R beats of each ID with its reads in AR order, leaving out beats of earlier reads
        since = min(self.started.get(id(task), 0) for task, _, _ in started)
        freed = []
        for arid in sorted({arid for _, _, arid in started}):
            positions = [position for position, (_, _, read_id) in enumerate(started) if read_id == arid]
            beats = [beat for beat in self.beats.take(arid) if beat[0] >= since]
            if len(beats) != len(positions) or not all(beat[3] for beat in beats):
                self.fail(f"{label}: ID {arid} has {len(beats)} R beats with {sum(beat[3] for beat in beats)} "
                          f"RLAST for {len(positions)} reads")
                continue
            freed.extend((beat[0], tags[position]) for beat, position in zip(beats, positions))
        return [tag for _, tag in sorted(freed)]

    def sends(self, since, index=None):
        """Give the cycle and tag of every MRd from a device request number on, on one index if given."""
        return [(request.cycle, request.tlp.tag) for request in self.device.requests[since:]
                if index is None or request.tlp.tag & TAG_INDEX == index]

    def indices(self, since):
        return [tag & TAG_INDEX for _, tag in self.sends(since)]

    def mark(self):
        """Start a new record of receive first beats, with the receive stream idle."""
        self.ends.starts.clear()
        self.ends.ends.clear()
        return len(self.rx.sent)

    def first_beat(self, tlp, mark):
        sent = [entry[0] for entry in self.rx.sent[mark:]]
        positions = [position for position, item in enumerate(sent) if item is tlp]
        if len(positions) != 1 or positions[0] >= len(self.ends.starts):
            return None
        return self.ends.starts[positions[0]]

    async def check_errors(self, expected, header, label):
        """Compare every ERR_COUNT, ERR_STATUS and ERR_LOG with the errors expected since the last clear."""
        env = self.env
        await ClockCycles(env.dut.clk, SETTLE_CYCLES)
        counts = await error_counts(env, PORT, range(ERROR_CODES))
        status = await env.reg_read("ERR_STATUS", PORT)
        logged = await env.reg_read_fields("ERR_LOG", PORT)
        logged_header = [await env.reg_read(f"ERR_LOG_HDR{index}", PORT) for index in range(CPL_HEADER_DWS)]
        wanted = {code: expected.get(code, 0) for code in range(ERROR_CODES)}
        log.info("%s: counts %s, ERR_STATUS %#06x, ERR_LOG %s, header %s", label,
                 {code: count for code, count in counts.items() if count}, status, logged,
                 [f"{word:#010x}" for word in logged_header])
        self.check(counts == wanted, f"{label}: ERR_COUNT {counts}, expected {wanted}")
        mask = sum(1 << code for code, count in wanted.items() if count)
        self.check(status == mask, f"{label}: ERR_STATUS {status:#06x}, expected {mask:#06x}")
        if header is not None:
            self.check(logged["VALID"] and logged["CODE"] == ERR_CPL_UNEXP and logged["HAS_HEADER"],
                       f"{label}: ERR_LOG {logged}, expected an unexpected completion with its header")
            self.check(logged_header == header, f"{label}: logged header {[hex(word) for word in logged_header]}, "
                                                f"expected the late CplD's {[hex(word) for word in header]}")

    # Timeouts, triggers and releases
    async def timed_out(self, address, length=READ_BYTES, answered=True):
        """Start a read whose completion the device holds back, and return the read, its MRd and its timeout cycle.

        With answered set, wait for the read's error response as well, and check that one timeout was counted.
        """
        env = self.env
        await env.reg_write("ERR_IRQ_EN", 1 << ERR_CPL_TIMEOUT, PORT)
        read, request = await self.lone_read(Answer(delay=HELD_DELAY, late=True), address, IDS - 1, placed=True,
                                             length=length)
        if request is None:
            return read, None, None
        index = request.tlp.tag & TAG_INDEX
        predicted = self.timeout_cycle(index, request.cycle)
        if answered:
            timeout = await self.measured_timeout(read, request, f"tag {request.tlp.tag:#04x} held back")
        else:
            await wait_until(env, lambda: self.irq.after(request.cycle) is not None, self.timeout_ticks + 4 * TAGS,
                             step=4)
            rise = self.irq.after(request.cycle)
            timeout = None if rise is None else rise - self.irq_lag - 1
        await env.reg_write("ERR_IRQ_EN", 0, PORT)
        log.info("tag %#04x sent in cycle %d timed out from cycle %s, predicted %d", request.tlp.tag, request.cycle,
                 timeout, predicted)
        self.check(timeout == predicted, f"tag {request.tlp.tag:#04x}: timeout cycle {timeout}, expected {predicted}")
        return read, request, timeout

    async def contain(self):
        """Trigger containment by software, and return the trigger cycle."""
        triggers = len(self.triggers)
        await self.env.reg_write_fields("CONTAIN_CTRL", PORT, TRIGGER=1)
        await ClockCycles(self.env.dut.clk, 2)
        self.check(len(self.triggers) > triggers, "TRIGGER write not seen")
        return self.triggers[-1] if self.triggers else None

    async def drained(self, since, limit=WAIT_CYCLES):
        """Poll CONTAIN_STATUS until DRAINED, and return the cycle of the read that saw it, or None."""
        env = self.env
        while env.cycle - since < limit:
            if (await env.reg_read_fields("CONTAIN_STATUS", PORT))["DRAINED"]:
                return env.cycle
        return None

    async def release(self):
        """ARM and RELEASE, and return the cycle in which the release took effect."""
        env = self.env
        await env.reg_write_fields("CONTAIN_CTRL", PORT, ARM=1)
        releases = len(self.releases.cycles)
        await env.reg_write_fields("CONTAIN_CTRL", PORT, RELEASE=1)
        await ClockCycles(env.dut.clk, 4)
        status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
        if not self.check(status["CONTAINED"] == 0 and len(self.releases.cycles) > releases,
                          f"port still contained after ARM and RELEASE, {status}"):
            return None
        released = self.releases.cycles[-1] + RELEASE_CYCLES
        self.reads.reads.release(PORT)
        log.info("release took effect in cycle %d", released)
        return released

    async def hold_every_tag(self, count, page):
        """Start reads whose completions the device holds back, and wait until all their MRds are sent."""
        since = len(self.device.requests)
        self.rule = lambda request: Answer(delay=HELD_DELAY)
        held = self.start_reads(page, count, ids=IDS - 2)
        sent = await wait_until(self.env, lambda: len(self.device.requests) - since >= count, WAIT_CYCLES)
        self.rule = None
        self.check(sent, f"{len(self.device.requests) - since} of {count} held reads sent")
        return held, self.device.requests[since:since + count]


# A CplD sent late for a timed-out read never answers a later read on the index
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_late_completion_after_timeout(dut):
    bench = RestBench(dut)
    if not await bench.start():
        await bench.finish()
        return
    env = bench.env
    device = bench.device

    # Time out R0 while every other tag is free
    old, request, timeout = await bench.timed_out(bench.address(TIMED_OUT_PAGE, 0))
    if request is None or timeout is None:
        await bench.finish()
        return
    index = request.tlp.tag & TAG_INDEX
    rest_end = bench.rest_end(index, timeout)
    late = request.completions[0]
    log.info("R0 tag %#04x timed out, its index rests until the examination in cycle %d", request.tlp.tag, rest_end)

    # Stream reads at the host's full rate. With every tag free at the timeout, the old rule gives the index to
    # every 64th read, and the 256th carries R0's tag again.
    await clear_errors(env, PORT)
    mark = bench.mark()
    since = len(device.requests)
    last = {}

    def stream_rule(request):
        if request.serial - since + 1 != REUSES * TAGS:
            return None
        last["request"] = request
        device.answer_now([old_request], env.cycle)
        return Answer(delay=LAST_HOLD)

    old_request = request
    bench.rule = stream_rule
    stream = bench.start_reads(STREAM_PAGE, REUSES * TAGS + 8)
    log.info("%d reads started in cycle %d", len(stream), env.cycle)
    done = await bench.answered(stream)
    bench.rule = None
    if not done or "request" not in last:
        await bench.finish()
        return
    arrival = bench.first_beat(late, mark)
    log.info("stream answered by cycle %d, read %d sent in cycle %d with tag %#04x, R0's CplD first beat in cycle "
             "%s", env.cycle, REUSES * TAGS, last["request"].cycle, last["request"].tlp.tag, arrival)
    bench.check(arrival is not None and last["request"].cycle < arrival < rest_end,
                f"R0's CplD first beat in cycle {arrival}, expected after read {REUSES * TAGS} was sent in cycle "
                f"{last['request'].cycle} and before the rest ends in cycle {rest_end}")
    bench.check_own_data(stream, "stream")
    bench.check(len(bench.sends(since)) == len(stream), f"{len(bench.sends(since))} MRds for {len(stream)} reads")
    await bench.check_errors({ERR_CPL_UNEXP: 1}, tlp_to_dws(late)[:CPL_HEADER_DWS], "after R0's CplD")

    # Hold every other index, so that one more read can only get the index once its rest ends
    held_since = len(device.requests)
    held, _ = await bench.hold_every_tag(TAGS - 1, HELD_PAGE)
    waiting = bench.start_reads(WAITING_PAGE, 1, first_id=IDS - 1)
    await ClockCycles(env.dut.clk, SETTLE_CYCLES)
    held_cycles = [cycle for cycle, _ in bench.sends(held_since)]
    log.info("%d held MRds sent in cycles %s to %s, %d MRds in all by cycle %d with one more read started",
             len(held), min(held_cycles, default=None), max(held_cycles, default=None), len(held_cycles), env.cycle)
    bench.check(env.cycle < rest_end and len(held_cycles) == TAGS - 1,
                f"{len(held_cycles)} MRds sent for {TAGS - 1} held reads and one waiting read by cycle {env.cycle}, "
                f"expected the held ones alone before the rest ends in cycle {rest_end}, so that the case is run")
    await wait_until(env, lambda: len(bench.sends(since, index)) > 0, rest_end + JOIN_CYCLES + SEND_CYCLES + 8
                     - env.cycle)
    device.answer_now([request for request in device.requests[-TAGS:]], env.cycle)
    await bench.answered(held + waiting)

    # Check that the index was not used in its rest and was used once it ended
    used = bench.sends(since, index)
    earliest = rest_end + JOIN_CYCLES
    log.info("MRds on index %d after R0: %s, joining the free list in cycle %d", index,
             [(cycle, f"{tag:#04x}") for cycle, tag in used], earliest)
    bench.check(used and used[0][0] >= earliest, f"index {index} used in cycle {used[0][0] if used else None}, "
                                                 f"expected no earlier than cycle {earliest}")
    bench.check(used and used[0][0] <= earliest + SEND_CYCLES,
                f"index {index} first used in cycle {used[0][0] if used else None}, expected by cycle "
                f"{earliest + SEND_CYCLES} with a read waiting for it")
    bench.check_own_data(held + waiting, "held reads")
    await bench.check_errors({ERR_CPL_UNEXP: 1}, tlp_to_dws(late)[:CPL_HEADER_DWS], "end")
    await bench.finish()


# TAG_STATUS leaves out a resting index that is freed, which keeps no contained port from draining
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_rest_keeps_tag_status_and_drain(dut):
    bench = RestBench(dut)
    if not await bench.start():
        await bench.finish()
        return
    env = bench.env
    device = bench.device

    # Time out R0 and take its error response, which frees the resting index
    _, request, timeout = await bench.timed_out(bench.address(TIMED_OUT_PAGE, 0))
    if request is None or timeout is None:
        await bench.finish()
        return
    index = request.tlp.tag & TAG_INDEX
    rest_end = bench.rest_end(index, timeout)
    device.cpl_queue[:] = [entry for entry in device.cpl_queue if entry[4] is not request]
    device.forget_outstanding()
    in_use = await bench.tags_in_use()
    log.info("R0 tag %#04x timed out, its index rests until cycle %d, TAG_STATUS %d", request.tlp.tag, rest_end,
             in_use)
    bench.check(in_use == 0, f"TAG_STATUS {in_use} with only index {index} resting, expected 0")

    # Hold every other index, and let one more read wait
    since = len(device.requests)
    held, held_requests = await bench.hold_every_tag(TAGS - 1, HELD_PAGE)
    waiting = bench.start_reads(WAITING_PAGE, 1, first_id=IDS - 1)
    await ClockCycles(env.dut.clk, 2 * TAGS)
    in_use = await bench.tags_in_use()
    indices = bench.indices(since)
    log.info("cycle %d: %d MRds sent, TAG_STATUS %d with %d reads held and one waiting", env.cycle, len(indices),
             in_use, len(held))
    bench.check(env.cycle < rest_end, f"the reads were held by cycle {env.cycle}, after the rest ended in cycle "
                                      f"{rest_end}, so the case is not run")
    bench.check(in_use == TAGS - 1, f"TAG_STATUS {in_use} with {TAGS - 1} reads held and index {index} resting, "
                                    f"expected {TAGS - 1}")
    bench.check(len(indices) == TAGS - 1 and index not in indices,
                f"{len(indices)} MRds sent while index {index} rests, on indices {sorted(indices)}, expected the "
                f"{TAGS - 1} other indices")

    # Answer the held reads, which lets the waiting one take a freed index
    device.answer_now(held_requests, env.cycle)
    await bench.answered(held + waiting)
    bench.check_own_data(held + waiting, "held and waiting reads")
    taken = bench.sends(since + TAGS - 1)
    bench.check(len(taken) == 1 and taken[0][1] & TAG_INDEX != index and taken[0][0] < rest_end,
                f"waiting read sent as {taken}, expected one MRd on another index than {index} before cycle "
                f"{rest_end}")
    in_use = await bench.tags_in_use()
    bench.check(in_use == 0, f"TAG_STATUS {in_use} with every read answered and index {index} resting, expected 0")

    # Contain the port with nothing left but the resting index
    trigger = await bench.contain()
    drained = await bench.drained(trigger)
    log.info("trigger in cycle %s, DRAINED seen in cycle %s, rest due to end in cycle %d", trigger, drained, rest_end)
    bench.check(drained is not None and drained - trigger <= DRAIN_CYCLES and drained < rest_end,
                f"DRAINED seen in cycle {drained} after the trigger in cycle {trigger}, expected within "
                f"{DRAIN_CYCLES} cycles and before the rest was due to end in cycle {rest_end}")
    released = await bench.release()
    if released is None:
        await bench.finish()
        return
    bench.check(released < rest_end, f"release in cycle {released}, after the rest was due to end in cycle "
                                     f"{rest_end}")

    # Check that the release left no index resting
    since = len(device.requests)
    walk = bench.start_reads(STREAM_PAGE, 8)
    await bench.answered(walk)
    bench.check_own_data(walk, "reads after the release")
    indices = bench.indices(since)
    log.info("indices after the release %s, in cycles up to %d", indices, env.cycle)
    bench.check(indices == list(range(len(walk))), f"indices after the release {indices}, expected 0 to "
                                                   f"{len(walk) - 1} with index {index} among them")
    await bench.check_errors({ERR_SW_TRIGGER: 1}, None, "end")
    await bench.finish()


# Containment ends a rest, so that reads queued for a tag are given one and failed at once
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_rest_ends_in_containment(dut):
    bench = RestBench(dut)
    if not await bench.start():
        await bench.finish()
        return
    env = bench.env
    device = bench.device
    r_channel = env.host.read_if.r_channel

    # Time out R0, then hold every other index and queue reads behind them
    _, request, timeout = await bench.timed_out(bench.address(TIMED_OUT_PAGE, 0))
    if request is None or timeout is None:
        await bench.finish()
        return
    index = request.tlp.tag & TAG_INDEX
    rest_end = bench.rest_end(index, timeout)
    device.cpl_queue[:] = [entry for entry in device.cpl_queue if entry[4] is not request]
    device.forget_outstanding()
    since = len(device.requests)
    held, held_requests = await bench.hold_every_tag(TAGS - 1, HELD_PAGE)
    queued = bench.start_reads(WAITING_PAGE, QUEUED_READS, first_id=IDS - QUEUED_READS)
    await ClockCycles(env.dut.clk, 2 * TAGS)
    in_use = await bench.tags_in_use()
    log.info("cycle %d: %d reads held, %d queued, TAG_STATUS %d, rest of index %d due to end in cycle %d",
             env.cycle, len(held), len(queued), in_use, index, rest_end)
    bench.check(in_use == TAGS - 1 and len(device.requests) - since == TAGS - 1,
                f"TAG_STATUS {in_use} and {len(device.requests) - since} MRds with {TAGS - 1} reads held, expected "
                f"{TAGS - 1} of each")

    # Contain with RREADY low. The failed reads keep their tags until their beats are handed over, and at most the
    # two beats of the R output stage free theirs, so the queued reads use every tag only if the rest ended.
    r_channel.pause = True
    trigger = await bench.contain()
    bench.reads.reads.contain(PORT, trigger)
    await ClockCycles(env.dut.clk, SETTLE_CYCLES)
    in_use = await bench.tags_in_use()
    log.info("trigger in cycle %s, TAG_STATUS %d in cycle %d with RREADY low", trigger, in_use, env.cycle)
    bench.check(env.cycle < rest_end, f"TAG_STATUS read in cycle {env.cycle}, after the rest was due to end in cycle "
                                      f"{rest_end}, so the case is not run")
    bench.check(in_use == TAGS, f"TAG_STATUS {in_use} in containment with RREADY low, expected {TAGS} with the "
                                f"queued reads on the freed tags and on index {index}")

    # Take every error response, then release
    r_channel.pause = False
    await bench.answered(held + queued)
    failed = [(hex(address), RESPONSE_NAMES[task.result().resp]) for task, address, _ in held + queued
              if task.result().resp != SLVERR]
    bench.check(not failed, f"{len(failed)} reads not failed by containment, first {failed[:1]}")
    device.cpl_queue[:] = [entry for entry in device.cpl_queue if entry[4] not in held_requests]
    device.forget_outstanding()
    drained = await bench.drained(trigger)
    bench.check(drained is not None, "DRAINED never seen after the trigger")
    released = await bench.release()
    if released is None:
        await bench.finish()
        return
    since = len(device.requests)
    walk = bench.start_reads(STREAM_PAGE, 8)
    await bench.answered(walk)
    bench.check_own_data(walk, "reads after the release")
    indices = bench.indices(since)
    log.info("indices after the release %s", indices)
    bench.check(indices == list(range(len(walk))), f"indices after the release {indices}, expected 0 to "
                                                   f"{len(walk) - 1}")
    await bench.check_errors({ERR_SW_TRIGGER: 1}, None, "end")
    await bench.finish()


# Requests that containment fails leave no rest, and a late CplD of one after the release answers nothing
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_no_rest_after_containment(dut):
    bench = RestBench(dut)
    if not await bench.start():
        await bench.finish()
        return
    env = bench.env
    device = bench.device
    await clear_errors(env, PORT)

    # Start eight reads, and hold back the CplDs of four
    since = len(device.requests)
    bench.rule = lambda request: (Answer(delay=HELD_DELAY, late=True) if request.serial - since in FAILED_POSITIONS
                                  else None)
    first = bench.start_reads(STREAM_PAGE, 8)
    sent = await wait_until(env, lambda: len(device.requests) - since >= len(first), WAIT_CYCLES)
    bench.rule = None
    if not bench.check(sent, f"{len(device.requests) - since} of {len(first)} MRds sent"):
        await bench.finish()
        return
    failed_requests = [device.requests[since + position] for position in FAILED_POSITIONS]
    await bench.answered([read for position, read in enumerate(first) if position not in FAILED_POSITIONS])
    log.info("reads with tags %s wait, the others are answered", [f"{item.tlp.tag:#04x}" for item in failed_requests])

    # Contain the port, which fails the waiting reads
    trigger = await bench.contain()
    failed = [first[position] for position in FAILED_POSITIONS]
    await bench.answered(failed)
    responses = [RESPONSE_NAMES[task.result().resp] for task, _, _ in failed]
    bench.check(all(task.result().resp == SLVERR for task, _, _ in failed),
                f"reads failed by containment answered {responses}, expected SLVERR")
    late = failed_requests[1].completions[0]
    device.cpl_queue[:] = [entry for entry in device.cpl_queue if entry[4] not in failed_requests]
    device.forget_outstanding()
    drained = await bench.drained(trigger)
    bench.check(drained is not None, "DRAINED never seen after the trigger")
    await bench.check_errors({ERR_SW_TRIGGER: 1}, None, "after the trigger")
    if await bench.release() is None:
        await bench.finish()
        return
    await clear_errors(env, PORT)

    # Start reads after the release, and send a CplD of a failed read while they wait. The conditions of use keep
    # a device from sending it, and the meeting table still gives its outcome.
    since = len(device.requests)
    mark = bench.mark()
    bench.rule = lambda request: Answer(delay=WALK_HOLD)
    walk = bench.start_reads(STREAM_PAGE + 0x1000, WALK_READS)
    sent = await wait_until(env, lambda: len(device.requests) - since >= len(walk), WAIT_CYCLES)
    bench.rule = None
    bench.rx.send(late, start=0)
    await bench.answered(walk)
    arrival = bench.first_beat(late, mark)
    waited = [request.cycle for request in device.requests[since:]]
    log.info("late CplD of tag %#04x first beat in cycle %s, with the MRds after the release sent in cycles %d to %d",
             late.tag, arrival, min(waited), max(waited))
    bench.check(sent and arrival is not None and max(waited) < arrival < max(waited) + WALK_HOLD,
                f"late CplD first beat in cycle {arrival}, expected while the reads after the release wait")
    bench.check_own_data(walk, "reads after the release")
    tags = [tag for _, tag in bench.sends(since)]
    indices = [tag & TAG_INDEX for tag in tags]
    log.info("tags after the release %s", [f"{tag:#04x}" for tag in tags])
    bench.check(indices == list(range(len(walk))), f"indices after the release {indices}, expected 0 to "
                                                   f"{len(walk) - 1}")
    reused = [tag for tag in tags if tag & TAG_INDEX == late.tag & TAG_INDEX]
    following = (late.tag + TAGS) % (4 * TAGS)
    bench.check(reused == [following], f"tags {reused} on the late CplD's index after the release, expected "
                                       f"{following:#04x}, the next generation of {late.tag:#04x}")
    await bench.check_errors({ERR_CPL_UNEXP: 1}, tlp_to_dws(late)[:CPL_HEADER_DWS], "after the late CplD")
    await bench.finish()


# An index whose rest ends while its failed read waits for RREADY is freed as any other tag
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_rest_ends_before_free(dut):
    bench = RestBench(dut)
    if not await bench.start():
        await bench.finish()
        return
    env = bench.env
    device = bench.device
    r_channel = env.host.read_if.r_channel

    # Time out a 256-byte read with RREADY low, so that its last error beat stays in the tracker
    r_channel.pause = True
    old, request, timeout = await bench.timed_out(reads.axi_base(PORT) + TIMED_OUT_PAGE, LONG_READ_BYTES,
                                                  answered=False)
    if request is None or timeout is None:
        r_channel.pause = False
        await bench.finish()
        return
    index = request.tlp.tag & TAG_INDEX
    rest_end = bench.rest_end(index, timeout)
    device.cpl_queue[:] = [entry for entry in device.cpl_queue if entry[4] is not request]
    device.forget_outstanding()

    # Read TAG_STATUS in the rest and after it, with the read still owed
    during = await bench.tags_in_use()
    during_cycle = env.cycle
    await wait_until(env, lambda: False, rest_end + JOIN_CYCLES + SETTLE_CYCLES - env.cycle)
    after = await bench.tags_in_use()
    log.info("TAG_STATUS %d in cycle %d, %d after the rest ended in cycle %d, read answered %s", during,
             during_cycle, after, rest_end, old.done())
    bench.check(during_cycle < rest_end and during == 1,
                f"TAG_STATUS {during} in cycle {during_cycle} with index {index} resting and its read owed, "
                f"expected 1 before cycle {rest_end}")
    bench.check(after == 1 and not old.done(), f"TAG_STATUS {after} after the rest with the read owed (answered "
                                               f"{old.done()}), expected 1")

    # Take the error beats, then check that the index was freed behind every other tag
    r_channel.pause = False
    await wait_until(env, old.done, WAIT_CYCLES)
    response = old.result().resp if old.done() else None
    bench.check(response == SLVERR, f"timed-out read answered {response}, expected SLVERR")
    for arid in range(IDS):
        bench.beats.take(arid)
    earlier = bench.indices(0)[:-1]
    since = len(device.requests)
    burst = bench.start_reads(STREAM_PAGE, TAGS)
    await bench.answered(burst)
    bench.check_own_data(burst, "reads after the rest")
    indices = bench.indices(since)
    expected = list(range(index + 1, TAGS)) + earlier + [index]
    log.info("indices after the read was answered %s", indices)
    bench.check(indices == expected, f"indices after the read was answered {indices}, expected {expected}")
    await bench.check_errors({ERR_CPL_TIMEOUT: 1}, None, "end")
    await bench.finish()
