# Design review cases at the top level

import logging
import sys
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles
from cocotbext.pcie.core.tlp import Tlp
from cocotbext.pcie.core.utils import PcieId

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import test_reads as reads  # noqa: E402
from odr_device import Answer  # noqa: E402
from odr_model import OKAY, RESPONSE_NAMES, SLVERR  # noqa: E402
from odr_regmap import RegMap  # noqa: E402
from odr_rx_driver import tlp_to_dws  # noqa: E402
from odr_watch import WriteWatch  # noqa: E402
from test_contain import TargetMissed, dma_base, make_mwr  # noqa: E402
from test_corner import Handshakes, ReadBeats, RxEnds, clear_errors, error_counts, wait_until  # noqa: E402

log = logging.getLogger("cocotb.odr.review")

REGS = RegMap()
ERR_MALFORMED = REGS.const("ERR_CODE_MALFORMED")
ERR_CPL_UNEXP = REGS.const("ERR_CODE_CPL_UNEXP")
ERROR_CODES = 16

TIMEOUT_US = 400
PORT = 0
OTHER_PORT = 1
BEAT_BYTES = 32
CPL_HEADER_DWS = 3
IDS = 16

# Reset trigger mask with and without the malformed-TLP bit
TRIGGER_RESET = 0x6033
TRIGGER_NO_MALFORMED = 0x6032

# A short timeout ends a read that nothing else ends, so that a hang fails one case
TICK_PRESCALE = 8
CPL_TIMEOUT_US = 250

MRD_WAIT_CYCLES = 2000
READ_WAIT_CYCLES = 6000
FENCE_WAIT_CYCLES = 60
SETTLE_CYCLES = 100
CUT_PAYLOAD_DWS = 5
MWR_DWS = 8

# Attempts allowed per offset of the cases that aim a register write or an AR at a cycle
TRIES = 6

# Release takes effect in the second cycle after the access phase of the RELEASE write
RELEASE_CYCLES = 2


