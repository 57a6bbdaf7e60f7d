# Write-combining buffer unit tests

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer

from wcb_model import Beat, Line, barrier_deadlines, check_doorbells, match_lines

CLOCK_PS = 1876
HOLD_SLACK = 8
FULL_STRB = (1 << 32) - 1


class WcbBench:
    """Drives write beats, takes lines and records every handshake, one cycle at a time."""

    def __init__(self, dut, seed=1, hold=256, gap=0.0, desc_pause=0.0, data_pause=0.0, done_delay=6):
        self.dut = dut
        self.rng = random.Random(seed)
        self.hold = hold
        self.gap = gap
        self.desc_pause = desc_pause
        self.data_pause = data_pause
        self.done_delay = done_delay
        self.lines_total = int(dut.WCB_LINES.value)
        self.seq_mod = 1 << (self.lines_total.bit_length() + 1)
        self.pending = deque()
        self.current = None
        self.accepted = []
        self.descs = []
        self.datas = []
        self.barrier_cycles = []
        self.fail_cycles = []
        self.done_due = deque()
        self.done_cycles = []
        self.last_due = 0
        self.hold_done = False
        self.more_marks = []
        self.more_cycles = 0
        self.commit_cycles = []
        self.db_events = 0
        self.merge_events = 0
        self.supersede_cycles = set()
        self.flush_cycles = set()
        self.supersedes = 0
        self.tails = {}
        self.commits = {}
        self.opened = 0
        self.cycle = 0
        self.ready_low = 0
        self.hold_desc = False
        self.hold_data = False
        self.last_tail = 0
        self.last_commit = 0
        self.trace = False
        self.wr_fire = False
        self.desc_ready = False
        self.data_ready = False
        self.skip_cycles = 0

    async def start(self, clock=True, reset=True):
        dut = self.dut
        if clock:
            cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        dut.hold_limit.value = self.hold
        self.idle_write()
        dut.desc_ready.value = 0
        dut.data_ready.value = 0
        dut.line_done.value = 0
        if reset:
            dut.rst_n.value = 0
            dut.flush_np.value = 0
            dut.flush_cpl.value = 0
            dut.contained.value = 0
            dut.release_pulse.value = 0
            await ClockCycles(dut.clk, 5)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.task = cocotb.start_soon(self.run())

    def stop(self):
        self.task.cancel()

    def idle_write(self):
        dut = self.dut
        dut.wr_valid.value = 0
        dut.wr_addr.value = 0
        dut.wr_data.value = 0
        dut.wr_strb.value = 0
        dut.wr_first.value = 0
        dut.wr_last.value = 0
        dut.wr_combine.value = 0
        dut.wr_barrier.value = 0
        dut.wr_db_touch.value = 0
        dut.wr_db_full.value = 0
        dut.wr_db_index.value = 0

    def present(self, beat):
        dut = self.dut
        dut.wr_valid.value = 1
        dut.wr_addr.value = beat.addr
        dut.wr_data.value = beat.data
        dut.wr_strb.value = beat.strb
        dut.wr_first.value = int(beat.first)
        dut.wr_last.value = int(beat.last)
        dut.wr_combine.value = int(beat.combine)
        dut.wr_barrier.value = int(beat.barrier)
        dut.wr_db_touch.value = int(beat.db_touch)
        dut.wr_db_full.value = int(beat.db_full)
        dut.wr_db_index.value = beat.db_index

    def write(self, beats):
        self.pending.extend(beats)

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            self.sample_outputs()
            self.drive()
            await ReadOnly()
            self.predict_handshakes()
            if self.skip_cycles:
                await self.skip()

    async def skip(self):
        """Let the clock run for skip_cycles cycles with the inputs held, sampling nothing.

        The simulator runs these cycles without a callback per cycle, which is what makes a hold of
        65,536 cycles cheap. Nothing may move meanwhile, so the ring pointers are checked after it.
        """
        dut = self.dut
        cycles, self.skip_cycles = self.skip_cycles, 0
        busy = (self.current is not None or self.pending or self.wr_fire or self.done_due
                or int(dut.line_done.value) or int(dut.desc_valid.value) or int(dut.data_valid.value))
        assert not busy, f"cannot skip {cycles} cycles at cycle {self.cycle} with a transfer pending"
        pointers = [int(dut.seq_tail.value), int(dut.seq_commit.value), int(dut.seq_sent.value)]

        # End a quarter period before the falling edge of the last skipped cycle
        await Timer(cycles * CLOCK_PS - CLOCK_PS // 4, unit="ps")
        self.cycle += cycles - 1
        after = [int(dut.seq_tail.value), int(dut.seq_commit.value), int(dut.seq_sent.value)]
        assert after == pointers, (
            f"tail, commit and sent moved from {pointers} to {after} in {cycles} skipped cycles")

    def sample_outputs(self):
        """Record registered outputs, which were updated by the last rising edge."""
        dut = self.dut
        if self.trace:
            dut._log.info("cycle %d: wr %d/%d tail %d commit %d sent %d desc %d data %d",
                          self.cycle, int(dut.wr_valid.value), int(dut.wr_ready.value),
                          int(dut.seq_tail.value), int(dut.seq_commit.value),
                          int(dut.seq_sent.value), int(dut.desc_valid.value),
                          int(dut.data_valid.value))
        if int(dut.wr_barrier_done.value):
            self.barrier_cycles.append(self.cycle)
        if int(dut.wr_barrier_fail.value):
            self.fail_cycles.append(self.cycle)

        # Remember how many descriptors had been taken when desc_more promised another
        if int(dut.desc_more.value):
            self.more_cycles += 1
            taken = len(self.descs)
            while taken and self.descs[taken - 1].desc_cycle >= self.cycle - 1:
                taken -= 1
            if not self.more_marks or self.more_marks[-1] != taken:
                self.more_marks.append(taken)
        self.db_events += int(dut.evt_db_write.value)
        self.merge_events += int(dut.evt_merge.value)
        if int(dut.evt_supersede.value):
            self.supersede_cycles.add(self.cycle)
        tail = int(dut.seq_tail.value)
        commit = int(dut.seq_commit.value)
        self.tails[self.cycle] = tail
        self.commits[self.cycle] = commit
        self.opened += (tail - self.last_tail) % self.seq_mod
        if commit != self.last_commit:
            self.commit_cycles.append(self.cycle)
        self.last_tail = tail
        self.last_commit = commit

    def drive(self):
        dut = self.dut
        rng = self.rng

        # Retire the beat taken at the last rising edge
        if self.wr_fire:
            self.accepted.append(self.current)
            self.current = None

        # Present the next write beat
        if self.current is None:
            if self.pending and rng.random() >= self.gap:
                self.current = self.pending.popleft()
                self.present(self.current)
            else:
                self.idle_write()

        # Pause the transmit side at random
        self.desc_ready = not (self.hold_desc or rng.random() < self.desc_pause)
        self.data_ready = not (self.hold_data or rng.random() < self.data_pause)
        dut.desc_ready.value = int(self.desc_ready)
        dut.data_ready.value = int(self.data_ready)

        # Report transmitted lines in order, one per cycle
        done = not self.hold_done and bool(self.done_due) and self.done_due[0] <= self.cycle
        if done:
            self.done_due.popleft()
            self.done_cycles.append(self.cycle)
        dut.line_done.value = int(done)

    def predict_handshakes(self):
        """Work out the transfers of the coming rising edge from the settled inputs."""
        dut = self.dut
        self.wr_fire = False
        if int(dut.flush_np.value) or int(dut.flush_cpl.value):
            self.flush_cycles.add(self.cycle)
        if self.current is not None:
            if int(dut.wr_ready.value):
                self.wr_fire = True
                self.current.cycle = self.cycle
            else:
                self.ready_low += 1
        if self.desc_ready and int(dut.desc_valid.value):
            self.descs.append(Line(addr=int(dut.desc_addr.value), be=int(dut.desc_be.value),
                                   db=bool(int(dut.desc_db.value)), desc_cycle=self.cycle))
        if self.data_ready and int(dut.data_valid.value):
            self.datas.append((int(dut.data.value), self.cycle))
            due = max(self.cycle + 1 + self.rng.randrange(self.done_delay + 1), self.last_due + 1)
            self.last_due = due
            self.done_due.append(due)

    async def drain(self, limit=None):
        """Wait until every beat is in and every line has left."""
        dut = self.dut
        limit = limit or (self.hold + 2000 + 40 * len(self.pending))
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if self.pending or self.current is not None or self.wr_fire or self.done_due:
                continue
            # Wait for the last beat to pass the check and update stages
            if self.accepted and self.cycle - self.accepted[-1].cycle < 4:
                continue
            tail = int(dut.seq_tail.value)
            if tail == int(dut.seq_sent.value) and tail == int(dut.seq_commit.value):
                await ClockCycles(dut.clk, 4)
                return
        raise AssertionError(f"buffer did not drain in {limit} cycles: tail {int(dut.seq_tail.value)}"
                             f", commit {int(dut.seq_commit.value)}, sent {int(dut.seq_sent.value)}")

    def lines(self):
        assert len(self.descs) == len(self.datas), (
            f"{len(self.descs)} descriptors but {len(self.datas)} data lines")
        out = []
        assert len(self.done_cycles) == len(self.datas), (
            f"{len(self.done_cycles)} done pulses for {len(self.datas)} lines")
        for desc, (data, cycle), done in zip(self.descs, self.datas, self.done_cycles):
            desc.data = data
            desc.data_cycle = cycle
            desc.done_cycle = done
            out.append(desc)
        return out

    def check(self):
        log = self.dut._log
        lines = self.lines()
        log.info("Checking %d beats against %d lines", len(self.accepted), len(lines))
        effective, self.supersedes = check_doorbells(self.accepted, self.hold, self.tails,
                                                     self.commits, self.supersede_cycles,
                                                     self.seq_mod,
                                                     flush_cycles=self.flush_cycles)
        assert self.supersedes == len(self.supersede_cycles), (
            f"{len(self.supersede_cycles)} supersede pulses, {self.supersedes} placed beats")
        line_of_beat = match_lines(effective, lines, self.hold)

        # Check that desc_more was always followed by a descriptor
        for taken in self.more_marks:
            assert taken < len(lines), f"desc_more high after {taken} of {len(lines)} descriptors"

        # Check counter events
        db_beats = sum(1 for beat in self.accepted if beat.db_touch)
        assert self.db_events == db_beats, f"{self.db_events} db_write pulses for {db_beats} beats"
        merges = len(self.accepted) - self.opened
        assert self.merge_events == merges, (
            f"{self.merge_events} merge pulses, {len(self.accepted)} beats in {self.opened} lines")

        # Check barrier completions
        targets = barrier_deadlines(self.accepted, line_of_beat)
        assert len(self.barrier_cycles) == len(targets), (
            f"{len(self.barrier_cycles)} barrier_done pulses for {len(targets)} barriers")
        for number, (target, cycle) in enumerate(zip(targets, self.barrier_cycles)):
            if target >= 0:
                sent = lines[target].done_cycle
                assert cycle > sent, (
                    f"barrier {number} done at cycle {cycle}, its line {target} sent at {sent}")
        log.info("Matched %d lines, %d merges, %d barriers, %d supersedes", len(lines), merges,
                 len(targets), self.supersedes)
        return lines


def beat_data(rng):
    return rng.getrandbits(256)


def random_strb(rng):
    choice = rng.random()
    if choice < 0.4:
        return FULL_STRB
    if choice < 0.7:
        return 0xF << (4 * rng.randrange(8))
    if choice < 0.97:
        return rng.getrandbits(32)
    return 0


def make_write(rng, addr, count, combine=True, barrier=False, db_touch=False, strb=None):
    beats = []
    for index in range(count):
        beats.append(Beat(addr=addr + index, data=beat_data(rng),
                          strb=random_strb(rng) if strb is None else strb,
                          first=index == 0, last=index == count - 1, combine=combine,
                          barrier=barrier, db_touch=db_touch))
    return beats


def random_writes(rng, count, base=0x4000_0000, lines=6, barrier_rate=0.04):
    writes = []
    for _ in range(count):
        addr = (base + rng.randrange(2 * lines)) & ((1 << 59) - 1)
        beats = rng.choice((1, 1, 1, 2, 2, 3, 4))
        barrier = rng.random() < barrier_rate
        writes.append(make_write(rng, addr, beats, combine=rng.random() < 0.6, barrier=barrier,
                                 db_touch=rng.random() < 0.1))
    return writes


@cocotb.test()
async def test_merge_directed(dut):
    """Combinable beats to one line merge, and a barrier closes and sends them."""
    bench = WcbBench(dut, seed=2, hold=2000)
    await bench.start()
    rng = bench.rng
    base = 0x1234_5670
    for dw in range(8):
        bench.write(make_write(rng, base, 1, strb=0xF << (4 * dw)))
    bench.write(make_write(rng, base + 1, 1, strb=FULL_STRB))
    bench.write(make_write(rng, base + 8, 1, combine=False, barrier=True, strb=FULL_STRB))
    dut._log.info("Sent nine combinable beats and one barrier")
    await bench.drain()
    lines = bench.check()
    assert len(lines) == 2, f"expected 2 lines, got {len(lines)}"
    assert lines[0].be == (1 << 64) - 1, f"first line enables {lines[0].be:#x}"
    assert bench.merge_events == 8


@cocotb.test()
async def test_noncombinable_split(dut):
    """Non-combinable writes to one line each take their own line."""
    bench = WcbBench(dut, seed=3, hold=2000)
    await bench.start()
    rng = bench.rng
    for _ in range(12):
        bench.write(make_write(rng, 0x800, 1, combine=False))
    bench.write(make_write(rng, 0x802, 2, combine=False, strb=FULL_STRB))
    await bench.drain()
    lines = bench.check()
    live = sum(1 for beat in bench.accepted[:12] if beat.strb)
    assert len(lines) == live + 1, f"expected {live + 1} lines, got {len(lines)}"


@cocotb.test()
async def test_hold_bound(dut):
    """A held line is committed between its hold limit and eight cycles after it."""
    for number, hold in enumerate((1, 2, 5, 17, 300)):
        bench = WcbBench(dut, seed=4, hold=hold)
        await bench.start(clock=number == 0)
        bench.write(make_write(bench.rng, 0x40, 1, strb=FULL_STRB))
        await bench.drain()
        bench.check()
        accepted = bench.accepted[0].cycle
        committed = bench.commit_cycles[0]
        delay = committed - accepted
        dut._log.info("Hold %d: committed %d cycles after the handshake", hold, delay)
        assert hold <= delay <= hold + HOLD_SLACK, f"hold {hold} committed after {delay} cycles"
        bench.stop()


@cocotb.test()
async def test_random_traffic(dut):
    """Random writes with random gaps and transmit pauses, across hold limits."""
    for number, (seed, hold) in enumerate(((10, 256), (11, 0), (12, 3), (13, 40))):
        bench = WcbBench(dut, seed=seed, hold=hold, gap=0.3, desc_pause=0.3, data_pause=0.3)
        await bench.start(clock=number == 0)
        for write in random_writes(bench.rng, 600):
            bench.write(write)
        dut._log.info("Seed %d, hold %d: queued %d beats", seed, hold, len(bench.pending))
        await bench.drain()
        bench.check()
        bench.stop()


@cocotb.test()
async def test_desc_ahead(dut):
    """Descriptors run several lines ahead of data."""
    bench = WcbBench(dut, seed=20, hold=0)
    await bench.start()
    bench.hold_data = True
    for index in range(6):
        bench.write(make_write(bench.rng, 0x100 + 2 * index, 1, combine=False, strb=FULL_STRB))
    await ClockCycles(dut.clk, 40)
    ahead = len(bench.descs) - len(bench.datas)
    dut._log.info("Descriptors taken with data held: %d", ahead)
    assert ahead >= 4, f"only {ahead} descriptors ahead of data"
    bench.hold_data = False
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_ring_full(dut):
    """A full ring stalls new lines, commits the oldest and resumes when a slot frees."""
    bench = WcbBench(dut, seed=30, hold=5000)
    await bench.start()
    bench.hold_desc = True
    bench.hold_data = True
    total = bench.lines_total + 6
    for index in range(total):
        bench.write(make_write(bench.rng, 0x9000 + 2 * index, 1, strb=FULL_STRB))
    await ClockCycles(dut.clk, 60)
    dut._log.info("Accepted %d of %d beats with the transmit side held", len(bench.accepted),
                  total)

    # Count the two lines already copied into the descriptor and data queues as free
    expected = bench.lines_total + 2
    assert len(bench.accepted) == expected, (
        f"ring stopped after {len(bench.accepted)} lines, expected {expected}")
    assert int(dut.seq_commit.value) != int(dut.seq_sent.value), "oldest line not committed"
    bench.hold_desc = False
    bench.hold_data = False
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_barrier_order(dut):
    """Barrier completions follow the transmission of their lines, in order."""
    bench = WcbBench(dut, seed=40, hold=64, gap=0.2, desc_pause=0.5, data_pause=0.5)
    await bench.start()
    for write in random_writes(bench.rng, 300, barrier_rate=0.3):
        bench.write(write)
    await bench.drain()
    bench.check()
    assert len(bench.barrier_cycles) > 50


@cocotb.test()
async def test_dead_lines(dut):
    """Lines without enabled bytes are freed without reaching the transmit side."""
    bench = WcbBench(dut, seed=50, hold=8, desc_pause=0.2, data_pause=0.2)
    await bench.start()
    for index in range(40):
        strb = 0 if index % 3 else FULL_STRB
        bench.write(make_write(bench.rng, 0x200 + 2 * index, 1, combine=False, strb=strb))
    await bench.drain()
    lines = bench.check()
    assert len(lines) == 14, f"expected 14 live lines, got {len(lines)}"


@cocotb.test()
async def test_bypass_throughput(dut):
    """One-DW non-combinable writes at one per cycle leave at one line per cycle."""
    bench = WcbBench(dut, seed=60, hold=256)
    await bench.start()
    count = 400
    for index in range(count):
        bench.write(make_write(bench.rng, 0x10_0000 + 2 * index, 1, combine=False,
                               strb=0xF << (4 * (index % 8))))
    await bench.drain()
    bench.check()
    cycles = [cycle for _, cycle in bench.datas]
    span = cycles[-1] - cycles[0] + 1
    rate = count / span
    dut._log.info("%d lines in %d cycles (%.3f per cycle), write ready low %d cycles", count,
                  span, rate, bench.ready_low)
    assert rate >= 0.99, f"line rate {rate:.3f} per cycle"
    assert bench.ready_low == 0, f"write ready low for {bench.ready_low} cycles"


@cocotb.test()
async def test_full_ring_throughput(dut):
    """One-DW non-combinable writes leave at one line per cycle while a full ring drains."""
    bench = WcbBench(dut, seed=61, hold=256)
    await bench.start()
    count = 1200
    for index in range(count):
        bench.write(make_write(bench.rng, 0x20_0000 + 2 * index, 1, combine=False,
                               strb=0xF << (4 * (index % 8))))

    # Stall the transmit side now and then, so that the ring fills and the writes wait for slots
    windows = []
    for stall in (40, 23, 57, 31):
        bench.hold_data = True
        await ClockCycles(dut.clk, stall + bench.lines_total)
        bench.hold_data = False
        start = bench.cycle
        await ClockCycles(dut.clk, 150)
        windows.append((start + 8, bench.cycle))
    await bench.drain()
    bench.check()

    # Expect a line in every cycle of each window, where the ring stays full behind the stall
    taken = [cycle for _, cycle in bench.datas]
    for first, last in windows:
        lines = sum(1 for cycle in taken if first <= cycle < last)
        dut._log.info("cycles %d to %d after a stall: %d lines in %d cycles", first, last, lines,
                      last - first)
        assert lines == last - first, (
            f"{lines} lines in the {last - first} cycles from {first}, expected one per cycle")


@cocotb.test()
async def test_barrier_waits_done(dut):
    """A barrier is answered only after the transmit side reports its lines."""
    bench = WcbBench(dut, seed=70, hold=2000)
    await bench.start()
    bench.hold_done = True
    rng = bench.rng
    for index in range(4):
        bench.write(make_write(rng, 0x3000 + 2 * index, 1, strb=FULL_STRB))
    bench.write(make_write(rng, 0x3100, 1, combine=False, barrier=True, strb=FULL_STRB))
    await ClockCycles(dut.clk, 80)
    dut._log.info("Lines taken with done held: %d, barrier pulses %d", len(bench.datas),
                  len(bench.barrier_cycles))
    assert len(bench.datas) == 5, f"{len(bench.datas)} lines taken, expected 5"
    assert not bench.barrier_cycles, "barrier answered before its lines were transmitted"
    bench.hold_done = False
    await bench.drain()
    bench.check()
    assert len(bench.barrier_cycles) == 1


@cocotb.test()
async def test_desc_more(dut):
    """desc_more is high while committed lines wait behind the descriptor on desc."""
    bench = WcbBench(dut, seed=80, hold=0)
    await bench.start()
    bench.hold_desc = True
    for index in range(5):
        bench.write(make_write(bench.rng, 0x5000 + 2 * index, 1, combine=False, strb=FULL_STRB))
    await ClockCycles(dut.clk, 30)
    assert int(dut.desc_valid.value) and int(dut.desc_more.value), "desc_more low with lines held"
    bench.hold_desc = False
    await bench.drain()
    bench.check()
    dut._log.info("desc_more high for %d cycles", bench.more_cycles)
    assert not int(dut.desc_more.value), "desc_more high with the buffer empty"


DB_BASE = 0x8000_0000
DB_STRIDE = 8
DB_COUNT = 16
PLAIN_BASE = 0x9000_0000


def ring(rng, index, combine=True, barrier=False, data=None):
    """A full-cover write of one doorbell in the NVMe layout."""
    byte = DB_BASE + DB_STRIDE * index
    return [Beat(addr=byte >> 5, data=rng.getrandbits(256) if data is None else data,
                 strb=0xF << (byte & 31), first=True, last=True, combine=combine,
                 barrier=barrier, db_touch=True, db_full=True, db_index=index)]


def partial(rng, index, strb_in_dw=0x3, combine=True):
    """A write of part of one doorbell."""
    byte = DB_BASE + DB_STRIDE * index
    return [Beat(addr=byte >> 5, data=rng.getrandbits(256), strb=strb_in_dw << (byte & 31),
                 first=True, last=True, combine=combine, barrier=False, db_touch=True)]


def plain(rng, line, combine=True, barrier=False, strb=FULL_STRB, base=PLAIN_BASE):
    """A one-beat write with no doorbell byte."""
    return [Beat(addr=(base >> 5) + 2 * line, data=rng.getrandbits(256), strb=strb, first=True,
                 last=True, combine=combine, barrier=barrier, db_touch=False)]


async def doorbell_round(dut, name, writes, hold=5000, start=True, bench=None):
    """Send writes back to back, drain and check, and return the bench."""
    if bench is None:
        bench = WcbBench(dut, seed=90, hold=hold)
        await bench.start(clock=start)
    for write in writes:
        bench.write(write)
    dut._log.info("%s: sent %d writes", name, len(writes))
    await bench.drain()
    lines = bench.check()
    dut._log.info("%s: %d lines, %d supersedes", name, len(lines), bench.supersedes)
    return bench, lines


def doorbell_value(line, index):
    offset = (DB_STRIDE * index) % LINE_BYTES_TB
    assert (line.be >> offset) & 0xF == 0xF, f"doorbell {index} not enabled in the line"
    return (line.data >> (8 * offset)) & 0xFFFF_FFFF


def beat_value(beat):
    shift = (beat.strb & -beat.strb).bit_length() - 1
    return (beat.data >> (8 * shift)) & 0xFFFF_FFFF


LINE_BYTES_TB = 64


@cocotb.test()
async def test_db_back_to_back(dut):
    """A ring in the cycle after another of the same doorbell cancels it."""
    bench = WcbBench(dut, seed=91, hold=5000)
    await bench.start()
    rng = bench.rng
    first = ring(rng, 0)
    second = ring(rng, 0, combine=False)
    bench, lines = await doorbell_round(dut, "two rings", [first, second], bench=bench)
    assert bench.supersedes == 1, f"{bench.supersedes} supersedes"
    assert len(lines) == 1, f"{len(lines)} lines sent"
    assert doorbell_value(lines[0], 0) == beat_value(second[0]), "older ring reached the device"


@cocotb.test()
async def test_db_clear_and_merge(dut):
    """A clear of the line that the ring ahead is merging into removes that ring."""
    bench = WcbBench(dut, seed=92, hold=5000)
    await bench.start()
    rng = bench.rng

    # Merge a ring into a line that holds other bytes, then cancel it at once
    gap_strb = 0xF0 << 0
    other = [Beat(addr=DB_BASE >> 5, data=rng.getrandbits(256), strb=gap_strb, first=True,
                  last=True, combine=True, barrier=False, db_touch=False)]
    writes = [other, ring(rng, 0), ring(rng, 0, combine=False)]
    bench, lines = await doorbell_round(dut, "clear under merge", writes, bench=bench)
    assert bench.supersedes == 1, f"{bench.supersedes} supersedes"
    assert len(lines) == 2, f"{len(lines)} lines sent"
    assert lines[0].be == gap_strb, f"first line enables {lines[0].be:#x}"
    assert doorbell_value(lines[1], 0) == beat_value(writes[2][0])

    # Merge the superseding ring into the line that it clears
    writes = [ring(rng, 3), ring(rng, 3), plain(rng, 0, combine=False)]
    bench, lines = await doorbell_round(dut, "merge over own target", writes, bench=bench)
    assert bench.supersedes == 2, f"{bench.supersedes} supersedes in total"


@cocotb.test()
async def test_db_partial_between(dut):
    """A partial write between two rings keeps both."""
    bench = WcbBench(dut, seed=93, hold=5000)
    await bench.start()
    rng = bench.rng
    writes = [ring(rng, 0), partial(rng, 0), ring(rng, 0, combine=False)]
    bench, lines = await doorbell_round(dut, "partial between", writes, bench=bench)
    assert bench.supersedes == 0, f"{bench.supersedes} supersedes"
    assert len(lines) == 2, f"{len(lines)} lines sent"

    # Raise the floor from another doorbell, then ring in the raised line
    writes = [ring(rng, 1), partial(rng, 2), ring(rng, 1), ring(rng, 1, combine=False)]
    bench, lines = await doorbell_round(dut, "floor from another doorbell", writes, bench=bench)
    assert bench.supersedes == 0, f"{bench.supersedes} supersedes"


@cocotb.test()
async def test_db_after_barrier(dut):
    """No beat merges into or supersedes in a line that a barrier just committed."""
    bench = WcbBench(dut, seed=94, hold=5000)
    await bench.start()
    rng = bench.rng
    base = DB_BASE
    writes = [plain(rng, 0, combine=False, base=base), plain(rng, 0, base=base)]
    bench, lines = await doorbell_round(dut, "write after barrier", writes, bench=bench)
    assert len(lines) == 2, f"{len(lines)} lines sent"
    assert bench.merge_events == 0, "merged into a committed line"

    writes = [ring(rng, 4), plain(rng, 5, combine=False, barrier=True), ring(rng, 4)]
    writes.append(plain(rng, 6, combine=False))
    bench, lines = await doorbell_round(dut, "ring after barrier", writes, bench=bench)
    assert bench.supersedes == 0, f"{bench.supersedes} supersedes"
    assert len(lines) == 6, f"{len(lines)} lines sent in total"


async def wrap_to(bench, target_seq, line):
    """Open non-combinable lines until the tail reaches a sequence number."""
    while int(bench.dut.seq_tail.value) != target_seq:
        await doorbell_round(bench.dut, "wrap", [plain(bench.rng, line, combine=False)],
                             bench=bench)


@cocotb.test()
async def test_db_stale_entry(dut):
    """A doorbell idle while the sequence wraps does not cancel a write in the reused line."""
    bench = WcbBench(dut, seed=95, hold=5000)
    await bench.start()
    rng = bench.rng

    # Leave doorbell 9's entry on a line, then wrap the sequence back onto it
    first = ring(rng, 9)
    await doorbell_round(dut, "ring doorbell 9", [first, plain(rng, 1, combine=False)],
                         bench=bench)
    reused = (bench.tails[first[0].cycle + 3] - 1) % bench.seq_mod
    dut._log.info("Doorbell 9 rang in line %d, wrapping back to it", reused)
    await wrap_to(bench, reused, 1)

    # Ring doorbell 1, at the same offset in the other line, into the reused sequence number
    victim = ring(rng, 1)
    writes = [victim, ring(rng, 9, combine=False)]
    bench, lines = await doorbell_round(dut, "stale entry", writes, bench=bench)
    opened = (bench.tails[victim[0].cycle + 3] - 1) % bench.seq_mod
    assert opened == reused, f"doorbell 1 opened line {opened}, not {reused}"
    assert bench.supersedes == 0, f"{bench.supersedes} supersedes"
    assert doorbell_value(lines[-2], 1) == beat_value(victim[0]), "doorbell 1 lost"

    # Repeat on the doorbell's own address with a plain write in the reused line
    first = ring(rng, 0, combine=False)
    await doorbell_round(dut, "ring doorbell 0", [first], bench=bench)
    reused = (bench.tails[first[0].cycle + 3] - 1) % bench.seq_mod
    await wrap_to(bench, reused, 2)
    gap = [Beat(addr=DB_BASE >> 5, data=rng.getrandbits(256), strb=0xF0, first=True, last=True,
                combine=True, barrier=False, db_touch=False)]
    bench, lines = await doorbell_round(dut, "stale own entry", [gap, ring(rng, 0, combine=False)],
                                        bench=bench)
    assert bench.supersedes == 0, f"{bench.supersedes} supersedes"


@cocotb.test()
async def test_db_dead_line(dut):
    """A line left with no enabled byte by a supersede is freed without being sent."""
    bench = WcbBench(dut, seed=96, hold=5000)
    await bench.start()
    rng = bench.rng
    writes = [ring(rng, 2), plain(rng, 3), ring(rng, 2), plain(rng, 4, combine=False)]
    bench, lines = await doorbell_round(dut, "dead line", writes, bench=bench)
    assert bench.supersedes == 1, f"{bench.supersedes} supersedes"
    assert len(lines) == 3, f"{len(lines)} lines sent"
    assert doorbell_value(lines[1], 2) == beat_value(writes[2][0])


def first_full_commit(bench, after):
    for cycle in sorted(bench.commits):
        if cycle > after and bench.commits[cycle] == bench.tails[cycle]:
            return cycle
    raise AssertionError("the buffer was never fully committed")


@cocotb.test()
async def test_db_deadline_inherit(dut):
    """A superseding ring takes over the earlier deadline of the write it cancels."""
    hold = 200
    for number, merge in enumerate((False, True)):
        bench = WcbBench(dut, seed=97 + number, hold=hold)
        await bench.start(clock=number == 0)
        rng = bench.rng
        first = ring(rng, 5)
        bench.write(first)
        bench.write(plain(rng, 7))
        if merge:
            bench.write(plain(rng, 0, base=DB_BASE + 0x40 * (5 * DB_STRIDE // 64), strb=0xF0))
        await ClockCycles(dut.clk, hold // 2)
        late = ring(rng, 5)
        bench.write(late)
        await bench.drain()
        bench.check()
        assert bench.supersedes == 1, f"{bench.supersedes} supersedes"
        committed = first_full_commit(bench, late[0].cycle + 2)
        delay = committed - first[0].cycle
        dut._log.info("Merge %s: committed %d cycles after the first ring", merge, delay)
        assert hold <= delay <= hold + HOLD_SLACK, f"committed {delay} cycles after the first ring"
        bench.stop()


def nvme_writes(rng, count):
    """Doorbell traffic on 16 doorbells at an 8-byte stride, with queue entries in between."""
    writes = []
    for _ in range(count):
        choice = rng.random()
        index = rng.randrange(DB_COUNT)
        if choice < 0.55:
            writes.append(ring(rng, index, combine=rng.random() < 0.85,
                               barrier=rng.random() < 0.03))
        elif choice < 0.59:
            writes.append(partial(rng, index, strb_in_dw=rng.choice((0x1, 0x3, 0x6, 0xFF))))
        elif choice < 0.61:
            byte = DB_BASE + DB_STRIDE * (index & ~1)
            writes.append([Beat(addr=byte >> 5, data=rng.getrandbits(256),
                                strb=0xF0F << (byte & 31), first=True, last=True, combine=True,
                                barrier=False, db_touch=True)])
        elif choice < 0.63:
            beats = make_write(rng, DB_BASE >> 5, 2, strb=FULL_STRB, db_touch=True)
            writes.append(beats)
        elif choice < 0.75:
            byte = DB_BASE + DB_STRIDE * index + 4
            writes.append([Beat(addr=byte >> 5, data=rng.getrandbits(256), strb=0xF << (byte & 31),
                                first=True, last=True, combine=True, barrier=False,
                                db_touch=False)])
        else:
            writes.append(make_write(rng, (PLAIN_BASE >> 5) + rng.randrange(8),
                                     rng.choice((1, 2)), combine=rng.random() < 0.7,
                                     barrier=rng.random() < 0.03))
    return writes


@cocotb.test()
async def test_db_random(dut):
    """Random NVMe doorbell traffic, with every supersede and every miss checked."""
    total = 0
    for number, (seed, hold, gap, pause) in enumerate(((100, 5000, 0.0, 0.0),
                                                       (101, 256, 0.3, 0.3),
                                                       (102, 40, 0.1, 0.5),
                                                       (103, 3, 0.2, 0.2),
                                                       (104, 5000, 0.0, 0.7))):
        bench = WcbBench(dut, seed=seed, hold=hold, gap=gap, desc_pause=pause, data_pause=pause)
        await bench.start(clock=number == 0)
        for write in nvme_writes(bench.rng, 800):
            bench.write(write)
        dut._log.info("Seed %d, hold %d: queued %d beats", seed, hold, len(bench.pending))
        await bench.drain()
        bench.check()
        total += bench.supersedes
        bench.stop()
    dut._log.info("%d supersedes over every run", total)
    assert total > 100, f"only {total} supersedes"


# Flush and containment
async def pulse_flushes(bench, count, longest_gap, seed=7):
    """Pulse flush_np or flush_cpl at random cycles and return the tail stamp and cycle of each."""
    dut = bench.dut
    rng = random.Random(seed)
    stamps = []
    for _ in range(count):
        await ClockCycles(dut.clk, rng.randint(1, longest_gap))
        await FallingEdge(dut.clk)
        signal = dut.flush_np if rng.random() < 0.5 else dut.flush_cpl
        signal.value = 1
        await ReadOnly()
        stamps.append((int(dut.seq_tail.value), bench.cycle))
        await FallingEdge(dut.clk)
        signal.value = 0
    return stamps


@cocotb.test()
async def test_flush_open_line(dut):
    """A flush commits every line opened before it, the open line included, within four cycles."""
    bench = WcbBench(dut, seed=50, hold=5000, gap=0.2, data_pause=0.2)
    await bench.start()
    rng = bench.rng

    # Keep merges into the open line in flight when the flushes arrive
    for _ in range(400):
        bench.write(make_write(rng, 0x7700 + rng.randrange(3), rng.choice((1, 1, 2)),
                               combine=rng.random() < 0.9))
    stamps = await pulse_flushes(bench, 60, 12)
    await bench.drain()
    bench.check()

    late = []
    for stamp, cycle in stamps:
        reached = [offset for offset in range(1, 6)
                   if (bench.commits.get(cycle + offset, stamp) - stamp) % bench.seq_mod
                   < bench.seq_mod // 2]
        if not reached or reached[0] > 4:
            late.append((stamp, cycle))
    dut._log.info("%d flushes, %d committed late", len(stamps), len(late))
    assert not late, f"flushes not committed within four cycles: {late[:4]}"


@cocotb.test()
async def test_deadline_under_write(dut):
    """A line that a two-beat write fills waits for the last beat, wherever its deadline falls."""
    hold = 12
    split = []
    for number, offset in enumerate(range(-6, 5)):
        bench = WcbBench(dut, seed=70 + number, hold=hold)
        await bench.start(clock=number == 0)
        rng = bench.rng
        addr = 0x2460 + 2 * number

        # Open the line with one DW, then start a write there close to the line's deadline
        bench.write([Beat(addr=addr, data=beat_data(rng), strb=0xF, first=True, last=True,
                          combine=True, barrier=False, db_touch=False)])
        while not bench.accepted:
            await FallingEdge(dut.clk)
        due = bench.accepted[0].cycle + hold
        while bench.cycle < due + offset:
            await FallingEdge(dut.clk)
        bench.write([Beat(addr=addr, data=beat_data(rng), strb=0xF0, first=True, last=False,
                          combine=True, barrier=False, db_touch=False)])
        while len(bench.accepted) < 2:
            await FallingEdge(dut.clk)
        first = bench.accepted[1].cycle

        # Send the last beat, into the upper half of the same line, after a pause
        await ClockCycles(dut.clk, 6)
        bench.write([Beat(addr=addr + 1, data=beat_data(rng), strb=FULL_STRB, first=False,
                          last=True, combine=True, barrier=False, db_touch=False)])
        await bench.drain()
        lines = bench.check()
        upper = [line for line in lines if line.be >> 32]
        together = len(upper) == 1 and (upper[0].be >> 4) & 0xF == 0xF
        dut._log.info("First beat %+d cycles from the deadline: %d lines, write in one line %s",
                      first - due, len(lines), together)
        if not together:
            split.append(first - due)
        bench.stop()
    assert not split, f"write split by the deadline with its first beat at {split} from it"


async def stall_past_range(bench, opened, deadline_span):
    """Hold the ring still until the line opened at cycle opened is past its deadline by the compare's span."""
    dut = bench.dut
    target = opened + bench.hold + deadline_span + 16
    dut._log.info("Holding the last beat for %d cycles after the line opened", target - opened)

    # Let the beats already taken reach the ring first
    await ClockCycles(dut.clk, 4)
    cycles = target - bench.cycle - 4
    if cycles > 1:
        bench.skip_cycles = cycles
        await Timer(cycles * CLOCK_PS, unit="ps")
    while bench.cycle < target:
        await FallingEdge(dut.clk)


async def flush_if_held(bench, committed):
    """Commit every line with a flush when the held line was not committed, so the round can drain."""
    if committed is not None:
        return
    dut = bench.dut
    await FallingEdge(dut.clk)
    dut.flush_np.value = 1
    await FallingEdge(dut.clk)
    dut.flush_np.value = 0


async def wait_accepted(bench, count):
    while len(bench.accepted) < count:
        await FallingEdge(bench.dut.clk)


def first_commit_after(bench, cycle):
    return next((later for later in bench.commit_cycles if later > cycle), None)


@cocotb.test()
async def test_deadline_past_range(dut):
    """A line held by a write for longer than the deadline compare's range still counts as due."""
    hold = 256
    span = 1 << (int(dut.TIME_W.value) - 1)
    faults = []

    # Hold a line with a two-beat write, then write the same line again at once
    bench = WcbBench(dut, seed=140, hold=hold)
    await bench.start()
    rng = bench.rng
    addr = 0x2A00
    bench.write([Beat(addr=addr, data=beat_data(rng), strb=FULL_STRB, first=True, last=False,
                      combine=True, barrier=False, db_touch=False)])
    await wait_accepted(bench, 1)
    await stall_past_range(bench, bench.accepted[0].cycle, span)
    bench.write([Beat(addr=addr + 1, data=beat_data(rng), strb=FULL_STRB, first=False, last=True,
                      combine=True, barrier=False, db_touch=False)])
    bench.write([Beat(addr=addr, data=beat_data(rng), strb=0xF, first=True, last=True,
                      combine=True, barrier=False, db_touch=False)])
    await wait_accepted(bench, 3)
    last = bench.accepted[1].cycle
    await ClockCycles(dut.clk, 4 * HOLD_SLACK)
    committed = first_commit_after(bench, last)
    dut._log.info("Last beat %d cycles after the deadline, line committed at %s, %d merges",
                  last - bench.accepted[0].cycle - hold, committed, bench.merge_events)
    if committed is None or committed - last > HOLD_SLACK:
        faults.append(f"held line not committed within {HOLD_SLACK} cycles of its last beat "
                      f"(commit at {committed}, last beat at {last})")
    if bench.merge_events != 1:
        faults.append(f"new write merged into a line past its deadline ({bench.merge_events} merges)")
    await flush_if_held(bench, committed)
    await bench.drain()
    lines = bench.check()
    if len(lines) != 2:
        faults.append(f"{len(lines)} lines sent, expected the held line and the new write's own")
    bench.stop()

    # Ring a doorbell, hold its line with a write into the next line, and ring it again
    bench = WcbBench(dut, seed=141, hold=hold)
    await bench.start(clock=False)
    rng = bench.rng
    first = ring(rng, 0)
    bench.write(first)
    await wait_accepted(bench, 1)
    gaps = 0xF0F0_F0F0
    line = DB_BASE >> 5
    bench.write([Beat(addr=line + 1, data=beat_data(rng), strb=gaps, first=True, last=False,
                      combine=True, barrier=False, db_touch=False)])
    await wait_accepted(bench, 2)
    await stall_past_range(bench, first[0].cycle, span)
    bench.write([Beat(addr=line + 2, data=beat_data(rng), strb=gaps, first=False, last=True,
                      combine=True, barrier=False, db_touch=False)])
    late = ring(rng, 0)
    bench.write(late)
    await wait_accepted(bench, 4)
    last = bench.accepted[2].cycle
    await ClockCycles(dut.clk, 4 * HOLD_SLACK)
    committed = first_commit_after(bench, last)
    dut._log.info("Second ring after a hold of %d cycles: line committed at %s, %d supersede pulses",
                  last - first[0].cycle, committed, len(bench.supersede_cycles))
    if bench.supersede_cycles:
        faults.append("second ring superseded a value past its deadline")
    if committed is None or committed - last > HOLD_SLACK:
        faults.append(f"held doorbell line not committed within {HOLD_SLACK} cycles of the last beat "
                      f"(commit at {committed}, last beat at {last})")
    await flush_if_held(bench, committed)
    await bench.drain()
    try:
        lines = bench.check()
        values = [doorbell_value(sent, 0) for sent in lines if sent.be & 0xF == 0xF]
        if values != [beat_value(first[0]), beat_value(late[0])]:
            faults.append("both rings did not reach the device in order")
    except Exception as error:
        faults.append(f"model check failed: {error}")
    bench.stop()
    assert not faults, f"{len(faults)} faults: {faults}"


@cocotb.test()
async def test_equal_byte_at_deadline(dut):
    """A repeat of one byte's value near its line's deadline merges or is sent in a line of its own."""
    hold = 24
    lane = 7
    lane_mask = 0xFF << (8 * lane)
    faults = []
    outcomes = {}
    for number, offset in enumerate(range(-4, 5)):
        bench = WcbBench(dut, seed=130 + number, hold=hold)
        await bench.start(clock=number == 0)
        rng = bench.rng
        addr = 0x3300 + 2 * number
        data = beat_data(rng)
        value = (data >> (8 * lane)) & 0xFF

        # Open the line with 16 bytes
        bench.write([Beat(addr=addr, data=data, strb=0xFFFF, first=True, last=True,
                          combine=True, barrier=False, db_touch=False)])
        while not bench.accepted:
            await FallingEdge(dut.clk)
        due = bench.accepted[0].cycle + hold

        # Write the same value of one byte again, with every other byte of the beat changed and disabled
        while bench.cycle < due + offset:
            await FallingEdge(dut.clk)
        bench.write([Beat(addr=addr, data=data ^ (((1 << 256) - 1) & ~lane_mask), strb=1 << lane,
                          first=True, last=True, combine=True, barrier=False, db_touch=False)])
        await bench.drain()
        lines = bench.check()
        taken = bench.accepted[1].cycle - due
        merged = bench.merge_events
        dut._log.info("Repeat taken %+d cycles from the deadline: %d lines, %d merges", taken, len(lines),
                      merged)
        outcomes[taken] = merged

        # Expect one line with the byte, or a second line that holds the byte alone
        bytes_of = [((line.data >> (8 * lane)) & 0xFF) for line in lines]
        if merged == 1:
            if [line.be for line in lines] != [0xFFFF] or bytes_of != [value]:
                faults.append(f"{taken:+d}: merged, lines {[hex(line.be) for line in lines]}")
        elif merged == 0:
            if [line.be for line in lines] != [0xFFFF, 1 << lane] or bytes_of != [value, value]:
                faults.append(f"{taken:+d}: not merged, lines {[hex(line.be) for line in lines]}")
        else:
            faults.append(f"{taken:+d}: {merged} merges for one repeat")

        # A beat placed before the deadline merges, and one placed after it opens a line
        if taken < 0 and merged != 1:
            faults.append(f"{taken:+d}: repeat before the deadline did not merge")
        if taken > 0 and merged != 0:
            faults.append(f"{taken:+d}: repeat after the deadline merged")
        bench.stop()
    assert not faults, f"{len(faults)} rounds failed: {faults}"
    assert sorted(set(outcomes.values())) == [0, 1], f"sweep did not cross the deadline: {outcomes}"


@cocotb.test()
async def test_flush_at_supersede(dut):
    """A ring that opens a line as a flush commits every line keeps the value it would cancel."""
    passed = []
    for number, offset in enumerate(range(-1, 5)):
        bench = WcbBench(dut, seed=110 + number, hold=5000)
        await bench.start(clock=number == 0)
        rng = bench.rng

        # Ring doorbell 5, then move the open line elsewhere so the next ring opens a line
        first = ring(rng, 5)
        bench.write(first)
        bench.write(plain(rng, 2))
        await ClockCycles(dut.clk, 6)
        late = ring(rng, 5)
        bench.write(late)
        while late[0].cycle < 0:
            await FallingEdge(dut.clk)

        # Flush around the cycle in which the ring is placed
        while bench.cycle < late[0].cycle + offset:
            await FallingEdge(dut.clk)
        dut.flush_np.value = 1
        await ReadOnly()
        stamp = int(dut.seq_tail.value)
        await FallingEdge(dut.clk)
        dut.flush_np.value = 0
        await bench.drain()
        lines = bench.check()

        # Check that the flush point holds one of the two values
        placed = (bench.tails[late[0].cycle + 3] - 1) % bench.seq_mod
        behind = (placed - stamp) % bench.seq_mod < bench.seq_mod // 2
        dut._log.info("Flush %+d cycles from the ring's handshake: %d supersedes, ring in line %d, stamp %d",
                      offset, bench.supersedes, placed, stamp)
        assert not (bench.supersedes and behind), (
            f"flush {offset:+d} cycles from the ring passed both values: the ring superseded into line "
            f"{placed} at or past the flush stamp {stamp}")
        assert doorbell_value(lines[-1], 5) == beat_value(late[0]), "final ring lost"
        passed.append(offset)
        bench.stop()
    dut._log.info("Flush offsets checked: %s", passed)


@cocotb.test()
async def test_sent_lag(dut):
    """Dead lines freed behind a line that waits to be sent never take the tail half the range ahead."""
    bench = WcbBench(dut, seed=120, hold=5000)
    await bench.start()
    rng = bench.rng
    bench.hold_data = True
    half = bench.seq_mod // 2
    bench.write(make_write(rng, 0x6000, 1, combine=False, strb=FULL_STRB))
    for index in range(6 * bench.lines_total):
        bench.write(make_write(rng, 0x6002 + 2 * index, 1, combine=False, strb=0))

    # Hold the live line's data and watch the distance from sent to tail
    widest = 0
    for _ in range(300):
        await FallingEdge(dut.clk)
        lag = (int(dut.seq_tail.value) - int(dut.seq_sent.value)) % bench.seq_mod
        widest = max(widest, lag)
    held = len(bench.pending) + (bench.current is not None)
    dut._log.info("Tail at most %d lines ahead of sent with one line held, %d writes waiting", widest, held)
    assert widest < half, f"tail {widest} lines ahead of sent, half the range is {half}"
    assert held, "no write waited, so the bound was not reached"
    bench.hold_data = False
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_contained_discard(dut):
    """Containment discards lines and beats and fails barriers, and release restarts the ring."""
    bench = WcbBench(dut, seed=60, hold=5000)
    await bench.start()
    rng = bench.rng
    bench.hold_desc = True
    bench.hold_data = True

    # Fill part of the ring, with two barriers waiting for their lines
    for index in range(4):
        bench.write(make_write(rng, 0x5500 + 2 * index, 1, strb=FULL_STRB))
    bench.write(make_write(rng, 0x5600, 1, combine=False, barrier=True, strb=FULL_STRB))
    bench.write(make_write(rng, 0x5602, 2, combine=False, barrier=True, strb=FULL_STRB))
    await ClockCycles(dut.clk, 30)
    held = len(bench.accepted)
    dut._log.info("Accepted %d beats with the transmit side held", held)
    assert not bench.barrier_cycles, "barrier answered before its lines were sent"

    # Contain, then offer more beats, one of them a barrier
    await FallingEdge(dut.clk)
    dut.contained.value = 1
    for index in range(6):
        bench.write(make_write(rng, 0x5800 + index, 1, combine=index % 2 == 0, strb=FULL_STRB))
    bench.write(make_write(rng, 0x5900, 1, combine=False, barrier=True, strb=FULL_STRB))
    stalled = 0
    for _ in range(40):
        await ReadOnly()
        if int(dut.wr_valid.value) and not int(dut.wr_ready.value):
            stalled += 1
        await FallingEdge(dut.clk)
    await ReadOnly()
    idle = int(dut.wcb_idle.value)
    dut._log.info("Contained for 40 cycles: %d barriers failed, %d stalled cycles, idle %d",
                  len(bench.fail_cycles), stalled, idle)
    assert stalled == 0, f"write port stalled {stalled} cycles while contained"
    assert len(bench.pending) == 0 and bench.current is None, "beats left at the port"
    assert bench.fail_cycles == bench.barrier_cycles, "barrier_fail without barrier_done"
    assert len(bench.fail_cycles) == 3, f"{len(bench.fail_cycles)} barriers failed, expected 3"
    assert idle == 1, "buffer not idle after containment"

    # Release and check that the counters restart
    await FallingEdge(dut.clk)
    dut.release_pulse.value = 1
    await FallingEdge(dut.clk)
    dut.release_pulse.value = 0
    dut.contained.value = 0
    await ReadOnly()
    counters = [int(dut.seq_tail.value), int(dut.seq_commit.value), int(dut.seq_sent.value)]
    assert counters == [0, 0, 0], f"tail, commit and sent {counters} after release"
    await FallingEdge(dut.clk)
    bench.stop()

    # Run ordinary traffic after release
    after = WcbBench(dut, seed=61, hold=40, gap=0.2, desc_pause=0.2, data_pause=0.2)
    await after.start(clock=False, reset=False)
    for write in random_writes(after.rng, 200):
        after.write(write)
    await after.drain()
    after.check()
