"""Unit tests for the transmit unit."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

LINE_DWS = 16
FULL = 0xF
STARTS = {0xF, 0xE, 0xC, 0x8}
ENDS = {0xF, 0x7, 0x3, 0x1}
RING_LINES = 32
START_BOUND = 16


class Line:
    def __init__(self, addr, be, data, db):
        self.addr = addr
        self.be = be
        self.data = data
        self.db = db

    def dw_be(self, d):
        return (self.be >> (4 * d)) & 0xF


def random_be(rng, style):
    dws = []
    for _ in range(LINE_DWS):
        if style == "full":
            dws.append(FULL)
        elif style == "sparse":
            dws.append(rng.choice([0x6, 0x5, 0x9, 0x2, 0x4, 0xA, 0xD, 0xB]))
        elif style == "mixed":
            dws.append(rng.choice([FULL] * 6 + [0, 0x1, 0x3, 0x7, 0x8, 0xC, 0xE, 0x6, 0x5]))
        else:
            dws.append(rng.randrange(16))
    be = 0
    for d, v in enumerate(dws):
        be |= v << (4 * d)
    return be


def make_lines(rng, count, style="mixed", high=False, empty_rate=0.0):
    lines = []
    addr = rng.randrange(1 << 20) + ((rng.randrange(1, 1 << 26) << 26) if high else 0)
    while len(lines) < count:
        if rng.random() < 0.3:
            addr = rng.randrange(1 << 20) + ((rng.randrange(1, 1 << 26) << 26) if high else 0)
            if rng.random() < 0.3:
                addr = (addr | 0x3F) - rng.randrange(3)
        be = 0 if rng.random() < empty_rate else random_be(rng, style)
        data = rng.getrandbits(512)
        lines.append(Line(addr & ((1 << 58) - 1), be, data, rng.random() < 0.2))
        addr += 1
    return lines


def expected_bytes(lines):
    out = []
    for ln in lines:
        raw = ln.data.to_bytes(64, "little")
        for b in range(64):
            if (ln.be >> b) & 1:
                out.append(((ln.addr << 6) + b, raw[b]))
    return out


class Bench:
    def __init__(self, dut, seed, mps=0, ready_rate=1.0, in_rate=1.0, requester_id=0x1234):
        self.dut = dut
        self.rng = random.Random(seed)
        self.mps = mps
        self.ready_rate = ready_rate
        self.in_rate = in_rate
        self.requester_id = requester_id
        self.beats = []
        self.mwr_events = 0
        self.db_events = 0
        self.cycle = 0
        self.tx_valid_cycles = []
        self.done_cycles = []
        self.desc_cycles = []
        self.data_cycles = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        for sig in ("desc_valid", "data_valid", "fc_p_valid", "fc_np_valid", "fc_cpl_valid",
                    "tx_ready", "link_up", "desc_addr", "desc_be", "desc_db", "desc_more", "data",
                    "fc_p_hdr", "fc_p_data", "fc_np_hdr", "fc_np_data", "fc_cpl_hdr",
                    "fc_cpl_data", "stall_timeout_us", "tick_us", "seq_tail", "seq_sent",
                    "np_valid", "np_kind", "np_addr", "np_bdf", "np_len", "np_first_be",
                    "np_last_be", "np_wdata", "np_tag", "np_stamp", "cpl_valid", "cpl_data",
                    "cpl_sop", "cpl_eop", "cpl_eop_dw", "contained", "tx_block",
                    "release_pulse"):
            getattr(dut, sig).value = 0
        dut.requester_id.value = self.requester_id
        dut.mps.value = self.mps
        dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        dut.link_up.value = 1
        await RisingEdge(dut.clk)

    async def credit_update(self, hdr, data):
        self.dut.fc_p_hdr.value = hdr & 0xFF
        self.dut.fc_p_data.value = data & 0xFFF
        self.dut.fc_p_valid.value = 1
        await RisingEdge(self.dut.clk)
        self.dut.fc_p_valid.value = 0

    async def run(self, lines, max_cycles=200000, credit_step=None):
        """Drive both line streams and collect the transmit beats and done pulses.

        Descriptors run at most a ring of the large build ahead of the data, as they do behind
        the buffer, and desc_more is high while the next line is already inside that ring.
        """
        dut = self.dut
        rng = self.rng
        desc_queue = list(lines)
        data_queue = list(lines)
        desc_on = data_on = False
        expect = expected_bytes(lines)
        total = len(expect)
        got = 0
        idle = 0
        issued = 0
        taken = 0
        while True:
            ring_room = issued - taken < RING_LINES
            if not desc_on and desc_queue and ring_room and rng.random() < self.in_rate:
                ln = desc_queue.pop(0)
                issued += 1
                dut.desc_addr.value = ln.addr
                dut.desc_be.value = ln.be
                dut.desc_db.value = int(ln.db)
                dut.desc_valid.value = 1
                desc_on = True
            if not data_on and data_queue and rng.random() < self.in_rate:
                ln = data_queue.pop(0)
                dut.data.value = ln.data
                dut.data_valid.value = 1
                data_on = True
            dut.desc_more.value = int(bool(desc_queue) and issued - taken < RING_LINES)
            dut.tx_ready.value = int(rng.random() < self.ready_rate)
            if credit_step is not None:
                hdr, data = credit_step(self)
                if hdr is not None:
                    dut.fc_p_hdr.value = hdr & 0xFF
                    dut.fc_p_data.value = data & 0xFFF
                    dut.fc_p_valid.value = 1
                else:
                    dut.fc_p_valid.value = 0

            await FallingEdge(dut.clk)
            if desc_on and int(dut.desc_ready.value):
                desc_on = False
                self.desc_cycles.append(self.cycle)
            if data_on and int(dut.data_ready.value):
                data_on = False
                taken += 1
                self.data_cycles.append(self.cycle)
            if int(dut.line_done.value):
                self.done_cycles.append(self.cycle)
            tx_valid = int(dut.tx_valid.value)
            if tx_valid:
                self.tx_valid_cycles.append(self.cycle)
            if tx_valid and int(dut.tx_ready.value):
                beat = (int(dut.tx_data.value), int(dut.tx_sop.value), int(dut.tx_eop.value),
                        int(dut.tx_eop_dw.value), int(dut.tx_sop_pos.value),
                        int(dut.tx_nullify.value), self.cycle)
                self.beats.append(beat)
                got += 1
                idle = 0
            else:
                idle += 1
            evt = int(dut.evt.value)
            self.mwr_events += (evt >> 2) & 1
            self.db_events += (evt >> 1) & 1
            await RisingEdge(dut.clk)
            self.cycle += 1
            if desc_on:
                pass
            else:
                dut.desc_valid.value = 0
            if not data_on:
                dut.data_valid.value = 0
            if not desc_queue and not data_queue and not desc_on and not data_on and idle > 200:
                break
            if self.cycle > max_cycles:
                raise AssertionError("timeout")
        dut.tx_ready.value = 0
        for _ in range(3):
            await RisingEdge(dut.clk)
            assert not int(dut.line_done.value), "done pulse after the stream went idle"
            evt = int(dut.evt.value)
            self.mwr_events += (evt >> 2) & 1
            self.db_events += (evt >> 1) & 1
        return expect


def parse_tlps(beats):
    tlps = []
    cur = None
    for data, sop, eop, eop_dw, sop_pos, nullify, cycle in beats:
        assert sop_pos == 0 and nullify == 0
        dws = [(data >> (32 * k)) & 0xFFFFFFFF for k in range(8)]
        if sop:
            assert cur is None, "sop inside a TLP"
            cur = {"dws": [], "cycle": cycle, "end": cycle}
        assert cur is not None, "beat outside a TLP"
        if eop:
            cur["end"] = cycle
            cur["dws"] += dws[: eop_dw + 1]
            for k in range(eop_dw + 1, 8):
                assert dws[k] == 0, "DW above eop_dw not zero"
            tlps.append(cur)
            cur = None
        else:
            cur["dws"] += dws
    assert cur is None, "last TLP not closed"
    return tlps


def check_tlps(tlps, lines, mps, requester_id):
    """Check every MWr against the formation rules and return its enabled bytes."""
    mps_bytes = 128 << min(mps, 5)
    sent = []
    sent_end = []
    db_tlps = 0
    db_addrs = {ln.addr for ln in lines if ln.db}
    for tlp in tlps:
        dws = tlp["dws"]
        dw0, dw1 = dws[0], dws[1]
        fmt, typ = dw0 >> 29, (dw0 >> 24) & 0x1F
        assert typ == 0 and fmt in (2, 3), f"not an MWr: {dw0:08x}"
        assert (dw0 >> 10) & 0x3FFF == 0, f"DW0 reserved or attribute bits set: {dw0:08x}"
        length = dw0 & 0x3FF or 1024
        assert dw1 >> 16 == requester_id
        assert (dw1 >> 8) & 0xFF == 0, "tag not 0"
        last_be, first_be = (dw1 >> 4) & 0xF, dw1 & 0xF
        if fmt == 3:
            addr = (dws[2] << 32) | dws[3]
            assert dws[2] != 0, "4-DW header for a 32-bit address"
            hdr = 4
        else:
            addr = dws[2]
            hdr = 3
        assert addr & 3 == 0
        payload = dws[hdr:]
        assert len(payload) == length, "length field against DWs sent"
        assert length * 4 <= mps_bytes, "payload above MPS"
        assert (addr // 4096) == ((addr + 4 * length - 1) // 4096), "4 KB crossing"
        if length == 1:
            assert last_be == 0 and first_be != 0
            bes = [first_be]
        else:
            assert first_be in STARTS and last_be in ENDS, f"BE {first_be:x} {last_be:x}"
            bes = [first_be] + [FULL] * (length - 2) + [last_be]
        has_db = False
        for n, (dw, be) in enumerate(zip(payload, bes)):
            if ((addr + 4 * n) >> 6) in db_addrs:
                has_db = True
            for i in range(4):
                if (be >> i) & 1:
                    sent.append((addr + 4 * n + i, (dw >> (8 * i)) & 0xFF))
                    sent_end.append(tlp["end"])
        db_tlps += int(has_db)
    return sent, sent_end, db_tlps


def check_done(bench, lines, sent_end):
    """Every line with bytes gets one done pulse, in order, after the TLP with its last byte."""
    used = [ln for ln in lines if ln.be]
    assert len(bench.done_cycles) == len(used), (
        f"{len(bench.done_cycles)} done pulses for {len(used)} lines with bytes")
    count = 0
    for number, (ln, done) in enumerate(zip(used, bench.done_cycles)):
        count += bin(ln.be).count("1")
        end = sent_end[count - 1]
        assert done > end, f"line {number} done at cycle {done}, its last TLP ended at {end}"


async def scenario(dut, seed, lines, mps, ready_rate, in_rate, **kw):
    bench = Bench(dut, seed, mps=mps, ready_rate=ready_rate, in_rate=in_rate)
    await bench.start()
    if kw.pop("infinite", True):
        await bench.credit_update(0, 0)
    expect = await bench.run(lines, **kw)
    tlps = parse_tlps(bench.beats)
    sent, sent_end, db_tlps = check_tlps(tlps, lines, mps, bench.requester_id)
    assert sent == expect, "bytes at the device differ from the committed lines"
    check_done(bench, lines, sent_end)
    assert bench.mwr_events == len(tlps), f"mwr_tlp {bench.mwr_events} for {len(tlps)} TLPs"
    assert bench.db_events == db_tlps, f"db_tlp {bench.db_events} for {db_tlps} TLPs"
    dut._log.info("%d lines, %d TLPs, %d beats, %d cycles", len(lines), len(tlps),
                  len(bench.beats), bench.cycle)
    return bench, tlps


@cocotb.test()
async def test_random_mix(dut):
    """Random lines, gaps and back-pressure at every MPS."""
    for mps in range(6):
        rng = random.Random(100 + mps)
        style = ["mixed", "full", "any"][mps % 3]
        lines = make_lines(rng, 120, style=style, high=(mps % 2 == 1), empty_rate=0.05)
        dut._log.info("mps code %d, %s lines", mps, style)
        await scenario(dut, mps, lines, mps, ready_rate=0.7, in_rate=0.8)


@cocotb.test()
async def test_long_runs(dut):
    """Consecutive full lines form TLPs up to MPS and stop at 4 KB."""
    for mps in (0, 2, 5):
        rng = random.Random(7 + mps)
        lines = []
        base = (rng.randrange(1 << 16) << 6) + 40
        for i in range(200):
            lines.append(Line(base + i, (1 << 64) - 1, rng.getrandbits(512), False))
        dut._log.info("mps code %d, 200 full lines", mps)
        _, tlps = await scenario(dut, mps, lines, mps, ready_rate=1.0, in_rate=1.0)
        longest = max((t["dws"][0] & 0x3FF) or 1024 for t in tlps)
        # The header needs the length, so a run cannot outgrow the lines held in the ring, and it
        # reaches MPS up to 30 lines
        want = min(32 << mps, 480)
        dut._log.info("longest TLP %d DWs", longest)
        assert longest >= want and longest <= 32 << mps, f"longest TLP {longest} DWs"


@cocotb.test()
async def test_one_dw_rate(dut):
    """Partial DWs go out as 1-DW MWrs at one TLP per cycle."""
    rng = random.Random(3)
    lines = make_lines(rng, 40, style="sparse")
    bench, tlps = await scenario(dut, 3, lines, 1, ready_rate=1.0, in_rate=1.0)
    assert len(tlps) == 40 * 16
    starts = [t["cycle"] for t in tlps]
    gaps = sum(1 for a, b in zip(starts, starts[1:]) if b != a + 1)
    dut._log.info("1-DW stream: %d TLPs, %d gaps", len(tlps), gaps)
    assert gaps == 0, f"{gaps} idle cycles in the 1-DW stream"


@cocotb.test()
async def test_multi_beat_rate(dut):
    """Back-to-back multi-beat TLPs keep one beat per cycle."""
    rng = random.Random(5)
    lines = [Line(0x100000 + 2 * i, (1 << 64) - 1, rng.getrandbits(512), i % 3 == 0)
             for i in range(60)]
    bench, tlps = await scenario(dut, 5, lines, 0, ready_rate=1.0, in_rate=1.0)
    cycles = [b[6] for b in bench.beats]
    gaps = sum(1 for a, b in zip(cycles, cycles[1:]) if b != a + 1)
    dut._log.info("multi-beat stream: %d beats, %d gaps", len(cycles), gaps)
    assert gaps == 0


@cocotb.test()
async def test_credit_wait(dut):
    """TLPs wait for posted credits and keep their order."""
    rng = random.Random(11)
    lines = make_lines(rng, 80, style="mixed")
    state = {"hdr": 2, "data": 6, "first": True}

    def step(bench):
        if state["first"]:
            state["first"] = False
            return state["hdr"], state["data"]
        if bench.rng.random() < 0.05:
            state["hdr"] += 1
            state["data"] += bench.rng.randrange(1, 9)
            return state["hdr"], state["data"]
        return None, None

    bench, tlps = await scenario(dut, 11, lines, 1, ready_rate=0.9, in_rate=1.0,
                                 infinite=False, credit_step=step)
    used_hdr = int(dut.credit_p.value) >> 12 & 0xFF
    assert used_hdr == len(tlps) & 0xFF


@cocotb.test()
async def test_chain_wait(dut):
    """A run waits for a flagged next line that arrives late, within the start bound of its first line."""
    rng = random.Random(13)
    base = rng.randrange(1 << 14) << 6
    lines = [Line(base + i, (1 << 64) - 1, rng.getrandbits(512), False) for i in range(128)]
    bench, tlps = await scenario(dut, 13, lines, 1, ready_rate=1.0, in_rate=0.3)
    lengths = [(t["dws"][0] & 0x3FF) or 1024 for t in tlps]
    dut._log.info("%d TLPs from %d sparse-timed lines, lengths %s", len(tlps), len(lines), lengths)

    # Count idle stream cycles from the later of each TLP's first descriptor and first data to its start,
    # because the bench offers data at its own rate, and count the late lines that each full TLP took
    valid = set(bench.tx_valid_cycles)
    worst = 0
    waited = 0
    for tlp, length in zip(tlps, lengths):
        first = (tlp["dws"][2] >> 6) - base
        offered = max(bench.desc_cycles[first], bench.data_cycles[first])
        idle = sum(1 for cycle in range(offered + 1, tlp["cycle"]) if cycle not in valid)
        worst = max(worst, idle)
        arrivals = bench.desc_cycles[first : first + length // LINE_DWS]
        if length == 64 and any(later - earlier >= 3 for earlier, later in zip(arrivals, arrivals[1:])):
            waited += 1
    dut._log.info("worst start %d idle cycles after the first line was offered, %d full TLPs waited "
                  "for a late line", worst, waited)
    assert worst <= START_BOUND, f"a TLP started {worst} idle cycles after its first line was offered"
    assert waited > 0, "no TLP waited for a late line to reach MPS"