class ReviewBench:
    """Host reads on port 0 whose completions the test builds, with strict checks of every answer."""

    def __init__(self, dut):
        self.reads = reads.ReadBench(dut)
        self.env = self.reads.env
        self.rng = self.reads.rng
        self.failures = []
        self.next_offset = 0

    async def start(self, ports=(PORT,), answer=False):
        env = self.env
        await self.reads.start(ports=ports, mps=1, cpl_delay=(4, 4))
        for port in ports:
            self.reads.rx[port].gap = 0.0
            self.reads.preload(port, 0, 0x10000)
        self.device = env.devices[PORT]
        self.rx = self.reads.rx[PORT]

        # Build every completion here unless the device is to answer, and let the read model take either answer
        if not answer:
            self.device.plan = lambda request: Answer(drop_all=True, late=True)
        self.beats = ReadBeats(env)
        self.ends = RxEnds(env, PORT)
        self.dma_marks = Handshakes(env, {"aw": (f"p{PORT}_m_axi_awvalid", f"p{PORT}_m_axi_awready"),
                                          "b": (f"p{PORT}_m_axi_bvalid", f"p{PORT}_m_axi_bready")})
        await env.reg_write("TICK_PRESCALE", TICK_PRESCALE)
        await env.reg_write("CPL_TIMEOUT", CPL_TIMEOUT_US)
        await clear_errors(env, PORT)

    async def finish(self):
        env = self.env
        await env.reg_write("ERR_TRIGGER", TRIGGER_RESET, PORT)
        await env.reg_write("TICK_PRESCALE", 533)
        await env.reg_write("CPL_TIMEOUT", 50000)
        try:
            await self.reads.finish()
        except AssertionError as error:
            self.fail(f"read model: {error}")
        assert not self.failures, f"{len(self.failures)} checks failed, first: {self.failures[0]}"

    def fail(self, text):
        log.error("%s", text)
        self.failures.append(text)

    def check(self, condition, text):
        if not condition:
            self.fail(text)
        return condition

    def address(self, length, port=PORT):
        """A fresh 256-byte aligned range of the window for each read."""
        offset = self.next_offset
        self.next_offset += max(256, (length + 255) & ~255)
        return reads.axi_base(port) + offset

    async def issue(self, length, arid, port=PORT, size=None):
        """Send one read and wait for its MRds, returning the task and the requests."""
        device = self.env.devices[port]
        count = len(device.requests)
        address = self.address(length, port)
        segments = (length + 255) // 256
        task = self.reads.read(address, length, arid=arid, size=size)
        if not await wait_until(self.env, lambda: len(device.requests) >= count + segments, MRD_WAIT_CYCLES):
            self.fail(f"read of {length} bytes at {address:#x}: {len(device.requests) - count} of {segments} MRds "
                      "reached the device")
            return task, address, []
        return task, address, device.requests[count:count + segments]

    def completions(self, request, lengths, byte_counts=None):
        """CplDs of one MRd split into the given payload DW counts, with their byte counts as the rule gives."""
        tlp = request.tlp
        completer = PcieId.from_int(self.device.completer_id)
        total = 4 * tlp.length
        result = []
        offset = 0
        for index, length in enumerate(lengths):
            completion = Tlp.create_completion_data_for_tlp(tlp, completer)
            completion.set_data(request.data[offset:offset + 4 * length])
            completion.byte_count = total - offset if byte_counts is None else byte_counts[index]
            completion.lower_address = (tlp.address + offset) & 0x7F
            result.append(completion)
            offset += 4 * length
        return result

    @staticmethod
    def cut(completion, payload_dws=CUT_PAYLOAD_DWS):
        return tlp_to_dws(completion)[:CPL_HEADER_DWS + payload_dws]

    async def hold_fence(self, mwr_address):
        """Hold the DMA master's B channel and send an MWr, so that later completions wait for its BRESP."""
        env = self.env
        env.dma[PORT].write_if.b_channel.pause = True
        writes = len(self.dma_marks.cycles["aw"])
        mwr = make_mwr(self.rng, mwr_address, MWR_DWS)
        self.rx.send(mwr, start=0)
        await self.rx.wait_idle()
        self.check(await wait_until(env, lambda: len(self.dma_marks.cycles["aw"]) > writes, 400),
                   "the fence MWr never reached the DMA master")
        return mwr

    def release_fence(self):
        self.env.dma[PORT].write_if.b_channel.pause = False

    def check_answer(self, label, beats, address, length, request_data, expect):
        """Check the R beats of one read against the device's bytes or the error response."""
        count = (address % BEAT_BYTES + length + BEAT_BYTES - 1) // BEAT_BYTES
        lasts = [index for index, beat in enumerate(beats) if beat[3]]
        if not self.check(len(beats) == count and lasts == [count - 1],
                          f"{label}: {len(beats)} R beats with RLAST at {lasts}, expected {count} with RLAST on the "
                          "last"):
            return None
        responses = [beat[2] for beat in beats]
        if all(response == OKAY for response in responses):
            for index, (_, data, _, _) in enumerate(beats):
                for lane in range(BEAT_BYTES):
                    offset = index * BEAT_BYTES + lane - address % BEAT_BYTES
                    if 0 <= offset < length and (data >> (8 * lane)) & 0xFF != request_data[offset]:
                        self.fail(f"{label}: beat {index} OKAY with bytes the device did not send, first at offset "
                                  f"{offset:#x}: {(data >> (8 * lane)) & 0xFF:#04x} where the device holds "
                                  f"{request_data[offset]:#04x}")
                        return "wrong"
            outcome = "data"
        elif all(response == SLVERR for response in responses):
            outcome = "error"
        else:
            self.fail(f"{label}: R responses {[RESPONSE_NAMES[response] for response in responses]}, expected every "
                      "beat OKAY or every beat SLVERR")
            return "mixed"
        if expect is not None:
            self.check(outcome == expect, f"{label}: answered with {outcome}, expected {expect}")
        return outcome

    async def check_counts(self, label, expected):
        counts = await error_counts(self.env, PORT, range(ERROR_CODES))
        wanted = {code: expected.get(code, 0) for code in range(ERROR_CODES)}
        wrong = {code: count for code, count in counts.items() if count != wanted[code]}
        self.check(not wrong, f"{label}: error counts {wrong}, expected "
                              f"{ {code: count for code, count in wanted.items() if count} or 'none'}")
        return counts

    async def check_idle(self, label):
        env = self.env
        status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
        self.check(not status["CONTAINED"], f"{label}: port contained with the malformed error masked")
        in_use = (await env.reg_read_fields("TAG_STATUS", PORT))["IN_USE"]
        self.check(in_use == 0, f"{label}: TAG_STATUS {in_use} after every read was answered")


