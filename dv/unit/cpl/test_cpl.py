"""Unit tests for the completion tracker and the read return."""

import copy
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

from cpl_model import (CA, CRS, KIND_CFGRD, KIND_CFGWR, KIND_MRD, OKAY, REQUESTER_ID, SC, SLVERR,
                       UR, CfgRead, Completion, Read, cfgrd_completion, cfgwr_completion,
                       cut_completion, duplicate_final_outcome, mem_byte, mrd_completions,
                       payload_lanes, random_read)

ERR_CPL_TIMEOUT = 6
ERR_CPL_UNEXP = 7
ERR_POISONED = 8
ERR_CPL_UR = 9
ERR_CPL_CA = 10
ERR_CPL_CRS = 11
US_CYCLES = 16

# Sequence range of the buffer's line counters in this bench (SEQ_W 5)
SEQ_RANGE = 32

# A completion reaches the tracker 3 cycles after the screen takes its first beat at the port, and the
# receive path holds at most 2 completions ahead of the tracker
RX_DELAY = 3
RX_ROOM = 2

# A rest of CPL_TIMEOUT 5 or less is over this many cycles after its request stopped waiting, six
# ticks and a scan
REST_WAIT = 6 * US_CYCLES + 64 + 4


class Tracker:
    """Drives every input of tb_cpl once per cycle and records what comes out."""

    def __init__(self, dut, seed=1, rcb=64, rready_rate=1.0, npreq_rate=1.0, sent_delay=(1, 6),
                 cpl_delay=(2, 20), splits=2, auto_complete=True):
        self.dut = dut
        self.rng = random.Random(seed)
        self.rcb = rcb
        self.rready_rate = rready_rate
        self.npreq_rate = npreq_rate
        self.sent_delay = sent_delay
        self.cpl_delay = cpl_delay
        self.splits = splits
        self.auto_complete = auto_complete
        self.cycle = 0
        self.np_queue = []
        self.ord_queue = []
        self.sent_queue = []
        self.sent_cycles = {}
        self.cpl_pending = {}
        self.cpl_ready_at = {}
        self.cpl_stream = None
        self.cpl_queue = []
        self.received = []
        self.receiving = None
        self.rx_plan = []
        self.rx_entries = {}
        self.stuck_plan = []
        self.send_mask = []
        self.unsent = []
        self.requests = {}
        self.forwarded = []
        self.r_beats = []
        self.wdones = []
        self.wdone_cycles = []
        self.errors = []
        self.repeats = []
        self.err_headers = []
        self.flushes = 0
        self.release_cycles = []
        self.bresp_count = 0
        self.msi_count = 0
        self.contained = 0
        self.release = 0
        self.rready = 1
        self.np_cur = None
        self.ord_cur = None
        # Line counters of the buffer, and their values as driven in each cycle
        self.tail = 0
        self.sent = 0
        self.driven_tail = 0
        self.sent_history = []
        self.stamps = []


        self.np_cycles = []
        self.contain_cycles = []

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        settings = {
            "requester_id": REQUESTER_ID, "rcb128": int(self.rcb == 128), "err_all_ones": 0,
            "cpl_timeout_us": 1000, "tick_us": 0, "contained": 0, "release_pulse": 0,
            "np_valid": 0, "np_kind": 0, "np_addr": 0, "np_bdf": 0, "np_len": 0,
            "np_first_be": 0, "np_last_be": 0, "np_wdata": 0, "np_id": 0, "np_b_slot": 0,
            "np_shape_addr": 0, "np_shape_size": 0, "np_shape_beats_m1": 0,
            "np_shape_rlast": 0, "seq_tail": 0, "seq_sent": 0, "npreq_ready": 0, "sent_valid": 0,
            "sent_tag": 0, "cpl_valid": 0, "cpl_sop": 0, "cpl_eop": 0, "cpl_status": 0,
            "cpl_byte_count": 0, "cpl_requester_id": 0, "cpl_tag": 0, "cpl_lower_addr": 0,
            "cpl_length": 0, "cpl_has_data": 0, "cpl_poisoned": 0, "cpl_data": 0,
            "cpl_dw_en": 0xFF, "cpl_wr_fence": 0, "cpl_msi_fence": 0, "bresp_count": 0,
            "msi_count": 0,
            "ord_valid": 0, "ord_id": 0, "ord_local": 0, "ord_len": 0, "ord_resp": 0,
            "ord_ones": 0, "rready": 1, "look_tag": 0, "look_start": 0, "cpl_waiting": 1,
        }
        for name, value in settings.items():
            getattr(dut, name).value = value
        dut.rst_n.value = 0
        for _ in range(5):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        cocotb.start_soon(self.run())
        await RisingEdge(dut.clk)

    # Host side
    def read(self, read, forwarded=True):
        """Queue a host read: its order entry and its segments."""
        self.ord_queue.append(dict(id=read.rid, local=0, len=read.length, resp=0, ones=0))
        if isinstance(read, CfgRead):
            self.np_queue.append(dict(kind=KIND_CFGRD, addr=read.reg, len=1,
                                      first_be=read.first_be, last_be=0, id=read.rid,
                                      slot=0, shape=(read.addr & 0xFF, read.size, 0, 1),
                                      read=read))
            return
        for seg in read.segments:
            self.np_queue.append(dict(kind=KIND_MRD, addr=seg.dw_addr, len=seg.len,
                                      first_be=seg.first_be, last_be=seg.last_be, id=read.rid,
                                      slot=0, shape=(seg.start & 0xFF, seg.size,
                                                     len(seg.beats) - 1, int(seg.rlast)),
                                      read=read))

    def local_read(self, rid, length, resp, ones):
        self.ord_queue.append(dict(id=rid, local=1, len=length, resp=resp, ones=ones))

    def cfg_write(self, rid, slot, reg, value):
        self.np_queue.append(dict(kind=KIND_CFGWR, addr=reg, len=1, first_be=0xF, last_be=0,
                                  id=rid, slot=slot, shape=(0, 2, 0, 1), wdata=value,
                                  read=None))

    # Device side
    def completions_for(self, req):
        if req["kind"] == KIND_CFGRD:
            return [cfgrd_completion(req["tag"], req["addr"] & 0x3FF)]
        if req["kind"] == KIND_CFGWR:
            return [cfgwr_completion(req["tag"])]
        return mrd_completions(self.rng, req["tag"], req["addr"], req["len"], req["first_be"],
                               req["last_be"], self.rcb, self.rng.randrange(self.splits + 1))

    def send_completion(self, cpl):
        self.cpl_queue.append(cpl)

    def stuck_at(self, cycle, tag, pos=0):
        """Let the screen take the first beat of a completion whose later beats never reach the tracker."""
        self.stuck_plan.append((cycle, tag, pos))

    def receive_at(self, cycle, cpl, pos=0, hold=0):
        """Take the first beat of a completion at the port in the given cycle, at start position pos.

        hold adds cycles in which the receive path keeps the completion from the tracker, as when the
        stream stops inside it. The entry in rx_entries, keyed by id(cpl), holds the cycle in which the
        completion may reach the tracker, and a test may move it.
        """
        self.rx_plan.append((cycle, cpl, pos, hold))
        self.rx_plan.sort(key=lambda item: item[0])

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.sample()
            await RisingEdge(dut.clk)
            self.cycle += 1
            self.drive()

    def sample(self):
        dut = self.dut
        self.np_fire = self.np_cur is not None and int(dut.np_ready.value)
        self.ord_fire = self.ord_cur is not None and int(dut.ord_ready.value)
        self.npreq_fire = int(dut.npreq_valid.value) and int(dut.npreq_ready.value)
        self.cpl_fire = int(dut.cpl_valid.value) and int(dut.cpl_ready.value)
        if self.np_fire:
            self.np_cycles.append(self.cycle)
        if self.np_fire and int(dut.flush_np.value):
            self.flushes += 1
        if self.np_fire:
            self.stamps.append((self.cycle, self.driven_tail))
        if self.npreq_fire:
            tag = int(dut.npreq_tag.value)
            req = dict(tag=tag, kind=int(dut.npreq_kind.value),
                       addr=int(dut.npreq_addr.value), len=int(dut.npreq_len.value),
                       first_be=int(dut.npreq_first_be.value),
                       last_be=int(dut.npreq_last_be.value), cycle=self.cycle,
                       stamp=int(dut.npreq_stamp.value), reached=int(dut.npreq_reached.value))
            self.forwarded.append(req)
            self.requests[tag] = req
            if self.send_mask and not self.send_mask.pop(0):
                self.unsent.append(tag)
            else:
                self.sent_queue.append((self.cycle + self.rng.randint(*self.sent_delay), tag))
        if int(dut.rvalid.value) and int(dut.rready.value):
            self.r_beats.append(dict(cycle=self.cycle, id=int(dut.rid.value),
                                     data=int(dut.rdata.value), resp=int(dut.rresp.value),
                                     last=int(dut.rlast.value)))
        if int(dut.wdone_valid.value):
            self.wdones.append((int(dut.wdone_id.value), int(dut.wdone_slot.value),
                                int(dut.wdone_resp.value)))
            self.wdone_cycles.append(self.cycle)
        evt = int(dut.err_evt.value)
        for code in range(16):
            if evt >> code & 1:
                self.errors.append((self.cycle, code))
        if int(dut.err_repeat.value):
            self.repeats.append((self.cycle, evt))
        if int(dut.err_hdr_valid.value):
            self.err_headers.append(int(dut.err_hdr2.value))
        # The screen passes on whether the tag waited when it took the first beat
        if self.receiving is not None:
            self.receiving[2] = 1 if self.contained else int(dut.look_waiting.value)
            self.receiving = None

    def drive(self):
        dut = self.dut
        rng = self.rng
        # Host requests
        if self.np_fire:
            self.np_cur = None
        if self.np_cur is None and self.np_queue:
            self.np_cur = self.np_queue.pop(0)
        if self.np_cur is not None:
            r = self.np_cur
            dut.np_valid.value = 1
            dut.np_kind.value = r["kind"]
            dut.np_addr.value = r["addr"]
            dut.np_len.value = r["len"]
            dut.np_first_be.value = r["first_be"]
            dut.np_last_be.value = r["last_be"]
            dut.np_wdata.value = r.get("wdata", 0)
            dut.np_id.value = r["id"]
            dut.np_b_slot.value = r["slot"]
            addr, size, beats_m1, rlast = r["shape"]
            dut.np_shape_addr.value = addr
            dut.np_shape_size.value = size
            dut.np_shape_beats_m1.value = beats_m1
            dut.np_shape_rlast.value = rlast
        else:
            dut.np_valid.value = 0
        if self.ord_fire:
            self.ord_cur = None
        if self.ord_cur is None and self.ord_queue:
            self.ord_cur = self.ord_queue.pop(0)
        if self.ord_cur is not None:
            o = self.ord_cur
            dut.ord_valid.value = 1
            dut.ord_id.value = o["id"]
            dut.ord_local.value = o["local"]
            dut.ord_len.value = o["len"]
            dut.ord_resp.value = o["resp"]
            dut.ord_ones.value = o["ones"]
        else:
            dut.ord_valid.value = 0
        # Transmit unit
        self.driven_tail = self.tail % SEQ_RANGE
        self.sent_history.append(self.sent % SEQ_RANGE)
        dut.seq_tail.value = self.driven_tail
        dut.seq_sent.value = self.sent % SEQ_RANGE
        dut.npreq_ready.value = int(rng.random() < self.npreq_rate)
        dut.sent_valid.value = 0
        due = [item for item in self.sent_queue if item[0] <= self.cycle]
        if due and not self.contained:
            item = due[0]
            self.sent_queue.remove(item)
            dut.sent_valid.value = 1
            dut.sent_tag.value = item[1]
            self.sent_cycles[item[1]] = self.cycle
            if self.auto_complete:
                req = self.requests[item[1]]
                self.cpl_pending[item[1]] = self.completions_for(req)
                self.cpl_ready_at[item[1]] = self.cycle + rng.randint(*self.cpl_delay)
        # Device completions, one tag's completions in order, tags interleaved
        if self.cpl_fire:
            self.cpl_stream[1] += 1
            if self.cpl_stream[1] == len(self.cpl_stream[0].beats):
                self.cpl_stream = None
        if self.cpl_stream is None and self.received and self.received[0][1] <= self.cycle:
            cpl, _, waiting = self.received.pop(0)
            self.cpl_stream = [cpl, 0, waiting]
        self.receive()
        for item in [item for item in self.stuck_plan if item[0] == self.cycle]:
            self.stuck_plan.remove(item)
            dut.look_tag.value = item[1]
            dut.look_start.value = 1 << item[2]
        if self.cpl_stream is not None:
            cpl, beat, waiting = self.cpl_stream
            dut.cpl_valid.value = 1
            dut.cpl_waiting.value = waiting
            dut.cpl_sop.value = int(beat == 0)
            dut.cpl_eop.value = int(beat == len(cpl.beats) - 1)
            dut.cpl_status.value = cpl.status
            dut.cpl_byte_count.value = cpl.byte_count
            dut.cpl_requester_id.value = cpl.requester_id
            dut.cpl_tag.value = cpl.tag
            dut.cpl_lower_addr.value = cpl.lower_addr
            dut.cpl_length.value = cpl.length
            dut.cpl_has_data.value = int(cpl.has_data)
            dut.cpl_poisoned.value = int(cpl.poisoned)
            dut.cpl_data.value = cpl.beats[beat]
            dut.cpl_dw_en.value = 0xFF if cpl.dw_en is None else cpl.dw_en[beat]
            dut.cpl_wr_fence.value = cpl.wr_fence
            dut.cpl_msi_fence.value = cpl.msi_fence
        else:
            dut.cpl_valid.value = 0
        dut.bresp_count.value = self.bresp_count
        dut.msi_count.value = self.msi_count
        dut.tick_us.value = int(self.cycle % US_CYCLES == 0)
        if self.contained and not int(dut.contained.value):
            self.contain_cycles.append(self.cycle)
        dut.contained.value = self.contained
        dut.release_pulse.value = self.release
        if self.release:
            self.release_cycles.append(self.cycle)
        self.release = 0
        dut.rready.value = int(rng.random() < self.rready_rate)

    def receive(self):
        """Take at most one completion's first beat at the port, and look its tag up as the screen does.

        While a completion is planned, the others wait until it has been taken in its cycle. In
        containment the completion stands for one received before the trigger, so it is marked as
        waiting and not counted by the screen.
        """
        dut = self.dut
        dut.look_start.value = 0
        if len(self.received) >= RX_ROOM:
            return
        pos = 0
        hold = 0
        if self.rx_plan:
            if self.rx_plan[0][0] > self.cycle:
                return
            cycle, cpl, pos, hold = self.rx_plan.pop(0)
            assert cycle == self.cycle, f"completion planned for cycle {cycle} taken in cycle {self.cycle}"
        elif self.cpl_queue:
            cpl = self.cpl_queue.pop(0)
        else:
            ready = [t for t, c in self.cpl_pending.items() if c and self.cpl_ready_at[t] <= self.cycle]
            if not ready:
                return
            tag = self.rng.choice(ready)
            cpl = self.cpl_pending[tag].pop(0)
            if not self.cpl_pending[tag]:
                del self.cpl_pending[tag]
        dut.look_tag.value = cpl.tag
        if not self.contained:
            dut.look_start.value = 1 << pos
        self.receiving = [cpl, self.cycle + RX_DELAY + hold, None]
        self.rx_entries[id(cpl)] = self.receiving
        self.received.append(self.receiving)

    async def cycles(self, n):
        for _ in range(n):
            await RisingEdge(self.dut.clk)

    async def wait_for(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        assert condition(), f"timed out waiting for {what}"


def check_reads(env, reads, failed=(), err_resp=SLVERR, ones=False):
    """Match R beats per ID against the reads in issue order."""
    by_id = {}
    for beat in env.r_beats:
        by_id.setdefault(beat["id"], []).append(beat)
    for rid in sorted({r.rid for r in reads}):
        beats = by_id.get(rid, [])
        expect = [r for r in reads if r.rid == rid]
        total = sum(r.length + 1 for r in expect)
        assert len(beats) == total, f"ID {rid}: {len(beats)} R beats, expected {total}"
        pos = 0
        for read in expect:
            for i in range(read.length + 1):
                beat = beats[pos]
                pos += 1
                assert beat["last"] == int(i == read.length), \
                    f"ID {rid} read at {read.addr:#x}: RLAST {beat['last']} on beat {i}"
                if read in failed:
                    assert beat["resp"] == err_resp, \
                        f"ID {rid} read at {read.addr:#x}: RRESP {beat['resp']} on beat {i}"
                    if ones:
                        assert beat["data"] == (1 << 256) - 1, "error data is not all ones"
                    continue
                assert beat["resp"] == OKAY, \
                    f"ID {rid} read at {read.addr:#x}: RRESP {beat['resp']} on beat {i}"
                for lane, value in read.expect(i).items():
                    got = (beat["data"] >> (8 * lane)) & 0xFF
                    assert got == value, (f"ID {rid} read at {read.addr:#x} beat {i} lane "
                                          f"{lane}: {got:#04x}, expected {value:#04x}")
    unknown = set(by_id) - {r.rid for r in reads}
    assert not unknown, f"R beats for IDs {sorted(unknown)} that were never read"


async def finish(env, reads, limit=20000, held=0):
    """Wait for the R beats of reads and for their tags to return, all but held ones."""
    total = sum(r.length + 1 for r in reads)
    await env.wait_for(lambda: len(env.r_beats) >= total, limit, f"{total} R beats")
    await env.wait_for(lambda: int(env.dut.tags_used.value) == held, 200, "tags to return")
    await env.cycles(4)
    if not held:
        assert int(env.dut.cpl_idle.value) == 1, "tracker not idle with no tags in use"


def seed():
    return int(os.environ.get("CPL_SEED", "1"))


@cocotb.test()
async def test_single_reads(dut):
    """Full-width reads of one to sixteen beats on every ID."""
    env = Tracker(dut, seed=seed())
    await env.start()
    reads = []
    for n in range(32):
        rid = n % 16
        reads.append(Read(rid, 0x10000 + 0x200 * n + 32 * (n % 5), 5, n % 16))
    for read in reads:
        env.read(read)
    dut._log.info("cpl: %d reads queued", len(reads))
    await finish(env, reads)
    check_reads(env, reads)
    assert env.errors == [], f"unexpected errors {env.errors}"
    assert env.flushes == sum(len(r.segments) for r in reads), "flush_np not pulsed per request"
    dut._log.info("cpl: %d R beats checked", len(env.r_beats))


@cocotb.test()
async def test_narrow_reads(dut):
    """Narrow and unaligned reads, RCB 128, stalls on R and on the transmit side."""
    env = Tracker(dut, seed=seed(), rcb=128, rready_rate=0.6, npreq_rate=0.5, splits=3)
    await env.start()
    reads = []
    for n in range(40):
        size = [0, 1, 2, 3, 4, 5][n % 6]
        reads.append(Read(n % 4, 0x20000 + 0x1000 * (n % 3) + 0x100 * n + 7 * n % 64, size,
                          (n * 7) % 12))
    for read in reads:
        env.read(read)
    await finish(env, reads)
    check_reads(env, reads)
    assert env.errors == [], f"unexpected errors {env.errors}"
    dut._log.info("cpl: %d narrow reads checked", len(reads))


@cocotb.test()
async def test_config(dut):
    """Configuration reads of 1, 2 and 4 bytes at non-zero offsets, and configuration writes."""
    env = Tracker(dut, seed=seed())
    await env.start()
    reads = [CfgRead(1, 0x10, 2), CfgRead(2, 0x0, 1), CfgRead(2, 0x2, 1), CfgRead(3, 0x3d, 0),
             CfgRead(4, 0x104, 2), CfgRead(1, 0xFFC, 2)]
    for read in reads:
        env.read(read)
    env.cfg_write(5, 2, 0x44, 0x12345678)
    env.cfg_write(6, 1, 0x10, 0xCAFEF00D)
    await finish(env, reads)
    await env.wait_for(lambda: len(env.wdones) == 2, 500, "configuration write responses")
    check_reads(env, reads)
    assert sorted(env.wdones) == [(5, 2, OKAY), (6, 1, OKAY)], f"write responses {env.wdones}"
    kinds = sorted(r["kind"] for r in env.forwarded)
    assert kinds == [KIND_CFGRD] * 6 + [KIND_CFGWR] * 2, f"forwarded kinds {kinds}"
    assert env.errors == [], f"unexpected errors {env.errors}"


@cocotb.test()
async def test_unexpected(dut):
    """Completions that fail a check are dropped and reported, and the request still completes."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    read = Read(2, 0x30040, 5, 3)
    env.read(read)
    await env.wait_for(lambda: len(env.forwarded) == 1, 200, "the request")
    req = env.forwarded[0]
    tag = req["tag"]
    good = mrd_completions(env.rng, tag, req["addr"], req["len"], req["first_be"],
                           req["last_be"], 64, 1)
    assert len(good) == 2, "the read should split in two"
    bad = [
        Completion(tag ^ 0x40, 0, byte_count=128, lower_addr=0x40, length=16, has_data=True,
                   data_start=0x40, data_end=0x80),
        Completion(tag ^ 0x01, 0, byte_count=128, lower_addr=0x40, length=16, has_data=True,
                   data_start=0x40, data_end=0x80),
        Completion(tag, 0, byte_count=120, lower_addr=0x40, length=16, has_data=True,
                   data_start=0x40, data_end=0x80),
        Completion(tag, 0, byte_count=128, lower_addr=0x44, length=15, has_data=True,
                   data_start=0x44, data_end=0x80),
        Completion(tag, 0, byte_count=128, lower_addr=0x40, length=8, has_data=True,
                   data_start=0x40, data_end=0x60),
        Completion(tag, 0, byte_count=128, lower_addr=0x40, length=16, has_data=True,
                   data_start=0x40, data_end=0x80, requester_id=0x0209),
        Completion(tag, 5, byte_count=128, lower_addr=0x40, length=0, has_data=False),
    ]
    await env.cycles(20)
    for cpl in bad:
        env.send_completion(cpl)
    env.send_completion(good[0])
    env.send_completion(Completion(tag, 0, byte_count=128, lower_addr=0x40, length=16,
                                   has_data=True, data_start=0x40, data_end=0x80))
    env.send_completion(good[1])
    await finish(env, [read])
    check_reads(env, [read])
    unexpected = [code for _, code in env.errors if code == ERR_CPL_UNEXP]
    assert len(unexpected) == len(bad) + 1, f"{len(unexpected)} unexpected completions reported"
    assert all(code == ERR_CPL_UNEXP for _, code in env.errors), f"errors {env.errors}"
    assert len(env.err_headers) == len(bad) + 1, "headers not logged with the reports"
    await env.cycles(10)
    env.send_completion(good[1])
    await env.cycles(20)
    assert len(env.errors) == len(bad) + 2, "a completion after the end was not reported"


@cocotb.test()
async def test_status(dut):
    """UR, CA, CRS and poisoned completions fail their reads with SLVERR."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    reads = [Read(1, 0x40000, 5, 7), Read(2, 0x40100, 5, 7), Read(3, 0x40200, 5, 1),
             Read(4, 0x40300, 5, 7), Read(5, 0x40400, 5, 3)]
    for read in reads:
        env.read(read)
    await env.wait_for(lambda: len(env.forwarded) == 5, 300, "the requests")
    await env.cycles(20)
    reqs = env.forwarded
    parts = [mrd_completions(env.rng, r["tag"], r["addr"], r["len"], r["first_be"],
                             r["last_be"], 64, 3) for r in reqs]
    env.send_completion(Completion(reqs[0]["tag"], UR, byte_count=256, lower_addr=0))
    env.send_completion(parts[1][0])
    env.send_completion(Completion(reqs[1]["tag"], CA, byte_count=192, lower_addr=0x40))
    env.send_completion(Completion(reqs[2]["tag"], CRS, byte_count=64, lower_addr=0))
    poisoned = parts[3]
    poisoned[1].poisoned = True
    for cpl in poisoned:
        env.send_completion(cpl)
    for cpl in parts[4]:
        env.send_completion(cpl)
    await finish(env, reads)
    check_reads(env, reads, failed=reads[:4])
    codes = sorted(code for _, code in env.errors)
    assert codes == sorted([ERR_CPL_UR, ERR_CPL_CA, ERR_CPL_CRS, ERR_POISONED]), \
        f"errors {env.errors}"


