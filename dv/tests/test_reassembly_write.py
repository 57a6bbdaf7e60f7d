# Reassembly buffer writes and read-out

import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, Combine
from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import test_reads as reads  # noqa: E402
from odr_model import OKAY, RESPONSE_NAMES, SLVERR  # noqa: E402
from odr_regmap import RegMap  # noqa: E402
from odr_rx_driver import Message  # noqa: E402
from test_contain import dma_base, make_mrd, make_mwr  # noqa: E402
from test_corner import ReadBeats, clear_errors, wait_until  # noqa: E402

log = logging.getLogger("cocotb.odr.reassembly_write")

REGS = RegMap()
ERR_MALFORMED = REGS.const("ERR_CODE_MALFORMED")
ERR_MSG_COR = REGS.const("ERR_CODE_MSG_COR")
ERR_MSG_DROPPED = REGS.const("ERR_CODE_MSG_DROPPED")

# Reset trigger mask less the malformed-TLP bit
TRIGGER_NO_MALFORMED = 0x6032

TIMEOUT_US = 600
SEGMENT_BYTES = 256
BLOCK_BYTES = 32
DW_PER_BLOCK = BLOCK_BYTES // 4
CPL_HEADER_DWS = 3
SLOTS = 64
IDS = 16
MPS_256 = 1
MRD_WAIT_CYCLES = 2000
READ_WAIT_CYCLES = 4000

MSG_ERR_COR = 0x30
MSG_VENDOR_TYPE1 = 0x7F


class Bench:
    """Host reads whose CplDs the test builds and places on the receive stream itself, cycle by cycle."""

    def __init__(self, dut):
        self.reads = reads.ReadBench(dut)
        self.env = self.reads.env
        self.rng = self.reads.rng
        self.slot = 0
        self.arrived = {}
        self.failures = []
        self.rready_low = 0
        self.armed = False

    async def start(self, ports=(0,), rcb128=0, manual=True, cpl_delay=(0, 0)):
        env = self.env
        await self.reads.start(ports=ports, rcb128=rcb128, mps=MPS_256, cpl_delay=cpl_delay)
        self.ports = ports
        for port in ports:
            self.reads.preload(port, 0, SEGMENT_BYTES * SLOTS)
            self.reads.rx[port].gap = 0.0
            env.devices[port].withhold_completions = manual
            env.devices[port].request_listeners.append(self.request)
        self.beats = ReadBeats(env)
        env.cycle_listeners.append(self.sample)
        self.armed = True

    def sample(self, cycle):
        if self.armed and not self.env.in_reset and not int(self.env.dut.s_axi_rready.value):
            self.rready_low += 1

    def request(self, port, request):
        if request.tlp.fmt_type in (TlpType.MEM_READ, TlpType.MEM_READ_64):
            self.arrived[(port, request.tlp.address)] = request

    def fail(self, text):
        log.error("%s", text)
        self.failures.append(text)

    def check(self, condition, text):
        if not condition:
            self.fail(text)
        return condition

    async def set_rcb(self, rcb128):
        for port in self.ports:
            await self.reads.setup(port, rcb128=rcb128, mps=MPS_256)

    def next_slot(self):
        self.slot = (self.slot + 1) % SLOTS
        return self.slot

    # Send host reads inside one segment each and wait for their MRds
    async def issue(self, port, shapes):
        """Start one read per (offset, length, ID, size) and return (task, request) pairs once every MRd is in."""
        started = []
        for offset, length, arid, size in shapes:
            slot = self.next_slot()
            address = reads.axi_base(port) + SEGMENT_BYTES * slot + offset
            key = (port, (reads.pcie_base(port) + SEGMENT_BYTES * slot + offset) & ~3)
            self.arrived.pop(key, None)
            started.append((self.reads.read(address, length, arid=arid, size=size), key))
        if not await wait_until(self.env, lambda: all(key in self.arrived for _, key in started), MRD_WAIT_CYCLES):
            missing = [hex(key[1]) for _, key in started if key not in self.arrived]
            raise AssertionError(f"no MRd reached the device for PCIe addresses {missing}")
        pairs = []
        for task, key in started:
            request = self.arrived.pop(key)
            self.env.devices[port].take_completions(request)
            pairs.append((task, request))
        return pairs

    # Build the CplDs of one MRd, each ending at the byte address given
    def completions(self, port, request, ends):
        tlp = request.tlp
        completer = PcieId.from_int(self.env.devices[port].completer_id)
        start = tlp.address + tlp.get_first_be_offset()
        remaining = tlp.get_be_byte_count()
        result = []
        for end in ends:
            completion = Tlp.create_completion_data_for_tlp(tlp, completer)
            completion.byte_count = remaining
            completion.lower_address = start & 0x7F
            first_dw = start & ~3
            last_dw = (end - 1) & ~3
            offset = first_dw - tlp.address
            completion.set_data(request.data[offset:offset + last_dw - first_dw + 4])
            result.append(completion)
            remaining -= end - start
            start = end
        if remaining:
            raise ValueError(f"CplD ends {[hex(end) for end in ends]} leave {remaining} bytes of tag "
                             f"{tlp.tag:#04x} unanswered")
        request.completions = result
        return result

    def send(self, port, request, index, start):
        device = self.env.devices[port]
        position = device.send_completion(request, index, self.env.cycle, start=start)
        if index == len(request.completions) - 1 and device.outstanding.get(request.tlp.tag) is request:
            del device.outstanding[request.tlp.tag]
        return position

    async def wait_reads(self, tasks, what):
        if not await wait_until(self.env, lambda: all(task.done() for task in tasks), READ_WAIT_CYCLES, step=4):
            raise AssertionError(f"{what}: {sum(not task.done() for task in tasks)} reads not answered within "
                                 f"{READ_WAIT_CYCLES} cycles")

    def final_cycle(self, port, request, after):
        """Cycle in which the block took the last beat of the request's final CplD."""
        ends = [cycle for cycle, tag, _ in self.reads.reads.completion_ends[port]
                if tag == request.tlp.tag and cycle > after]
        return ends[-1] if ends else None

    async def finish(self):
        self.armed = False
        self.check(self.rready_low == 0, f"RREADY was low in {self.rready_low} cycles")
        try:
            await self.reads.finish()
        except AssertionError as error:
            self.fail(f"read model: {error}")
        assert not self.failures, f"{len(self.failures)} checks failed, first: {self.failures[0]}"