# R54: a cut copy of a CplD that is not applied to its request must not fail it
async def cut_copy_case(dut, shared_beat):
    bench = ReviewBench(dut)
    await bench.start()
    env = bench.env
    await env.reg_write("ERR_TRIGGER", TRIGGER_NO_MALFORMED, PORT)
    label = "cut copy " + ("sharing the last beat of the whole CplD" if shared_beat else "after the request ended")

    # Hold a DMA write's BRESP, so that the read waits for its fence once its CplD has ended it
    mwr_address = dma_base(PORT) + 0x100
    mwr = await bench.hold_fence(mwr_address)
    task, address, requests = await bench.issue(64, arid=5)
    if not requests:
        await bench.finish()
        return
    request = requests[0]
    whole = bench.completions(request, (16,))[0]
    starts = len(bench.ends.starts)
    bench.rx.send(whole, start=0)
    if shared_beat:
        bench.rx.send(whole, start=4, dws=bench.cut(whole))
        await bench.rx.wait_idle()
    else:
        await bench.rx.wait_idle()
        await ClockCycles(dut.clk, FENCE_WAIT_CYCLES)
        bench.check(not task.done(), f"{label}: read answered while the fence MWr waits for its BRESP")
        bench.rx.send(whole, start=4, dws=bench.cut(whole))
        await bench.rx.wait_idle()
    await ClockCycles(dut.clk, FENCE_WAIT_CYCLES)
    first_beats = bench.ends.starts[starts:starts + 2]
    distance = first_beats[1] - first_beats[0] if len(first_beats) == 2 else None
    log.info("%s: first beats in cycles %s, %s cycles apart", label, first_beats, distance)
    if shared_beat:
        bench.check(distance == 2, f"{label}: the copy's first beat came {distance} cycles after the whole CplD's, "
                                   "expected 2")
    bench.check(not task.done(), f"{label}: read answered while the fence MWr waits for its BRESP")

    # Release the BRESP and expect the device's bytes
    bench.release_fence()
    if not bench.check(await wait_until(env, task.done, READ_WAIT_CYCLES, step=4), f"{label}: read not answered"):
        await bench.finish()
        return
    await ClockCycles(dut.clk, SETTLE_CYCLES)
    outcome = bench.check_answer(label, bench.beats.take(5), address, 64, request.data, "data")
    log.info("%s: read answered with %s", label, outcome)
    await bench.check_counts(label, {ERR_MALFORMED: 1, ERR_CPL_UNEXP: 1})
    await bench.check_idle(label)
    stored = env.dma[PORT].read(mwr_address, 4 * MWR_DWS)
    bench.check(stored == bytes(mwr.data), f"{label}: the fence MWr left {stored.hex()}")
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_cut_copy_after_end(dut):
    await cut_copy_case(dut, shared_beat=False)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_cut_copy_in_shared_beat(dut):
    await cut_copy_case(dut, shared_beat=True)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_cut_cpld_fails_check(dut):
    bench = ReviewBench(dut)
    await bench.start()
    env = bench.env
    await env.reg_write("ERR_TRIGGER", TRIGGER_NO_MALFORMED, PORT)
    label = "cut first CplD with a wrong byte count"

    # Cut the first of two CplDs and give it a byte count the request does not expect, then send both whole
    task, address, requests = await bench.issue(128, arid=6)
    if not requests:
        await bench.finish()
        return
    request = requests[0]
    first, second = bench.completions(request, (16, 16))
    wrong = bench.completions(request, (16, 16), byte_counts=(124, 64))[0]
    bench.rx.send(wrong, start=4, dws=bench.cut(wrong))
    bench.rx.send(first, start="dense")
    bench.rx.send(second, start="dense")
    await bench.rx.wait_idle()
    if not bench.check(await wait_until(env, task.done, READ_WAIT_CYCLES, step=4), f"{label}: read not answered"):
        await bench.finish()
        return
    await ClockCycles(dut.clk, SETTLE_CYCLES)
    outcome = bench.check_answer(label, bench.beats.take(6), address, 128, request.data, "data")
    log.info("%s: read answered with %s", label, outcome)
    await bench.check_counts(label, {ERR_MALFORMED: 1, ERR_CPL_UNEXP: 1})
    await bench.check_idle(label)
    await bench.finish()