@cocotb.test()
async def test_error_all_ones(dut):
    """With all-ones errors a failed read returns OKAY and all-ones data, and local reads go out."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    dut.err_all_ones.value = 1
    failed = Read(7, 0x50000, 5, 2)
    good = Read(7, 0x50100, 5, 1)
    env.read(failed)
    env.local_read(7, 3, SLVERR, 0)
    env.local_read(8, 1, OKAY, 1)
    env.read(good)
    await env.wait_for(lambda: len(env.forwarded) == 2, 300, "the requests")
    env.send_completion(Completion(env.forwarded[0]["tag"], UR, byte_count=96, lower_addr=0))
    r = env.forwarded[1]
    for cpl in mrd_completions(env.rng, r["tag"], r["addr"], r["len"], r["first_be"],
                               r["last_be"], 64, 0):
        env.send_completion(cpl)
    await env.wait_for(lambda: len(env.r_beats) == 3 + 4 + 2 + 2, 2000, "R beats")
    beats7 = [b for b in env.r_beats if b["id"] == 7]
    beats8 = [b for b in env.r_beats if b["id"] == 8]
    assert [b["resp"] for b in beats7[:3]] == [OKAY] * 3, "failed read not OKAY"
    assert all(b["data"] == (1 << 256) - 1 for b in beats7[:3]), "failed read not all ones"
    assert [b["resp"] for b in beats7[3:7]] == [SLVERR] * 4, "local read response"
    assert [b["last"] for b in beats7[3:7]] == [0, 0, 0, 1], "local read RLAST"
    assert [b["data"] for b in beats8] == [(1 << 256) - 1] * 2, "local all-ones data"
    for i, beat in enumerate(beats7[7:]):
        for lane, value in good.expect(i).items():
            assert (beat["data"] >> (8 * lane)) & 0xFF == value, "good read data after errors"


@cocotb.test()
async def test_fence(dut):
    """Read data waits until the BRESP and MSI-X counts reach the completion's fences."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    env.bresp_count = 0xFFFE
    env.msi_count = 0x0005
    read = Read(3, 0x60000, 5, 1)
    env.read(read)
    await env.wait_for(lambda: len(env.forwarded) == 1, 300, "the request")
    r = env.forwarded[0]
    cpls = mrd_completions(env.rng, r["tag"], r["addr"], r["len"], r["first_be"],
                           r["last_be"], 64, 0)
    cpls[-1].wr_fence = 0x0001
    cpls[-1].msi_fence = 0x0006
    for cpl in cpls:
        env.send_completion(cpl)
    await env.cycles(60)
    assert env.r_beats == [], "read data left before its write fence"
    env.bresp_count = 0x0001
    await env.cycles(60)
    assert env.r_beats == [], "read data left before its MSI-X fence"
    env.msi_count = 0x0006
    await finish(env, [read], limit=200)
    check_reads(env, [read])


@cocotb.test()
async def test_fence_stays_passed(dut):
    """An ended read through one fence stays through while it waits on the other one.

    The first read passes its write fence and waits on its MSI-X fence, and the second ends behind
    it. The BRESP count then runs on by more than half its range, a step a cycle, before the MSI-X
    count reaches the fence of both reads.
    """
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    env.bresp_count = 0x0012
    env.msi_count = 0x0005
    reads = [Read(3, 0x60000, 5, 1), Read(4, 0x61000, 5, 0)]
    for read in reads:
        env.read(read)
    await env.wait_for(lambda: len(env.forwarded) == len(reads), 300, "the requests")
    for number, r in enumerate(env.forwarded):
        cpls = mrd_completions(env.rng, r["tag"], r["addr"], r["len"], r["first_be"],
                               r["last_be"], 64, 0)
        cpls[-1].wr_fence = 0x0010 + 2 * number
        cpls[-1].msi_fence = 0x0006
        for cpl in cpls:
            env.send_completion(cpl)
    await env.cycles(80)
    assert env.r_beats == [], "read data left before its MSI-X fence"

    # Run the BRESP count on by 0x9000, then pass the MSI-X fence
    dut._log.info("cpl: BRESP count runs on by 0x9000 with the reads held")
    for _ in range(0x90):
        env.bresp_count = (env.bresp_count + 0x100) & 0xFFFF
        await env.cycles(1)
    env.msi_count = 0x0006
    await finish(env, reads, limit=300)
    check_reads(env, reads)


