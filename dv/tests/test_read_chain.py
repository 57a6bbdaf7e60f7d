# Host read return chains of one ID and of many

import logging
import sys
import time
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, Combine, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import test_reads as reads  # noqa: E402
from odr_device import Answer  # noqa: E402
from odr_env import pause_pattern  # noqa: E402
from odr_model import ReadReturnWatch  # noqa: E402


class TargetMissed(AssertionError):
    """The R rate short of the specification's one beat per cycle, with every other check passed."""


log = logging.getLogger("cocotb.odr.read_chain")

TIMEOUT_US = 600
IDS = 16
READS_PER_ID = 8
BEAT_BYTES = 32
SEGMENT_BYTES = 256
SEGMENTS = 64
SPAN = SEGMENT_BYTES * SEGMENTS
PAGE_SEGMENTS = 0x1000 // SEGMENT_BYTES

# Completions that the test holds back are planned this far out and brought forward by hand
HELD_DELAY = 1 << 30

# Cycles left after the last completion of a group, so that its data is released whatever the receive path costs
SETTLE_CYCLES = 100

# Reads of one beat, of two beats in one segment, and of two beats on each side of a segment boundary
SHAPES = ((1, False), (2, False), (2, True))

BACKLOG_ROUNDS = 24
BACKLOG_MIN_JOINS = 24
HEAD_ROUNDS = 24
HEAD_MIN_WAITING = 20

MEET_SPACING = 8
MEET_DEPTHS = (1, 2, 3)
MEET_MIN = 3
STREAM_BURSTS = 40
MEET_MAX_GROUPS = 400
HEAD_DELAYS = (0, 8, 16, 24)

MIX_READS = 2000
MIX_WINDOW = 48
MIX_RREADY_LOW = 0.2
MIX_MAX_BYTES = 192
MIX_NARROW_BEATS = 8


async def start_bench(dut, ports=None, cpl_delay=(0, 40)):
    bench = reads.ReadBench(dut)
    ports = tuple(range(bench.env.num_ports)) if ports is None else ports
    await bench.start(ports=ports, mps=1, cpl_delay=cpl_delay)
    for port in ports:
        bench.preload(port, 0, SPAN)
        bench.rx[port].gap = 0.0
    watch = ReadReturnWatch(bench.env, bench.reads)
    return bench, watch, ports