# R55: ERR_TRIGGER changed around the last beat of a cut final CplD
TRIGGER_OFFSETS = (-2, -1, 0, 1)


async def trigger_change_case(dut, before, after):
    bench = ReviewBench(dut)
    await bench.start()
    env = bench.env
    watch = WriteWatch(env, "ERR_TRIGGER", PORT)
    outcomes = {}
    lead = 0
    shift = None
    for target in TRIGGER_OFFSETS:
        for _ in range(TRIES):
            if shift is not None:
                lead = shift - target
            await env.reg_write("ERR_TRIGGER", before, PORT)
            await clear_errors(env, PORT)
            arid = len(outcomes) % IDS
            task, address, requests = await bench.issue(64, arid=arid)
            if not requests:
                break
            request = requests[0]
            whole = bench.completions(request, (16,))[0]

            # Start the register write, then the cut CplD lead cycles later, or the other way round
            writes = len(watch.cycles)
            ends = len(bench.ends.ends)
            if lead >= 0:
                write = cocotb.start_soon(env.reg_write("ERR_TRIGGER", after, PORT))
                if lead:
                    await ClockCycles(dut.clk, lead)
                bench.rx.send(whole, start=4, dws=bench.cut(whole))
                await write
            else:
                bench.rx.send(whole, start=4, dws=bench.cut(whole))
                await ClockCycles(dut.clk, -lead)
                await env.reg_write("ERR_TRIGGER", after, PORT)
            await bench.rx.wait_idle()
            seen = await wait_until(env, lambda: len(watch.cycles) > writes and len(bench.ends.ends) > ends, 400)
            if not bench.check(seen, "the ERR_TRIGGER write or the cut CplD was not seen"):
                break
            distance = watch.cycles[writes] - bench.ends.ends[ends]
            label = f"ERR_TRIGGER {before:#06x} to {after:#06x} written {distance:+d} cycles from the cut end"

            if not bench.check(await wait_until(env, task.done, READ_WAIT_CYCLES, step=4),
                               f"{label}: read not answered"):
                break
            await ClockCycles(dut.clk, SETTLE_CYCLES)
            outcome = bench.check_answer(label, bench.beats.take(arid), address, 64, request.data, None)
            bench.check(outcome == "error", f"{label}: read answered with {outcome}, expected the error response "
                                            "because the device sent 5 of the 16 DWs")
            contained = (await env.reg_read_fields("CONTAIN_STATUS", PORT))["CONTAINED"]
            result = "port contained" if contained else "request failed, port not contained"
            log.info("%s: read answered with %s, %s", label, outcome, result)
            outcomes.setdefault(distance, set()).add(result)
            await bench.check_counts(label, {ERR_MALFORMED: 1})
            if contained:
                await release_port(bench, label)
            shift = distance + lead
            if distance == target:
                break
    for distance in TRIGGER_OFFSETS:
        log.info("write %+d cycles from the cut end: %s", distance, ", ".join(sorted(outcomes.get(distance, ())))
                 or "not reached")
    missing = [distance for distance in TRIGGER_OFFSETS if distance not in outcomes]
    bench.check(not missing, f"offsets {missing} from the cut end were not reached")
    await bench.finish()