@cocotb.test()
async def test_header_lookup(dut):
    """The screen lookup follows the tag table, and header errors are marked as repeats."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    reads = [Read(1, 0x48000, 5, 7), Read(2, 0x48100, 5, 3)]
    for read in reads:
        env.read(read)
    await env.wait_for(lambda: len(env.forwarded) == 2, 300, "the requests")
    await env.cycles(10)
    waiting_tag, other_tag = env.forwarded[0]["tag"], env.forwarded[1]["tag"]

    # Look up a waiting tag, the same index at another generation, and a free index
    free_index = next(index for index in range(64) if index not in (waiting_tag & 0x3F, other_tag & 0x3F))
    cases = [(waiting_tag, 1), (waiting_tag ^ 0x40, 0), (waiting_tag ^ 0xC0, 0), (free_index, 0)]
    for tag, expected in cases:
        dut.look_tag.value = tag
        await FallingEdge(dut.clk)
        seen = int(dut.look_waiting.value)
        dut._log.info("cpl: lookup of tag %#04x gives waiting %d", tag, seen)
        assert seen == expected, f"lookup of tag {tag:#04x} gave {seen}, expected {expected}"

    # A UR completion is a repeat of the header's report, a wrong byte count is not
    env.send_completion(Completion(waiting_tag, UR, byte_count=256, lower_addr=0))
    parts = mrd_completions(env.rng, other_tag, env.forwarded[1]["addr"], env.forwarded[1]["len"],
                            env.forwarded[1]["first_be"], env.forwarded[1]["last_be"], 64, 0)
    wrong = copy.copy(parts[0])
    wrong.byte_count += 4
    env.send_completion(wrong)
    await env.wait_for(lambda: len(env.errors) >= 2, 400, "the reports")
    await env.cycles(10)
    dut._log.info("cpl: errors %s, repeats %s", env.errors, env.repeats)
    assert [code for _, code in env.errors] == [ERR_CPL_UR, ERR_CPL_UNEXP], f"errors {env.errors}"
    ur_cycle, unexp_cycle = env.errors[0][0], env.errors[1][0]
    assert [cycle for cycle, _ in env.repeats] == [ur_cycle], \
        f"repeats at {env.repeats}, expected the UR report at cycle {ur_cycle} only"
    assert unexp_cycle not in [cycle for cycle, _ in env.repeats], "the byte count error marked as a repeat"

    # The lookup shows the UR's tag no longer waiting
    dut.look_tag.value = waiting_tag
    await FallingEdge(dut.clk)
    assert int(dut.look_waiting.value) == 0, "tag still waiting after its UR completion"
    dut.look_tag.value = 0
    for cpl in parts:
        env.send_completion(cpl)
    await finish(env, reads)
    check_reads(env, reads, failed=reads[:1])


@cocotb.test()
async def test_timeout(dut):
    """A read with no completion times out, and its late completion is unexpected."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    dut.cpl_timeout_us.value = 5
    lost = Read(4, 0x70000, 5, 0)
    env.read(lost)
    await env.wait_for(lambda: len(env.forwarded) == 1, 300, "the request")
    req = env.forwarded[0]
    sent = env.cycle
    await finish(env, [lost], limit=400)
    check_reads(env, [lost], failed=[lost])
    timeouts = [cycle for cycle, code in env.errors if code == ERR_CPL_TIMEOUT]
    assert len(timeouts) == 1, f"errors {env.errors}"
    waited = (timeouts[0] - sent) / US_CYCLES
    dut._log.info("cpl: timeout reported %.1f us after the request left", waited)
    assert 5 <= waited <= 5 + 1 + (64 + 16) / US_CYCLES, f"timeout after {waited} us"
    late = mrd_completions(env.rng, req["tag"], req["addr"], req["len"], req["first_be"],
                           req["last_be"], 64, 0)
    for cpl in late:
        env.send_completion(cpl)
    await env.cycles(20)
    assert [code for _, code in env.errors] == [ERR_CPL_TIMEOUT, ERR_CPL_UNEXP], \
        f"errors {env.errors}"
    # Reach the same index again once its rest is over; it must carry the next generation
    await env.cycles(REST_WAIT)
    env.auto_complete = True
    dut.cpl_timeout_us.value = 1000
    reads = [Read(n % 16, 0x71000 + 0x100 * n, 5, 0) for n in range(64)]
    for read in reads:
        env.read(read)
    await finish(env, reads)
    again = [r["tag"] for r in env.forwarded[1:] if (r["tag"] & 0x3F) == (req["tag"] & 0x3F)]
    assert again and again[0] == ((req["tag"] + 0x40) & 0xFF), \
        f"index reused with tag {again} after {req['tag']:#x} failed"


@cocotb.test()
async def test_tag_exhaustion(dut):
    """With every tag in use further requests wait, then all complete."""
    env = Tracker(dut, seed=seed(), cpl_delay=(400, 500))
    await env.start()
    reads = [Read(n % 16, 0x80000 + 0x100 * n, 5, 1) for n in range(80)]
    for read in reads:
        env.read(read)
    await env.wait_for(lambda: int(dut.tags_used.value) == 64, 400, "all tags in use")
    await env.cycles(50)
    assert len(env.forwarded) == 64, f"{len(env.forwarded)} requests with 64 tags"
    assert int(dut.np_ready.value) == 0, "a request accepted with no free tag"
    await finish(env, reads)
    check_reads(env, reads)
    indices = [r["tag"] & 0x3F for r in env.forwarded]
    assert indices[:64] == list(range(64)), "fresh tags not taken in order"
    dut._log.info("cpl: %d reads through 64 tags", len(reads))


@cocotb.test()
async def test_contain_latency(dut):
    """Sixteen single-beat reads, one per ID, are answered within 64 cycles of containment."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    reads = [Read(n, 0x90000 + 0x100 * n, 5, 0) for n in range(16)]
    for read in reads:
        env.read(read)
    await env.wait_for(lambda: len(env.forwarded) == 16, 400, "the requests")
    await env.cycles(20)
    trigger = env.cycle
    env.contained = 1
    await env.wait_for(lambda: len(env.r_beats) == 16, 200, "the answers")
    last = max(b["cycle"] for b in env.r_beats) - trigger
    dut._log.info("cpl: 16 reads answered %d cycles after containment", last)
    assert last <= 64, f"last answer {last} cycles after containment"
    check_reads(env, reads, failed=reads)
    # All 64 tags with single-beat reads
    env.contained = 0
    env.release = 1
    await env.cycles(4)
    env.r_beats.clear()
    env.forwarded.clear()
    reads = [Read(n % 16, 0x91000 + 0x100 * n, 5, 0) for n in range(64)]
    for read in reads:
        env.read(read)
    await env.wait_for(lambda: len(env.forwarded) == 64, 800, "the requests")
    await env.cycles(20)
    trigger = env.cycle
    env.contained = 1
    await env.wait_for(lambda: len(env.r_beats) == 64, 400, "the answers")
    last = max(b["cycle"] for b in env.r_beats) - trigger
    dut._log.info("cpl: 64 reads answered %d cycles after containment", last)
    check_reads(env, reads, failed=reads)


@cocotb.test()
async def test_contain_release(dut):
    """Requests in containment are answered unsent, and release keeps generations."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    first = Read(1, 0xA0000, 5, 3)
    env.read(first)
    env.cfg_write(2, 3, 0x10, 0x1)
    await env.wait_for(lambda: len(env.forwarded) == 2, 300, "the requests")
    old = env.forwarded[0]
    await env.cycles(10)
    env.contained = 1
    await env.cycles(3)
    during = Read(1, 0xA0100, 5, 1)
    env.read(during)
    env.cfg_write(3, 0, 0x20, 0x2)
    late = mrd_completions(env.rng, old["tag"], old["addr"], old["len"], old["first_be"],
                           old["last_be"], 64, 0)
    for cpl in late:
        env.send_completion(cpl)
    await finish(env, [first, during])
    await env.wait_for(lambda: len(env.wdones) == 2, 200, "write responses")
    check_reads(env, [first, during], failed=[first, during])
    assert sorted(env.wdones) == [(2, 3, SLVERR), (3, 0, SLVERR)], f"responses {env.wdones}"
    assert len(env.forwarded) == 2, "a request was forwarded during containment"
    assert env.errors == [], f"errors in containment {env.errors}"
    env.contained = 0
    env.release = 1
    await env.cycles(4)
    env.r_beats.clear()
    env.auto_complete = True
    after = Read(1, 0xA0200, 5, 3)
    env.read(after)
    await env.wait_for(lambda: len(env.forwarded) == 3, 300, "the request after release")
    new = env.forwarded[2]
    assert new["tag"] & 0x3F == old["tag"] & 0x3F, "release did not restart allocation"
    assert new["tag"] == (old["tag"] + 0x40) & 0xFF, "generation lost in release"
    env.auto_complete = False
    for cpl in late:
        env.send_completion(cpl)
    await env.cycles(30)
    assert [code for _, code in env.errors] == [ERR_CPL_UNEXP] * len(late), \
        f"errors {env.errors}"
    env.auto_complete = True
    env.cpl_pending[new["tag"]] = env.completions_for(new)
    env.cpl_ready_at[new["tag"]] = env.cycle
    await finish(env, [after])
    check_reads(env, [after])


@cocotb.test()
async def test_idle_waits_for_late_completion(dut):
    """A completion taken in the cycle that containment starts keeps the tracker from idling until it is through.

    The CplD is longer than its request, so the checks count it as unexpected after the trigger.
    """
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    read = Read(1, 0xB0000, 5, 0)
    env.read(read)
    await env.wait_for(lambda: len(env.forwarded) == 1, 300, "the request")
    await env.cycles(10)

    # Answer the one-beat read with a CplD of 512 bytes, which outlasts the read's error answer
    request = env.forwarded[0]
    late = mrd_completions(env.rng, request["tag"], request["addr"], 128, 0xF, 0xF, 128, 0)
    assert len(late) == 1 and len(late[0].beats) > 4, "expected one completion of several beats"

    # Record every handshake and the idle flag, and contain the tracker at the first beat
    fires = []
    idle = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            idle.append((env.cycle, int(dut.cpl_idle.value)))
            if int(dut.cpl_valid.value) and int(dut.cpl_ready.value):
                fires.append(env.cycle)
                if len(fires) == 1:
                    env.contained = 1

    watcher = cocotb.start_soon(watch())
    env.send_completion(late[0])
    await env.wait_for(lambda: len(fires) == len(late[0].beats), 200, "the completion's beats")
    await finish(env, [read])
    watcher.cancel()
    dut._log.info("cpl: completion taken in cycles %d to %d, idle from cycle %s", fires[0], fires[-1],
                  next((cycle for cycle, value in idle if value and cycle > fires[0]), None))
    early = [cycle for cycle, value in idle if value and fires[0] <= cycle <= fires[-1]]
    assert not early, f"tracker idle in cycles {early} while the completion was still being taken"
    check_reads(env, [read], failed=[read])
    codes = [code for _, code in env.errors]
    assert codes == [ERR_CPL_UNEXP], f"errors {env.errors}, expected one unexpected completion from the checks"


@cocotb.test()
async def test_random_reads(dut):
    """Random reads of every shape with random stalls, checked per ID."""
    s = seed()
    rng = random.Random(s * 7919)
    env = Tracker(dut, seed=s, rcb=rng.choice([64, 128]), rready_rate=rng.choice([1.0, 0.7]),
                  npreq_rate=rng.choice([1.0, 0.6]), splits=3, cpl_delay=(2, 60))
    await env.start()
    reads = []
    for n in range(200):
        rid = rng.randrange(16)
        if rng.random() < 0.1:
            read = CfgRead(rid, rng.randrange(0, 1024) * 4 + rng.choice([0, 0, 2, 3]), 0)
        else:
            read = random_read(rng, rid, 0x100000 * rng.randrange(1, 4))
        reads.append(read)
        env.read(read)
    dut._log.info("cpl: %d random reads queued, rcb %d", len(reads), env.rcb)
    await finish(env, reads, limit=60000)
    check_reads(env, reads)
    assert env.errors == [], f"unexpected errors {env.errors}"
    dut._log.info("cpl: %d R beats checked", len(env.r_beats))