# Several CplDs of one read, split at legal boundaries and sent back to back
BATCH_READS = 4
BYTE_STARTS = (1, 2, 3, 0x3D, 0x42, 0x7F, 0x9E)


def boundary_cases(rng, rcb):
    """Every subset of the RCB boundaries inside a read, for reads starting at every DW of the first RCB block."""
    cases = []
    starts = [(first, SEGMENT_BYTES, 5) for first in range(0, rcb, 4)]

    # End the reads from odd bytes at a random beat, so that their last DW is partly enabled at times
    for first in BYTE_STARTS:
        boundary = (first // rcb + 1) * rcb
        if boundary >= SEGMENT_BYTES:
            continue
        size = rng.choice((0, 2, 5))
        beat = 1 << size
        end = min(SEGMENT_BYTES, -(-rng.randint(boundary + 1, SEGMENT_BYTES) // beat) * beat)
        starts.append((first, end, size))
    for first, end, size in starts:
        boundaries = [boundary for boundary in range(rcb, SEGMENT_BYTES, rcb) if first < boundary < end]
        for mask in range(1, 1 << len(boundaries)):
            ends = [boundary for index, boundary in enumerate(boundaries) if mask >> index & 1]
            cases.append((first, end, size, ends + [end]))
    rng.shuffle(cases)
    return cases


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_split_at_every_boundary(dut):
    bench = Bench(dut)
    await bench.start()
    rng = bench.rng
    port = 0
    for rcb128 in (0, 1):
        rcb = 128 if rcb128 else 64
        await bench.set_rcb(rcb128)
        cases = boundary_cases(rng, rcb)
        log.info("RCB %d: %d reads, each split at a subset of its RCB boundaries with at least one split", rcb,
                 len(cases))
        completions = 0
        for start in range(0, len(cases), BATCH_READS):
            batch = cases[start:start + BATCH_READS]
            pairs = await bench.issue(port, [(first, end - first, index, size) for index, (first, end, size, _) in
                                             enumerate(batch)])

            # Queue every CplD of the batch at once, so that they follow each other without an idle cycle
            for (first, end, _, ends), (task, request) in zip(batch, pairs):
                base = request.tlp.address - (first & ~3)
                bench.completions(port, request, [base + offset for offset in ends])
                for index in range(len(request.completions)):
                    bench.send(port, request, index, rng.choice(("dense", 0, 4)))
                completions += len(ends)
            await bench.wait_reads([task for task, _ in pairs], f"RCB {rcb} reads {start} to {start + len(batch) - 1}")
            for (first, end, _, ends), (task, _) in zip(batch, pairs):
                bench.check(task.result().resp == OKAY, f"read of bytes {first:#x} to {end - 1:#x} split at "
                                                        f"{[hex(offset) for offset in ends[:-1]]}: "
                                                        f"{RESPONSE_NAMES[task.result().resp]}")
        log.info("RCB %d: %d reads answered from %d CplDs", rcb, len(cases), completions)
    await bench.finish()


# The final CplD of a read with the host waiting, between CplDs of other reads
NEIGHBOUR_GAP = 24
FINAL_SHAPES = ("one DW", "block", "two blocks", "after an RCB split")
FINAL_STARTS = (0, 4, "dense")


def final_read(rng, dw, shape):
    """Segment offset, end, beat size and CplD ends of a read whose last byte is in DW dw of its last 32-byte block.

    Beats of 4 bytes end the read at the end of that DW, and the 1-DW read takes byte beats to end at any lane.
    """
    # Leave room for an RCB boundary below the final CplD where the shape needs one
    block = rng.randrange(2 if shape == "after an RCB split" else 1, SEGMENT_BYTES // BLOCK_BYTES)
    end = BLOCK_BYTES * block + 4 * dw + 4
    size = 2
    if shape == "one DW":
        end -= rng.randrange(4)
        first = (end - 1) & ~3 | rng.randrange(end & 3 or 4)
        size = 0
    elif shape == "block":
        first = BLOCK_BYTES * block
    elif shape == "two blocks":
        first = BLOCK_BYTES * (block - 1) + rng.randrange(BLOCK_BYTES)
    else:
        first = rng.randrange(64 * ((end - 1) // 64))
    split = 64 * ((end - 1) // 64)
    ends = [split, end] if shape == "after an RCB split" else [end]
    return first, end, size, ends


def neighbour_read(rng):
    """DW offsets of a read that spans a 64-byte boundary, so that it can be answered in two CplDs."""
    first = 4 * rng.randrange(48)
    boundary = (first // 64 + 1) * 64
    return first, 4 * rng.randint(boundary // 4 + 1, SEGMENT_BYTES // 4)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_final_cpld_read_out(dut):
    bench = Bench(dut)
    await bench.start()
    env = bench.env
    rng = bench.rng
    port = 0
    latencies = {}
    case = 0
    for dw in range(DW_PER_BLOCK):
        for shape in FINAL_SHAPES:
            for final_start in FINAL_STARTS:
                first, end, size, ends = final_read(rng, dw, shape)
                before = neighbour_read(rng)
                after = neighbour_read(rng)
                label = (f"case {case} (last byte in DW{dw} of its block, {shape}, bytes {first:#x} to {end - 1:#x}, "
                         f"final CplD start {final_start})")
                case += 1
                pairs = await bench.issue(port, [(first, end - first, 1, size),
                                                 (before[0], before[1] - before[0], 2, 2),
                                                 (after[0], after[1] - after[0], 3, 2)])
                (task, request), (before_task, before_request), (after_task, after_request) = pairs
                base = request.tlp.address - (first & ~3)
                bench.completions(port, request, [base + offset for offset in ends])

                # Answer the read ahead in two CplDs, so that its read-out does not delay the read under test, and
                # the read behind in one or two
                neighbours = []
                for (low, high), item, split in ((before, before_request, True),
                                                 (after, after_request, rng.random() < 0.5)):
                    item_base = item.tlp.address - low
                    cut = [(low // 64 + 1) * 64] if split else []
                    bench.completions(port, item, [item_base + offset for offset in cut + [high]])
                    neighbours.append(item)

                # Send the read's earlier CplD ahead, then the neighbour, the final CplD and the other neighbour
                for index in range(len(ends) - 1):
                    bench.send(port, request, index, 0)
                if len(ends) > 1:
                    await ClockCycles(dut.clk, NEIGHBOUR_GAP)
                sent = env.cycle
                bench.send(port, before_request, 0, 0)
                bench.send(port, request, len(ends) - 1, final_start)
                bench.send(port, after_request, 0, "dense")
                await bench.reads.rx[port].wait_idle()
                for item in neighbours:
                    for index in range(1, len(item.completions)):
                        bench.send(port, item, index, "dense")
                await bench.wait_reads([task, before_task, after_task], label)

                # Log how soon the first R beat followed the final CplD
                final = bench.final_cycle(port, request, sent)
                beats = bench.beats.take(1)
                for rid in (2, 3):
                    bench.beats.take(rid)
                if bench.check(final is not None and beats, f"{label}: final CplD end {final}, {len(beats)} R beats"):
                    latencies.setdefault(dw, []).append(beats[0][0] - final)
                bench.check(task.result().resp == OKAY, f"{label}: {RESPONSE_NAMES[task.result().resp]}")
    for dw, values in sorted(latencies.items()):
        log.info("last byte in DW%d: first R beat %d to %d cycles after the final CplD's end beat", dw, min(values),
                 max(values))
    await bench.finish()


# Many reads in flight beside other receive traffic
FLIGHT_READS = 1000
FLIGHT_PORTS = (0, 1)
IN_FLIGHT = 32
MOST_IDLE = 3
MWR_REGION = 0x10000
MRD_REGION = 0x80000
MRD_REGION_BYTES = 0x1000
OTHER_GAP = (4, 40)
FULL_SEGMENT_SHARE = 0.1


class TlpGaps:
    """Idle cycles of 0 to a limit on the receive stream before every beat that starts a TLP."""

    def __init__(self, rx, rng, most):
        self.rx = rx
        self.rng = rng
        self.most = most
        self.head = None
        self.left = 0
        self.counts = [0] * (most + 1)
        rx._skip = self.skip

    def skip(self):
        head = self.rx.packer.beats[0]
        if head is not self.head:
            self.head = head
            self.left = self.rng.randint(0, self.most) if head.sop else 0
            if head.sop:
                self.counts[self.left] += 1
        if self.left:
            self.left -= 1
            return True
        return False


class OtherTraffic:
    """MWr, MRd and message TLPs mixed into the completions on one receive stream, with their results checked."""

    def __init__(self, bench, port):
        self.bench = bench
        self.env = bench.env
        self.port = port
        self.rng = bench.rng
        self.rx = bench.reads.rx[port]
        self.writes = []
        self.mrds = []
        self.codes = set()
        self.counts = {"MWr": 0, "MRd": 0, "ERR_COR": 0, "vendor message": 0}
        self.running = True
        self.mrd_base = dma_base(port) + MRD_REGION
        self.env.dma[port].write(self.mrd_base, self.rng.randbytes(MRD_REGION_BYTES))
        self.env.devices[port].np_listeners.append(self.tlp)

    # Give the data of each CplD to the oldest MRd of its tag that still expects data
    def tlp(self, port, record):
        tlp = record.tlp
        if tlp.fmt_type != TlpType.CPL_DATA:
            return
        for tag, length, _, answer in self.mrds:
            if tag == tlp.tag and len(answer) < 4 * length:
                answer.extend(bytes(tlp.data))
                return
        self.bench.fail(f"port {self.port}: CplD of tag {tlp.tag:#04x} on the transmit stream matches no inbound MRd")

    async def run(self):
        tag = 0
        while self.running:
            await ClockCycles(self.env.dut.clk, self.rng.randint(*OTHER_GAP))
            pick = self.rng.random()
            if pick < 0.5:
                length = self.rng.randint(1, 32)
                address = dma_base(self.port) + MWR_REGION + 128 * len(self.writes)
                mwr = make_mwr(self.rng, address, length)
                self.writes.append((address, bytes(mwr.data)))
                self.rx.send(mwr)
                self.counts["MWr"] += 1
            elif pick < 0.75:
                length = self.rng.randint(1, 16)
                address = self.mrd_base + 4 * self.rng.randrange(MRD_REGION_BYTES // 4 - length)
                self.mrds.append((tag, length, address, bytearray()))
                self.rx.send(make_mrd(address, length, tag))
                self.counts["MRd"] += 1
                tag = (tag + 1) % 256
            elif pick < 0.9:
                self.rx.send(Message(MSG_ERR_COR, requester_id=0x0300))
                self.codes.add(ERR_MSG_COR)
                self.counts["ERR_COR"] += 1
            else:
                self.rx.send(Message(MSG_VENDOR_TYPE1, TlpType.MSG_DATA_ID, data=self.rng.randbytes(8)))
                self.codes.add(ERR_MSG_DROPPED)
                self.counts["vendor message"] += 1

    def check(self):
        bench = self.bench
        memory = self.env.dma[self.port]
        for address, data in self.writes:
            stored = memory.read(address, len(data))
            bench.check(stored == data, f"port {self.port}: MWr at {address:#x} left {stored.hex()}, expected "
                                        f"{data.hex()}")
        for tag, length, address, answer in self.mrds:
            expected = memory.read(address, 4 * length)
            seen = bytes(answer)
            bench.check(seen == expected, f"port {self.port}: MRd tag {tag:#04x} of {length} DWs at {address:#x} "
                                          f"answered with {seen.hex() or 'nothing'}, expected {expected.hex()}")


def flight_read(rng, port):
    """A read of 1 byte to a whole segment at a random address and beat size, crossing a segment at times."""
    size = rng.choice((2, 3, 4, 5, 5, 5))
    offset = rng.randrange(SEGMENT_BYTES * SLOTS - SEGMENT_BYTES)
    length = rng.randint(1, SEGMENT_BYTES)

    # Read whole segments at times, which the device can answer in one CplD of 64 DWs
    if rng.random() < FULL_SEGMENT_SHARE:
        offset &= ~(SEGMENT_BYTES - 1)
        length = SEGMENT_BYTES
    length = min(length, 256 << size, 0x1000 - (offset & 0xFFF))
    return dict(address=reads.axi_base(port) + offset, length=length, size=size, arid=rng.randrange(IDS))


@cocotb.test(timeout_time=3 * TIMEOUT_US, timeout_unit="us")
async def test_reads_in_flight(dut):
    bench = Bench(dut)
    await bench.start(ports=FLIGHT_PORTS, rcb128=bench.env.seed % 2, manual=False, cpl_delay=(0, 60))
    env = bench.env
    rng = bench.rng
    gaps = []
    traffic = []
    for port in FLIGHT_PORTS:
        device = env.devices[port]
        device.reorder = True
        device.split = 0.5
        gaps.append(TlpGaps(bench.reads.rx[port], rng, MOST_IDLE))
        traffic.append(OtherTraffic(bench, port))
    runners = [cocotb.start_soon(item.run()) for item in traffic]

    # Keep a fixed number of reads in flight until every read has been issued
    tasks = []
    issued = 0
    while issued < FLIGHT_READS:
        tasks = [task for task in tasks if not task.done()]
        while len(tasks) < IN_FLIGHT and issued < FLIGHT_READS:
            tasks.append(bench.reads.read(**flight_read(rng, rng.choice(FLIGHT_PORTS))))
            issued += 1
            if issued % 200 == 0:
                log.info("%d of %d reads issued at cycle %d", issued, FLIGHT_READS, env.cycle)
        await ClockCycles(dut.clk, 4)
    await Combine(*tasks)
    for item in traffic:
        item.running = False
    for runner in runners:
        await runner
    for port in FLIGHT_PORTS:
        await bench.reads.rx[port].wait_idle()
    await ClockCycles(dut.clk, 400)

    for port, (gap, item) in enumerate(zip(gaps, traffic)):
        log.info("port %d: idle cycles before TLP starts %s, other TLPs %s", port,
                 {idle: count for idle, count in enumerate(gap.counts)}, item.counts)
        item.check()
        status = await env.reg_read("ERR_STATUS", port)
        expected = sum(1 << code for code in item.codes)
        bench.check(status == expected, f"port {port}: ERR_STATUS {status:#06x}, expected {expected:#06x} from the "
                                        f"messages alone")
        in_use = (await env.reg_read_fields("TAG_STATUS", port))["IN_USE"]
        bench.check(in_use == 0, f"port {port}: TAG_STATUS {in_use} after every read was answered")

    # Check that the CplDs ran from 1 DW to a whole segment
    lengths = [completion.length for port in FLIGHT_PORTS for request in env.devices[port].requests
               for completion in request.completions]
    log.info("%d CplDs of %d to %d DWs, %d of 1 DW and %d of a whole segment", len(lengths), min(lengths),
             max(lengths), lengths.count(1), lengths.count(SEGMENT_BYTES // 4))
    bench.check(lengths.count(1) and lengths.count(SEGMENT_BYTES // 4),
                "the CplDs did not run from 1 DW to a whole segment")
    await bench.finish()


# A CplD ended short just ahead of a good CplD of another read at the same segment offsets
SHORT_SHAPES = (
    ((SEGMENT_BYTES,), 0),
    ((128, 128), 0),
    ((128, 128), 1),
    ((64, 128, 64), 1),
)
SHORT_STARTS = (0, 4)
GOOD_STARTS = ("dense", 0)
SHORT_REST_GAP = 30


def short_cuts(rng, dws, start):
    """Payload DWs received before the early end: just past the first beat, two at random and one short."""
    least = DW_PER_BLOCK - start - CPL_HEADER_DWS + 1
    return sorted({least, rng.randint(least, dws - 1), rng.randint(least, dws - 1), dws - 1})


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_short_cpld_before_good(dut):
    bench = Bench(dut)
    await bench.start()
    env = bench.env
    rng = bench.rng
    port = 0
    await env.reg_write("ERR_TRIGGER", TRIGGER_NO_MALFORMED, port)
    await clear_errors(env, port)
    case = 0
    for lengths, cut_index in SHORT_SHAPES:
        for short_start in SHORT_STARTS:
            cut_dws = lengths[cut_index] // 4
            for cut in short_cuts(rng, cut_dws, short_start):
                for good_start in GOOD_STARTS:
                    shape = "+".join(str(length) for length in lengths)
                    low = sum(lengths[:cut_index])
                    high = low + lengths[cut_index]
                    label = (f"case {case} (CplDs of {shape} bytes, CplD {cut_index} ended after {cut} of {cut_dws} "
                             f"payload DWs at start DW{short_start}, good CplD of bytes {low:#x} to {high - 1:#x} "
                             f"start {good_start}")
                    case += 1
                    # Let the other read run on past the cut CplD's bytes at times, in a second CplD
                    good_end = high
                    if high < SEGMENT_BYTES and rng.random() < 0.5:
                        good_end = rng.randrange(high + 4, SEGMENT_BYTES + 1, 4)
                    label += f", other read to {good_end - 1:#x})"
                    pairs = await bench.issue(port, [(0, SEGMENT_BYTES, 4, 5), (low, good_end - low, 5, 2)])
                    (task, request), (good_task, good_request) = pairs
                    ends = [sum(lengths[:index + 1]) for index in range(len(lengths))]
                    bench.completions(port, request, [request.tlp.address + offset for offset in ends])
                    good_ends = sorted({high, good_end})
                    bench.completions(port, good_request, [good_request.tlp.address - low + end for end in good_ends])
                    request.answer.short = {cut_index: cut}

                    # Send the CplDs ahead of the cut one, the cut one and the good one back to back
                    for index in range(cut_index):
                        bench.send(port, request, index, 0)
                    bench.send(port, request, cut_index, short_start)
                    bench.send(port, good_request, 0, good_start)
                    await bench.reads.rx[port].wait_idle()
                    if cut_index < len(lengths) - 1 or len(good_ends) > 1:
                        await ClockCycles(dut.clk, SHORT_REST_GAP)
                    for index in range(cut_index + 1, len(lengths)):
                        bench.send(port, request, index, "dense")
                    for index in range(1, len(good_ends)):
                        bench.send(port, good_request, index, "dense")
                    await bench.wait_reads([task, good_task], label)
                    await check_short_case(bench, label, task, good_task)
    await env.reg_write("ERR_TRIGGER", REGS.const("PORT_ERR_TRIGGER_RESET"), port)
    await bench.finish()


async def check_short_case(bench, label, task, good_task):
    env = bench.env
    port = 0

    # Expect the error response with zero data on every beat of the cut read, and the other read exact
    beats = bench.beats.take(4)
    responses = [RESPONSE_NAMES[response] for _, _, response, _ in beats]
    bench.check(beats and all(response == SLVERR for _, _, response, _ in beats),
                f"{label}: the read with the cut CplD answered {responses}, expected SLVERR on every beat")
    carrying = [index for index, (_, data, response, _) in enumerate(beats) if response == SLVERR and data]
    bench.check(not carrying, f"{label}: SLVERR beats {carrying} of the cut read carry data")
    good_beats = bench.beats.take(5)
    bench.check(good_task.result().resp == OKAY and all(response == OKAY for _, _, response, _ in good_beats),
                f"{label}: the good read answered {[RESPONSE_NAMES[response] for _, _, response, _ in good_beats]}")

    # Expect the malformed error alone, and the port still open
    status = await env.reg_read("ERR_STATUS", port)
    bench.check(status == 1 << ERR_MALFORMED, f"{label}: ERR_STATUS {status:#06x}, expected "
                                              f"{1 << ERR_MALFORMED:#06x}")
    if status:
        await env.reg_write("ERR_STATUS", status, port)
    contained = (await env.reg_read_fields("CONTAIN_STATUS", port))["CONTAINED"]
    bench.check(not contained, f"{label}: port contained with the malformed error masked from the trigger")
