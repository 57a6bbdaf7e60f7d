"""Unit tests for the inbound path around a link down."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

from odr_rx_driver import RxPacker, tlp_to_dws

ERR_MALFORMED = 0
REQUESTER_ID = 0x0100
MPS_256 = 1
DW_PER_BEAT = 8
BEAT_BYTES = 32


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
        packer.add(tlp_to_dws(tlp), start)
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
        self.aws = deque()
        self.b_owed = 0
        self.memory = {}
        self.cplin = []
        self.detects = []
        self.reports = []
        self.report_headers = []
        self.held_at_fall = None
        self.cut_paths = set()

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        settings = {
            "link_up": 0, "contained": 0, "release_pulse": 0, "mps": MPS_256,
            "requester_id": REQUESTER_ID, "rx_valid": 0, "rx_data": 0, "rx_sop": 0,
            "rx_sop_pos": 0, "rx_eop": 0, "rx_eop_dw": 0, "awready": 1, "wready": 1,
            "bvalid": 0, "cplin_ready": 1, "look_waiting": 3,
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
        if dut.rx_valid.value and dut.rx_ready.value:
            self.beats.popleft()
            self.beats_taken += 1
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

        # Note how the cut reached the parser, on a beat or with none waiting
        if int(dut.u_rx.parse_cut.value):
            self.cut_paths.add("beat" if int(dut.u_rx.in_valid.value) else "direct")

        # Record the DMA writes, placing each W beat at its burst's address
        if dut.awvalid.value and dut.awready.value:
            self.aws.append([int(dut.awaddr.value), int(dut.awlen.value) + 1, 0])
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
                if dut.wlast.value:
                    self.aws.popleft()
                    self.b_owed += 1
        if dut.bvalid.value and dut.bready.value:
            self.b_owed -= 1

        if dut.cplin_valid.value and dut.cplin_ready.value:
            self.cplin.append(dict(cycle=self.cycle - 1, sop=int(dut.cplin_sop.value),
                                   eop=int(dut.cplin_eop.value), tag=int(dut.cplin_tag.value),
                                   length=int(dut.cplin_length.value),
                                   dw_en=int(dut.cplin_dw_en.value)))

    def drive(self):
        dut = self.dut
        dut.link_up.value = self.link
        dut.contained.value = self.contained
        dut.release_pulse.value = int(self.release_at == self.cycle)
        dut.wready.value = self.wready
        dut.cplin_ready.value = self.cplin_ready
        dut.bvalid.value = int(self.b_owed > 0)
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