@cocotb.test()
async def test_timeout_sweep(dut):
    """Completions swept across the timeout either complete the read or fail it, never both."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    dut.cpl_timeout_us.value = 2
    outcomes = set()
    for step, delay in enumerate(range(16, 160, 3)):
        read = Read(step % 16, 0xB0000 + 0x100 * step, 5, 3)
        env.r_beats.clear()
        env.errors.clear()
        start = len(env.forwarded)
        env.read(read)
        await env.wait_for(lambda: len(env.forwarded) == start + 1, 200, "the request")
        req = env.forwarded[-1]
        cpls = mrd_completions(env.rng, req["tag"], req["addr"], req["len"], req["first_be"],
                               req["last_be"], 64, 1)
        await env.cycles(delay)
        for cpl in cpls:
            env.send_completion(cpl)
        await finish(env, [read], limit=400)
        await env.cycles(10)
        codes = [code for _, code in env.errors]
        resp = {beat["resp"] for beat in env.r_beats}
        timed_out = ERR_CPL_TIMEOUT in codes
        outcomes.add(timed_out)
        if timed_out:
            assert resp == {SLVERR}, f"delay {delay}: timed out but answered {resp}"
            assert codes.count(ERR_CPL_TIMEOUT) == 1, f"delay {delay}: errors {codes}"
            assert set(codes) <= {ERR_CPL_TIMEOUT, ERR_CPL_UNEXP}, f"delay {delay}: {codes}"
        else:
            assert resp == {OKAY} and codes == [], f"delay {delay}: {resp} with errors {codes}"
            check_reads(env, [read])
    dut._log.info("cpl: timeout sweep saw outcomes %s", sorted(outcomes))
    assert outcomes == {False, True}, f"the sweep saw only {outcomes}"


# The tracker's error output is in the error cycle, which follows the timeout cycle by one. The scan
# restarts 2 cycles after a release, and a tag index is examined one cycle after its scan slot.
TIMEOUT_REPORT = 1
SCAN_START = 2

# A completion this many cycles before the timeout cycle is judged by then, so it holds nothing
EARLY_OFFSET = -16
SCAN_PERIOD = 64


async def timeout_trial(env, number, plan, splits=1):
    """Release the tracker on the scan period, start one 128-byte read and receive the completions of plan.

    Every trial starts in the same phase of the tag scan and the microsecond tick, so its request times
    out in the same cycle after the release. The read is answered by splits + 1 completions, and plan
    lists (cycle after the release, completion, start position) for those that are sent. Return the
    release cycle and the read.
    """
    await env.wait_for(lambda: int(env.dut.tags_used.value) == 0 and not env.received and
                       env.cpl_stream is None, 400, "an idle tracker")
    await env.wait_for(lambda: env.cycle % SCAN_PERIOD == 0, SCAN_PERIOD + 1, "the scan period")
    releases = len(env.release_cycles)
    env.release = 1
    await env.wait_for(lambda: len(env.release_cycles) > releases, 4, "the release")
    start = env.release_cycles[-1]
    env.sent_cycles.clear()
    env.errors.clear()
    env.r_beats.clear()
    read = Read(number % 16, 0xD0040 + 0x1000 * number, 5, 3)
    forwarded = len(env.forwarded)
    env.read(read)
    await env.wait_for(lambda: len(env.forwarded) > forwarded, 200, "the request")
    req = env.forwarded[-1]
    parts = mrd_completions(env.rng, req["tag"], req["addr"], req["len"], req["first_be"],
                            req["last_be"], 64, splits)
    assert len(parts) == splits + 1, f"the read should split in {splits + 1} completions"
    for cycle, part, pos in plan:
        assert start + cycle > env.cycle, f"completion planned {cycle} cycles after the release is too early"
        env.receive_at(start + cycle, parts[part], pos)
    return start, read


async def predicted_timeout(env, start, timeout_us):
    """Return the timeout cycle of the trial's only request, counted from the release.

    It is the first examination of the tag index after the cycle of the (timeout_us + 1)th tick that
    follows the send, with the bench's ticks in every cycle that is a multiple of US_CYCLES.
    """
    await env.wait_for(lambda: env.sent_cycles, 20, "the send")
    (tag, sent), = env.sent_cycles.items()
    index = tag % SCAN_PERIOD
    ticks = 0
    cycle = sent
    while ticks < timeout_us + 1:
        ticks += int(cycle % US_CYCLES == 0)
        cycle += 1
    slot = (cycle - 1 - start - SCAN_START - index) % SCAN_PERIOD
    examined = cycle - 1 + (SCAN_PERIOD - slot) % SCAN_PERIOD + 1
    return examined - start


async def timeout_outcome(env, read, failed, held=0):
    """Wait for the read's answer, and return its error codes with their cycles and any fault in the answer."""
    await finish(env, [read], limit=1000, held=held)
    await env.cycles(SCAN_PERIOD + 8)
    try:
        check_reads(env, [read], failed=[read] if failed else [])
        fault = None
    except AssertionError as error:
        fault = str(error)
    return sorted(env.errors), fault


@cocotb.test()
async def test_timeout_cycle_sweep(dut):
    """A final or non-final completion 16 cycles before the timeout cycle and from 4 before to 2 after it."""
    env = Tracker(dut, seed=seed(), auto_complete=False, sent_delay=(3, 3))
    await env.start()
    dut.cpl_timeout_us.value = 1

    # Find the timeout cycle from a read that gets no completion
    # Predict the timeout cycle from the send, the ticks and the scan, and check it on a read without
    # completions
    start, read = await timeout_trial(env, 0, [])
    timeout_cycle = await predicted_timeout(env, start, 1)
    errors, fault = await timeout_outcome(env, read, failed=True)
    assert fault is None and errors == [(start + timeout_cycle + TIMEOUT_REPORT, ERR_CPL_TIMEOUT)], \
        f"lone read: errors {[(cycle - start, code) for cycle, code in errors]}, {fault}, " \
        f"expected the timeout cycle {timeout_cycle} after the release"
    phase = start % SCAN_PERIOD
    dut._log.info("cpl: a lone read times out %d cycles after its release, as predicted", timeout_cycle)

    # Sweep the first beat of a final completion, then of the first of two, across that cycle
    problems = []
    number = 1
    for final in (True, False):
        kind = "final" if final else "non-final"
        for offset in (EARLY_OFFSET, *range(-4, 3)):
            pos = offset % 2
            start, read = await timeout_trial(env, number, [(timeout_cycle + offset, 0, pos)],
                                              splits=0 if final else 1)
            number += 1
            assert start % SCAN_PERIOD == phase, f"trial released in phase {start % SCAN_PERIOD}, expected {phase}"
            assert await predicted_timeout(env, start, 1) == timeout_cycle, "trial sent its request in another phase"

            # Apply a completion received by the timeout cycle, and take a held timeout one scan later
            applied = offset <= 0
            held = applied and offset > EARLY_OFFSET
            completes = final and applied
            expect = []
            if not completes:
                taken = timeout_cycle + (SCAN_PERIOD if held else 0) + TIMEOUT_REPORT
                expect.append((start + taken, ERR_CPL_TIMEOUT))
            if not applied:
                expect.append(ERR_CPL_UNEXP)

            errors, fault = await timeout_outcome(env, read, failed=not completes)
            got = [(cycle, code) if code == ERR_CPL_TIMEOUT else code for cycle, code in errors]
            outcome = "completed" if completes else "failed"
            dut._log.info("cpl: %s completion %+d cycles from the timeout cycle at position %d, read to be %s, "
                          "errors %s", kind, offset, pos, outcome, [(cycle - start, code) for cycle, code in errors])
            if fault is not None:
                problems.append(f"{kind} at {offset:+d}: read not {outcome}, {fault}")
            if sorted(got, key=str) != sorted(expect, key=str):
                problems.append(f"{kind} at {offset:+d}: errors {got}, expected {expect}")

    # Answer a held tag again after its timeout cycle, which is unexpected while the timeout still comes
    start, read = await timeout_trial(env, number, [(timeout_cycle, 0, 0), (timeout_cycle + 2, 1, 1)])
    errors, fault = await timeout_outcome(env, read, failed=True)
    got = [(cycle, code) if code == ERR_CPL_TIMEOUT else code for cycle, code in errors]
    expect = [(start + timeout_cycle + SCAN_PERIOD + TIMEOUT_REPORT, ERR_CPL_TIMEOUT), ERR_CPL_UNEXP]
    dut._log.info("cpl: completions at the timeout cycle and 2 cycles later, errors %s",
                  [(cycle - start, code) for cycle, code in errors])
    if fault is not None:
        problems.append(f"held tag answered again: read not failed, {fault}")
    if sorted(got, key=str) != sorted(expect, key=str):
        problems.append(f"held tag answered again: errors {got}, expected {expect}")

    # Take a held timeout at the next examination when the completion that held it is never judged.
    # The completion keeps the index held and in use, so it is the last trial.
    start, read = await timeout_trial(env, number, [])
    env.stuck_at(start + timeout_cycle, env.forwarded[-1]["tag"])
    errors, fault = await timeout_outcome(env, read, failed=True, held=1)
    expect = [(start + timeout_cycle + SCAN_PERIOD + TIMEOUT_REPORT, ERR_CPL_TIMEOUT)]
    dut._log.info("cpl: completion at the timeout cycle that never reaches the checks, errors %s",
                  [(cycle - start, code) for cycle, code in errors])
    if fault is not None:
        problems.append(f"unjudged completion: read not failed, {fault}")
    if errors != expect:
        problems.append(f"unjudged completion: errors {errors}, expected {expect}")

    for problem in problems:
        dut._log.error("cpl: %s", problem)
    assert not problems, f"{len(problems)} differences from the timeout rule in 18 trials"
    dut._log.info("cpl: 18 trials around the timeout cycle checked")


async def fenced_burst(env, plan, fence, rready_low=0):
    """Hold a burst of reads behind a write fence, release it and return its R beats.

    rready_low keeps RREADY low for that many cycles after the release, so that the read-out fills up.
    """
    start = len(env.forwarded)
    first = len(env.r_beats)
    for read, forwarded in plan:
        if forwarded:
            env.read(read)
        else:
            env.local_read(read.rid, read.length, OKAY, 0)

    # Complete every segment behind the fence
    segments = sum(len(read.segments) for read, forwarded in plan if forwarded)
    await env.wait_for(lambda: len(env.forwarded) == start + segments, 400, "the requests")
    for r in env.forwarded[start:]:
        for cpl in mrd_completions(env.rng, r["tag"], r["addr"], r["len"], r["first_be"],
                                   r["last_be"], 64, 0):
            cpl.wr_fence = fence
            env.send_completion(cpl)
    await env.wait_for(lambda: not env.cpl_queue and not env.received and env.cpl_stream is None, 400,
                       "the completions")
    await env.cycles(20)
    early = len(env.r_beats) - first
    assert early == 0, f"{early} R beats left before their write fence"

    # Release the fence and collect the burst
    rate = env.rready_rate
    if rready_low:
        env.rready_rate = 0.0
    env.bresp_count = fence
    if rready_low:
        await env.cycles(rready_low)
        env.rready_rate = rate
    total = first + sum(read.length + 1 for read, _ in plan)
    await env.wait_for(lambda: len(env.r_beats) >= total, 400, "the R beats")
    return env.r_beats[first:total]


def check_burst(beats, plan):
    """Match the burst's R beats per ID, forwarded reads by data and local ones as zero OKAY."""
    for rid in sorted({read.rid for read, _ in plan}):
        got = [beat for beat in beats if beat["id"] == rid]
        pos = 0
        for read, forwarded in [(read, forwarded) for read, forwarded in plan
                                if read.rid == rid]:
            for i in range(read.length + 1):
                assert pos < len(got), f"ID {rid}: R beats missing"
                beat = got[pos]
                pos += 1
                assert beat["resp"] == OKAY and beat["last"] == int(i == read.length), \
                    f"ID {rid} read at {read.addr:#x} beat {i}: {beat}"
                if not forwarded:
                    assert beat["data"] == 0, f"ID {rid}: local answer with data"
                    continue
                for lane, value in read.expect(i).items():
                    assert (beat["data"] >> (8 * lane)) & 0xFF == value, \
                        f"ID {rid} read at {read.addr:#x} beat {i} lane {lane}"
        assert pos == len(got), f"ID {rid}: {len(got) - pos} R beats too many"


@cocotb.test()
async def test_read_rate(dut):
    """Released single-beat segments return one R beat per cycle, on one ID or on two."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    base = 0xC0000

    # Every local read sits behind a forwarded read of its ID, so the fence holds it too
    cases = [
        ("single-beat reads of one ID",
         [(Read(3, base + 0x100 * n, 5, 0), True) for n in range(8)]),
        ("two-segment reads of one ID",
         [(Read(4, base + 0x10E0 + 0x200 * n, 5, 1), True) for n in range(4)]),
        ("forwarded and local reads of one ID",
         [(Read(5, base + 0x2000 + 0x100 * n, 5, 0), n % 2 == 0) for n in range(8)]),
        ("single-beat reads of two IDs",
         [(Read(6 + 3 * (n % 2), base + 0x3000 + 0x100 * n, 5, 0), True) for n in range(16)]),
    ]
    for step, (name, plan) in enumerate(cases):
        dut._log.info("cpl: %s, %d reads behind a write fence", name, len(plan))
        beats = await fenced_burst(env, plan, step + 1)
        check_burst(beats, plan)
        span = beats[-1]["cycle"] - beats[0]["cycle"] + 1
        dut._log.info("cpl: %s, %d R beats in %d cycles, %.2f beats per cycle", name,
                      len(beats), span, len(beats) / span)
        assert span == len(beats), f"{name}: {len(beats)} R beats took {span} cycles"
    await env.wait_for(lambda: int(dut.tags_used.value) == 0, 200, "tags to return")
    assert env.errors == [], f"unexpected errors {env.errors}"


# Cycles of low RREADY that let the read-out fill before the burst is taken
LONG_BEHIND_SHORT_HOLD = 40


@cocotb.test()
async def test_read_rate_long_behind_short(dut):
    """Segments of four words behind one-beat segments of their ID return a beat per cycle once R is taken."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    base = 0xD0000

    # Seven 32-byte beats from the start of a 256-byte block read four words, one beat reads one
    lengths = [6, 0, 0, 6, 0, 0, 6, 0]
    plan = [(Read(3, base + 0x100 * n, 5, length), True) for n, length in enumerate(lengths)]
    dut._log.info("cpl: %d reads of 7 and 1 beats behind a write fence, RREADY low for %d cycles after it",
                  len(plan), LONG_BEHIND_SHORT_HOLD)
    beats = await fenced_burst(env, plan, 1, rready_low=LONG_BEHIND_SHORT_HOLD)
    check_burst(beats, plan)
    span = beats[-1]["cycle"] - beats[0]["cycle"] + 1
    gaps = [later["cycle"] for earlier, later in zip(beats, beats[1:]) if later["cycle"] != earlier["cycle"] + 1]
    dut._log.info("cpl: %d R beats in %d cycles, gaps before the beats of cycles %s", len(beats), span, gaps)
    assert span == len(beats), f"{len(beats)} R beats took {span} cycles, gaps before cycles {gaps}"
    await env.wait_for(lambda: int(dut.tags_used.value) == 0, 200, "tags to return")
    assert env.errors == [], f"unexpected errors {env.errors}"


# Sizes of the list in the cycle of a pop, named for the list turns that a same-cycle append meets
TURNS = {1: "one entry popped", 2: "two entries popped", 3: "three or more popped"}