async def release_port(bench, label):
    env = bench.env
    for _ in range(100):
        if (await env.reg_read_fields("CONTAIN_STATUS", PORT))["DRAINED"]:
            break
    else:
        bench.fail(f"{label}: port not drained")
        return False
    await env.reg_write_fields("CONTAIN_CTRL", PORT, ARM=1)
    await env.reg_write_fields("CONTAIN_CTRL", PORT, RELEASE=1)
    await ClockCycles(env.dut.clk, 4)
    status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
    return bench.check(not status["CONTAINED"], f"{label}: still contained after ARM and RELEASE, {status}")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_trigger_set_at_cut_end(dut):
    await trigger_change_case(dut, TRIGGER_NO_MALFORMED, TRIGGER_RESET)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_trigger_cleared_at_cut_end(dut):
    await trigger_change_case(dut, TRIGGER_RESET, TRIGGER_NO_MALFORMED)


# R60 to R62: released segments return one R beat per cycle while other CplDs are written
@dataclass
class HostRead:
    arid: int
    length: int
    task: object = None
    address: int = 0
    requests: list = field(default_factory=list)
    beats: list = field(default_factory=list)

    @property
    def data(self):
        return b"".join(request.data for request in self.requests)


class RStream:
    """Every R beat with its cycle, and the cycles in which RREADY was low."""

    def __init__(self, env):
        self.env = env
        self.beats = []
        self.rready_low = 0
        env.monitor.r_listeners.append(self.r)
        env.cycle_listeners.append(self.sample)

    def r(self, cycle, rid, rdata, rresp, rlast):
        self.beats.append((cycle, rid, rdata, rresp, rlast))

    def sample(self, cycle):
        if not self.env.in_reset and not int(self.env.dut.s_axi_rready.value):
            self.rready_low += 1


