"""Unit tests for the non-posted and completion sources, credits, stalls and containment."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.pcie.core.tlp import Tlp, TlpType
from cocotbext.pcie.core.utils import PcieId

SEQ_W = 7
SEQ_RANGE = 1 << SEQ_W
REQUESTER_ID = 0x0A10
ERR_TX_STALL = 5
NP_MRD, NP_CFGRD, NP_CFGWR = 0, 1, 2
EVT_NP = 1
EVT_MWR = 4

# Stimulus seed from the runner, which lists each random test once per seed
STIMULUS = int(os.environ.get("ODR_TX_STIMULUS", "0"))


def credit_fields(value):
    """Split a packed credit status into its fields."""
    return {
        "data_used": value & 0xFFF,
        "hdr_used": (value >> 12) & 0xFF,
        "data_limit": (value >> 20) & 0xFFF,
        "hdr_limit": (value >> 32) & 0xFF,
        "data_inf": (value >> 40) & 1,
        "hdr_inf": (value >> 41) & 1,
        "init": (value >> 42) & 1,
    }


def reached(sent, stamp):
    return (sent - stamp) % SEQ_RANGE < SEQ_RANGE // 2


def np_tlp(req):
    """Expected non-posted TLP, built with the independent encoder."""
    tlp = Tlp()
    tlp.requester_id = PcieId.from_int(REQUESTER_ID)
    tlp.tag = req["tag"]
    tlp.first_be = req["first_be"]
    if req["kind"] == NP_MRD:
        address = req["addr"] << 2
        tlp.fmt_type = TlpType.MEM_READ_64 if address >> 32 else TlpType.MEM_READ
        tlp.length = req["len"]
        tlp.last_be = 0 if req["len"] == 1 else req["last_be"]
        tlp.address = address
    else:
        tlp.fmt_type = TlpType.CFG_WRITE_0 if req["kind"] == NP_CFGWR else TlpType.CFG_READ_0
        tlp.length = 1
        tlp.completer_id = PcieId.from_int(req["bdf"])
        tlp.address = (req["addr"] << 2) & 0xFFC
        if req["kind"] == NP_CFGWR:
            tlp.data = bytearray(req["wdata"].to_bytes(4, "little"))
    return bytes(tlp.pack())


def random_np(rng, tag, stamp=0):
    kind = rng.choice([NP_MRD, NP_MRD, NP_CFGRD, NP_CFGWR])
    req = {"kind": kind, "tag": tag, "stamp": stamp, "bdf": rng.randrange(1 << 16),
           "wdata": rng.getrandbits(32), "first_be": rng.choice([0xF, 0x1, 0x3, 0xC, 0x6]),
           "last_be": 0}
    if kind == NP_MRD:
        length = rng.choice([1, 2, 16, 64])
        address = rng.randrange(1 << 20) << 2
        if rng.random() < 0.5:
            address |= rng.randrange(1, 1 << 30) << 32
        address &= ~0xFF
        req.update(addr=address >> 2, len=length, last_be=0 if length == 1 else 0xF)
    else:
        req.update(addr=rng.randrange(1 << 10), len=1)
    return req


def cpl_tlp(rng, tag, dws):
    """A completion with data of the given DW count, or without data for zero."""
    tlp = Tlp()
    tlp.fmt_type = TlpType.CPL_DATA if dws else TlpType.CPL
    tlp.completer_id = PcieId.from_int(REQUESTER_ID)
    tlp.requester_id = PcieId.from_int(rng.randrange(1 << 16))
    tlp.tag = tag
    tlp.byte_count = 4 * max(dws, 1)
    tlp.lower_address = rng.randrange(0, 128, 4)
    tlp.length = dws
    tlp.data = bytearray(rng.randbytes(4 * dws))
    return bytes(tlp.pack())


def tlp_dws(raw):
    """Stream DWs of a packed TLP: header DWs big-endian, payload DWs in address order."""
    header = 16 if raw[0] & 0x20 else 12
    dws = [int.from_bytes(raw[i:i + 4], "big") for i in range(0, header, 4)]
    dws += [int.from_bytes(raw[i:i + 4], "little") for i in range(header, len(raw), 4)]
    return dws


def dws_tlp(dws):
    """Packed TLP bytes from stream DWs."""
    header = 4 if dws[0] & (1 << 29) else 3
    raw = b"".join(dw.to_bytes(4, "big") for dw in dws[:header])
    return raw + b"".join(dw.to_bytes(4, "little") for dw in dws[header:])


def tlp_type(dw0):
    fmt, typ = dw0 >> 29, (dw0 >> 24) & 0x1F
    if typ == 0x0A:
        return "cpl"
    if typ == 0x04 or (typ == 0 and not fmt & 2):
        return "np"
    return "p"


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed + 1000 * STIMULUS)
        dut._log.info("stimulus seed %d", seed + 1000 * STIMULUS)
        self.cycle = 0
        self.ready_rate = 1.0
        self.np_queue = []
        self.np_on = None
        self.np_accepted = []
        self.cpl_queue = []
        self.cpl_beats = []
        self.cpl_on = False
        self.cpl_stamps = []
        self.lines = []
        self.desc_on = False
        self.data_on = False
        self.data_queue = []
        self.taken = 0
        self.tail = 0
        self.sent = 0
        self.sent_history = []
        self.beats = []
        self.tlps = []
        self.current = None
        self.sent_pulses = []
        self.stall_pulses = []
        self.np_events = 0
        self.mwr_events = 0
        self.done_pulses = 0
        self.hooks = []
        self.fc_pending = []
        # Model the forwarding queue ahead of the unit, which keeps a reached flag for each request
        # from the cycle it is stamped
        self.carry_reached = False

    async def start(self, mps=1, stall_us=0):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for sig in ("desc_valid", "data_valid", "fc_p_valid", "fc_np_valid", "fc_cpl_valid",
                    "tx_ready", "link_up", "desc_addr", "desc_be", "desc_db", "desc_more", "data",
                    "fc_p_hdr", "fc_p_data", "fc_np_hdr", "fc_np_data", "fc_cpl_hdr",
                    "fc_cpl_data", "tick_us", "seq_tail", "seq_sent", "np_valid", "np_kind",
                    "np_addr", "np_bdf", "np_len", "np_first_be", "np_last_be", "np_wdata",
                    "np_tag", "np_stamp", "np_reached", "cpl_valid", "cpl_data", "cpl_sop",
                    "cpl_eop", "cpl_eop_dw", "contained", "tx_block", "release_pulse"):
            getattr(dut, sig).value = 0
        dut.requester_id.value = REQUESTER_ID
        dut.mps.value = mps
        dut.stall_timeout_us.value = stall_us
        dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        dut.link_up.value = 1
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.loop())

    def credit(self, kind, hdr, data):
        """Queue a credit limit update of one type for the next cycle."""
        self.fc_pending.append((kind, hdr & 0xFF, data & 0xFFF))

    def stat(self, kind):
        return credit_fields(int(getattr(self.dut, f"credit_{kind}").value))

    def add_line(self, addr, be, data):
        self.lines.append((addr, be, data))
        self.data_queue.append(data)

    def _drive(self):
        dut = self.dut
        rng = self.rng
        for hook in list(self.hooks):
            hook(self)
        dut.tx_ready.value = int(rng.random() < self.ready_rate)
        dut.seq_tail.value = self.tail % SEQ_RANGE
        dut.seq_sent.value = self.sent % SEQ_RANGE

        # Credit updates
        for kind in ("p", "np", "cpl"):
            getattr(dut, f"fc_{kind}_valid").value = 0
        for kind, hdr, data in self.fc_pending:
            getattr(dut, f"fc_{kind}_valid").value = 1
            getattr(dut, f"fc_{kind}_hdr").value = hdr
            getattr(dut, f"fc_{kind}_data").value = data
        self.fc_pending = []

        # Non-posted requests, with the flag that the forwarding queue keeps for each
        if self.carry_reached:
            for req in self.np_queue + ([self.np_on] if self.np_on is not None else []):
                req["reached"] = req.get("reached", False) or reached(self.sent % SEQ_RANGE,
                                                                      req["stamp"] % SEQ_RANGE)
        if self.np_on is None and self.np_queue:
            req = self.np_queue.pop(0)
            dut.np_kind.value = req["kind"]
            dut.np_addr.value = req["addr"]
            dut.np_bdf.value = req["bdf"]
            dut.np_len.value = req["len"] & 0x7F
            dut.np_first_be.value = req["first_be"]
            dut.np_last_be.value = req["last_be"]
            dut.np_wdata.value = req["wdata"]
            dut.np_tag.value = req["tag"]
            dut.np_stamp.value = req["stamp"] % SEQ_RANGE
            dut.np_valid.value = 1
            self.np_on = req
        if self.np_on is not None:
            dut.np_reached.value = int(self.np_on.get("reached", False))

        # Completion beats
        if not self.cpl_on and not self.cpl_beats and self.cpl_queue:
            raw = self.cpl_queue.pop(0)
            dws = tlp_dws(raw)
            for first in range(0, len(dws), 8):
                chunk = dws[first:first + 8]
                last = first + 8 >= len(dws)
                # Fill DWs past the end with noise, which the unit must clear
                word = sum(dw << (32 * k) for k, dw in enumerate(chunk))
                for k in range(len(chunk), 8):
                    word |= rng.getrandbits(32) << (32 * k)
                self.cpl_beats.append((word, first == 0, last, len(chunk) - 1))
        if not self.cpl_on and self.cpl_beats:
            word, sop, eop, eop_dw = self.cpl_beats.pop(0)
            dut.cpl_data.value = word
            dut.cpl_sop.value = int(sop)
            dut.cpl_eop.value = int(eop)
            dut.cpl_eop_dw.value = eop_dw
            dut.cpl_valid.value = 1
            self.cpl_on = True

        # Lines
        if not self.desc_on and self.lines:
            addr, be, _ = self.lines.pop(0)
            dut.desc_addr.value = addr
            dut.desc_be.value = be
            dut.desc_db.value = 0
            dut.desc_valid.value = 1
            self.desc_on = True
        dut.desc_more.value = int(bool(self.lines))
        if not self.data_on and self.data_queue:
            dut.data.value = self.data_queue.pop(0)
            dut.data_valid.value = 1
            self.data_on = True

    def _sample(self):
        dut = self.dut
        if self.np_on is not None and int(dut.np_ready.value):
            self.np_accepted.append((self.cycle, self.np_on))
            self.np_on = None
        if self.cpl_on and int(dut.cpl_ready.value):
            self.cpl_on = False
        if int(dut.flush_cpl.value):
            self.cpl_stamps.append((self.cycle, self.tail % SEQ_RANGE))
        if self.desc_on and int(dut.desc_ready.value):
            self.desc_on = False
        if self.data_on and int(dut.data_ready.value):
            self.data_on = False
            self.taken += 1
        if int(dut.np_sent_valid.value):
            self.sent_pulses.append((self.cycle, int(dut.np_sent_tag.value)))
        if (int(dut.err_evt.value) >> ERR_TX_STALL) & 1:
            self.stall_pulses.append(self.cycle)
        assert not int(dut.err_hdr_valid.value), "stall reported with a header"
        evt = int(dut.evt.value)
        self.np_events += evt & EVT_NP
        self.mwr_events += (evt & EVT_MWR) >> 2
        self.done_pulses += int(dut.line_done.value)
        if int(dut.tx_valid.value) and int(dut.tx_ready.value):
            data = int(dut.tx_data.value)
            sop, eop = int(dut.tx_sop.value), int(dut.tx_eop.value)
            eop_dw, nullify = int(dut.tx_eop_dw.value), int(dut.tx_nullify.value)
            self.beats.append((self.cycle, data, sop, eop, eop_dw, nullify))
            dws = [(data >> (32 * k)) & 0xFFFFFFFF for k in range(8)]
            if sop:
                assert self.current is None, f"cycle {self.cycle}: sop inside a TLP"
                self.current = {"start": self.cycle, "dws": []}
            assert self.current is not None, f"cycle {self.cycle}: beat outside a TLP"
            if eop:
                self.current["dws"] += dws[:eop_dw + 1]
                assert all(dw == 0 for dw in dws[eop_dw + 1:]), "DWs above eop_dw not zero"
                self.current["end"] = self.cycle
                self.current["nullify"] = bool(nullify)
                self.current["kind"] = tlp_type(self.current["dws"][0])
                self.tlps.append(self.current)
                self.current = None
            else:
                assert not nullify, "nullify without eop"
                self.current["dws"] += dws

    async def loop(self):
        dut = self.dut
        while True:
            self._drive()
            self.sent_history.append(self.sent % SEQ_RANGE)
            await FallingEdge(dut.clk)
            self._sample()
            await RisingEdge(dut.clk)
            self.cycle += 1
            if self.np_on is None:
                dut.np_valid.value = 0
            if not self.cpl_on:
                dut.cpl_valid.value = 0
            if not self.desc_on:
                dut.desc_valid.value = 0
            if not self.data_on:
                dut.data_valid.value = 0

    async def wait(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def wait_for(self, check, limit=5000, what="condition"):
        for _ in range(limit):
            if check():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"timeout waiting for {what}")

    def first_reached(self, stamp, since=0):
        """First cycle at or after since in which sent had reached the stamp."""
        for cycle in range(since, len(self.sent_history)):
            if reached(self.sent_history[cycle], stamp):
                return cycle
        return None

    def kinds(self, kind, whole=True):
        return [t for t in self.tlps if t["kind"] == kind and (not whole or not t["nullify"])]


def check_np(bench, expected):
    """Non-posted TLPs against the encoder, in request order, with one sent pulse each."""
    sent = bench.kinds("np")
    assert len(sent) == len(expected), f"{len(sent)} NP TLPs for {len(expected)} requests"
    for tlp, req in zip(sent, expected):
        got = dws_tlp(tlp["dws"])
        want = np_tlp(req)
        assert got == want, f"tag {req['tag']}: got {got.hex()} want {want.hex()}"
    tags = [tag for _, tag in bench.sent_pulses]
    assert tags == [req["tag"] for req in expected], f"sent tags {tags}"
    for (cycle, _), tlp in zip(bench.sent_pulses, sent):
        assert cycle > tlp["end"], "sent pulse before the end beat left"
    assert bench.np_events == len(expected), f"np_req events {bench.np_events}"


@cocotb.test()
async def test_np_encode(dut):
    """MRd, CfgRd0 and CfgWr0 headers match the encoder and release their tags."""
    bench = Bench(dut, 21)
    await bench.start()
    bench.credit("np", 0, 0)
    bench.ready_rate = 0.6
    reqs = [random_np(bench.rng, tag) for tag in range(120)]
    bench.np_queue += reqs
    await bench.wait_for(lambda: len(bench.sent_pulses) == len(reqs), what="NP TLPs")
    await bench.wait(10)
    check_np(bench, reqs)
    dut._log.info("%d NP TLPs checked against the encoder", len(reqs))


@cocotb.test()
async def test_np_stamp(dut):
    """An NP request waits until sent reaches its stamp, across the sequence wrap."""
    bench = Bench(dut, 22)
    await bench.start()
    bench.credit("np", 0, 0)
    rng = bench.rng
    bench.sent = SEQ_RANGE - 10
    bench.tail = bench.sent
    reqs = []
    for tag in range(60):
        bench.tail += rng.randrange(0, 3)
        req = random_np(rng, tag, stamp=bench.tail)
        reqs.append(req)
    bench.np_queue += reqs
    final = bench.tail

    def advance(b):
        if b.sent < final and b.rng.random() < 0.15:
            b.sent += 1

    bench.hooks.append(advance)
    await bench.wait_for(lambda: len(bench.sent_pulses) == len(reqs), limit=20000, what="NP TLPs")
    await bench.wait(10)
    check_np(bench, reqs)
    for tlp, req in zip(bench.kinds("np"), reqs):
        first = bench.first_reached(req["stamp"] % SEQ_RANGE)
        assert first is not None and tlp["start"] > first, (
            f"tag {req['tag']} started at {tlp['start']}, sent reached {req['stamp']} at {first}")
    waited = sum(1 for tlp, req in zip(bench.kinds("np"), reqs)
                 if tlp["start"] > bench.first_reached(req["stamp"] % SEQ_RANGE) + 3)
    dut._log.info("%d NP TLPs in stamp order, %d started more than 3 cycles after their stamp",
                  len(reqs), waited)


@cocotb.test()
async def test_np_credit(dut):
    """NP header credits and CfgWr0 data credits gate the NP source."""
    bench = Bench(dut, 23)
    await bench.start()
    rng = bench.rng
    reqs = [random_np(rng, tag) for tag in range(40)]
    bench.np_queue += reqs
    await bench.wait(60)
    assert not bench.kinds("np"), "NP TLP sent before any NP credit update"

    # Grant credits a few at a time and check the usage against the limits each time
    # The first update must not carry a zero field, which would mean infinite credits
    hdr = data = 0
    sent = 0
    while sent < len(reqs):
        hdr += rng.randrange(1, 4)
        data += rng.randrange(0, 3) if hdr > 3 else 1
        bench.credit("np", hdr, data)
        await bench.wait(40)
        tlps = bench.kinds("np")
        need_data = sum(1 for t in tlps if t["dws"][0] >> 30 & 1)
        assert len(tlps) <= hdr and need_data <= data, (
            f"{len(tlps)} NP TLPs and {need_data} data credits under limits {hdr}/{data}")
        stat = bench.stat("np")
        assert stat["hdr_used"] == len(tlps) and stat["data_used"] == need_data
        # The request at the head is blocked only by a missing credit
        if len(tlps) < len(reqs):
            head = reqs[len(tlps)]
            short = len(tlps) == hdr or (head["kind"] == NP_CFGWR and need_data == data)
            assert short, f"NP head {head['tag']} waits with credits {hdr}/{data}"
        sent = len(tlps)
    check_np(bench, reqs)
    dut._log.info("40 NP TLPs under header limit %d and data limit %d", hdr, data)


async def completion_run(dut, seed, hold_np):
    bench = Bench(dut, seed)
    await bench.start()
    rng = bench.rng
    bench.credit("cpl", 0, 0)
    if not hold_np:
        bench.credit("np", 0, 0)
    bench.ready_rate = 0.8
    cpls = [cpl_tlp(rng, tag, rng.choice([0, 1, 3, 5, 6, 13, 32, 64])) for tag in range(40)]
    bench.cpl_queue += cpls
    bench.np_queue += [random_np(rng, tag) for tag in range(8)]

    # Open lines keep the tail ahead of sent, which follows a little later
    def lines_move(b):
        if b.rng.random() < 0.2:
            b.tail += 1
        if b.sent < b.tail and b.rng.random() < 0.1:
            b.sent += 1

    bench.hooks.append(lines_move)
    await bench.wait_for(lambda: len(bench.kinds("cpl")) == len(cpls), limit=40000, what="completions")
    await bench.wait(20)
    got = [dws_tlp(t["dws"]) for t in bench.kinds("cpl")]
    assert got == cpls, "completions differ from the stream given"
    assert len(bench.cpl_stamps) == len(cpls), f"{len(bench.cpl_stamps)} flush pulses"
    for tlp, (cycle, stamp) in zip(bench.kinds("cpl"), bench.cpl_stamps):
        first = bench.first_reached(stamp, since=cycle)
        assert first is not None and tlp["start"] > first, (
            f"completion started at {tlp['start']} before sent reached stamp {stamp} (at {first})")
    return bench


@cocotb.test()
async def test_cpl_stamp(dut):
    """Completions flush at the head, take the tail as stamp and wait for it."""
    bench = await completion_run(dut, 24, hold_np=False)
    stat = bench.stat("cpl")
    assert stat["hdr_inf"] and stat["data_inf"] and stat["hdr_used"] == 40 % 256
    dut._log.info("40 completions, each after sent reached its stamp")


@cocotb.test()
async def test_cpl_pass_np(dut):
    """Completions pass NP requests that have no credits."""
    bench = await completion_run(dut, 25, hold_np=True)
    assert not bench.kinds("np"), "NP TLP sent without NP credits"
    bench.credit("np", 0, 0)
    await bench.wait_for(lambda: len(bench.kinds("np")) == 8, what="NP TLPs after the update")
    dut._log.info("40 completions passed 8 stalled NP requests, which left after the update")


@cocotb.test()
async def test_cpl_credit(dut):
    """CplD data credits come from the header length."""
    bench = Bench(dut, 26)
    await bench.start()
    rng = bench.rng
    cpls = [cpl_tlp(rng, tag, rng.choice([0, 1, 4, 5, 17, 64])) for tag in range(30)]
    bench.cpl_queue += cpls
    needs = [(len(c) - 12 + 15) // 16 for c in cpls]
    hdr = data = 0
    while len(bench.kinds("cpl")) < len(cpls):
        hdr += 1 + rng.randrange(2)
        data += rng.randrange(0, 12) if hdr > 2 else 1
        bench.credit("cpl", hdr, data)
        await bench.wait(50)
        count = len(bench.kinds("cpl"))
        used = sum(needs[:count])
        assert count <= hdr and used <= data, f"{count} completions, {used} credits, limits {hdr}/{data}"
        stat = bench.stat("cpl")
        assert stat["hdr_used"] == count and stat["data_used"] == used
        if count < len(cpls):
            assert count == hdr or used + needs[count] > data, "completion waits with enough credits"
    got = [dws_tlp(t["dws"]) for t in bench.kinds("cpl")]
    assert got == cpls
    dut._log.info("30 completions under limits %d/%d", hdr, data)


def full_lines(rng, count, base):
    return [((base + i), (1 << 64) - 1, rng.getrandbits(512)) for i in range(count)]


@cocotb.test()
async def test_p_pass_np(dut):
    """Posted writes pass NP requests that have no credits."""
    bench = Bench(dut, 27)
    await bench.start(mps=0)
    rng = bench.rng
    bench.credit("p", 0, 0)
    bench.np_queue += [random_np(rng, tag) for tag in range(6)]
    for addr, be, data in full_lines(rng, 24, 0x4000):
        bench.add_line(addr, be, data)
    await bench.wait_for(lambda: bench.done_pulses == 24, what="posted lines")
    assert len(bench.kinds("p")) == 12 and not bench.kinds("np")
    bench.credit("np", 0, 0)
    await bench.wait_for(lambda: len(bench.kinds("np")) == 6, what="NP TLPs after the update")
    dut._log.info("12 MWr passed 6 stalled NP requests")


def stall_ticks(bench, period):
    def tick(b):
        b.dut.tick_us.value = int(b.cycle % period == 0)
    bench.hooks.append(tick)


@cocotb.test()
async def test_stall_timer(dut):
    """Each source reports a stall once, after the programmed time without a grant."""
    bench = Bench(dut, 28)
    await bench.start(mps=0, stall_us=4)
    rng = bench.rng
    stall_ticks(bench, 10)

    # Posted waits without credits
    for addr, be, data in full_lines(rng, 2, 0x100):
        bench.add_line(addr, be, data)
    await bench.wait(200)
    assert len(bench.stall_pulses) == 1, f"posted stall pulses {bench.stall_pulses}"
    first = bench.stall_pulses[0]
    assert 30 <= first <= 60, f"posted stall at cycle {first}"

    # Posted flows while NP waits without credits, so only NP reports
    bench.credit("p", 0, 0)
    await bench.wait(20)
    bench.np_queue.append(random_np(rng, 1))
    for addr, be, data in full_lines(rng, 40, 0x200):
        bench.add_line(addr, be, data)
    start = bench.cycle
    await bench.wait(200)
    later = [c for c in bench.stall_pulses if c > start]
    assert len(later) == 1 and 30 <= later[0] - start <= 70, f"NP stall pulses {later}"

    # A zero limit turns the timers off
    dut.stall_timeout_us.value = 0
    bench.cpl_queue.append(cpl_tlp(rng, 3, 1))
    start = bench.cycle
    await bench.wait(200)
    assert not [c for c in bench.stall_pulses if c > start], "stall with a zero limit"
    dut._log.info("stall pulses at cycles %s", bench.stall_pulses)


async def contain(bench, release_after=40):
    """Trigger containment now and return the trigger cycle."""
    dut = bench.dut
    trigger = bench.cycle
    await RisingEdge(dut.clk)
    dut.contained.value = 1
    await bench.wait(3)
    dut.tx_block.value = 1
    await bench.wait(release_after)
    return trigger


async def release(bench):
    dut = bench.dut
    dut.release_pulse.value = 1
    await RisingEdge(dut.clk)
    dut.release_pulse.value = 0
    dut.contained.value = 0
    dut.tx_block.value = 0
    await RisingEdge(dut.clk)


def check_block(bench, trigger):
    """From the fourth cycle after the trigger no TLP starts and every beat ends nullified."""
    for cycle, _, sop, eop, _, nullify in bench.beats:
        if cycle >= trigger + 4:
            assert eop and nullify, f"cycle {cycle}: beat after the bound without eop and nullify"
    for tlp in bench.tlps:
        if tlp["start"] >= trigger + 4:
            assert tlp["nullify"], f"TLP started at {tlp['start']} after trigger {trigger}"


@cocotb.test()
async def test_nullify_waiting(dut):
    """A beat waiting for ready at containment gets eop and nullify in place."""
    bench = Bench(dut, 29)
    await bench.start(mps=0)
    rng = bench.rng
    bench.credit("p", 20, 200)
    bench.credit("np", 20, 20)

    # One-beat NP request held by tx_ready
    bench.ready_rate = 0.0
    bench.np_queue.append(random_np(rng, 5))
    await bench.wait(20)
    assert int(dut.tx_valid.value) and int(dut.tx_sop.value) and int(dut.tx_eop.value)
    assert bench.stat("np")["hdr_used"] == 1
    trigger = await contain(bench, release_after=0)
    await bench.wait(20)
    assert int(dut.tx_valid.value) and int(dut.tx_nullify.value), "waiting beat not nullified"
    bench.ready_rate = 1.0
    await bench.wait(5)
    check_block(bench, trigger)
    assert [t["nullify"] for t in bench.tlps] == [True]
    assert not bench.sent_pulses and bench.np_events == 0
    await bench.wait(5)
    assert bench.stat("np")["hdr_used"] == 0, "nullified NP TLP kept its credit"
    assert int(dut.tx_idle.value)
    await release(bench)

    # Last beat of a multi-beat MWr held by tx_ready, with more lines dropped behind it
    for addr, be, data in full_lines(rng, 6, 0x800):
        bench.add_line(addr, be, data)
    bench.ready_rate = 1.0
    await bench.wait_for(lambda: bench.current is not None and len(bench.beats) >= 2, what="MWr start")
    bench.ready_rate = 0.0
    await bench.wait(6)
    before = len([t for t in bench.tlps if not t["nullify"]])
    trigger = await contain(bench, release_after=0)
    bench.lines.clear()
    bench.data_queue.clear()
    dut.desc_valid.value = 0
    dut.data_valid.value = 0
    bench.desc_on = bench.data_on = False
    await bench.wait(25)
    assert int(dut.tx_nullify.value) and int(dut.tx_eop.value)
    bench.ready_rate = 1.0
    await bench.wait(20)
    check_block(bench, trigger)
    cut = [t for t in bench.tlps if t["nullify"]]
    assert len(cut) == 2 and bench.current is None, "MWr not ended by a nullified beat"
    whole = [t for t in bench.tlps if not t["nullify"]]
    stat = bench.stat("p")
    used = sum(((t["dws"][0] & 0x3FF) + 3) // 4 for t in whole if t["kind"] == "p")
    assert stat["hdr_used"] == len([t for t in whole if t["kind"] == "p"]) and stat["data_used"] == used, (
        f"posted credits {stat} after {len(whole)} whole TLPs")
    assert bench.mwr_events == before
    await release(bench)

    # Normal operation after release
    bench.np_queue.append(random_np(rng, 9))
    await bench.wait_for(lambda: bench.sent_pulses, what="NP TLP after release")
    assert bench.sent_pulses[-1][1] == 9
    dut._log.info("waiting beats nullified in place, credits returned, traffic resumes")


@cocotb.test()
async def test_contain_in_progress(dut):
    """A TLP on the stream at containment is ended by its next beat, queued work is dropped."""
    bench = Bench(dut, 30)
    await bench.start(mps=2)
    rng = bench.rng
    bench.credit("p", 0, 0)
    bench.credit("np", 0, 0)
    bench.credit("cpl", 0, 0)
    for round_index in range(12):
        bench.ready_rate = rng.choice([1.0, 0.5])
        for addr, be, data in full_lines(rng, 12, 0x1000 + 64 * round_index):
            bench.add_line(addr, be, data)
        bench.np_queue += [random_np(rng, 16 * round_index + k) for k in range(4)]
        bench.cpl_queue += [cpl_tlp(rng, k, 40) for k in range(3)]
        bench.tail += 2
        bench.sent += 2
        await bench.wait(rng.randrange(5, 40))
        trigger = await contain(bench, release_after=0)
        await bench.wait(8)

        # Nothing is taken from the buffer while contained, and inputs are drained
        bench.lines.clear()
        bench.data_queue.clear()
        bench.desc_on = bench.data_on = False
        dut.desc_valid.value = 0
        dut.data_valid.value = 0
        bench.ready_rate = 1.0
        await bench.wait_for(lambda: not bench.np_queue and bench.np_on is None and not bench.cpl_queue
                             and not bench.cpl_on and not bench.cpl_beats, what="inputs drained")
        await bench.wait(10)
        check_block(bench, trigger)
        assert bench.current is None, "TLP left open after containment"
        assert int(dut.tx_idle.value), "unit not idle while contained"
        for kind in ("p", "np", "cpl"):
            stat = bench.stat(kind)
            whole = [t for t in bench.tlps if t["kind"] == kind and not t["nullify"]]
            data = sum(((t["dws"][0] & 0x3FF or 1024) + 3) // 4 for t in whole if t["dws"][0] >> 30 & 1)
            assert stat["hdr_used"] == len(whole) % 256 and stat["data_used"] == data % 4096, (
                f"round {round_index} {kind}: used {stat['hdr_used']}/{stat['data_used']} for "
                f"{len(whole)} whole TLPs and {data} data credits")
        await release(bench)
    cut = len([t for t in bench.tlps if t["nullify"]])
    dut._log.info("%d TLPs, %d cut by containment, credits match the whole TLPs", len(bench.tlps), cut)


@cocotb.test()
async def test_np_after_posted(dut):
    """An NP request whose stamp counts lines still held in the unit waits until they leave."""
    bench = Bench(dut, 31)
    await bench.start(mps=0)
    rng = bench.rng
    bench.credit("np", 0, 0)
    bench.credit("cpl", 0, 0)
    for addr, be, data in full_lines(rng, 4, 0x300):
        bench.add_line(addr, be, data)

    # The buffer counts a line as sent once its data is taken, so sent follows the lines taken
    bench.tail = 4

    def follow(b):
        b.sent = b.taken

    bench.hooks.append(follow)
    bench.np_queue.append(random_np(rng, 7, stamp=4))
    bench.cpl_queue.append(cpl_tlp(rng, 8, 2))
    # One posted header credit lets the first MWr out, and the second waits with its lines taken
    bench.credit("p", 1, 0)
    await bench.wait_for(lambda: bench.taken == 4, what="line data taken")
    await bench.wait(80)
    assert [t["kind"] for t in bench.tlps] == ["p"], "NP or completion passed posted lines held in the unit"
    bench.credit("p", 2, 0)
    await bench.wait_for(lambda: len(bench.tlps) == 4, what="posted, NP and completion TLPs")
    kinds = [t["kind"] for t in bench.tlps]
    assert kinds[:2] == ["p", "p"] and sorted(kinds[2:]) == ["cpl", "np"], f"order {kinds}"
    dut._log.info("TLP order after the credit update: %s", kinds)


@cocotb.test()
async def test_np_stamp_held(dut):
    """A request held at the input while the queue is full keeps a stamp that sent has passed."""
    bench = Bench(dut, 32)
    await bench.start()
    bench.carry_reached = True
    rng = bench.rng

    # Spend the one NP header credit, so that the queue fills and the last requests wait at the input
    bench.credit("np", 1, 1)
    reqs = [random_np(rng, tag) for tag in range(8)]
    for req in reqs:
        req.update(kind=NP_MRD, len=1, last_be=0)
    bench.np_queue += reqs
    await bench.wait_for(lambda: len(bench.kinds("np")) == 1, what="first NP TLP")
    await bench.wait(20)
    assert bench.np_on is not None and len(bench.np_accepted) < len(reqs), "no request held at the input"
    held = len(reqs) - len(bench.np_accepted)
    dut._log.info("cycle %d: %d requests accepted, %d held at the input with stamp 0",
                  bench.cycle, len(bench.np_accepted), held)

    # Send posted lines past the stamp by more than half the sequence range
    passing = SEQ_RANGE // 2 + 16

    def advance(b):
        if b.sent < passing:
            b.tail += 1
            b.sent += 1

    bench.hooks.append(advance)
    await bench.wait_for(lambda: bench.sent == passing, what="lines passing")
    dut._log.info("cycle %d: %d lines sent after the stamp, NP credits returned", bench.cycle, passing)

    # Every line below stamp 0 left long ago, so each request needs only its credit
    bench.credit("np", len(reqs), len(reqs))
    await bench.wait(400)
    got = len(bench.kinds("np"))
    dut._log.info("cycle %d: %d of %d NP TLPs sent", bench.cycle, got, len(reqs))
    assert got == len(reqs), (
        f"{got} of {len(reqs)} NP TLPs sent 400 cycles after the credit returned, the requests held at "
        f"the input wait for sent to wrap past their stamp")
    check_np(bench, reqs)


@cocotb.test()
async def test_nullify_across_link_down(dut):
    """A TLP nullified after link_up has fallen and risen again returns no credit to the new period."""
    bench = Bench(dut, 33)
    await bench.start()
    rng = bench.rng
    limit = 4
    bench.credit("np", limit, limit)

    # One-beat NP request granted and held by tx_ready
    bench.ready_rate = 0.0
    bench.np_queue.append(random_np(rng, 3))
    await bench.wait(20)
    assert int(dut.tx_valid.value) and int(dut.tx_sop.value), "NP TLP not waiting on the stream"
    assert bench.stat("np")["hdr_used"] == 1

    # Take the link down with the beat still waiting, as a link down contains the port
    dut.link_up.value = 0
    trigger = await contain(bench, release_after=30)
    assert bench.stat("np")["hdr_used"] == 0, "consumed count not cleared by the link down"

    # Bring the link up and initialize the credits again while tx_ready is still low
    dut.link_up.value = 1
    await bench.wait(10)
    bench.credit("np", limit, limit)
    await bench.wait(10)
    stat = bench.stat("np")
    assert stat["init"] and stat["hdr_used"] == 0, f"credits after the link came up: {stat}"
    dut._log.info("cycle %d: link up again, NP limit %d, nothing consumed", bench.cycle, limit)

    # The data link layer takes the waiting beat, which leaves nullified
    bench.ready_rate = 1.0
    await bench.wait(10)
    check_block(bench, trigger)
    assert [t["nullify"] for t in bench.tlps] == [True]
    stat = bench.stat("np")
    dut._log.info("cycle %d: nullified TLP taken, NP used %d/%d", bench.cycle, stat["hdr_used"],
                  stat["data_used"])
    await release(bench)

    # Only as many TLPs as the limit allows may leave after the release
    bench.np_queue += [random_np(rng, 16 + k) for k in range(limit + 2)]
    await bench.wait(200)
    sent = len(bench.kinds("np"))
    dut._log.info("cycle %d: %d NP TLPs sent after the release under header limit %d", bench.cycle, sent, limit)
    assert stat["hdr_used"] == 0 and stat["data_used"] == 0 and sent <= limit, (
        f"NP consumed count {stat['hdr_used']}/{stat['data_used']} after a TLP of the previous link period "
        f"was nullified, then {sent} NP TLPs sent under header limit {limit}")


@cocotb.test()
async def test_np_reached_in_wait(dut):
    """Requests whose stamp sent reaches while they wait at the input, then passes by several wraps."""
    bench = Bench(dut, 34)
    await bench.start()
    bench.carry_reached = True
    rng = bench.rng

    # Stamp every request ahead of sent, with one NP header credit, so that the queue fills
    stamp = 10
    bench.tail = stamp
    bench.credit("np", 1, 1)
    reqs = [random_np(rng, tag, stamp=stamp) for tag in range(8)]
    for req in reqs:
        req.update(kind=NP_MRD, len=1, last_be=0)
    bench.np_queue += reqs
    await bench.wait(60)
    assert not bench.kinds("np"), "NP TLP sent before sent reached its stamp"
    assert bench.np_on is not None, "no request held at the input"
    dut._log.info("cycle %d: %d requests accepted, the rest held at the input with stamp %d",
                  bench.cycle, len(bench.np_accepted), stamp)

    # Move sent past the stamp and on by three wraps and a half
    passing = 3 * SEQ_RANGE + SEQ_RANGE // 2 + stamp

    def advance(b):
        if b.sent < passing:
            b.sent += 1
            b.tail = max(b.tail, b.sent)

    bench.hooks.append(advance)
    await bench.wait_for(lambda: bench.sent == passing, what="lines passing")
    assert len(bench.kinds("np")) == 1, "more NP TLPs than the one credit allows"
    dut._log.info("cycle %d: sent moved %d lines past the stamp", bench.cycle, passing - stamp)

    # Each request now needs only its credit
    bench.credit("np", len(reqs), len(reqs))
    await bench.wait(400)
    got = len(bench.kinds("np"))
    dut._log.info("cycle %d: %d of %d NP TLPs sent", bench.cycle, got, len(reqs))
    assert got == len(reqs), f"{got} of {len(reqs)} NP TLPs sent 400 cycles after the credit returned"
    check_np(bench, reqs)
    first = bench.first_reached(stamp)
    for tlp in bench.kinds("np"):
        assert tlp["start"] > first, f"NP TLP started at {tlp['start']}, sent reached the stamp at {first}"


async def link_drop(bench, cycles):
    """Drop link_up for the given cycles, which contains the port, and return the trigger cycle."""
    dut = bench.dut
    dut.link_up.value = 0
    trigger = bench.cycle
    await RisingEdge(dut.clk)
    dut.contained.value = 1
    for _ in range(cycles - 1):
        await RisingEdge(dut.clk)
    dut.link_up.value = 1
    await bench.wait(3)
    dut.tx_block.value = 1
    return trigger


def drop_inputs(bench):
    """Take back the lines that the contained unit will not send."""
    bench.lines.clear()
    bench.data_queue.clear()
    bench.desc_on = bench.data_on = False
    bench.dut.desc_valid.value = 0
    bench.dut.data_valid.value = 0


def used_credits(tlps):
    """Header and data credits of TLPs, from their length fields."""
    data = sum(((t["dws"][0] & 0x3FF or 1024) + 3) // 4 for t in tlps if t["dws"][0] >> 30 & 1)
    return len(tlps), data


async def check_new_period(bench, limits, count):
    """After the release, exactly the limits of the new link period pass for each type."""
    for kind in ("p", "np"):
        stat = bench.stat(kind)
        assert stat["hdr_used"] == 0 and stat["data_used"] == 0, (
            f"{kind} consumed {stat['hdr_used']}/{stat['data_used']} in the new link period before any grant")
    await release(bench)

    # NP requests first, because an NP request never passes posted lines held in the unit
    for kind, limit in zip(("np", "p"), reversed(limits)):
        before = len(bench.kinds(kind))
        if kind == "np":
            bench.np_queue += [random_np(bench.rng, 100 + k) for k in range(limit + 2)]
        else:
            for addr, be, data in full_lines(bench.rng, count, 0x9000):
                bench.add_line(addr, be, data)
        await bench.wait(300)
        whole = bench.kinds(kind)[before:]
        hdr, data = used_credits(whole)
        stat = bench.stat(kind)
        bench.dut._log.info("%s: %d TLPs after the release under header limit %d, consumed %d/%d", kind,
                            len(whole), limit, stat["hdr_used"], stat["data_used"])
        assert len(whole) == limit, f"{len(whole)} {kind} TLPs under header limit {limit}"
        assert (stat["hdr_used"], stat["data_used"]) == (hdr, data), f"{kind} consumed {stat} for {hdr}/{data}"


@cocotb.test()
async def test_link_down_mid_stream(dut):
    """A TLP on the stream as link_up falls is ended nullified and returns nothing to the next period."""
    bench = Bench(dut, 35)
    await bench.start(mps=0)
    bench.credit("p", 20, 400)
    bench.credit("np", 20, 20)
    for addr, be, data in full_lines(bench.rng, 6, 0x800):
        bench.add_line(addr, be, data)
    await bench.wait_for(lambda: bench.current is not None and len(bench.beats) >= 2, what="MWr start")
    bench.ready_rate = 0.0
    await bench.wait(2)
    assert bench.stat("p")["hdr_used"] >= 1

    # Hold the link down past the containment bound, then bring it up with new limits
    trigger = await link_drop(bench, 12)
    drop_inputs(bench)
    limits = (2, 3)
    bench.credit("p", limits[0], 400)
    bench.credit("np", limits[1], 20)
    await bench.wait(20)
    assert bench.current is not None, "MWr closed while tx_ready was low"

    # The data link layer takes the nullified end beat
    bench.ready_rate = 1.0
    await bench.wait(10)
    check_block(bench, trigger)
    assert bench.current is None and bench.tlps[-1]["nullify"], "MWr not ended by a nullified beat"
    await check_new_period(bench, limits, 8)


@cocotb.test()
async def test_link_blip_held(dut):
    """A one-cycle link_up drop with credits held by a waiting beat and the overflow slot."""
    bench = Bench(dut, 36)
    await bench.start(mps=0)
    bench.credit("p", 20, 400)
    bench.credit("np", 20, 20)

    # An NP request waits on the stream and the first beat of an MWr behind it in the slot
    bench.ready_rate = 0.0
    bench.np_queue.append(random_np(bench.rng, 4))
    await bench.wait(20)
    for addr, be, data in full_lines(bench.rng, 2, 0x400):
        bench.add_line(addr, be, data)
    await bench.wait(30)
    assert int(dut.tx_valid.value) and int(dut.tx_sop.value), "NP TLP not waiting on the stream"
    held = (bench.stat("p")["hdr_used"], bench.stat("np")["hdr_used"])
    assert held == (1, 1), f"posted and NP credits held {held}"

    # One cycle of link down, with the new limits given as the link comes back
    trigger = await link_drop(bench, 1)
    limits = (3, 2)
    bench.credit("p", limits[0], 400)
    bench.credit("np", limits[1], 20)
    drop_inputs(bench)
    await bench.wait(20)
    bench.ready_rate = 1.0
    await bench.wait(10)
    check_block(bench, trigger)
    assert [t["nullify"] for t in bench.tlps] == [True], "waiting NP TLP not nullified"
    await check_new_period(bench, limits, 8)