@cocotb.test()
async def test_list_turns(dut):
    """Appends to one ID's segment list in the cycle of each kind of pop, checked by the R beats per ID."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    lists = dut.u_cpl.u_lists
    rid = 7
    seen = {"append to an empty list": 0, "append to one entry": 0, **{name: 0 for name in TURNS.values()}}
    count = [0]

    async def watch_list():
        while True:
            await FallingEdge(dut.clk)
            append = int(lists.append_valid.value) and int(lists.append_id.value) == rid
            pop = int(lists.pop_valid.value) and int(lists.pop_id.value) == rid
            if append and pop:
                seen[TURNS[min(count[0], 3)]] += 1
            elif append and count[0] == 0:
                seen["append to an empty list"] += 1
            elif append and count[0] == 1:
                seen["append to one entry"] += 1
            count[0] += int(bool(append)) - int(bool(pop))

    cocotb.start_soon(watch_list())
    reads = []
    addr = 0x340000
    fence = 0
    for held in range(1, 5):
        for delay in range(12):
            fence += 1

            # Hold single-beat reads of the ID behind a write fence
            plan = []
            for _ in range(held):
                plan.append(Read(rid, addr, 5, 0))
                addr += 0x100
            start = len(env.forwarded)
            for read in plan:
                env.read(read)
            await env.wait_for(lambda: len(env.forwarded) == start + held, 400, "the held requests")
            for req in env.forwarded[start:]:
                for cpl in mrd_completions(env.rng, req["tag"], req["addr"], req["len"], req["first_be"],
                                           req["last_be"], 64, 0):
                    cpl.wr_fence = fence
                    env.send_completion(cpl)
            await env.wait_for(lambda: not env.cpl_queue and not env.received and env.cpl_stream is None, 400,
                               "the held completions")
            await env.cycles(20)

            # Release them and append another read of the ID while they are popped
            extra = Read(rid, addr, 5, 0)
            addr += 0x100
            env.bresp_count = fence
            await env.cycles(delay)
            start = len(env.forwarded)
            env.read(extra)
            await env.wait_for(lambda: len(env.forwarded) == start + 1, 400, "the appended request")
            for cpl in mrd_completions(env.rng, env.forwarded[start]["tag"], env.forwarded[start]["addr"],
                                       env.forwarded[start]["len"], env.forwarded[start]["first_be"],
                                       env.forwarded[start]["last_be"], 64, 0):
                env.send_completion(cpl)
            reads += plan + [extra]
            total = sum(r.length + 1 for r in reads)
            await env.wait_for(lambda: len(env.r_beats) >= total, 600, "the R beats")
        dut._log.info("cpl: %d held reads released, list turns so far %s", held, seen)

    await finish(env, reads)
    check_reads(env, reads)
    assert env.errors == [], f"unexpected errors {env.errors}"
    missed = [name for name, hits in seen.items() if not hits]
    assert not missed, f"list turns never met: {missed}"


# Reads per round of the burst held behind a write fence, and of the reads whose completions are
# written while the burst returns
RATE_BURST = 12
RATE_WRITERS = 8


def segment_gaps(beats):
    """Return the R beats of every segment that do not follow the beat before them by one cycle."""
    gaps = []
    by_id = {}
    for beat in beats:
        by_id.setdefault(beat["id"], []).append(beat)
    for rid, got in by_id.items():
        for before, after in zip(got, got[1:]):
            if not before["last"] and after["cycle"] != before["cycle"] + 1:
                gaps.append((rid, before["cycle"], after["cycle"]))
    return gaps


@cocotb.test()
async def test_read_rate_during_writes(dut):
    """Released segments of 2 to 8 beats on several IDs return a beat per cycle while other segments are written."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    rng = env.rng
    words = []

    async def watch_writes():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.u_cpl.wq_valid.value) and int(dut.u_cpl.wq_ready.value) and int(dut.u_cpl.wq_word.value):
                words.append(env.cycle)

    cocotb.start_soon(watch_writes())
    reads = []
    for step in range(4):
        fence = step + 1
        base = 0x200000 + 0x10000 * step

        # Queue the burst, one segment per read with its beats anywhere in the segment
        burst = []
        for n in range(RATE_BURST):
            count = rng.randint(2, 8)
            slot = rng.randint(0, 8 - count)
            burst.append(Read(n % 4, base + 0x100 * n + 0x20 * slot, 5, count - 1))
        start = len(env.forwarded)
        for read in burst:
            env.read(read)
        await env.wait_for(lambda: len(env.forwarded) == start + RATE_BURST and not env.sent_queue, 400,
                           "the burst's requests")

        # Write the burst's data behind the fence
        for req in env.forwarded[start:]:
            for cpl in mrd_completions(rng, req["tag"], req["addr"], req["len"], req["first_be"],
                                       req["last_be"], 64, rng.randrange(3)):
                cpl.wr_fence = fence
                env.send_completion(cpl)
        await env.wait_for(lambda: not env.cpl_queue and not env.received and env.cpl_stream is None, 600,
                           "the burst's completions")
        await env.cycles(8)
        assert len(env.r_beats) == sum(r.length + 1 for r in reads), "R beats left before their write fence"

        # Send reads of 51 DW on other IDs, held back from completion
        writers = [Read(8 + n % 4, base + 0x8000 + 0x100 * n + 0x14, 5, 6) for n in range(RATE_WRITERS)]
        start = len(env.forwarded)
        for read in writers:
            env.read(read)
        await env.wait_for(lambda: len(env.forwarded) == start + RATE_WRITERS and not env.sent_queue, 400,
                           "the other requests")

        # Complete the other reads and release the burst while their data is written
        first = len(env.r_beats)
        written = len(words)
        for req in env.forwarded[start:]:
            for cpl in mrd_completions(rng, req["tag"], req["addr"], req["len"], req["first_be"],
                                       req["last_be"], 64, rng.randrange(2)):
                cpl.wr_fence = fence - 1
                env.send_completion(cpl)
        await env.cycles(4 + rng.randrange(6))
        env.bresp_count = fence
        reads += burst + writers
        total = sum(r.length + 1 for r in reads)
        await env.wait_for(lambda: len(env.r_beats) >= total, 1000, "the R beats")
        beats = env.r_beats[first:]
        overlap = [cycle for cycle in words[written:] if beats[0]["cycle"] <= cycle <= beats[-1]["cycle"]]
        gaps = segment_gaps(beats)
        dut._log.info("cpl: round %d, %d R beats from cycle %d to %d, %d words written among them, "
                      "%d gaps inside segments", step, len(beats), beats[0]["cycle"], beats[-1]["cycle"],
                      len(overlap), len(gaps))
        assert len(overlap) >= RATE_WRITERS, f"round {step}: only {len(overlap)} words written during the burst"
        assert gaps == [], f"round {step}: R beats missing inside segments, as (ID, cycle, next cycle) {gaps}"

    await finish(env, reads)
    check_reads(env, reads)
    assert env.errors == [], f"unexpected errors {env.errors}"


# Rounds of the test of a segment read behind its last word, and how many of them must take
# that word from an urgent write queue
BEHIND_ROUNDS = 12
BEHIND_URGENT = 3


def single_completion(env, req):
    """Return the one completion of a request."""
    return mrd_completions(env.rng, req["tag"], req["addr"], req["len"], req["first_be"],
                           req["last_be"], 64, 0)[0]


@cocotb.test()
async def test_read_behind_last_word(dut):
    """A chained segment is selected as soon as its last word leaves a full write queue, and returns its data."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    rng = env.rng
    cpl = dut.u_cpl
    taken = {}
    selected = {}
    first_read = {}

    # Note the cycle of every tag's last write queue entry, selection and first RAM read
    async def watch():
        while True:
            await FallingEdge(dut.clk)
            if int(cpl.wq_valid.value) and int(cpl.wq_ready.value) and int(cpl.wq_done.value):
                taken[int(cpl.wq_done_idx.value)] = (env.cycle, int(cpl.wq_urgent.value))
            if int(cpl.sel_fire.value):
                selected[int(cpl.sel_tag.value)] = env.cycle
            if int(cpl.u_rdout.read_go.value):
                first_read.setdefault(int(cpl.u_rdout.load_tag_q.value), env.cycle)

    cocotb.start_soon(watch())
    reads = []
    urgent_rounds = 0
    for step in range(BEHIND_ROUNDS):
        base = 0x400000 + 0x10000 * step
        skip = step % 4
        lead = 8 + step % 6
        trail = 2 + step // 6

        # Queue a read whose third segment is one beat, then single-beat reads of the same ID,
        # which wait behind it
        target = Read(1, base + 0x20 * skip, 5, 16 - skip)
        fillers = [Read(1, base + 0x1000 + 0x100 * n + 0x20 * rng.randrange(8), 5, 0)
                   for n in range(lead + trail)]
        start = len(env.forwarded)
        for read in [target] + fillers:
            env.read(read)
        count = len(target.segments) + len(fillers)
        await env.wait_for(lambda: len(env.forwarded) == start + count and not env.sent_queue, 400,
                           "the round's requests")
        leading = env.forwarded[start:start + 2]
        last = env.forwarded[start + 2]
        others = env.forwarded[start + 3:start + count]

        # Complete the first two segments, whose reads compete with the single-word completions
        # behind them, and then the last segment among more of them
        for req in leading:
            for c in mrd_completions(rng, req["tag"], req["addr"], req["len"], req["first_be"],
                                     req["last_be"], 64, rng.randrange(3)):
                env.send_completion(c)
        for req in others[:lead]:
            env.send_completion(single_completion(env, req))
        env.send_completion(single_completion(env, last))
        for req in others[lead:]:
            env.send_completion(single_completion(env, req))
        reads += [target] + fillers
        total = sum(r.length + 1 for r in reads)
        await env.wait_for(lambda: len(env.r_beats) >= total, 1000, "the round's R beats")

        # Report how soon the last segment was selected and read after its last word
        index = last["tag"] & 0x3F
        cycle, urgent = taken[index]
        urgent_rounds += urgent
        dut._log.info("cpl: round %d, last word of tag %d taken in cycle %d with the write queue %s, "
                      "selected %d and first read %d cycles later", step, index, cycle,
                      "urgent" if urgent else "not urgent", selected[index] - cycle,
                      first_read[index] - cycle)
        assert selected[index] - cycle <= 2, \
            f"round {step}: segment selected {selected[index] - cycle} cycles after its last word"
        for req in env.forwarded[start:start + count]:
            taken.pop(req["tag"] & 0x3F, None)
            selected.pop(req["tag"] & 0x3F, None)
            first_read.pop(req["tag"] & 0x3F, None)

    await finish(env, reads)
    check_reads(env, reads)
    assert env.errors == [], f"unexpected errors {env.errors}"
    dut._log.info("cpl: %d of %d rounds took the last word from an urgent write queue", urgent_rounds,
                  BEHIND_ROUNDS)
    assert urgent_rounds >= BEHIND_URGENT, \
        f"only {urgent_rounds} rounds took the last word from an urgent write queue"


@cocotb.test()
async def test_cfg_write_meets_read_return(dut):
    """A configuration write's completion swept across a read's completion, one cycle at a time."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    checker = dut.u_cpl.u_cpl_checker
    meetings = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            if int(checker.rd_free_valid.value) and int(checker.wd_go.value):
                meetings.append(env.cycle)

    cocotb.start_soon(watch())

    async def later(delay, cpl):
        await env.cycles(delay)
        env.send_completion(cpl)

    reads = []
    writes = []
    distances = {}
    for number, offset in enumerate(range(-10, 11)):
        read = Read(number % 8, 0x30000 + 0x100 * number, 5, 0)
        slot = number % 4
        reads.append(read)
        writes.append((9, slot, OKAY))
        forwarded = len(env.forwarded)
        beats = len(env.r_beats)
        responses = len(env.wdones)
        env.read(read)
        env.cfg_write(9, slot, 0x40 + 4 * number, 0x5A000000 + number)
        await env.wait_for(lambda: len(env.forwarded) == forwarded + 2 and not env.sent_queue, 200,
                           "the read and the write to be sent")
        sent = {req["kind"]: req for req in env.forwarded[forwarded:]}
        mrd = mrd_completions(env.rng, sent[KIND_MRD]["tag"], sent[KIND_MRD]["addr"], sent[KIND_MRD]["len"],
                              sent[KIND_MRD]["first_be"], sent[KIND_MRD]["last_be"], env.rcb, 0)
        cocotb.start_soon(later(4 + max(0, -offset), mrd[0]))
        cocotb.start_soon(later(4 + max(0, offset), cfgwr_completion(sent[KIND_CFGWR]["tag"])))
        await env.wait_for(lambda: len(env.r_beats) > beats and len(env.wdones) > responses, 400,
                           "the read data and the write response")
        distance = env.wdone_cycles[-1] - env.r_beats[-1]["cycle"]
        distances[offset] = distance
        await env.cycles(8)
    dut._log.info("cpl: write response minus last R beat, by completion offset: %s", distances)
    dut._log.info("cpl: tag return and write end met in cycles %s", meetings)
    await finish(env, reads)
    check_reads(env, reads)
    assert env.wdones == writes, f"write responses {env.wdones}, expected {writes}"
    assert env.errors == [], f"unexpected errors {env.errors}"
    assert min(distances.values()) < 0 < max(distances.values()), f"the sweep did not cross, distances {distances}"


# The extra copy of a final completion, sent this many idle cycles after the first. At 16 the copy
# comes after the new read has taken the index.
DUP_GAPS = (0, 1, 2, 4, 8, 16)
# At most this many cycles in which the receive path keeps the extra copy from the checks, as when
# the stream stops inside it
DUP_LINGER = 40
# The new read at the old read's address, at another lower address, and 256 bytes on, where the
# lower address is the same
DUP_OFFSETS = {"same": 0x000, "near": 0x020, "far": 0x100}


def stale_byte(addr):
    """Device content when the first read is answered, which differs from what the second read sees."""
    return mem_byte(addr) ^ 0xA5


def timeout_cycle_at(sent, index, start, timeout_us):
    """The timeout cycle of a request on index sent in cycle sent, with the scan restarted by a release in start."""
    ticks = 0
    cycle = sent
    while ticks < timeout_us + 1:
        ticks += int(cycle % US_CYCLES == 0)
        cycle += 1
    slot = (cycle - 1 - start - SCAN_START - index) % SCAN_PERIOD
    examined = cycle - 1 + (SCAN_PERIOD - slot) % SCAN_PERIOD + 1
    while examined < sent + 3:
        examined += SCAN_PERIOD
    return examined


def beat_fault(beat, addr, content, what):
    """Compare one 32-byte R beat with the content at addr, or return what differs."""
    if beat["resp"] != OKAY:
        return f"{what}: RRESP {beat['resp']}"
    for lane in range(32):
        got = (beat["data"] >> (8 * lane)) & 0xFF
        if got != content(addr + lane):
            return f"{what}: lane {lane} {got:#04x}, expected {content(addr + lane):#04x}"
    return None