def chain_read(rng, port, arid, beats, cross=False):
    """A read of one or two beats of 32 bytes, the two beats in one segment or on each side of a boundary."""
    segment = rng.randrange(1, SEGMENTS)
    if cross:
        # Keep off 4 KB boundaries, where the AXI master would split the burst
        if segment % PAGE_SEGMENTS == 0:
            segment += 1
        offset = SEGMENT_BYTES * segment - BEAT_BYTES
    else:
        offset = SEGMENT_BYTES * segment + BEAT_BYTES * rng.randrange(SEGMENT_BYTES // BEAT_BYTES - beats + 1)
    return dict(address=reads.axi_base(port) + offset, length=BEAT_BYTES * beats, arid=arid, size=5)


def balanced(rng, ports, count):
    """Ports for a group of reads, shuffled but spread evenly, so that no port runs short of tags."""
    picks = [ports[index % len(ports)] for index in range(count)]
    rng.shuffle(picks)
    return picks


def round_shape(rng):
    return SHAPES[rng.randrange(len(SHAPES))]


def id_run_joins(watch, group):
    """Beats of one ID taken in the cycle after the end of another segment of that ID."""
    beats = sorted((cycle, read.arid, id(segment)) for read in group
                   for cycle, segment in zip(watch.beats_of(read), watch.segment_beats[id(read)]))
    return sum(1 for before, after in zip(beats, beats[1:])
               if after[0] == before[0] + 1 and after[1] == before[1] and after[2] != before[2])


def hold_all(bench, ports):
    for port in ports:
        bench.env.devices[port].plan = lambda request: Answer(delay=HELD_DELAY)


def answer(bench, host_reads, cycle):
    """Let the device send every completion of some reads from a cycle on."""
    for read in host_reads:
        bench.env.devices[read.port].answer_now([segment.request for segment in read.segments], cycle)


async def wait_for(dut, condition, limit=20000, what="condition", detail=None):
    for _ in range(limit):
        if condition():
            return
        await RisingEdge(dut.clk)
    raise AssertionError(f"{what} not reached in {limit} cycles" + (f": {detail()}" if detail else ""))


def consecutive(cycles):
    return all(after == before + 1 for before, after in zip(cycles, cycles[1:]))


def finish_log(name, started, cycles):
    log.info("%s: %d cycles in %.1f s", name, cycles, time.time() - started)


# Released segments waiting for RREADY
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_chain_backlog(dut):
    started = time.time()
    bench, watch, ports = await start_bench(dut)
    env = bench.env
    rng = bench.rng
    channel = env.host.read_if.r_channel
    joins = {}
    start_cycle = env.cycle

    for number in range(BACKLOG_ROUNDS):
        # Use one ID in three rounds of four and four IDs in the fourth. Several IDs stay below 8 reads each,
        # because an ID with 8 reads outstanding stops AR for every ID while RREADY is low.
        if number % 4 == 3:
            ids = rng.sample(range(IDS), 4)
            count = rng.randint(2, READS_PER_ID - 1)
        else:
            ids = [rng.randrange(IDS)]
            count = READS_PER_ID if number % 2 == 0 else rng.randint(2, READS_PER_ID)
        beats, cross = SHAPES[number % len(SHAPES)]
        channel.pause = True
        await ClockCycles(dut.clk, 2)
        first = len(watch.reads)
        arids = [arid for _ in range(count) for arid in ids]
        tasks = [bench.read(**chain_read(rng, port, arid, beats, cross))
                 for arid, port in zip(arids, balanced(rng, ports, len(arids)))]
        await wait_for(dut, lambda: len(watch.reads) - first == len(tasks), what="every AR of the round",
                       limit=2000, detail=lambda: f"{len(watch.reads) - first} of {len(tasks)} ARs taken")
        group = watch.reads[first:]
        await wait_for(dut, lambda: all(watch.released(read) is not None for read in group),
                       what="every completion of the round")
        await ClockCycles(dut.clk, SETTLE_CYCLES)
        assert not any(watch.beats_of(read) for read in group), "an R beat was taken while RREADY was low"

        # Raise RREADY and expect every beat of the round in the cycles that follow
        channel.pause = False
        await Combine(*tasks)
        rise = watch.rready_rise
        cycles = sorted(cycle for read in group for cycle in watch.beats_of(read))
        total = sum(read.beats for read in group)
        log.info("round %d: %d reads of %d beat(s)%s on ID(s) %s, %d beats from cycle %d, RREADY high from %d",
                 number, len(group), beats, " across a boundary" if cross else "", ids, len(cycles), cycles[0], rise)
        assert len(cycles) == total, f"round {number}: {len(cycles)} R beats, expected {total}"
        assert cycles[0] == rise, (f"round {number}: first R beat in cycle {cycles[0]}, RREADY high from {rise} with "
                                   f"every segment released")
        assert consecutive(cycles), f"round {number}: released beats with an empty cycle between them: {cycles}"
        key = ("one ID" if len(ids) == 1 else "four IDs", beats, cross)
        joins[key] = joins.get(key, 0) + id_run_joins(watch, group)

    for (kind, beats, cross), count in sorted(joins.items()):
        log.info("%s, reads of %d beat(s)%s: %d segments of one ID taken right after the previous one", kind, beats,
                 " across a boundary" if cross else "", count)
    watch.report()
    await bench.finish()
    finish_log("test_chain_backlog", started, env.cycle - start_cycle)
    watch.check()
    short = {key: count for key, count in joins.items() if key[0] == "one ID" and count < BACKLOG_MIN_JOINS}
    assert len(joins) == 2 * len(SHAPES) and not short, \
        f"back-to-back segments of one ID seen fewer than {BACKLOG_MIN_JOINS} times: {short or sorted(joins)}"


# Head of an ID's list held while later reads are released
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_chain_head_last(dut):
    started = time.time()
    bench, watch, ports = await start_bench(dut)
    env = bench.env
    rng = bench.rng
    hold_all(bench, ports)
    waiting = 0
    runs = 0
    start_cycle = env.cycle

    for number in range(HEAD_ROUNDS):
        arid = rng.randrange(IDS)
        count = rng.randint(3, READS_PER_ID)
        beats, cross = SHAPES[number % len(SHAPES)]
        order = "reverse" if number % 2 == 0 else "shuffled"
        first = len(watch.reads)
        tasks = [bench.read(**chain_read(rng, rng.choice(ports), arid, beats, cross)) for _ in range(count)]
        await wait_for(dut, lambda: len(watch.reads) - first == count, what="every AR of the round")
        group = watch.reads[first:]
        await wait_for(dut, lambda: all(segment.request is not None for read in group for segment in read.segments),
                       what="every MRd of the round at the device")

        # Hold the head and in half the rounds one later read, and answer the rest newest first or shuffled
        held = [0] + ([rng.randrange(2, count)] if rng.random() < 0.5 else [])
        free = [index for index in range(count) if index not in held]
        if order == "reverse":
            free.reverse()
        else:
            rng.shuffle(free)
        now = env.cycle
        for rank, index in enumerate(free):
            answer(bench, [group[index]], now + 4 * rank)
        await wait_for(dut, lambda: all(watch.released(group[index]) is not None for index in free),
                       what="the completions of the later reads")
        await ClockCycles(dut.clk, SETTLE_CYCLES)
        early = [index for index, read in enumerate(group) if watch.beats_of(read)]
        assert not early, f"round {number}: reads {early} returned ahead of the held head"

        # Answer each held read in turn and expect a gap-free run up to the next held one
        stops = held[1:] + [count]
        for start, stop in zip(held, stops):
            answer(bench, [group[start]], env.cycle)
            run = group[start:stop]
            await wait_for(dut, lambda: all(len(watch.beats_of(read)) == read.beats for read in run),
                           what=f"the beats of reads {start} to {stop - 1}")
            # Allow a gap only before a segment of the held read, whose completions have just been sent
            own = {id(segment) for segment in group[start].segments}
            returned = sorted((cycle, id(segment)) for read in run
                              for cycle, segment in zip(watch.beats_of(read), watch.segment_beats[id(read)]))
            cycles = [cycle for cycle, _ in returned]
            late = [after[0] for before, after in zip(returned, returned[1:])
                    if after[0] > before[0] + 1 and after[1] not in own]
            assert not late, (f"round {number}: reads {start} to {stop - 1} returned in cycles {cycles}, with an empty "
                              f"cycle before the beats in {late} of segments released before read {start}")
            log.info("round %d (%s, %d reads of %d beat(s)%s, ID %d): reads %d to %d in cycles %d to %d, %d cycles "
                     "after the head's last completion", number, order, count, beats,
                     " across a boundary" if cross else "", arid, start, stop - 1, cycles[0], cycles[-1],
                     cycles[0] - watch.released(group[start]))
            runs += 1
            if any(watch.released(read) < cycles[0] for read in run[1:]):
                waiting += 1
            if stop < count:
                await ClockCycles(dut.clk, SETTLE_CYCLES)
        await Combine(*tasks)

    log.info("%d rounds, %d runs started by a held read, %d of them with later reads released before it", HEAD_ROUNDS,
             runs, waiting)
    watch.report()
    await bench.finish()
    finish_log("test_chain_head_last", started, env.cycle - start_cycle)
    watch.check()
    assert waiting >= HEAD_MIN_WAITING, f"{waiting} held reads returned with later reads released before them, " \
                                        f"expected at least {HEAD_MIN_WAITING}"


# New read of an ID meeting the end of its list's head
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_chain_join_at_head(dut):
    started = time.time()
    bench, watch, ports = await start_bench(dut)
    env = bench.env
    rng = bench.rng
    delays = {}
    for port in ports:
        env.devices[port].plan = lambda request, port=port: Answer(delay=delays.pop((port, request.tlp.address), 0))
    start_cycle = env.cycle

    def missing():
        return [(depth, offset) for depth in MEET_DEPTHS for offset in range(MEET_SPACING + 1)
                if watch.meetings.get((depth, offset), 0) < MEET_MIN]

    def issue(arid, delay=0):
        beats, cross = round_shape(rng)
        request = chain_read(rng, rng.choice(ports), arid, beats, cross)
        port = (request["address"] - reads.axi_base(0)) >> reads.WINDOW_LOG2
        delays[(port, reads.pcie_base(port) + (request["address"] & ((1 << reads.WINDOW_LOG2) - 1)))] = delay
        return bench.read(**request)

    async def idle(cycles):
        if cycles > 0:
            await ClockCycles(dut.clk, cycles)

    # Fill the lists of one ID at a time with reads 0 to 8 cycles apart
    tasks = []
    for _ in range(STREAM_BURSTS):
        arid = rng.randrange(IDS)
        for _ in range(rng.randint(2, READS_PER_ID)):
            tasks.append(issue(arid, rng.choice((0, rng.randint(0, 40)))))
            await idle(rng.randint(0, MEET_SPACING))
    await Combine(*tasks)
    streamed = len(tasks)
    log.info("%d reads in bursts, %d meeting bins short of %d", streamed, len(missing()), MEET_MIN)

    # Aim a new read at the end of a head with 1 to 3 or more segments of its ID ahead of it
    latency = None
    groups = 0
    while missing() and groups < MEET_MAX_GROUPS:
        depth, offset = rng.choice(missing())
        arid = groups % IDS
        delay = rng.choice(HEAD_DELAYS)
        count = len(watch.reads)
        called = env.cycle
        tasks = [issue(arid, delay)]
        await wait_for(dut, lambda: len(watch.reads) > count, what="the AR of a read")
        head = watch.reads[count]
        lag = watch.ar_cycles[id(head)] - called
        for _ in range(depth - 1 + (rng.randint(0, 2) if depth == MEET_DEPTHS[-1] else 0)):
            await idle(rng.randint(0, MEET_SPACING))
            tasks.append(issue(arid, rng.randint(0, 40)))
        if latency is not None:
            await idle(watch.ar_cycles[id(head)] + latency + delay - offset - lag - env.cycle)
        tasks.append(issue(arid, rng.randint(0, 40)))
        await Combine(*tasks)

        # Take the head's latency as the aim for the next group
        latency = watch.beats_of(head)[-1] - watch.ar_cycles[id(head)] - delay
        groups += 1
        if groups % 20 == 0:
            log.info("%d aimed groups, head latency %d cycles, %d meeting bins short of %d", groups, latency,
                     len(missing()), MEET_MIN)

    log.info("%d reads issued, %d of them in %d aimed groups", len(watch.reads), len(watch.reads) - streamed, groups)
    watch.report()
    await bench.finish()
    finish_log("test_chain_join_at_head", started, env.cycle - start_cycle)
    watch.check()
    short = missing()
    assert not short, f"meetings of (depth, offset) seen fewer than {MEET_MIN} times: {short}"


# Every ID, reads across segments, random RREADY and completion order
@cocotb.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
async def test_chain_all_ids(dut):
    started = time.time()
    bench, watch, ports = await start_bench(dut, cpl_delay=(0, 80))
    env = bench.env
    rng = bench.rng
    for port in ports:
        device = env.devices[port]
        device.reorder = True
        device.split = 0.5
    env.host.read_if.r_channel.set_pause_generator(pause_pattern(rng, MIX_RREADY_LOW, 4))
    start_cycle = env.cycle
    tasks = []

    for number in range(MIX_READS):
        port = rng.choice(ports)
        offset = rng.randrange(SPAN - 0x1000)
        size = 5 if rng.random() < 0.8 else rng.randrange(5)
        length = rng.randint(1, MIX_MAX_BYTES if size == 5 else MIX_NARROW_BEATS << size)
        length = max(1, min(length, 0x1000 - (offset & 0xFFF), 256 << size))
        tasks.append(bench.read(reads.axi_base(port) + offset, length, arid=rng.randrange(IDS), size=size))
        if rng.random() < 0.3:
            await ClockCycles(dut.clk, rng.randint(1, 4))
        while len(tasks) >= MIX_WINDOW:
            await RisingEdge(dut.clk)
            tasks = [task for task in tasks if not task.done()]
        if (number + 1) % 500 == 0:
            log.info("%d of %d reads issued", number + 1, MIX_READS)
    await Combine(*tasks)
    env.host.read_if.r_channel.clear_pause_generator()
    env.host.read_if.r_channel.pause = False

    segments = sum(len(read.segments) for read in watch.reads)
    split = sum(1 for read in watch.reads if len(read.segments) > 1)
    ids = {read.arid for read in watch.reads}
    log.info("%d reads on %d IDs, %d segments, %d reads across a segment boundary, RREADY low in %d cycles",
             len(watch.reads), len(ids), segments, split, watch.rready_low)
    watch.report()
    await bench.finish()
    finish_log("test_chain_all_ids", started, env.cycle - start_cycle)
    assert len(watch.reads) == MIX_READS, f"{len(watch.reads)} ARs seen, expected {MIX_READS}"
    assert len(ids) == IDS, f"reads used {len(ids)} IDs, expected {IDS}"
    assert split >= MIX_READS // 10, f"{split} reads across a segment boundary, expected at least {MIX_READS // 10}"
    assert watch.rready_low, "RREADY never fell"

    # Raise the R rate last, as a figure, so that every other check of the run still fails it
    try:
        watch.check()
    except AssertionError as gap:
        raise TargetMissed(str(gap)) from None