async def released_beside_stream(dut, released_shape, stream_shape, label):
    """Release reads held by a fence while the CplDs of other reads of the port arrive at line rate.

    Each shape is a list of (ID, bytes). The released reads get their CplDs first and wait for the fence, and the
    fence is released in the cycle in which the stream of the other CplDs starts.
    """
    bench = ReviewBench(dut)
    await bench.start()
    env = bench.env
    watch = RStream(env)
    marks = Handshakes(env, {"rx": (f"p{PORT}_rx_valid", f"p{PORT}_rx_ready")})

    await bench.hold_fence(dma_base(PORT) + 0x200)
    released = [HostRead(arid, length) for arid, length in released_shape]
    stream = [HostRead(arid, length) for arid, length in stream_shape]
    for read in released + stream:
        read.task, read.address, read.requests = await bench.issue(read.length, read.arid)
        if not read.requests:
            await bench.finish()
            return

    # Give the released reads their CplDs, then wait for them behind the fence
    for read in released:
        for request in read.requests:
            bench.rx.send(bench.completions(request, (request.tlp.length,))[0], start="dense")
    await bench.rx.wait_idle()
    await ClockCycles(dut.clk, FENCE_WAIT_CYCLES)
    early = [read for read in released if read.task.done()]
    bench.check(not early, f"{label}: {len(early)} reads answered while the fence MWr waits for its BRESP")

    # Start the stream and release the fence in the same cycle
    beats_before = len(watch.beats)
    rx_before = len(marks.cycles["rx"])
    for read in stream:
        for request in read.requests:
            bench.rx.send(bench.completions(request, (request.tlp.length,))[0], start="dense")
    bench.release_fence()
    await bench.rx.wait_idle()
    for read in released + stream:
        if not bench.check(await wait_until(env, read.task.done, READ_WAIT_CYCLES, step=4),
                           f"{label}: read of ID {read.arid} at {read.address:#x} not answered"):
            await bench.finish()
            return
    await ClockCycles(dut.clk, SETTLE_CYCLES)

    # Give each read its beats in AR order per ID, and check them
    beats = watch.beats[beats_before:]
    queues = {}
    for read in released + stream:
        queues.setdefault(read.arid, []).append(read)
    owner = []
    for beat in beats:
        cycle, rid, rdata, rresp, rlast = beat
        waiting = queues.get(rid)
        if not waiting:
            bench.fail(f"{label}: R beat of ID {rid} in cycle {cycle} with no read of that ID left")
            owner.append(None)
            continue
        read = waiting[0]
        read.beats.append((cycle, rdata, rresp, rlast))
        owner.append(read)
        if rlast:
            waiting.pop(0)
    for read in released + stream:
        bench.check_answer(f"{label}: read of ID {read.arid} at {read.address:#x}", read.beats, read.address,
                           read.length, read.data, "data")

    # Count the empty R cycles between the first and the last beat of the released reads
    cycles = [cycle for (cycle, *_), read in zip(beats, owner) if read in released]
    rx_cycles = marks.cycles["rx"][rx_before:]
    if not bench.check(cycles and rx_cycles, f"{label}: no R beat of the released reads or no stream beat seen"):
        await bench.finish()
        return
    first, last = cycles[0], cycles[-1]
    busy = {cycle for cycle, *_ in beats}
    empty = [cycle for cycle in range(first, last + 1) if cycle not in busy]
    others = sum(1 for (cycle, *_), read in zip(beats, owner) if first <= cycle <= last and read not in released)
    taken = set(rx_cycles)
    beside = sum(1 for cycle in range(first, last + 1) if cycle in taken)
    log.info("%s: %d R beats of the released reads in cycles %d to %d (%d cycles), %d beats of other reads among "
             "them, %d empty cycles, %d stream beats taken in that span", label, len(cycles), first, last,
             last - first + 1, others, len(empty), beside)
    if empty:
        log.info("%s: empty R cycles %s", label, empty[:32])

    # Tell empty cycles inside a read from those between reads
    inside = 0
    for read in released + stream:
        read_cycles = [cycle for cycle, *_ in read.beats]
        inside += sum(1 for cycle in empty if read_cycles and read_cycles[0] < cycle < read_cycles[-1])
    runs = [cycle for cycle in empty if cycle - 1 not in empty]
    log.info("%s: %d empty cycles inside a read, %d between reads in %d runs", label, inside, len(empty) - inside,
             len(runs))
    await bench.check_counts(label, {})
    bench.check(watch.rready_low == 0, f"{label}: RREADY was low in {watch.rready_low} cycles")
    bench.check(beside > 0, f"{label}: no CplD beat of the stream was taken while the released reads returned")
    await bench.finish()
    if empty:
        raise TargetMissed(f"{label}: {len(cycles)} R beats of released reads took {last - first + 1} cycles with "
                           f"{others} beats of other reads and {len(empty)} empty cycles, expected one R beat per "
                           "cycle")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_single_beats_beside_cplds(dut):
    await released_beside_stream(dut, [(arid, 32) for arid in range(IDS)], [(arid, 256) for arid in range(8)],
                                 "16 one-beat reads beside 256-byte CplDs")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_segments_beside_short_cplds(dut):
    await released_beside_stream(dut, [(arid, 256) for arid in range(8)], [(arid % 8, 4) for arid in range(48)],
                                 "8 released 256-byte segments beside the CplDs of 48 4-byte reads")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_segments_beside_32_byte_cplds(dut):
    await released_beside_stream(dut, [(arid, 256) for arid in range(8)], [(8 + arid % 8, 32) for arid in range(40)],
                                 "8 released 256-byte segments beside 32-byte CplDs")


# R65: a read's AR in the cycles before a release takes effect
AR_LEADS = (3, 2, 1, 0)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_at_release(dut):
    bench = ReviewBench(dut)
    await bench.start(ports=(PORT, OTHER_PORT), answer=True)
    env = bench.env
    watch = WriteWatch(env, "CONTAIN_CTRL", PORT, mask=env.regs.field("CONTAIN_CTRL", "RELEASE", PORT)[1])
    ars = []
    env.monitor.ar_listeners.append(lambda cycle, arid, address, *rest: ars.append((cycle, arid, address)))
    arid = 3
    reached = {}
    lead = 0
    shift = None
    for target in AR_LEADS:
        for _ in range(TRIES):
            if shift is not None:
                lead = shift - target
            before = await read_at_release(bench, watch, ars, arid, lead, reached)
            if before is None:
                break
            shift = before + lead
            if before == target:
                break
        if before is None:
            break
    for before in AR_LEADS:
        log.info("AR %d cycles before the release takes effect: %s", before,
                 ", ".join(sorted(reached.get(before, ()))) or "not reached")
    missing = [before for before in AR_LEADS if before not in reached]
    bench.check(not missing, f"AR offsets {missing} before the release were not reached")
    await bench.finish()