async def duplicate_trial(env, number, gap, offset, linger, at_timeout):
    """Answer a read with its final CplD twice while 63 other tags are in use and a new read waits for a tag.

    The first read takes index 0 after a release, and the other 63 are never sent, so they stay in use and
    never time out. The second copy follows the first after gap idle cycles, and with linger the receive
    path keeps it from the checks until the new read is sent (and then until the new read's timeout
    cycle if at_timeout), or for DUP_LINGER cycles. The new read is answered once, in the cycle after it
    is sent or in its timeout cycle. Return a list of differences from the expected outcome.
    """
    dut = env.dut
    await env.wait_for(lambda: int(dut.tags_used.value) == 0 and not env.received and
                       env.cpl_stream is None and not env.rx_plan, 2000, "an idle tracker")
    releases = len(env.release_cycles)
    env.release = 1
    await env.wait_for(lambda: len(env.release_cycles) > releases, 4, "the release")
    start = env.release_cycles[-1]
    # The first read is answered well within the long timeout, and the short one starts with its data
    timeout_us = 1 if at_timeout else 1000
    dut.cpl_timeout_us.value = 1000
    env.errors.clear()
    env.r_beats.clear()
    env.sent_cycles.clear()
    env.unsent.clear()
    forwarded = len(env.forwarded)

    base = 0xE0000 + 0x1000 * number
    first = Read(0, base, 5, 0)
    others = [Read(1 + n % 15, base + 0x200 + 0x20 * n, 5, 0) for n in range(63)]
    again = Read(0, base + offset, 5, 0)
    env.send_mask = [True] + [False] * 63 + [True]
    for read in [first, *others, again]:
        env.read(read)
    await env.wait_for(lambda: len(env.forwarded) > forwarded and env.sent_cycles, 200, "the first read")
    req = env.forwarded[forwarded]
    tag = req["tag"]
    assert tag & 0x3F == 0, f"first read after the release on tag {tag:#x}"
    # The new read's tag may be the same, so only its own send is kept
    del env.sent_cycles[tag]
    await env.wait_for(lambda: len(env.forwarded) >= forwarded + 64, 400, "the other 63 reads to take their tags")

    def copy():
        return Completion(tag, SC, byte_count=32, lower_addr=base & 0x7F, length=8, has_data=True,
                          data_start=base, data_end=base + 32, payload=stale_byte)

    extra = copy()
    when = env.cycle + 4
    env.receive_at(when, copy())
    env.receive_at(when + 1 + gap, extra, hold=10 ** 6 if linger else 0)
    deadline = when + 1 + gap + DUP_LINGER
    planned = False
    problems = []
    in_use_held = []
    own_cycle = None
    for _ in range(3000):
        entry = env.rx_entries.get(id(extra))
        held = entry is not None and entry[1] > env.cycle + 10 ** 5
        if held and env.cycle >= deadline:
            entry[1] = env.cycle
        # A copy that the screen took while the first read waited keeps its index held and in use
        if held and entry[2]:
            in_use_held.append(int(dut.tags_used.value))
        if any(b["id"] == 0 for b in env.r_beats):
            dut.cpl_timeout_us.value = timeout_us
        if not planned and len(env.forwarded) >= forwarded + 65:
            req_b = env.forwarded[forwarded + 64]
            if req_b["tag"] in env.sent_cycles:
                sent = env.sent_cycles[req_b["tag"]]
                own_cycle = (timeout_cycle_at(sent, req_b["tag"] & 0x3F, start, timeout_us)
                             if at_timeout else env.cycle + 2)
                if own_cycle <= env.cycle:
                    problems.append(f"the new read's timeout cycle {own_cycle - start} came before its "
                                    "completion could be planned")
                    own_cycle = env.cycle + 2
                own = mrd_completions(env.rng, req_b["tag"], req_b["addr"], req_b["len"],
                                      req_b["first_be"], req_b["last_be"], 64, 0)
                assert len(own) == 1
                env.receive_at(own_cycle, own[0])
                if held:
                    entry[1] = max(env.cycle + 1, own_cycle)
                planned = True
        if planned and len([b for b in env.r_beats if b["id"] == 0]) >= 2:
            break
        await RisingEdge(dut.clk)
    await env.cycles(SCAN_PERIOD + 16)

    applied, unexpected = duplicate_final_outcome()
    beats = [b for b in env.r_beats if b["id"] == 0]
    if len(beats) != 2:
        problems.append(f"{len(beats)} R beats for the two reads of ID 0")
    else:
        fault = beat_fault(beats[0], base, stale_byte, "first read")
        if fault:
            problems.append(fault)
        fault = beat_fault(beats[1], base + offset, stale_byte if applied else mem_byte, "new read")
        if fault:
            problems.append(fault)
    codes = [code for _, code in env.errors]
    if codes.count(ERR_CPL_UNEXP) != unexpected:
        problems.append(f"{codes.count(ERR_CPL_UNEXP)} unexpected completions, expected {unexpected}")
    if ERR_CPL_TIMEOUT in codes:
        problems.append(f"timeout reported {[c - start for c, code in env.errors if code == ERR_CPL_TIMEOUT]} "
                        f"cycles after the release, new read's completion at {own_cycle and own_cycle - start}")
    if set(codes) - {ERR_CPL_UNEXP, ERR_CPL_TIMEOUT}:
        problems.append(f"errors {codes}")
    if any(count != 64 for count in in_use_held):
        problems.append(f"tags in use {sorted(set(in_use_held))} while the extra copy taken for the first "
                        "read was on its way")

    # Send and answer the other 63, and check their data
    dut.cpl_timeout_us.value = 1000
    env.send_mask = []
    for other_tag in env.unsent:
        env.sent_queue.append((env.cycle + 1, other_tag))
        req_o = env.requests[other_tag]
        for cpl in mrd_completions(env.rng, other_tag, req_o["addr"], req_o["len"], req_o["first_be"],
                                   req_o["last_be"], 64, 0):
            env.send_completion(cpl)
    env.unsent.clear()
    await env.wait_for(lambda: len(env.r_beats) >= 65, 3000, "the other reads")
    await env.wait_for(lambda: int(dut.tags_used.value) == 0, 200, "tags to return")
    try:
        check_reads(type("Beats", (), {"r_beats": [b for b in env.r_beats if b["id"] != 0]}), others)
    except AssertionError as error:
        problems.append(f"other reads: {error}")
    return problems


@cocotb.test()
async def test_duplicate_final(dut):
    """A final CplD sent twice while the index is wanted at once by a new read of the same or another address."""
    env = Tracker(dut, seed=seed(), auto_complete=False, sent_delay=(3, 3))
    await env.start()
    problems = []
    number = 0
    for at_timeout in (False, True):
        for linger in (False, True):
            for name, offset in DUP_OFFSETS.items():
                for gap in DUP_GAPS:
                    found = await duplicate_trial(env, number, gap, offset, linger, at_timeout)
                    number += 1
                    case = (f"gap {gap}, {name} address, {'lingering' if linger else 'prompt'} copy, "
                            f"new completion {'in its timeout cycle' if at_timeout else 'at once'}")
                    dut._log.info("cpl: %s: %s", case, "; ".join(found) if found else "as expected")
                    problems += [f"{case}: {problem}" for problem in found]
    for problem in problems:
        dut._log.error("cpl: %s", problem)
    assert not problems, f"{len(problems)} differences in {number} trials of a duplicate final completion"


async def fill_tags(env, base):
    """Issue a request, then enough reads to take every other tag, then one read that must wait."""
    fillers = [Read(n % 16, base + 0x100 * n, 5, 0) for n in range(63)]
    queued = Read(2, base + 0x8000, 5, 0)
    for read in fillers + [queued]:
        env.read(read)
    await env.wait_for(lambda: len(env.forwarded) == 64, 600, "64 requests")
    await env.cycles(40)
    assert len(env.forwarded) == 64, f"{len(env.forwarded)} requests forwarded with 64 tags"
    tags = [req["tag"] for req in env.forwarded]
    assert tags == list(range(64)), f"tags {tags} after reset, expected indices 0 to 63 with generation 0"
    return fillers, queued


def complete_forwarded(env, start):
    """Answer every request forwarded from position start with clean completions."""
    for req in env.forwarded[start:]:
        for cpl in mrd_completions(env.rng, req["tag"], req["addr"], req["len"], req["first_be"],
                                   req["last_be"], env.rcb, 0):
            env.send_completion(cpl)


@cocotb.test()
async def test_poisoned_write_ends(dut):
    """A poisoned Cpl ends its configuration write before the index is given to the next request."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    env.cfg_write(3, 1, 0x10, 0x12345678)
    fillers, queued = await fill_tags(env, 0x90000)
    write_tag = env.forwarded[0]["tag"]

    # Poison the write's only completion
    cpl = cfgwr_completion(write_tag)
    cpl.poisoned = True
    env.send_completion(cpl)
    await env.wait_for(lambda: len(env.forwarded) == 65, 400, "the waiting read to take the index")
    given = env.cycle
    new_tag = env.forwarded[64]["tag"]
    dut._log.info("cpl: write %#x answered in cycle %s, index given again as %#x by cycle %d",
                  write_tag, env.wdone_cycles, new_tag, given)
    assert env.wdones == [(3, 1, SLVERR)], f"write responses {env.wdones}"
    assert env.wdone_cycles[0] <= given, "index given again before the write was answered"
    assert new_tag == (write_tag + 0x40) & 0xFF, \
        f"index of {write_tag:#x} given again as {new_tag:#x}, expected the next generation"

    # The new read meets only its own completion
    complete_forwarded(env, 1)
    await finish(env, fillers + [queued])
    check_reads(env, fillers + [queued])
    assert [code for _, code in env.errors] == [ERR_POISONED], f"errors {env.errors}"


@cocotb.test()
async def test_poisoned_read_waits(dut):
    """A read failed by a poisoned non-final CplD keeps its tag and its answer until its final CplD."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    read = Read(1, 0x40000, 5, 5)
    env.read(read)
    fillers, queued = await fill_tags(env, 0xA0000)
    req = env.forwarded[0]
    parts = mrd_completions(env.rng, req["tag"], req["addr"], req["len"], req["first_be"],
                            req["last_be"], 64, 2)
    assert len(parts) == 3, f"{len(parts)} completions for a 192-byte read"

    # Poison the second of three, and hold the third back
    parts[1].poisoned = True
    env.send_completion(parts[0])
    env.send_completion(parts[1])
    await env.cycles(300)
    dut._log.info("cpl: %d R beats and %d requests 300 cycles after the poisoned CplD",
                  len(env.r_beats), len(env.forwarded))
    assert not env.r_beats, "the read was answered while it still waited for its final CplD"
    assert len(env.forwarded) == 64, "the index was given again while its read still waited"
    assert int(dut.tags_used.value) == 64, f"{int(dut.tags_used.value)} tags in use"

    # The final CplD passes, ends the read and frees the index with the next generation
    env.send_completion(parts[2])
    await env.wait_for(lambda: len(env.forwarded) == 65, 400, "the waiting read to take the index")
    new_tag = env.forwarded[64]["tag"]
    assert new_tag == (req["tag"] + 0x40) & 0xFF, \
        f"index of {req['tag']:#x} given again as {new_tag:#x}, expected the next generation"
    complete_forwarded(env, 1)
    await finish(env, [read] + fillers + [queued])
    check_reads(env, [read] + fillers + [queued], failed=[read])
    assert [code for _, code in env.errors] == [ERR_POISONED], f"errors {env.errors}"


@cocotb.test()
async def test_unsent_request_advances(dut):
    """A request that holds its tag at containment without having left advances its generation once."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    env.send_mask = [0]
    held = Read(1, 0xC0000, 5, 0)
    env.read(held)
    await env.wait_for(lambda: len(env.forwarded) == 1, 300, "the request")
    old = env.forwarded[0]
    assert env.unsent == [old["tag"]], f"request {old['tag']:#x} was sent"

    # Contain and release with the request never sent
    await env.cycles(10)
    env.contained = 1
    await finish(env, [held])
    check_reads(env, [held], failed=[held])
    env.contained = 0
    env.release = 1
    await env.cycles(4)
    env.r_beats.clear()

    # The next request on the index carries the next generation
    env.auto_complete = True
    again = Read(1, 0xC0100, 5, 0)
    env.read(again)
    await finish(env, [again])
    check_reads(env, [again])
    new = env.forwarded[1]
    dut._log.info("cpl: unsent request %#x, first request after the release %#x", old["tag"], new["tag"])
    assert new["tag"] == (old["tag"] + 0x40) & 0xFF, \
        f"request after the release sent as {new['tag']:#x}, expected {(old['tag'] + 0x40) & 0xFF:#x}"
    assert env.errors == [], f"errors {env.errors}"


@cocotb.test()
async def test_status_copy_held(dut):
    """A copy of a UR completion taken while its read waited holds the index and is only a repeated report."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    read = CfgRead(1, 0x10, 2)
    env.read(read)
    fillers, queued = await fill_tags(env, 0xB0000)
    tag = env.forwarded[0]["tag"]

    # Take both copies at the port while the read waits, and keep the second in the receive path
    linger = 80
    when = env.cycle + 4
    env.receive_at(when, Completion(tag, UR, byte_count=4, lower_addr=0))
    env.receive_at(when + 2, Completion(tag, UR, byte_count=4, lower_addr=0), hold=linger)
    await env.wait_for(lambda: len(env.r_beats) == 1, 200, "the read's answer")
    answered = env.cycle
    await env.wait_for(lambda: len(env.errors) == 2, linger + 40, "the copy's judgement")
    judged = env.errors[1][0]
    await env.wait_for(lambda: len(env.forwarded) == 65, 40, "the waiting read to take the index")
    given = env.cycle
    new_tag = env.forwarded[64]["tag"]
    dut._log.info("cpl: read answered in cycle %d, copy judged in cycle %d, index given as %#x by cycle %d",
                  answered, judged, new_tag, given)
    assert judged > answered + linger // 2, "the copy was judged before it left the receive path"
    assert given > judged, "index given again before the copy was judged"
    assert new_tag == (tag + 0x40) & 0xFF, f"index of {tag:#x} given again as {new_tag:#x}"

    # The read fails, and both findings repeat what the screen reported from the headers
    codes = [code for _, code in env.errors]
    assert codes == [ERR_CPL_UR, ERR_CPL_UNEXP], f"errors {env.errors}"
    assert [cycle for cycle, _ in env.repeats] == [cycle for cycle, _ in env.errors], \
        f"repeats {env.repeats} against errors {env.errors}"
    complete_forwarded(env, 1)
    await finish(env, [read] + fillers + [queued])
    check_reads(env, [read] + fillers + [queued], failed=[read])


def stamp_reached(sent, stamp):
    """Sent at or past the stamp, within half the sequence range."""
    return (sent - stamp) % SEQ_RANGE < SEQ_RANGE // 2


