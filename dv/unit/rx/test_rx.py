"""Unit tests for the inbound path around a link down, a full NP queue and a short CplD."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from odr_inbound_model import InboundModel, axi_read_beats, completion_boundary, dma_completions
from odr_rx_driver import RxPacker, dws_to_tlp, stream_nonposted, tlp_to_dws

ERR_MALFORMED = 0
REQUESTER_ID = 0x0100
MPS_256 = 1
DW_PER_BEAT = 8
BEAT_BYTES = 32
RX_NP_DEPTH = 32


def make_mwr(rng, address, length):
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_WRITE_64 if address >> 32 else TlpType.MEM_WRITE
    tlp.requester_id = PcieId.from_int(0x0200)
    tlp.address = address
    tlp.length = length
    tlp.first_be = 0xF
    tlp.last_be = 0 if length == 1 else 0xF
    tlp.data = bytearray(rng.randbytes(4 * length))
    return tlp


def make_mrd(address, tag, digest=False):
    """Return a 1-DW MRd, with a 4-DW header above 4 GB and a digest when asked."""
    tlp = Tlp()
    tlp.fmt_type = TlpType.MEM_READ_64 if address >> 32 else TlpType.MEM_READ
    tlp.requester_id = PcieId.from_int(0x0200)
    tlp.tag = tag
    tlp.address = address
    tlp.length = 1
    tlp.first_be = 0xF
    tlp.last_be = 0
    tlp.td = digest
    return tlp


def make_cpld(rng, tag, length, lower_address=0):
    tlp = Tlp()
    tlp.fmt_type = TlpType.CPL_DATA
    tlp.completer_id = PcieId.from_int(0x0200)
    tlp.requester_id = PcieId.from_int(REQUESTER_ID)
    tlp.tag = tag
    tlp.lower_address = lower_address
    tlp.length = length
    tlp.byte_count = 4 * length
    tlp.data = bytearray(rng.randbytes(4 * length))
    return tlp


def pack(rng, tlps, start=0):
    """Return the receive beats of a list of TLPs, each starting at start."""
    packer = RxPacker(rng)
    for tlp in tlps:
        dws = tlp_to_dws(tlp)
        packer.add(dws, start, stream_nonposted(dws))
    packer.flush()
    return list(packer.beats)


class RxBench:
    """Drives tb_rx cycle by cycle, models the port's containment and a DMA slave."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.beats = deque()
        self.beats_taken = 0
        self.link = 1
        self.link_q = 0
        self.contained = 0
        self.release_at = None
        self.wready = 1
        self.cplin_ready = 1
        self.arready = 1
        self.b_hold = False
        self.aws = deque()
        self.b_owed = 0
        self.b_cycles = []
        self.ars = []
        self.r_beats = deque()
        self.releases = 0
        self.release_cycles = []
        self.fall_cycle = None
        self.takes_while_down = 0
        self.memory = {}
        self.cplin = []
        self.detects = []
        self.reports = []
        self.report_headers = []
        self.held_at_fall = None
        self.cut_paths = set()
        self.np_starts = []
        self.low_cycles = []
        self.down_plan = None
        self.aw_log = []
        self.w_errors = []
        self.contained_q = 0
        self.first_contained = []
        self.trigger_plan = None
        self.trigger_cycle = None
        self.cpl_dws = []
        self.cpl_tlps = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        settings = {
            "link_up": 0, "contained": 0, "release_pulse": 0, "mps": MPS_256,
            "requester_id": REQUESTER_ID, "rx_valid": 0, "rx_data": 0, "rx_sop": 0,
            "rx_sop_pos": 0, "rx_eop": 0, "rx_eop_dw": 0, "awready": 1, "wready": 1,
            "bvalid": 0, "cplin_ready": 1, "look_waiting": 3, "arready": 1, "rvalid": 0,
            "rdata": 0, "rlast": 0,
        }
        for name, value in settings.items():
            getattr(dut, name).value = value
        dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.link_up.value = 1
        cocotb.start_soon(self.run())
        await self.wait(2)

    async def wait(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return True
            await RisingEdge(self.dut.clk)
        self.dut._log.error("cycle %d: timed out waiting for %s", self.cycle, what)
        return False

    def send(self, beats):
        self.beats.extend(beats)

    def link_down(self):
        self.link = 0

    def link_up(self):
        self.link = 1

    def release(self):
        self.release_at = self.cycle + 1

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.sample()
            self.drive()

    def sample(self):
        """Record what the block did in the cycle that just ended."""
        dut = self.dut
        if not int(dut.link_up.value):
            self.low_cycles.append(self.cycle - 1)

        # Note what the write engine holds in the first contained cycle
        contained = int(dut.contained.value)
        if contained and not self.contained_q:
            dma = dut.u_rx.u_dma
            self.first_contained.append(dict(cycle=self.cycle - 1, new_go=int(dma.new_go.value),
                                             write_open=int(dma.write_open.value),
                                             write_beats=int(dma.write_beats.value)))
        self.contained_q = contained
        if dut.rx_valid.value and dut.rx_ready.value:
            beat = self.beats.popleft()
            self.beats_taken += 1
            if beat.sop and beat.np_start:
                self.np_starts.append((self.cycle - 1, int(dut.link_up.value)))
            if self.trigger_plan is not None and self.beats_taken == self.trigger_plan[0]:
                self.trigger_cycle = self.cycle + self.trigger_plan[1]
        self.follow_trigger()
        detect = int(dut.rx_detect.value)
        if detect:
            self.detects.append((self.cycle - 1, detect))
        report = int(dut.err_evt.value)
        if report:
            self.reports.append((self.cycle - 1, report))
            if dut.err_hdr_valid.value:
                self.report_headers.append(int(dut.err_hdr.value))

        # Model the containment unit, which contains from the cycle after a link fall
        fall = self.link_q and not int(dut.link_up.value)
        self.link_q = int(dut.link_up.value)
        if dut.release_pulse.value:
            self.contained = 0
        if fall:
            self.contained = 1
            self.held_at_fall = int(dut.u_rx.in_valid.value)
            self.fall_cycle = self.cycle - 1
        if not int(dut.link_up.value) and dut.u_rx.in_valid.value and dut.u_rx.in_ready.value:
            self.takes_while_down += 1

        # Note how the cut reached the parser, on a beat or with none waiting
        if int(dut.u_rx.parse_cut.value):
            self.cut_paths.add("beat" if int(dut.u_rx.in_valid.value) else "direct")

        # Record the DMA writes, placing each W beat at its burst's address
        if dut.awvalid.value and dut.awready.value:
            self.aws.append([int(dut.awaddr.value), int(dut.awlen.value) + 1, 0])
            self.aw_log.append((int(dut.awaddr.value), int(dut.awlen.value) + 1))
        if dut.wvalid.value and dut.wready.value:
            burst = self.aws[0] if self.aws else None
            if burst is None:
                dut._log.error("cycle %d: W beat before its AW", self.cycle)
            else:
                data = int(dut.wdata.value)
                strb = int(dut.wstrb.value)
                base = (burst[0] & ~(BEAT_BYTES - 1)) + BEAT_BYTES * burst[2]
                for byte in range(BEAT_BYTES):
                    if strb >> byte & 1:
                        self.memory[base + byte] = data >> (8 * byte) & 0xFF
                burst[2] += 1
                if int(dut.wlast.value) != int(burst[2] == burst[1]):
                    self.w_errors.append((self.cycle - 1, burst[0], burst[2], int(dut.wlast.value)))
                if dut.wlast.value:
                    self.aws.popleft()
                    self.b_owed += 1
        if dut.bvalid.value and dut.bready.value:
            self.b_owed -= 1
            self.b_cycles.append(self.cycle - 1)

        # Answer each AR with its beats of read data, in order
        if dut.arvalid.value and dut.arready.value:
            length = int(dut.arlen.value) + 1
            self.ars.append((self.cycle - 1, int(dut.araddr.value), length))
            self.r_beats.extend((beat == length - 1, self.rng.getrandbits(8 * BEAT_BYTES))
                                for beat in range(length))
        if dut.rvalid.value and dut.rready.value:
            self.r_beats.popleft()
        if dut.rx_np_release.value:
            self.releases += 1
            self.release_cycles.append(self.cycle - 1)

        # Collect the DWs of every outbound completion, which is always taken
        if dut.cpl_valid.value:
            data = int(dut.cpl_data.value)
            dws = [data >> (32 * lane) & 0xFFFFFFFF for lane in range(DW_PER_BEAT)]
            if dut.cpl_sop.value:
                self.cpl_dws = []
            if dut.cpl_eop.value:
                self.cpl_dws += dws[:int(dut.cpl_eop_dw.value) + 1]
                self.cpl_tlps.append(self.cpl_dws)
            else:
                self.cpl_dws += dws

        if dut.cplin_valid.value and dut.cplin_ready.value:
            self.cplin.append(dict(cycle=self.cycle - 1, sop=int(dut.cplin_sop.value),
                                   eop=int(dut.cplin_eop.value), tag=int(dut.cplin_tag.value),
                                   length=int(dut.cplin_length.value),
                                   dw_en=int(dut.cplin_dw_en.value),
                                   data=int(dut.cplin_data.value)))

    def plan_link_down(self, after_starts, cycles):
        """Drop link_up for some cycles from the cycle after the given count of NP starts is taken."""
        self.down_plan = [len(self.np_starts) + after_starts, cycles]

    def follow_plan(self):
        if self.down_plan is None:
            return
        starts, cycles = self.down_plan
        if len(self.np_starts) < starts:
            return
        if cycles == 0:
            self.link = 1
            self.down_plan = None
            return
        self.link = 0
        self.down_plan[1] -= 1

    def plan_trigger(self, beat, delay, software):
        """Trigger delay cycles after the cycle that follows the take of the given beat still to be sent.

        A link down drops link_up in the trigger cycle and the beats not yet taken with it. A software
        trigger contains the port from the next cycle, as a CONTAIN_CTRL write does.
        """
        self.trigger_plan = [self.beats_taken + len(self.beats) + beat + 1, delay, software]
        self.trigger_cycle = None

    def trigger_next(self, software):
        self.trigger_plan = [None, 0, software]
        self.trigger_cycle = self.cycle + 1

    def follow_trigger(self):
        if self.trigger_plan is None or self.trigger_cycle is None:
            return
        software = self.trigger_plan[2]
        if not software and self.cycle == self.trigger_cycle:
            self.link = 0
            self.beats.clear()
            self.trigger_plan = None
        elif software and self.cycle == self.trigger_cycle + 1:
            self.contained = 1
            self.trigger_plan = None

    def drive(self):
        dut = self.dut
        self.follow_plan()
        dut.link_up.value = self.link
        dut.contained.value = self.contained
        dut.release_pulse.value = int(self.release_at == self.cycle)
        dut.wready.value = self.wready
        dut.cplin_ready.value = self.cplin_ready
        dut.bvalid.value = int(self.b_owed > 0 and not self.b_hold)
        dut.arready.value = self.arready
        dut.rvalid.value = int(bool(self.r_beats))
        if self.r_beats:
            dut.rlast.value = int(self.r_beats[0][0])
            dut.rdata.value = self.r_beats[0][1]
        else:
            dut.rlast.value = 0
        if self.beats:
            beat = self.beats[0]
            dut.rx_valid.value = 1
            dut.rx_data.value = beat.data
            dut.rx_sop.value = int(beat.sop)
            dut.rx_sop_pos.value = beat.sop_pos
            dut.rx_eop.value = int(beat.eop)
            dut.rx_eop_dw.value = beat.eop_dw
        else:
            dut.rx_valid.value = 0
            dut.rx_sop.value = 0
            dut.rx_eop.value = 0

    def written(self, address, length):
        return bytes(self.memory.get(address + index, 0) for index in range(length)), \
            all(address + index in self.memory for index in range(length))

    async def recover(self):
        """Bring the link up, wait for the port to drain and release it."""
        await self.wait(10)
        self.link_up()
        await self.wait(4)
        if not await self.wait_for(lambda: int(self.dut.rx_idle.value), 400, "rx_idle"):
            return False
        self.release()
        await self.wait(4)
        return True


def check(dut, condition, message):
    if condition:
        dut._log.info("pass: %s", message)
    else:
        dut._log.error("fail: %s", message)
    return bool(condition)


async def check_write(bench, tlp, what):
    """Wait for an MWr's bytes to reach the DMA slave and compare them with its payload."""
    dut = bench.dut
    length = 4 * tlp.length
    await bench.wait_for(lambda: bench.written(tlp.address, length)[1], 400, what)
    data, complete = bench.written(tlp.address, length)
    ok = check(dut, complete, f"{what}: every byte written")
    return check(dut, data == bytes(tlp.data), f"{what}: bytes match the TLP payload") and ok


def malformed(events):
    return [cycle for cycle, codes in events if codes >> ERR_MALFORMED & 1]


async def cut_and_follow(bench, cut, cut_beats, follow, hold_w=False):
    """Cut a TLP after some beats with a link down, recover and send one ordinary TLP."""
    dut = bench.dut
    beats = pack(bench.rng, [cut])
    dut._log.info("cycle %d: sending %d of the cut TLP's %d beats", bench.cycle, cut_beats,
                  len(beats))
    if hold_w:
        bench.wready = 0
    bench.send(beats[:cut_beats])
    if hold_w:
        await bench.wait(30)
    else:
        await bench.wait_for(lambda: bench.beats_taken >= cut_beats, 200, "the cut TLP's beats")
    await bench.wait(1)

    # Drop the link, and with it the beats the link layer still held
    bench.link_down()
    left = len(bench.beats)
    bench.beats.clear()
    await bench.wait(2)
    dut._log.info("cycle %d: link_up low, %d beats taken, %d not sent, receive register %s",
                  bench.cycle, bench.beats_taken, left,
                  "holding beats" if bench.held_at_fall else "empty")
    ok = check(dut, bench.held_at_fall == int(hold_w),
               "receive register " + ("holds" if hold_w else "empty of") + " beats at the fall")

    # Send the next TLP as soon as the link is back, while earlier beats may still wait
    await bench.wait(8)
    bench.link_up()
    await bench.wait(2)
    early = make_mwr(bench.rng, 0x20000, 4)
    bench.send(pack(bench.rng, [early]))
    await bench.wait(6)
    bench.wready = 1
    ok = await bench.wait_for(lambda: not bench.beats, 200, "the TLP sent in containment") and ok
    if not await bench.wait_for(lambda: int(dut.rx_idle.value), 400, "rx_idle"):
        return False
    dut._log.info("cycle %d: releasing the port", bench.cycle)
    bench.release()
    await bench.wait(4)

    bench.send(pack(bench.rng, [follow]))
    ok = await check_write(bench, follow, "first MWr after the release") and ok
    await bench.wait(10)
    ok = check(dut, not malformed(bench.detects),
               f"no malformed TLP detected, detections {bench.detects}") and ok
    ok = check(dut, not malformed(bench.reports),
               f"no malformed TLP reported, reports {bench.reports}") and ok
    ok = check(dut, not any(0x20000 <= address < 0x20010 for address in bench.memory),
               "the MWr received in containment was not written") and ok
    path = "beat" if hold_w else "direct"
    ok = check(dut, path in bench.cut_paths,
               f"the cut reached the parser {path}, paths {sorted(bench.cut_paths)}") and ok
    return ok


@cocotb.test()
async def test_cut_write_then_start(dut):
    """A 64-DW MWr cut after 3 beats raises no error, and the next start is ordinary."""
    bench = RxBench(dut)
    await bench.start()
    cut = make_mwr(bench.rng, 0x10000, 64)
    follow = make_mwr(bench.rng, 0x30000, 12)
    assert await cut_and_follow(bench, cut, 3, follow)


@cocotb.test()
async def test_cut_write_behind_held_beats(dut):
    """The cut reaches the parser behind beats still held in the receive register."""
    bench = RxBench(dut)
    await bench.start()
    cut = make_mwr(bench.rng, 0x10000, 64)
    follow = make_mwr(bench.rng, 0x30000, 12)
    assert await cut_and_follow(bench, cut, 8, follow, hold_w=True)


@cocotb.test()
async def test_cut_at_dw4_start(dut):
    """A TLP that starts at DW4 and is cut in its second beat raises no error."""
    bench = RxBench(dut)
    await bench.start()
    dws = tlp_to_dws(make_mwr(bench.rng, 0x10000, 30))
    packer = RxPacker(bench.rng)
    packer.add(dws, 4)
    packer.flush()
    beats = list(packer.beats)
    bench.send(beats[:2])
    await bench.wait_for(lambda: bench.beats_taken >= 2, 200, "the cut TLP's beats")
    bench.link_down()
    ok = await bench.recover()

    # Start the next TLP at DW4 of a beat whose low half belongs to no TLP
    follow = make_mwr(bench.rng, 0x30000, 8)
    packer = RxPacker(bench.rng)
    packer.add(tlp_to_dws(follow), 4)
    packer.flush()
    bench.send(list(packer.beats))
    ok = await check_write(bench, follow, "MWr at DW4 after the release") and ok
    await bench.wait(10)
    ok = check(dut, not bench.detects and not bench.reports,
               f"no error detected or reported, {bench.detects} {bench.reports}") and ok
    assert ok


@cocotb.test()
async def test_cut_completion_judged_with_zero_data(dut):
    """A CplD cut after its first beat still reaches the tracker whole, with no data enabled."""
    bench = RxBench(dut)
    await bench.start()
    length = 16
    cpld = make_cpld(bench.rng, tag=5, length=length)
    beats = pack(bench.rng, [cpld])
    bench.send(beats[:1])
    await bench.wait_for(lambda: bench.beats_taken >= 1, 200, "the CplD's first beat")
    bench.link_down()
    fall = bench.cycle
    ok = await bench.wait_for(lambda: any(beat["eop"] for beat in bench.cplin), 200,
                              "the cut CplD's last beat at the tracker")

    # Payload DWs on address lanes from the lower address, eight to a beat
    expected_beats = (cpld.lower_address // 4 % DW_PER_BEAT + length + DW_PER_BEAT - 1) // DW_PER_BEAT
    seen = bench.cplin
    dut._log.info("cut CplD at the tracker: %s", seen)
    ok = check(dut, len(seen) == expected_beats, f"{len(seen)} beats, expected {expected_beats}") and ok
    ok = check(dut, seen and seen[0]["sop"] and seen[0]["tag"] == 5 and seen[0]["length"] == length,
               "the first beat carries the CplD's header") and ok
    ok = check(dut, seen and seen[-1]["eop"] and not any(beat["eop"] for beat in seen[:-1]),
               "only the last beat ends it") and ok
    ok = check(dut, all(beat["dw_en"] == 0 for beat in seen if beat["cycle"] > fall),
               "no DW enabled in a beat after the link down") and ok

    # The next CplD after the release is an ordinary start
    ok = await bench.recover() and ok
    count = len(bench.cplin)
    second = make_cpld(bench.rng, tag=6, length=4)
    bench.send(pack(bench.rng, [second]))
    ok = await bench.wait_for(lambda: len(bench.cplin) > count, 200, "the second CplD") and ok
    await bench.wait(10)
    later = bench.cplin[count:]
    ok = check(dut, len(later) == 1 and later[0]["sop"] and later[0]["eop"] and later[0]["tag"] == 6
               and later[0]["dw_en"] == 0x0F, f"second CplD delivered whole, {later}") and ok
    ok = check(dut, not bench.detects and not bench.reports,
               f"no error detected or reported, {bench.detects} {bench.reports}") and ok
    assert ok


# Bound on the cycles from the trigger, or from the end of back-pressure, to rx_idle
DRAIN_LIMIT = 32

# First lanes of the two TLPs. A first TLP on lane 2 still owes two W beats at the shared beat, and a
# second TLP on lane 7 has a payload DW in it.
LANE_PAIRS = ((0, 0), (0, 7), (2, 0), (2, 7))


def make_shared_tlp(rng, kind, address, lane, byte_count):
    """Return a 32-DW MWr, or a CplD of a 256-byte read, whose payload starts on address lane lane."""
    if kind == "MWr":
        return make_mwr(rng, address + 4 * lane, 32)
    tlp = make_cpld(rng, tag=8, length=32, lower_address=(256 - byte_count + 4 * lane) & 0x7F)
    tlp.byte_count = byte_count
    return tlp


def make_filler(rng, kind, address, tag):
    if kind == "MWr":
        return make_mwr(rng, address, 16)
    return make_cpld(rng, tag=tag, length=16)


def completions(beats):
    """Group the beats at the tracker into (tag, Length, beats) per completion."""
    seen = []
    for beat in beats:
        if beat["sop"]:
            seen.append([beat["tag"], beat["length"], []])
        if seen:
            seen[-1][2].append(beat)
    return seen


def tracker_beats(tlp):
    return (tlp.lower_address // 4 % DW_PER_BEAT + tlp.length + DW_PER_BEAT - 1) // DW_PER_BEAT


async def hold_at_shared_beat(bench, path):
    """Let the held path take one beat at a time until the shared beat waits at the write engine."""
    dma = bench.dut.u_rx.u_dma
    for _ in range(80):
        await bench.wait(2)
        if int(dma.new_go.value) and int(dma.write_open.value) and int(dma.write_beats.value) \
                and not int(dma.in_ready.value):
            return True
        setattr(bench, path, 1)
        await bench.wait(1)
        setattr(bench, path, 0)
    return False


async def shared_round(bench, kinds, software, held, lanes, delay, base):
    """Trigger with the shared beat of two TLPs on its way to the write engine, then release.

    The first TLP ends at DW2 of its fifth beat and the second starts at DW4 of it. Without back-pressure
    the trigger comes delay cycles after the cycle that follows the shared beat's take. With back-pressure
    on the first TLP's path the shared beat waits at the write engine when the trigger comes.
    """
    dut = bench.dut
    model = InboundModel(mps_code=MPS_256)
    label = (f"{kinds[0]} then {kinds[1]}, {'software trigger' if software else 'link down'}, "
             f"lanes {lanes}, " + (f"{kinds[0]} path held" if held else f"trigger delay {delay}"))
    dut._log.info("cycle %d: round %s", bench.cycle, label)

    # Pack the pair so that they share a beat, behind fillers that back the held path up
    first = make_shared_tlp(bench.rng, kinds[0], base, lanes[0], 256)
    second = make_shared_tlp(bench.rng, kinds[1], base + 0x400, lanes[1], 128)
    fillers = [make_filler(bench.rng, kinds[0], base + 0x800 + 0x100 * index, 20 + index)
               for index in range(2)] if held else []
    packer = RxPacker(bench.rng)
    for tlp in fillers:
        packer.add(tlp_to_dws(tlp), 0)
        packer.flush()
    packer.add(tlp_to_dws(first), 0)
    packer.add(tlp_to_dws(second), 4)
    packer.flush()
    beats = list(packer.beats)
    starts = [index for index, beat in enumerate(beats) if beat.sop]
    shared = starts[-1]
    ok = check(dut, beats[shared].sop_pos == 1 and beats[shared].eop and beats[shared].eop_dw == 2 and
               shared == starts[-2] + 4,
               f"{label}: the first TLP ends at DW2 of its fifth beat, where the second starts at DW4")

    # Send the TLPs and trigger as the shared beat reaches the write engine
    aws = len(bench.aw_log)
    cplin = len(bench.cplin)
    w_errors = len(bench.w_errors)
    reports = len(bench.first_contained)
    path = "wready" if kinds[0] == "MWr" else "cplin_ready"
    if held:
        setattr(bench, path, 0)
        bench.send(beats)
        ok = check(dut, await hold_at_shared_beat(bench, path),
                   f"{label}: the shared beat waits at the write engine") and ok
        bench.trigger_next(software)
        await bench.wait(2)
        trigger = bench.trigger_cycle
        await bench.wait(10)
        setattr(bench, path, 1)
        start = bench.cycle
    else:
        bench.plan_trigger(shared, delay, software)
        bench.send(beats)
        ok = await bench.wait_for(lambda: bench.trigger_plan is None, 200, f"{label}: the trigger") and ok
        trigger = bench.trigger_cycle
        start = trigger

    # Wait for the port to drain
    drained = await bench.wait_for(lambda: int(dut.rx_idle.value), 2 * DRAIN_LIMIT, f"{label}: rx_idle")
    cycles = bench.cycle - start
    ok = check(dut, drained and cycles <= DRAIN_LIMIT,
               f"{label}: rx_idle {cycles} cycles after the trigger or the end of back-pressure") and ok
    held_state = bench.first_contained[reports] if len(bench.first_contained) > reports else {}
    reached = bool(held_state.get("new_go") and held_state.get("write_open") and held_state.get("write_beats"))
    dut._log.info("%s: trigger at %d, first contained cycle %s, shared beat there with beats owed: %s",
                  label, trigger, held_state, reached)

    # Check every burst against its AW and the writes against the model
    ok = check(dut, len(bench.w_errors) == w_errors,
               f"{label}: WLAST on exactly the last beat of every burst, {bench.w_errors[w_errors:]}") and ok
    writes = [tlp for tlp in fillers + [first, second] if tlp.fmt_type == TlpType.MEM_WRITE]
    expected = [(write.addr, write.awlen + 1) for write in (model.axi_write(tlp) for tlp in writes)]
    ok = check(dut, bench.aw_log[aws:] == expected,
               f"{label}: AWs {bench.aw_log[aws:]}, expected {expected}") and ok
    for tlp in writes:
        wrong = [index for index in range(4 * tlp.length)
                 if tlp.address + index in bench.memory and bench.memory[tlp.address + index] != tlp.data[index]]
        ok = check(dut, not wrong, f"{label}: written bytes of the MWr at {tlp.address:#x} match its payload") \
            and ok
    if reached:
        tails = [tlp for tlp in (first, second) if tlp.fmt_type == TlpType.MEM_WRITE]
        for tlp in tails:
            owed = range(4 * tlp.length - (12 if tlp is first else 4 * tlp.length), 4 * tlp.length)
            ok = check(dut, not any(tlp.address + index in bench.memory for index in owed),
                       f"{label}: no byte of the MWr at {tlp.address:#x} written from the shared beat on") \
                and ok

    # Check that every completion reaches the tracker whole
    cplds = [tlp for tlp in fillers + [first, second] if tlp.fmt_type == TlpType.CPL_DATA]
    seen = completions(bench.cplin[cplin:])
    shape = [(tag, length, len(group)) for tag, length, group in seen]
    whole = check(dut, shape == [(tlp.tag, tlp.length, tracker_beats(tlp)) for tlp in cplds],
                  f"{label}: completions at the tracker as (tag, Length, beats) {shape}")
    ok = check(dut, all(group[-1]["eop"] and not any(beat["eop"] for beat in group[:-1]) for _, _, group in seen),
               f"{label}: only the last beat of each completion ends it") and whole and ok
    if reached and whole:
        zeroed = []
        if first.fmt_type == TlpType.CPL_DATA:
            zeroed += seen[cplds.index(first)][2][-1:]
        if second.fmt_type == TlpType.CPL_DATA:
            zeroed += seen[-1][2]
        ok = check(dut, all(beat["dw_en"] == 0 for beat in zeroed),
                   f"{label}: no DW enabled in a completion beat from the shared beat on") and ok

    # Release the port
    bench.link_up()
    await bench.wait(4)
    bench.release()
    await bench.wait(4)
    return ok, reached


async def check_after_release(bench, base):
    """Send an MWr and a CplD after a release, and check that both are delivered whole."""
    dut = bench.dut
    write = make_mwr(bench.rng, base, 12)
    count = len(bench.cplin)
    cpld = make_cpld(bench.rng, tag=12, length=4)
    bench.send(pack(bench.rng, [write, cpld]))
    ok = await check_write(bench, write, "MWr after the last release")
    ok = await bench.wait_for(lambda: len(bench.cplin) > count, 200, "the CplD after the last release") and ok
    await bench.wait(10)
    later = bench.cplin[count:]
    return check(dut, len(later) == 1 and later[0]["sop"] and later[0]["eop"] and later[0]["tag"] == 12
                 and later[0]["dw_en"] == 0x0F, f"CplD after the last release delivered whole, {later}") and ok


async def shared_beat_at_trigger(dut, kinds):
    """Two TLPs sharing a beat meet a trigger on their way to the write engine, and the port drains."""
    bench = RxBench(dut)
    await bench.start()
    ok = True
    reached = set()
    base = 0x100000
    for software in (False, True):
        for lanes in LANE_PAIRS:
            for held, delay in ((False, 0), (False, 1), (False, 2), (True, None)):
                good, hit = await shared_round(bench, kinds, software, held, lanes, delay, base)
                ok = good and ok
                if hit:
                    reached.add((software, lanes, held))
                base += 0x1000

    # Check that each trigger, lane pair and back-pressure met the shared beat in the first contained cycle
    wanted = [(software, lanes, held) for software in (False, True) for lanes in LANE_PAIRS
              for held in (False, True)]
    missed = [key for key in wanted if key not in reached]
    ok = check(dut, not missed, f"the shared beat met the first contained cycle in every set, missed {missed}") \
        and ok
    ok = check(dut, not malformed(bench.detects), f"no malformed TLP detected, {bench.detects}") and ok
    ok = await check_after_release(bench, base) and ok
    assert ok


@cocotb.test()
async def test_shared_beat_cpld_then_cpld(dut):
    """A CplD ending in the beat where the next CplD starts meets the first contained cycle."""
    await shared_beat_at_trigger(dut, ("CplD", "CplD"))


@cocotb.test()
async def test_shared_beat_mwr_then_mwr(dut):
    """An MWr ending in the beat where the next MWr starts meets the first contained cycle."""
    await shared_beat_at_trigger(dut, ("MWr", "MWr"))


@cocotb.test()
async def test_shared_beat_mwr_then_cpld(dut):
    """An MWr ending in the beat where a CplD starts meets the first contained cycle."""
    await shared_beat_at_trigger(dut, ("MWr", "CplD"))


@cocotb.test()
async def test_shared_beat_cpld_then_mwr(dut):
    """A CplD ending in the beat where an MWr starts meets the first contained cycle."""
    await shared_beat_at_trigger(dut, ("CplD", "MWr"))


def split_completions(beats):
    """Group tracker beats into completions, each from its sop beat to its eop beat."""
    groups = []
    for beat in beats:
        if beat["sop"]:
            groups.append([])
        groups[-1].append(beat)
    return groups


def check_lanes(dut, beats, tlp, received, what):
    """Compare a completion at the tracker with the first received payload DWs of its TLP.

    Payload DW n is on lane (lower_address[4:2] + n) mod 8 of beat (lower_address[4:2] + n) / 8, the
    beats are those of the header's Length, and only the lanes of received DWs are enabled.
    """
    first = tlp.lower_address // 4 % DW_PER_BEAT
    count = (first + tlp.length + DW_PER_BEAT - 1) // DW_PER_BEAT
    enables = [0] * count
    words = [0] * count
    for n in range(received):
        beat, lane = divmod(first + n, DW_PER_BEAT)
        enables[beat] |= 1 << lane
        words[beat] |= int.from_bytes(tlp.data[4 * n:4 * n + 4], "little") << (32 * lane)
    ok = check(dut, len(beats) == count, f"{what}: {len(beats)} beats, expected {count}")
    ok = check(dut, beats and beats[0]["tag"] == tlp.tag and beats[0]["length"] == tlp.length,
               f"{what}: header of tag {tlp.tag} and Length {tlp.length}") and ok
    ok = check(dut, beats and beats[-1]["eop"] and not any(beat["eop"] for beat in beats[:-1]),
               f"{what}: only the last beat ends it") and ok
    seen = [beat["dw_en"] for beat in beats]
    ok = check(dut, seen == enables, f"{what}: lane enables {seen}, expected {enables}") and ok
    for index, (beat, enable) in enumerate(zip(beats, enables)):
        mask = sum(0xFFFFFFFF << (32 * lane) for lane in range(DW_PER_BEAT) if enable >> lane & 1)
        ok = check(dut, beat["data"] & mask == words[index],
                   f"{what}: received DWs of beat {index} on their lanes") and ok
    return ok


@cocotb.test()
async def test_short_cpld_lanes(dut):
    """A CplD that ends before its Length is dropped in its start beat or handed on with its received lanes only."""
    bench = RxBench(dut)
    await bench.start()
    ok = True
    tag = 0
    for start in (0, 4):
        for received in list(range(5, 64, 8)) + [63]:
            tag += 1
            full = make_cpld(bench.rng, tag, 64)
            dws = tlp_to_dws(full)
            write = make_mwr(bench.rng, 0x10000 + 0x100 * tag, 32)
            what = f"CplD at DW{start} ending after {received} of 64 DWs"

            # Send the cut CplD, at once an MWr, then the whole CplD
            packer = RxPacker(bench.rng)
            packer.add(dws[:3 + received], start)
            packer.add(tlp_to_dws(write), start)
            packer.add(dws, start)
            packer.flush()
            beats_before = len(bench.cplin)
            reports_before = len(malformed(bench.reports))
            dut._log.info("cycle %d: sending a %s", bench.cycle, what)
            bench.send(list(packer.beats))
            ok = await check_write(bench, write, f"MWr behind the {what}") and ok
            dropped = start + 3 + received <= DW_PER_BEAT
            expected = 1 if dropped else 2
            ok = await bench.wait_for(
                lambda: sum(beat["eop"] for beat in bench.cplin[beats_before:]) >= expected, 400,
                f"{expected} completions at the tracker") and ok
            await bench.wait(10)

            # Expect the cut one whole in beats with only its received lanes, unless it ended in its
            # start beat, and the whole one after it
            groups = split_completions(bench.cplin[beats_before:])
            ok = check(dut, len(groups) == expected,
                       f"{what}: {len(groups)} completions at the tracker, expected {expected}") and ok
            if len(groups) == expected:
                if not dropped:
                    ok = check_lanes(dut, groups[0], full, received, what) and ok
                ok = check_lanes(dut, groups[-1], full, 64, f"whole CplD after the {what}") and ok
            reports = len(malformed(bench.reports)) - reports_before
            ok = check(dut, reports == 1, f"{what}: {reports} malformed reports, expected 1") and ok
    assert ok


def np_count(dut):
    return int(dut.u_rx.u_rd.u_queue.np_count.value)


async def check_fresh_request(bench, released, model=None):
    """Send one MRd after a release, and check that it gets one release more than released and its AXI read."""
    dut = bench.dut
    fresh = make_mrd(0x61000, tag=61)
    if model:
        model.expect(fresh)
    ars = len(bench.ars)
    bench.send(pack(bench.rng, [fresh]))
    ok = await bench.wait_for(lambda: bench.releases > released, 200, "the new request's release")
    await bench.wait(20)
    ok = check(dut, bench.releases == released + 1,
               f"{bench.releases - released} releases for one request") and ok
    reads = [(address, count) for _, address, count in bench.ars[ars:]]
    return check(dut, reads == axi_read_beats([fresh]), f"the new request is read, {reads}") and ok


async def fill_queue(bench, model, queued):
    """Send MRds until the NP queue holds queued of them, with the read channel held back.

    A request leaves the queue with a release when the read engine takes it, so the queue holds
    the requests sent less the releases, and the engine takes a few before its AR waits.
    """
    fill = []
    while model.np_requests - bench.releases < queued:
        base = len(fill)
        more = [make_mrd(0x40000 + 0x100 * (base + index), tag=base + index)
                for index in range(queued - model.np_requests + bench.releases)]
        for tlp in more:
            model.expect(tlp)
        fill += more
        bench.dut._log.info("cycle %d: sending %d MRds to fill the NP queue", bench.cycle, len(more))
        bench.send(pack(bench.rng, more))
        await bench.wait_for(lambda: not bench.beats, 400, "the filling MRds")
        await bench.wait(20)
    return fill


async def np_behind_write(dut, write_start, request_start, same_beat):
    """An MRd behind an MWr enters the last free NP queue entry and waits for the MWr's BRESP.

    The queue is first filled to one short of full with MRds that the read channel holds back.
    The MRd under test starts in the beat where the MWr ends, or in the next beat, and a further
    MRd and MWr follow it. Every expected count, address and order comes from the inbound model.
    """
    bench = RxBench(dut)
    await bench.start()
    model = InboundModel(mps_code=MPS_256)

    # Fill the NP queue to one entry short of full
    bench.arready = 0
    fill = await fill_queue(bench, model, RX_NP_DEPTH - 1)
    queued = model.np_requests - bench.releases
    dut._log.info("cycle %d: %d MRds sent, %d released, %d queued", bench.cycle, len(fill),
                  bench.releases, np_count(dut))
    ok = check(dut, np_count(dut) == queued, f"the NP queue holds {queued} requests")

    # Pack the MWr so that it ends in DW0 to DW3, then the MRd at its start position
    write = make_mwr(bench.rng, 0x50000, 8 if write_start == 0 else 3)
    request = make_mrd(0x1_0006_0000 if request_start == 4 else 0x60000, tag=40,
                       digest=request_start == 4)
    extra = make_mrd(0x60100, tag=41)
    trailing = [make_mwr(bench.rng, 0x70000 + 0x100 * index, 4) for index in range(3)]
    packer = RxPacker(bench.rng)
    packer.add(tlp_to_dws(write), write_start)
    if not same_beat:
        packer.flush()
    packer.add(tlp_to_dws(request), request_start)
    packer.add(tlp_to_dws(extra), 0)
    for tlp in trailing:
        packer.add(tlp_to_dws(tlp), 0)
    packer.flush()
    beats = list(packer.beats)
    starts = [index for index, beat in enumerate(beats) if beat.sop]
    request_beat = beats[starts[1]]
    write_end = next(index for index, beat in enumerate(beats) if beat.eop)
    ok = check(dut, request_beat.sop_pos == request_start // 4 and
               (write_end == starts[1]) == same_beat and beats[write_end].eop_dw <= 3,
               f"MRd at DW{request_start} " + ("in the MWr's last beat" if same_beat
                                                else "in the beat after the MWr")) and ok
    for tlp in [write, request, extra] + trailing:
        model.expect(tlp)

    # Hold the BRESP, and with it every read behind the MWr
    bench.b_hold = True
    bench.send(beats)
    await bench.wait(40)
    dut._log.info("cycle %d: %d beats not taken, %d NP requests queued", bench.cycle,
                  len(bench.beats), np_count(dut))
    ok = check(dut, np_count(dut) == RX_NP_DEPTH, "the MRd took the last queue entry") and ok
    ok = check(dut, bench.beats and not dut.rx_ready.value,
               "the stream waits behind the MRd that finds the queue full") and ok
    ok = check(dut, not any(bench.written(tlp.address, 4 * tlp.length)[1] for tlp in trailing),
               "no MWr behind the waiting MRd is written") and ok
    ok = check(dut, bench.releases == model.np_requests - RX_NP_DEPTH - 1,
               f"{bench.releases} releases, none since the queue filled") and ok

    # Let the reads go, and hold the reads behind the MWr until its BRESP
    bench.arready = 1
    reads = axi_read_beats(fill + [request, extra])
    ok = await bench.wait_for(lambda: len(bench.ars) >= len(fill), 400, "the reads ahead") and ok
    await bench.wait(40)
    early = [(address, count) for _, address, count in bench.ars]
    ok = check(dut, early == reads[:len(fill)],
               f"only the {len(fill)} reads ahead of the MWr issue before its BRESP") and ok
    ok = check(dut, np_count(dut) <= 2, f"{np_count(dut)} requests still queued") and ok
    bench.b_hold = False

    ok = await bench.wait_for(lambda: len(bench.ars) >= len(reads), 400, "the fenced reads") and ok
    for index, tlp in enumerate(trailing):
        ok = await check_write(bench, tlp, f"MWr {index} behind the waiting MRd") and ok
    ok = await check_write(bench, write, "MWr ahead of the MRd") and ok
    ok = await bench.wait_for(lambda: bench.releases >= model.np_requests, 400,
                              "a release for every NP request") and ok
    await bench.wait(20)
    seen = [(address, count) for _, address, count in bench.ars]
    ok = check(dut, seen == reads, "reads issue in request order, one for each MRd") and ok
    b_first = bench.b_cycles[0] if bench.b_cycles else None
    fenced = [cycle for cycle, _, _ in bench.ars[len(fill):]]
    ok = check(dut, b_first is not None and all(cycle > b_first for cycle in fenced),
               f"the reads behind the MWr issue after its BRESP in cycle {b_first}, at {fenced}") and ok
    ok = check(dut, bench.releases == model.np_requests,
               f"{bench.releases} releases for {model.np_requests} NP requests") and ok
    ok = check(dut, not bench.detects and not bench.reports,
               f"no error detected or reported, {bench.detects} {bench.reports}") and ok
    assert ok


@cocotb.test()
async def test_np_full_same_beat_dw0_write(dut):
    """An MRd at DW4 of the last beat of an MWr that started at DW0 takes the last entry."""
    await np_behind_write(dut, write_start=0, request_start=4, same_beat=True)


@cocotb.test()
async def test_np_full_same_beat_dw4_write(dut):
    """An MRd at DW4 of the last beat of an MWr that started at DW4 takes the last entry."""
    await np_behind_write(dut, write_start=4, request_start=4, same_beat=True)


@cocotb.test()
async def test_np_full_next_beat_dw0(dut):
    """An MRd at DW0 of the beat after an MWr takes the last entry."""
    await np_behind_write(dut, write_start=0, request_start=0, same_beat=False)


@cocotb.test()
async def test_np_full_next_beat_dw4(dut):
    """An MRd at DW4 of the beat after an MWr takes the last entry."""
    await np_behind_write(dut, write_start=4, request_start=4, same_beat=False)


@cocotb.test()
async def test_np_held_over_link_blip(dut):
    """An MRd held for a full queue across a one-cycle link down gives no release."""
    bench = RxBench(dut)
    await bench.start()
    model = InboundModel(mps_code=MPS_256)

    # Fill the NP queue, then send an MRd that must wait in the parser
    bench.arready = 0
    await fill_queue(bench, model, RX_NP_DEPTH)
    held = make_mrd(0x60000, tag=60)
    model.expect(held)
    bench.send(pack(bench.rng, [held]))
    await bench.wait(20)
    before = bench.releases
    ok = check(dut, np_count(dut) == RX_NP_DEPTH and model.np_requests - before == RX_NP_DEPTH + 1,
               f"{np_count(dut)} requests queued and one waiting, {before} released")

    # Drop the link for one cycle, so that containment frees the queue after it is back
    dut._log.info("cycle %d: link_up low for one cycle", bench.cycle)
    bench.arready = 1
    bench.link_down()
    await bench.wait(1)
    bench.link_up()
    ok = await bench.wait_for(lambda: np_count(dut) == 0 and int(dut.rx_idle.value), 400,
                              "the queue discarded in containment") and ok
    await bench.wait(10)
    ok = check(dut, bench.releases == before,
               f"no release for a request received before the link down, "
               f"{bench.releases - before} given") and ok
    bench.release()
    await bench.wait(4)

    # A request after the release gets its one release
    ok = await check_fresh_request(bench, before) and ok
    assert ok


@cocotb.test()
async def test_np_release_waits_for_discard(dut):
    """A release at the first idle cycle of containment follows every queued request's release."""
    bench = RxBench(dut)
    await bench.start()
    model = InboundModel(mps_code=MPS_256)

    # Fill the NP queue behind a held read channel
    bench.arready = 0
    await fill_queue(bench, model, RX_NP_DEPTH)
    ok = check(dut, np_count(dut) == RX_NP_DEPTH, f"{np_count(dut)} requests queued")

    # Contain the port, let the waiting AR go and release as soon as the port is idle
    dut._log.info("cycle %d: containing the port with %d releases owed", bench.cycle,
                  model.np_requests - bench.releases)
    bench.contained = 1
    bench.arready = 1
    await bench.wait(2)
    ok = await bench.wait_for(lambda: int(dut.rx_idle.value), 400, "rx_idle") and ok
    queued = np_count(dut)
    dut._log.info("cycle %d: rx_idle with %d requests queued, releasing", bench.cycle, queued)
    ok = check(dut, queued == 0,
               f"the queue is empty when the port reports idle, {queued} left") and ok
    bench.release()
    await bench.wait(RX_NP_DEPTH + 20)
    ok = check(dut, bench.releases == model.np_requests,
               f"{bench.releases} releases for {model.np_requests} NP requests") and ok

    # A request after the release gets its one release and its read
    ok = await check_fresh_request(bench, model.np_requests, model) and ok
    ok = check(dut, not bench.detects and not bench.reports,
               f"no error detected or reported, {bench.detects} {bench.reports}") and ok
    assert ok


async def np_in_receive_register(dut, down_cycles, malformed_last=False):
    """MRds waiting in the receive register across a short link down give no release.

    With the NP queue full, one MRd waits in the parser and two more beats of MRds wait in the
    receive register. They are all received before the fall, so none of them may pulse
    rx_np_release, even though the parser takes the last two after link_up is back. The last
    MRd can be malformed, so that the parser drops it instead of queueing it.
    """
    bench = RxBench(dut)
    await bench.start()
    model = InboundModel(mps_code=MPS_256)

    # Fill the NP queue, then send three single-MRd beats that the full queue holds back
    bench.arready = 0
    await fill_queue(bench, model, RX_NP_DEPTH)
    held = [make_mrd(0x60000 + 0x100 * index, tag=60 + index) for index in range(3)]
    if malformed_last:
        held[-1].last_be = 0xF
    beats = []
    for tlp in held:
        model.expect(tlp)
        beats += pack(bench.rng, [tlp])
    bench.send(beats)
    await bench.wait(20)
    before = bench.releases
    waiting = model.np_requests - before
    ok = check(dut, np_count(dut) == RX_NP_DEPTH and waiting == RX_NP_DEPTH + len(held),
               f"{np_count(dut)} requests queued and {waiting} unreleased")
    ok = check(dut, not bench.beats and int(dut.u_rx.in_valid.value) and not dut.rx_ready.value,
               "two beats wait in the receive register") and ok

    # Drop the link briefly, so that the parser takes those beats with the link back up
    dut._log.info("cycle %d: link_up low for %d cycles", bench.cycle, down_cycles)
    bench.arready = 1
    bench.link_down()
    await bench.wait(down_cycles)
    bench.link_up()
    ok = await bench.wait_for(lambda: np_count(dut) == 0 and int(dut.rx_idle.value), 400,
                              "the queue discarded in containment") and ok
    await bench.wait(10)
    ok = check(dut, bench.held_at_fall == 1, "the receive register held a beat at the fall") and ok
    ok = check(dut, bench.releases == before,
               f"no release for the {waiting} requests received before the link down, "
               f"{bench.releases - before} given") and ok
    dropped = [tlp for tlp in held if model.malformed(tlp)]
    ok = check(dut, len(dropped) == int(malformed_last) and
               len(malformed(bench.reports)) == len(dropped),
               f"{len(dropped)} malformed MRds and {len(malformed(bench.reports))} reports") and ok
    bench.release()
    await bench.wait(4)

    # A request after the release gets its one release
    ok = await check_fresh_request(bench, before) and ok
    assert ok


@cocotb.test()
async def test_np_in_receive_register_over_link_blip(dut):
    """MRds in the receive register across a one-cycle link down give no release."""
    await np_in_receive_register(dut, down_cycles=1)


@cocotb.test()
async def test_np_in_receive_register_over_two_cycle_link_down(dut):
    """MRds in the receive register across a two-cycle link down give no release."""
    await np_in_receive_register(dut, down_cycles=2)


@cocotb.test()
async def test_np_malformed_in_receive_register_over_link_blip(dut):
    """A malformed MRd in the receive register across a one-cycle link down gives no release."""
    await np_in_receive_register(dut, down_cycles=1, malformed_last=True)


@cocotb.test()
async def test_np_malformed_taken_in_link_blip(dut):
    """A malformed MRd that the parser takes while link_up is low gives no release after the fall."""
    bench = RxBench(dut)
    await bench.start()
    ok = True

    # Move a one-cycle link down across the parser's take of a malformed MRd
    for lead in range(1, 5):
        tlp = make_mrd(0x62000 + 0x100 * lead, tag=70 + lead)
        tlp.last_be = 0xF
        takes_before = bench.takes_while_down
        bench.send(pack(bench.rng, [tlp]))
        await bench.wait(lead)
        bench.link_down()
        await bench.wait(1)
        bench.link_up()
        await bench.wait(20)
        late = [cycle - bench.fall_cycle for cycle in bench.release_cycles if cycle > bench.fall_cycle]
        taken_down = bench.takes_while_down - takes_before
        dut._log.info("lead %d: %d beats taken with link_up low, pulses %s cycles after the fall",
                      lead, taken_down, late)
        ok = check(dut, not late, f"lead {lead}: rx_np_release {late} cycles after the fall for a "
                                  "malformed MRd received before it") and ok
        ok = await bench.recover() and ok

    # Check that some round put the take in the low cycle
    ok = check(dut, bench.takes_while_down > 0, "no round had the parser take a beat with link_up low") and ok
    assert ok


NP_KINDS = ("MRd", "malformed MRd", "CfgRd0")


def make_np(kind, index):
    """Return a one-beat NP request of a kind: an MRd, an MRd with a non-zero Last BE or a CfgRd0 for a UR."""
    if kind == "CfgRd0":
        tlp = Tlp()
        tlp.fmt_type = TlpType.CFG_READ_0
        tlp.requester_id = PcieId.from_int(0x0200)
        tlp.tag = index % 256
        tlp.length = 1
        tlp.first_be = 0xF
        tlp.last_be = 0
        return tlp
    tlp = make_mrd(0x64000 + 0x100 * (index % 64), tag=index % 256)
    if kind == "malformed MRd":
        tlp.last_be = 0xF
    return tlp


def np_period(bench, start_index, fall):
    """Sort the NP starts since start_index by their handshake against the link down that began at fall.

    Return the starts and the cycle in which link_up was sampled high again. Only the starts taken in that
    cycle or later belong to the up period in which the pulses after the fall are given.
    """
    low = [cycle for cycle in bench.low_cycles if cycle >= fall]
    rise = low[-1] + 1
    starts = bench.np_starts[start_index:]
    return starts, rise


def check_period_pulses(bench, start_index, pulses_before, kinds, label):
    """Count the pulses after the fall against the NP requests received after the rise."""
    dut = bench.dut
    fall = bench.fall_cycle
    starts, rise = np_period(bench, start_index, fall)
    after = [cycle for cycle, link in starts if cycle >= rise and link]
    pulses = [cycle for cycle in bench.release_cycles[pulses_before:] if cycle > fall]
    where = []
    for index, (cycle, link) in enumerate(starts):
        if cycle < fall or cycle >= rise + 4:
            continue
        where.append(f"{kinds[index] if index < len(kinds) else 'MRd'}@{cycle - fall}"
                     f"{'' if link else ' low'}")
    dut._log.info("%s: fall at %d, rise at %d, NP starts by offset %s, pulses at %s, %d expected", label,
                  fall, rise - fall, where, [cycle - fall for cycle in pulses], len(after))
    ok = check(dut, not [cycle for cycle in pulses if cycle < rise],
               f"{label}: no pulse while link_up is low after the fall")
    ok = check(dut, len(pulses) == len(after),
               f"{label}: {len(pulses)} pulses after the fall for {len(after)} NP requests received after the "
               "rise") and ok
    return ok, starts, rise


async def release_after(bench, label):
    """Wait for the port to drain and release it."""
    ok = await bench.wait_for(lambda: not bench.beats and bench.down_plan is None, 400, f"{label}: the stream")
    await bench.wait(8)
    ok = await bench.wait_for(lambda: int(bench.dut.rx_idle.value), 400, f"{label}: rx_idle") and ok
    await bench.wait(20)
    return ok


@cocotb.test()
async def test_np_offered_while_link_down(dut):
    """NP requests offered through a link down pulse rx_np_release only when taken after the rise."""
    bench = RxBench(dut)
    await bench.start()
    ok = True
    reached = set()
    index = 0
    for down in (1, 2, 3, 5):
        for lead in (0, 1, 2):
            for contained_before in (False, True):
                label = (f"{down}-cycle link down after {lead} NP starts, "
                         f"{'contained' if contained_before else 'not contained'} before it")
                if contained_before:
                    bench.contained = 1
                    await bench.wait(2)
                # Rotate the kinds so that each of them meets the fall with and without containment
                kinds = [NP_KINDS[(index // 2 + position) % len(NP_KINDS)] for position in range(8)]
                tlps = [make_np(kind, 8 * index + position) for position, kind in enumerate(kinds)]
                start_index = len(bench.np_starts)
                pulses_before = len(bench.release_cycles)
                bench.plan_link_down(lead, down)
                bench.send(pack(bench.rng, tlps))
                ok = await release_after(bench, label) and ok
                good, starts, rise = check_period_pulses(bench, start_index, pulses_before, kinds, label)
                ok = good and ok
                for position, (cycle, link) in enumerate(starts):
                    if cycle == bench.fall_cycle:
                        reached.add((kinds[position], "fall", contained_before))
                    elif bench.fall_cycle < cycle < rise:
                        reached.add((kinds[position], "low", True))
                    elif cycle == rise:
                        reached.add((kinds[position], "rise", True))
                bench.release()
                await bench.wait(4)
                index += 1

    # Check that every kind met the fall cycle, a later low cycle and the rise
    wanted = [(kind, "fall", contained) for kind in NP_KINDS for contained in (False, True)]
    wanted += [(kind, place, True) for kind in NP_KINDS for place in ("low", "rise")]
    missed = [key for key in wanted if key not in reached]
    ok = check(dut, not missed, f"every kind taken at the fall, while low and at the rise, missed {missed}") and ok

    # A request after the last release gets its one pulse
    before = len(bench.release_cycles)
    bench.send(pack(bench.rng, [make_mrd(0x61000, tag=61)]))
    ok = await bench.wait_for(lambda: len(bench.release_cycles) > before, 200, "the new request's release") and ok
    await bench.wait(20)
    ok = check(dut, len(bench.release_cycles) == before + 1,
               f"{len(bench.release_cycles) - before} releases for one request") and ok
    assert ok


@cocotb.test()
async def test_np_held_at_ready_over_link_down(dut):
    """NP requests held by rx_ready through a link down pulse only when their first beat is taken after the rise."""
    bench = RxBench(dut)
    await bench.start()
    ok = True
    index = 0
    edges = {"before": 0, "low": 0, "after": 0}
    for down in (1, 2, 3, 5, 8, 30):
        label = f"{down}-cycle link down with the NP queue full"

        # Back the stream up behind a full NP queue, with NP requests offered at rx_ready low
        bench.arready = 0
        filler = [make_mrd(0x40000 + 0x100 * position, tag=position) for position in range(RX_NP_DEPTH + 4)]
        kinds = ["MRd"] * len(filler) + [NP_KINDS[(index + position) % len(NP_KINDS)] for position in range(12)]
        tlps = filler + [make_np(kind, 16 * index + position) for position, kind in enumerate(kinds[len(filler):])]
        start_index = len(bench.np_starts)
        pulses_before = len(bench.release_cycles)
        bench.send(pack(bench.rng, tlps))
        await bench.wait(80)
        ok = check(dut, bench.beats and int(dut.rx_valid.value) and not int(dut.rx_ready.value),
                   f"{label}: an NP request waits at rx_ready low") and ok

        # Let containment discard the queue, so that the stream moves again
        bench.arready = 1
        bench.plan_link_down(0, down)
        ok = await release_after(bench, label) and ok
        good, starts, rise = check_period_pulses(bench, start_index, pulses_before, kinds, label)
        ok = good and ok
        for cycle, _ in starts:
            edges["before" if cycle < bench.fall_cycle else "low" if cycle < rise else "after"] += 1
        bench.release()
        await bench.wait(4)
        index += 1

    dut._log.info("NP starts taken before the fall, while low and after the rise: %s", edges)
    ok = check(dut, edges["low"] > 0 and edges["after"] > 0,
               f"some requests taken while low and some after the rise, {edges}") and ok
    assert ok


@cocotb.test()
async def test_zero_length_read_after_long_reads(dut):
    """A zero-length MRd with its DW in the upper half of a 32-byte block gets one DW of zero data."""
    bench = RxBench(dut)
    await bench.start()
    boundary = completion_boundary(0, 0, MPS_256)
    ok = True
    tag = 0
    for lane in range(DW_PER_BEAT // 2, DW_PER_BEAT):
        # Send eight 64-DW MRds, then the zero-length MRd at DW lane 4 to 7
        reads = []
        for index in range(8):
            tlp = make_mrd(0x80000 + 0x1000 * tag, tag=tag)
            tlp.length = 64
            tlp.last_be = 0xF
            reads.append(tlp)
            tag += 1
        zero = make_mrd(0x90000 + 0x100 * lane + 4 * lane, tag=tag)
        zero.first_be = 0
        tag += 1
        expected = sum(len(dma_completions(tlp, boundary, lambda address, length: None)) for tlp in reads) + 1
        cpl_before = len(bench.cpl_tlps)
        ars_before = len(bench.ars)
        dut._log.info("cycle %d: eight 64-DW MRds and a zero-length MRd at %#x, %d completions expected",
                      bench.cycle, zero.address, expected)
        bench.send(pack(bench.rng, reads + [zero]))
        ok = await bench.wait_for(lambda: len(bench.cpl_tlps) - cpl_before >= expected, 2000,
                                  f"lane {lane}: {expected} completions") and ok
        await bench.wait(20)

        # Check the reads and the last completion against the rule for a zero-length read
        seen = bench.cpl_tlps[cpl_before:]
        reads_seen = [(address, count) for _, address, count in bench.ars[ars_before:]]
        ok = check(dut, len(seen) == expected, f"lane {lane}: {len(seen)} completions, expected {expected}") and ok
        ok = check(dut, reads_seen == axi_read_beats(reads),
                   f"lane {lane}: AXI reads only for the 64-DW MRds, {reads_seen}") and ok
        if not seen:
            continue
        last = dws_to_tlp(seen[-1])
        dut._log.info("lane %d: last completion %s", lane, " ".join(f"{dw:08x}" for dw in seen[-1]))
        ok = check(dut, last.fmt_type == TlpType.CPL_DATA and last.tag == zero.tag and last.length == 1,
                   f"lane {lane}: one CplD of one DW with tag {zero.tag}") and ok
        ok = check(dut, int(last.completer_id) == REQUESTER_ID and last.byte_count == 1 and
                   last.lower_address & 3 == 0,
                   f"lane {lane}: completer ID {int(last.completer_id):#06x}, byte count {last.byte_count}, "
                   f"lower address {last.lower_address:#x}") and ok
        ok = check(dut, bytes(last.data) == bytes(4), f"lane {lane}: payload {bytes(last.data).hex()}, expected "
                                                      "zero") and ok
    assert ok