async def read_at_release(bench, watch, ars, arid, lead, reached):
    """Contain the port, then release it with a read's AR placed lead cycles after the RELEASE write starts.

    Returns how many cycles before the release took effect the AR was accepted, or None when a read hung.
    """
    env = bench.env
    dut = env.dut
    model = bench.reads.reads
    await env.reg_write_fields("CONTAIN_CTRL", PORT, TRIGGER=1)
    model.suspect_port(PORT)
    for _ in range(100):
        status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
        if status["CONTAINED"] and status["DRAINED"]:
            break
    if not bench.check(status["CONTAINED"] and status["DRAINED"], f"port not contained and drained, {status}"):
        return None
    await env.reg_write_fields("CONTAIN_CTRL", PORT, ARM=1)

    # Start the RELEASE write, and the read lead cycles later or earlier
    address = bench.address(64)
    releases = len(watch.cycles)
    if lead >= 0:
        write = cocotb.start_soon(env.reg_write_fields("CONTAIN_CTRL", PORT, RELEASE=1))
        if lead:
            await ClockCycles(dut.clk, lead)
        task = bench.reads.read(address, 64, arid=arid)
        await write
    else:
        task = bench.reads.read(address, 64, arid=arid)
        await ClockCycles(dut.clk, -lead)
        await env.reg_write_fields("CONTAIN_CTRL", PORT, RELEASE=1)
    seen = await wait_until(env, lambda: any(item[2] == address for item in ars) and len(watch.cycles) > releases,
                            400)
    if not bench.check(seen, "the AR or the RELEASE write was not seen"):
        return None
    ar_cycle = next(cycle for cycle, _, item in ars if item == address)
    before = watch.cycles[releases] + RELEASE_CYCLES - ar_cycle
    label = f"AR {before} cycles before the release takes effect"
    status = await env.reg_read_fields("CONTAIN_STATUS", PORT)
    bench.check(not status["CONTAINED"], f"{label}: port still contained after the release, {status}")

    # Expect one answer, the error response while contained and the device's bytes once released
    if not bench.check(await wait_until(env, task.done, READ_WAIT_CYCLES, step=4), f"{label}: read never answered"):
        return None
    await ClockCycles(dut.clk, SETTLE_CYCLES)
    pcie_address = reads.pcie_base(PORT) + address - reads.axi_base(PORT)
    requests = [request for request in env.devices[PORT].requests if request.tlp.address == pcie_address]
    expect = {3: "error", 0: "data"}.get(before)
    if expect == "data" and not bench.check(requests, f"{label}: read never reached the device"):
        return None
    data = requests[0].data if requests else bytes(64)
    outcome = bench.check_answer(label, bench.beats.take(arid), address, 64, data, expect)
    model.release(PORT)
    log.info("%s: answered once with %s%s", label, outcome, ", forwarded" if requests else ", not forwarded")
    reached.setdefault(before, set()).add(outcome)

    # Expect later reads of its ID on both ports to be answered with the device's bytes
    for port in (PORT, OTHER_PORT):
        later = bench.reads.read(bench.address(64, port), 64, arid=arid)
        if not bench.check(await wait_until(env, later.done, READ_WAIT_CYCLES, step=4),
                           f"{label}: later read of ID {arid} on port {port} never answered"):
            return None
        bench.check(later.result().resp == OKAY, f"{label}: later read of ID {arid} on port {port} answered "
                                                 f"{later.result().resp}")
        bench.beats.take(arid)
    return before