@cocotb.test()
async def test_forward_reached(dut):
    """Requests waiting in the forwarding queue keep whether sent reached their stamp, across wraps."""
    env = Tracker(dut, seed=seed(), npreq_rate=0.0)
    await env.start()
    rng = env.rng

    async def hand_over(count):
        """Hold sent, let the waiting requests go and check their stamp and reached flag."""
        await env.cycles(4)
        start = len(env.forwarded)
        env.npreq_rate = 1.0
        await env.wait_for(lambda: len(env.forwarded) == start + count, 50, "the requests")
        env.npreq_rate = 0.0
        for req, (alloc, stamp) in zip(env.forwarded[start:], env.stamps[start:]):
            want = any(stamp_reached(sent, stamp) for sent in env.sent_history[alloc:req["cycle"]])
            assert req["stamp"] == stamp, f"tag {req['tag']:02x} stamp {req['stamp']}, tagged at tail {stamp}"
            assert req["reached"] == int(want), (
                f"tag {req['tag']:02x} stamp {stamp}: reached {req['reached']}, sent reached it: {want}")
        return env.forwarded[start:]

    async def move_sent(lines):
        for _ in range(lines):
            env.sent += 1
            env.tail = max(env.tail, env.sent)
            await env.cycles(1)

    # Two requests stamped ahead of sent fill the queue, and sent then passes them by three
    # wraps and a half, so that the compare alone reads their stamps as not reached
    env.tail, env.sent = 20, 6
    for reg in range(3):
        env.cfg_write(1 + reg, reg, 4 * reg, rng.getrandbits(32))
    await env.wait_for(lambda: len(env.stamps) == 2, 50, "two requests tagged")
    await env.cycles(10)
    assert len(env.stamps) == 2, "a third request entered the full forwarding queue"
    await move_sent(3 * SEQ_RANGE + SEQ_RANGE // 2 + 14)
    assert not stamp_reached(env.sent % SEQ_RANGE, 20)
    first = await hand_over(2)
    assert all(req["reached"] for req in first), "request lost its reached stamp across the wraps"
    dut._log.info("cycle %d: two requests handed over reached after sent ran %d lines past the stamp",
                  env.cycle, env.sent - 20)

    # The third request and one more wait with a stamp that sent does not reach
    await env.wait_for(lambda: len(env.stamps) == 3, 50, "the third request tagged")
    env.tail = env.sent + 12
    env.cfg_write(4, 3, 0x20, rng.getrandbits(32))
    await env.wait_for(lambda: len(env.stamps) == 4, 50, "the fourth request tagged")
    await env.cycles(40)
    waiting = await hand_over(2)
    assert waiting[1]["reached"] == 0, "request reached before sent came to its stamp"

    # Two requests whose stamp sent reaches while they wait, without a wrap
    env.tail = env.sent + 5
    env.cfg_write(5, 0, 0x24, rng.getrandbits(32))
    env.cfg_write(6, 1, 0x28, rng.getrandbits(32))
    await env.wait_for(lambda: len(env.stamps) == 6, 50, "two more requests tagged")
    await env.cycles(10)
    await move_sent(rng.randrange(5, 16))
    last = await hand_over(2)
    assert all(req["reached"] for req in last), "stamp reached while waiting not kept"
    await env.wait_for(lambda: len(env.wdones) == 6, 500, "configuration write responses")
    assert env.errors == [], f"unexpected errors {env.errors}"
    dut._log.info("%d requests forwarded with the reached flags the stamps give", len(env.forwarded))


# A tag index rests for one timeout period after its request fails by timeout. The request stops
# waiting in the cycle after its timeout is taken (T + 2), and a freed index joins the free list in
# the third cycle after the examination that ends its rest, or in the second cycle after the checks
# judge its last completion if the rest has ended by then, so a request waiting for it is given it in
# that cycle. Containment ends every rest in its first cycle. The tracker reports the error of a
# completion that the checks judge in cycle J in cycle J + 1.
REST_JOIN = 3
SETTLE_JOIN = 2
JUDGE_REPORT = 1


def next_exam(cycle, index, start):
    """The first examination of index in or after cycle, with the scan restarted by a release in start."""
    first = start + SCAN_START + 1 + index
    if cycle <= first:
        return first
    return cycle + (first - cycle) % SCAN_PERIOD


def rest_aged(stop, timeout_us):
    """The cycle after the (timeout_us + 1)th tick that follows cycle stop."""
    ticks = 0
    cycle = stop + 1
    while ticks < timeout_us + 1:
        ticks += int(cycle % US_CYCLES == 0)
        cycle += 1
    return cycle


def rest_end_at(stop, index, start, timeout_us):
    """The examination that ends the rest of index, whose request stopped waiting in cycle stop."""
    return next_exam(rest_aged(stop, timeout_us), index, start)


async def release_now(env):
    """Release the tracker once it is idle, and return the cycle of the release pulse."""
    await env.wait_for(lambda: int(env.dut.tags_used.value) == 0 and not env.received and
                       env.cpl_stream is None and not env.rx_plan, 2000, "an idle tracker")
    releases = len(env.release_cycles)
    env.release = 1
    await env.wait_for(lambda: len(env.release_cycles) > releases, 4, "the release")
    return env.release_cycles[-1]


def answer_all(env, reqs):
    """Send and answer the given requests with clean completions."""
    for req in reqs:
        env.sent_queue.append((env.cycle + 1, req["tag"]))
        for cpl in mrd_completions(env.rng, req["tag"], req["addr"], req["len"], req["first_be"],
                                   req["last_be"], 64, 0):
            env.send_completion(cpl)


@cocotb.test()
async def test_rest_after_timeout(dut):
    """A timed-out index is given again exactly at its rest end, whatever completions meet the rest.

    Index 0 is the only index not in use, so every read queued behind the 63 unsent fillers waits for
    it. Each trial lets the read on index 0 time out and checks the cycle in which the next read is
    given the index. A completion taken in the cycle after the timeout cycle holds the index until
    the checks judge it, and the trials place that judgement before, at and after the rest end.
    """
    env = Tracker(dut, seed=seed(), auto_complete=False, sent_delay=(3, 3))
    await env.start()
    timeout_us = 2
    dut.cpl_timeout_us.value = timeout_us
    start = await release_now(env)

    # Plans of the trials: the completion of the timed-out read and where its judgement goes
    plans = ["plain", "during rest", "settle first", "rest first", "same cycle", "settle one before",
             "settle one after"]
    offsets = {"rest first": 12, "same cycle": 0, "settle one before": -1, "settle one after": 1}
    victim = Read(0, 0x60000, 5, 0)
    fillers = [Read(1 + n % 15, 0x61000 + 0x40 * n, 5, 0) for n in range(63)]
    queued = [Read(0, 0x62000 + 0x100 * n, 5, 0) for n in range(len(plans))]
    env.send_mask = [True] + [False] * 63 + [True] * len(plans)
    for read in [victim, *fillers, *queued]:
        env.read(read)
    await env.wait_for(lambda: len(env.forwarded) == 64, 400, "64 requests")
    assert [req["tag"] & 0x3F for req in env.forwarded] == list(range(64)), "fresh indices out of order"

    problems = []
    latency = None
    for number, plan in enumerate(plans):
        holder = env.forwarded[0 if number == 0 else 63 + number]
        tag = holder["tag"]
        assert tag == (number << 6) & 0xFF, f"trial {number}: index 0 given as {tag:#x}"
        await env.wait_for(lambda: tag in env.sent_cycles, 20, "the send")
        sent = env.sent_cycles.pop(tag)
        timeout = timeout_cycle_at(sent, 0, start, timeout_us)
        stop = timeout + 2
        rest_end = rest_end_at(stop, 0, start, timeout_us)
        errors = len(env.errors)
        env.r_beats.clear()
        late = None
        if plan == "during rest":
            env.receive_at(stop + 20, mrd_completions(env.rng, tag, holder["addr"], 1, 0xF, 0, 64, 0)[0])
        elif plan != "plain":
            late = mrd_completions(env.rng, tag, holder["addr"], 1, 0xF, 0, 64, 0)[0]
            env.receive_at(timeout + 1, late, hold=10 ** 6)

        # Check the timeout, then let the taken completion reach the checks in its planned cycle
        await env.wait_for(lambda: env.cycle > timeout + 1, 4000, "the timeout cycle")
        found = [cycle for cycle, code in env.errors[errors:] if code == ERR_CPL_TIMEOUT]
        if found != [timeout + TIMEOUT_REPORT]:
            problems.append(f"{plan}: timeouts {found}, expected {timeout + TIMEOUT_REPORT}")
        if late is not None:
            entry = env.rx_entries[id(late)]
            if plan == "settle first":
                entry[1] = env.cycle + 1
            else:
                entry[1] = rest_end + offsets[plan] - latency
        await env.wait_for(lambda: len(env.r_beats) == 1, 200, "the failed read's answer")
        await env.cycles(8)
        in_use = int(dut.tags_used.value)
        held_for_judge = late is not None and not [
            cycle for cycle, code in env.errors[errors:] if code == ERR_CPL_UNEXP and cycle < env.cycle - 1]
        if in_use != 63 + int(held_for_judge):
            problems.append(f"{plan}: {in_use} tags in use with 63 fillers while index 0 rests")
        if env.r_beats[0]["resp"] != SLVERR:
            problems.append(f"{plan}: timed-out read answered with {env.r_beats[0]['resp']}")

        # The next read takes index 0 when the rest and the judgement are both over
        await env.wait_for(lambda: len(env.np_cycles) > 64 + number, 4000, "the next read")
        given = env.np_cycles[64 + number]
        expect = rest_end + REST_JOIN
        unexpected = [cycle for cycle, code in env.errors[errors:] if code == ERR_CPL_UNEXP]
        if plan != "plain" and len(unexpected) != 1:
            problems.append(f"{plan}: unexpected completions {unexpected}")
        if late is not None and unexpected:
            judged = unexpected[0] - JUDGE_REPORT
            if plan == "settle first":
                latency = judged - entry[1]
                if judged >= rest_end:
                    problems.append(f"{plan}: judged in cycle {judged - rest_end:+d} from the rest end")
            elif judged != rest_end + offsets[plan]:
                problems.append(f"{plan}: judged {judged - rest_end:+d} from the rest end, planned "
                                f"{offsets[plan]:+d}")
            if judged >= rest_end:
                expect = judged + SETTLE_JOIN
        dut._log.info("cpl: %s: timeout cycle %d, rest end %d, index given again in cycle %d, "
                      "expected %d (cycles from the release)", plan, timeout - start,
                      rest_end - start, given - start, expect - start)
        if given != expect:
            problems.append(f"{plan}: index given in cycle {given - rest_end:+d} from the rest end, "
                            f"expected {expect - rest_end:+d}")
        await env.wait_for(lambda: len(env.forwarded) > 64 + number, 40, "the next read to leave")
        if env.forwarded[64 + number]["tag"] != ((number + 1) << 6) & 0xFF:
            problems.append(f"{plan}: next read on tag {env.forwarded[64 + number]['tag']:#x}")

    # The last read is answered, and so are the fillers
    last = env.forwarded[63 + len(plans)]
    answer_all(env, [last, *env.forwarded[1:64]])
    env.send_mask = []
    env.unsent.clear()
    await env.wait_for(lambda: int(dut.tags_used.value) == 0, 4000, "tags to return")
    beats = [b for b in env.r_beats if b["id"] != 0]
    check_reads(type("Beats", (), {"r_beats": beats}), fillers)
    for problem in problems:
        dut._log.error("cpl: %s", problem)
    assert not problems, f"{len(problems)} differences from the rest rule in {len(plans)} trials"


@cocotb.test()
async def test_rest_ends_first(dut):
    """A rest that ends before its read is answered leaves the index free at once.

    The timed-out read waits behind an unsent read of its ID, so it is answered only once that read
    is answered, long after its rest has ended. The read queued behind the fillers then takes the
    index in the cycle after the answer's last beat leaves the tracker.
    """
    env = Tracker(dut, seed=seed(), auto_complete=False, sent_delay=(3, 3))
    await env.start()
    timeout_us = 1
    dut.cpl_timeout_us.value = timeout_us
    start = await release_now(env)
    blocker = Read(0, 0x50000, 5, 0)
    victim = Read(0, 0x50100, 5, 0)
    fillers = [Read(1 + n % 15, 0x51000 + 0x40 * n, 5, 0) for n in range(62)]
    queued = [Read(2, 0x52000, 5, 0), Read(3, 0x52100, 5, 0)]
    env.send_mask = [False, True] + [False] * 62 + [True, True]
    for read in [blocker, victim, *fillers, *queued]:
        env.read(read)
    await env.wait_for(lambda: len(env.forwarded) == 64 and env.sent_cycles, 400, "64 requests")
    tag = env.forwarded[1]["tag"]
    timeout = timeout_cycle_at(env.sent_cycles[tag], 1, start, timeout_us)
    rest_end = rest_end_at(timeout + 2, 1, start, timeout_us)
    await env.wait_for(lambda: env.cycle > rest_end + 40, 2000, "the rest end")
    assert len(env.np_cycles) == 64, "a read was given a tag while every index was in use or resting"
    assert int(dut.tags_used.value) == 64, f"{int(dut.tags_used.value)} tags in use"

    # Answer the blocker, and the victim's failure follows it. The blocker's index is freed first.
    answer_all(env, [env.forwarded[0]])
    await env.wait_for(lambda: len(env.r_beats) == 2, 400, "both answers of ID 0")
    answered = env.r_beats[1]["cycle"]
    await env.wait_for(lambda: len(env.np_cycles) == 66, 400, "the queued reads")
    given = env.np_cycles[65]
    dut._log.info("cpl: rest ended %d cycles before the failed read's last beat, index given %+d "
                  "cycles from that beat", answered - rest_end, given - answered)
    assert env.r_beats[1]["resp"] == SLVERR, "the timed-out read was not failed"
    assert abs(given - answered) <= 4, "the index was not given at the answer of its read after its rest"
    await env.wait_for(lambda: len(env.forwarded) == 66, 40, "the queued reads to leave")
    tags = [req["tag"] for req in env.forwarded[64:]]
    assert tags == [0x40, 0x41], f"queued reads on tags {tags}"
    answer_all(env, [*env.forwarded[64:], *env.forwarded[2:64]])
    env.send_mask = []
    await env.wait_for(lambda: int(dut.tags_used.value) == 0, 4000, "tags to return")
    assert [code for _, code in env.errors] == [ERR_CPL_TIMEOUT], f"errors {env.errors}"


@cocotb.test()
async def test_rest_contain(dut):
    """Containment ends the rests, the rested indices serve the contained requests, and a release finds none.

    Four reads on indices 0 to 3 time out while the 60 unsent fillers hold the other indices, so the four
    indices rest and are held off the list, and they do not count as in use. Containment then ends the
    rests, the four indices join the list lowest first, one a cycle, and four requests waiting for a tag
    are given them at once and failed. After the release the tags are given in index order again.
    """
    env = Tracker(dut, seed=seed(), auto_complete=False, sent_delay=(3, 3))
    await env.start()
    timeout_us = 4
    dut.cpl_timeout_us.value = timeout_us
    start = await release_now(env)
    lost = [Read(n, 0x41000 + 0x100 * n, 5, 0) for n in range(4)]
    fillers = [Read(4 + n % 12, 0x42000 + 0x40 * n, 5, 0) for n in range(60)]
    queued = [Read(n, 0x43000 + 0x100 * n, 5, 0) for n in range(4)]
    env.send_mask = [True] * 4 + [False] * 60
    for read in [*lost, *fillers, *queued]:
        env.read(read)
    await env.wait_for(lambda: len(env.forwarded) == 64 and len(env.sent_cycles) == 4, 400, "64 requests")
    rest_ends = {tag: rest_end_at(timeout_cycle_at(sent, tag, start, timeout_us) + 2, tag, start, timeout_us)
                 for tag, sent in env.sent_cycles.items()}
    await env.wait_for(lambda: len(env.r_beats) == 4, 2000, "the four timeouts")
    await env.cycles(8)
    assert env.cycle < min(rest_ends.values()) - 8, "the rests end too early for the test"
    assert int(dut.tags_used.value) == 60, f"{int(dut.tags_used.value)} tags in use with four indices resting"
    assert len(env.np_cycles) == 64, "a request was given a resting index"

    # Contain while the four indices rest
    env.contained = 1
    await env.wait_for(lambda: env.contain_cycles, 4, "containment")
    contain = env.contain_cycles[-1]
    await env.wait_for(lambda: len(env.np_cycles) == 68, 40, "the requests waiting for a tag")
    given = [cycle - contain for cycle in env.np_cycles[64:]]
    dut._log.info("cpl: rests ended by containment, waiting requests given tags %s cycles after it", given)
    expect = [REST_JOIN + n for n in range(4)]
    assert given == expect, f"requests given tags {given} cycles after containment, expected {expect}"
    await env.wait_for(lambda: len(env.r_beats) == 68, 400, "the failed reads")
    await env.wait_for(lambda: int(dut.cpl_idle.value) == 1, 100, "the drain")
    check_reads(env, [*lost, *fillers, *queued], failed=[*lost, *fillers, *queued])

    # Release, and the tags are given in index order with the generations that the timeouts and
    # containment left
    releases = len(env.release_cycles)
    env.contained = 0
    env.release = 1
    await env.wait_for(lambda: len(env.release_cycles) > releases, 4, "the release")
    env.auto_complete = True
    env.send_mask = []
    after = [Read(n % 16, 0x44000 + 0x100 * n, 5, 0) for n in range(8)]
    for read in after:
        env.read(read)
    env.r_beats.clear()
    await finish(env, after)
    check_reads(env, after)
    tags = [req["tag"] for req in env.forwarded[64:]]
    assert tags == [0x40 + n for n in range(8)], f"tags {[hex(tag) for tag in tags]} after the release"
    assert [code for _, code in env.errors] == [ERR_CPL_TIMEOUT] * 4, f"errors {env.errors}"

async def join_trial(env, number, timeout_us, answer_at):
    """Let index 0 time out and rest, answer the read on index 1 in a cycle placed by answer_at, and return what the two waiting reads are given.

    answer_at maps the examination that ends the rest of index 0 to the cycle in which the completion for
    index 1 is taken. Return the rest end, the completion's cycle and the two reads' cycles and tags.
    """
    start = await release_now(env)
    base = len(env.forwarded)
    given = len(env.np_cycles)
    env.sent_cycles.clear()
    victim = Read(0, 0x30000 + 0x1000 * number, 5, 0)
    fillers = [Read(1 + n % 15, 0x30100 + 0x1000 * number + 0x20 * n, 5, 0) for n in range(63)]
    queued = [Read(0, 0x30e00 + 0x1000 * number, 5, 0), Read(0, 0x30f00 + 0x1000 * number, 5, 0)]
    env.send_mask = [True] + [False] * 63 + [False, False]
    for read in [victim, *fillers, *queued]:
        env.read(read)
    await env.wait_for(lambda: len(env.forwarded) == base + 64 and env.sent_cycles, 400, "64 requests")
    (tag, sent), = env.sent_cycles.items()
    assert tag & 0x3F == 0, f"victim on tag {tag:#x}"
    rest_end = rest_end_at(timeout_cycle_at(sent, 0, start, timeout_us) + 2, 0, start, timeout_us)
    other = env.forwarded[base + 1]
    taken = answer_at(rest_end)
    assert taken > env.cycle, "the completion for index 1 is planned too early"
    env.receive_at(taken, mrd_completions(env.rng, other["tag"], other["addr"], other["len"], other["first_be"],
                                          other["last_be"], 64, 0)[0])
    await env.wait_for(lambda: len(env.np_cycles) == given + 66 and len(env.forwarded) == base + 66, 2000,
                       "the two waiting reads")
    cycles = env.np_cycles[given + 64:]
    tags = [req["tag"] & 0x3F for req in env.forwarded[base + 64:]]

    # Answer the rest, so that the next trial can release the tracker
    env.send_mask = []
    env.unsent.clear()
    answer_all(env, [*env.forwarded[base + 2:base + 64], *env.forwarded[base + 64:]])
    await env.wait_for(lambda: int(env.dut.tags_used.value) == 0 and not env.cpl_queue, 6000, "tags to return")
    return rest_end, taken, cycles, tags


@cocotb.test()
async def test_rest_join_order(dut):
    """A rested index and a returned tag that join the list in one cycle are listed returned tag first.

    A first trial answers the read on index 1 long before the rest of index 0 ends, and gives the cycle in
    which index 1 joins the list after its completion is taken. The sweep then places that join from two
    cycles before to two cycles after the rest end's join, and the two reads waiting for a tag must be given
    the indices in the order of the rule.
    """
    env = Tracker(dut, seed=seed(), auto_complete=False, sent_delay=(3, 3))
    await env.start()
    timeout_us = 2
    dut.cpl_timeout_us.value = timeout_us
    rest_end, taken, cycles, tags = await join_trial(env, 0, timeout_us, lambda end: end - 60)
    assert tags == [1, 0], f"indices {tags} with index 1 answered long before the rest end"
    assert cycles[1] == rest_end + REST_JOIN, f"index 0 given {cycles[1] - rest_end:+d} from its rest end"
    latency = cycles[0] - taken
    dut._log.info("cpl: index 1 given %d cycles after its completion is taken", latency)

    problems = []
    for number, offset in enumerate(range(-2, 3), start=1):
        rest_end, taken, cycles, tags = await join_trial(
            env, number, timeout_us, lambda end, offset=offset: end + REST_JOIN + offset - latency)
        joins = {0: rest_end + REST_JOIN, 1: taken + latency}
        order = sorted(joins, key=lambda index: (joins[index], -index))
        expect_cycles = [joins[order[0]], max(joins[order[1]], joins[order[0]] + 1)]
        dut._log.info("cpl: index 1 joining %+d cycles from index 0: indices %s given in cycles %s from the rest "
                      "end", offset, tags, [cycle - rest_end for cycle in cycles])
        if tags != order or cycles != expect_cycles:
            problems.append(f"offset {offset:+d}: indices {tags} in cycles {[c - rest_end for c in cycles]}, "
                            f"expected {order} in {[c - rest_end for c in expect_cycles]}")
    for problem in problems:
        dut._log.error("cpl: %s", problem)
    assert not problems, f"{len(problems)} differences from the list order in 5 trials"


# Offsets in a 256-byte block that put a read's first byte on lane 0 or lane 4, for reads of 8 beats
# that take one MRd of 256 or 240 bytes
CUT_STARTS = [0x00, 0x10]


def cut_lengths(length):
    """Payload DWs received before the end of a CplD of the given Length, from 5 in steps of 8."""
    return list(range(5, length, 8)) + [length - 1]


async def answer_in_order(env, first, answers):
    """Wait for the requests from position first and queue each one's completions from answers."""
    count = first + len(answers)
    await env.wait_for(lambda: len(env.forwarded) >= count, 600, f"{count} requests")
    for req, answer in zip(env.forwarded[first:], answers):
        for cpl in answer(req):
            env.send_completion(cpl)


@cocotb.test()
async def test_cut_final(dut):
    """A final CplD that ends before its Length fails its read, and the full CplD after it is unexpected."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    cases = [(offset, received) for offset in CUT_STARTS
             for received in cut_lengths(64 - offset // 4)]
    reads = [Read(n % 16, 0x50000 + 0x100 * n + offset, 5, 7)
             for n, (offset, _) in enumerate(cases)]
    for read in reads:
        env.read(read)

    # Send each read's CplD cut short, then the same CplD whole
    def answer(received):
        def send(req):
            full = mrd_completions(env.rng, req["tag"], req["addr"], req["len"], req["first_be"],
                                   req["last_be"], 64, 0)
            assert len(full) == 1, f"{len(full)} completions for one unsplit read"
            return [cut_completion(full[0], received, env.rng), full[0]]
        return send

    await answer_in_order(env, 0, [answer(received) for _, received in cases])
    dut._log.info("cpl: %d reads, each answered by a cut CplD and then the whole one", len(reads))
    await finish(env, reads)
    check_reads(env, reads, failed=reads)
    codes = [code for _, code in env.errors]
    assert codes == [ERR_CPL_UNEXP] * len(reads), f"errors {env.errors}"
    dut._log.info("cpl: %d reads answered with SLVERR, %d unexpected completions", len(reads),
                  len(codes))


@cocotb.test()
async def test_cut_nonfinal(dut):
    """A non-final CplD that ends before its Length fails its read, which still waits for its final CplD."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    for number, offset in enumerate(CUT_STARTS):
        first_length = 32 - offset // 4
        for received in cut_lengths(first_length):
            read = Read(number, 0x60000 + 0x2000 * number + 0x100 * received + offset, 5, 7)
            env.read(read)
            await env.wait_for(lambda: env.forwarded, 300, "the request")
            req = env.forwarded.pop()
            parts = mrd_completions(env.rng, req["tag"], req["addr"], req["len"], req["first_be"],
                                    req["last_be"], 128, 1)
            assert [cpl.length for cpl in parts] == [first_length, 32], \
                f"Lengths {[cpl.length for cpl in parts]} for a read at {read.addr:#x}"

            # Cut the first CplD and send it whole again, which no longer matches the request
            env.send_completion(cut_completion(parts[0], received, env.rng))
            env.send_completion(parts[0])
            await env.cycles(60)
            assert not env.r_beats, \
                f"read at {read.addr:#x} answered before its final CplD, cut after {received} DWs"
            assert int(dut.tags_used.value) == 1, "the read's tag left before its final CplD"

            # The final CplD ends the read with the error response
            env.send_completion(parts[1])
            await finish(env, [read])
            check_reads(env, [read], failed=[read])
            codes = [code for _, code in env.errors]
            assert codes == [ERR_CPL_UNEXP], \
                f"errors {env.errors} with the first CplD cut after {received} DWs"
            dut._log.info("cpl: read at %#x failed with its first CplD cut after %d of %d DWs",
                          read.addr, received, first_length)
            env.r_beats.clear()
            env.errors.clear()


@cocotb.test()
async def test_cut_one_beat(dut):
    """CplDs of one beat at the tracker that end before their Length fail their reads the same way."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    cases = [(Read(1, 0x58000, 5, 0), 3), (Read(2, 0x58100, 5, 0), 7), (Read(3, 0x58210, 4, 0), 1),
             (Read(4, 0x58310, 4, 0), 3), (Read(5, 0x58420, 5, 6), 5)]
    reads = [read for read, _ in cases]
    for read in reads:
        env.read(read)

    # Send the first CplD of each read cut short, then every CplD of the read whole
    def answer(received):
        def send(req):
            start = 4 * req["addr"]
            end = start + 4 * req["len"]
            edges = [start, end] if end - start <= 32 else [start, (start | 63) + 1, end]
            parts = [Completion(req["tag"], SC, byte_count=end - low, lower_addr=low & 0x7F,
                                length=(high - low) // 4, has_data=True, data_start=low,
                                data_end=high, payload=mem_byte)
                     for low, high in zip(edges, edges[1:])]
            assert len(parts[0].beats) == 1, f"first CplD of {len(parts[0].beats)} beats"
            return [cut_completion(parts[0], received, env.rng)] + parts
        return send

    await answer_in_order(env, 0, [answer(received) for _, received in cases])
    await finish(env, reads)
    check_reads(env, reads, failed=reads)
    codes = [code for _, code in env.errors]
    assert codes == [ERR_CPL_UNEXP] * len(reads), f"errors {env.errors}"
    dut._log.info("cpl: %d reads failed by a cut CplD of one beat, one of them non-final",
                  len(reads))


@cocotb.test()
async def test_exact_lanes(dut):
    """CplDs whose lane enables cover exactly their payload complete their reads with data."""
    env = Tracker(dut, seed=seed(), auto_complete=False)
    await env.start()
    reads = [Read(n % 16, 0x70000 + 0x100 * n + offset, size, length)
             for n, (offset, size, length) in enumerate(
                 [(0x00, 5, 7), (0x10, 5, 6), (0x14, 2, 0), (0x1C, 5, 3), (0x40, 4, 5),
                  (0x08, 3, 20)])]
    for read in reads:
        env.read(read)

    # Split every read at RCB multiples and enable only the lanes of each CplD's payload
    def answer(req):
        parts = mrd_completions(env.rng, req["tag"], req["addr"], req["len"], req["first_be"],
                                req["last_be"], 64, 3)
        for cpl in parts:
            cpl.dw_en = payload_lanes(cpl, cpl.length)
        return parts

    total = sum(len(read.segments) for read in reads)
    await answer_in_order(env, 0, [answer] * total)
    await finish(env, reads)
    check_reads(env, reads)
    assert env.errors == [], f"unexpected errors {env.errors}"
    dut._log.info("cpl: %d reads completed by CplDs with exact lane enables", len(reads))
