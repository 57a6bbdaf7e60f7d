"""Unit tests of the upstream fence queue of the completion tracker."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from fence_model import FENCE_MASK, FENCE_W, HALF_RANGE, FenceModel, through

PERIOD_NS = 10

# The counters start this close below their wrap
WRAP_START = 0xFFF0

# A counter runs on by more than half its range in steps of this size
RUN_ON = 0x9000
RUN_STEP = 0x100


class FenceBench:
    """Drives odr_cpl_fence one cycle per tick and checks each cycle against the model.

    In every cycle the push and the counts are first set to other values and the outputs sampled, and then the
    values of the cycle are set, so a path from those inputs to pop_valid or pop_idx shows as a mismatch.
    """

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.tags = 1 << len(dut.push_idx)
        self.rng = random.Random(seed)
        self.model = FenceModel()
        self.cycle = 0
        self.counts = {"wr": 0, "msi": 0}
        self.contained = 0
        self.pops = []
        self.probes = 0

    async def start(self, wr=0, msi=0):
        dut = self.dut
        assert len(dut.bresp_count) == FENCE_W, f"bresp_count has {len(dut.bresp_count)} bits, the model {FENCE_W}"
        self.counts = {"wr": wr, "msi": msi}
        cocotb.start_soon(Clock(dut.clk, PERIOD_NS, unit="ns").start())
        self.drive(None, 0, self.counts)
        dut.contained.value = 0
        dut.rst_n.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        dut._log.info("fence: %d tags, counts from %#06x and %#06x", self.tags, wr & FENCE_MASK,
                      msi & FENCE_MASK)

    def drive(self, push, flush, counts):
        dut = self.dut
        dut.push_valid.value = int(push is not None)
        idx, wr_fence, msi_fence = push if push is not None else (0, 0, 0)
        dut.push_idx.value = idx
        dut.push_wr_fence.value = wr_fence & FENCE_MASK
        dut.push_msi_fence.value = msi_fence & FENCE_MASK
        dut.bresp_count.value = counts["wr"] & FENCE_MASK
        dut.msi_count.value = counts["msi"] & FENCE_MASK
        dut.flush.value = flush

    def outputs(self):
        return int(self.dut.pop_valid.value), int(self.dut.pop_idx.value)

    def other_inputs(self):
        """Give random push and count values for the probe."""
        rng = self.rng
        push = (rng.randrange(self.tags), rng.getrandbits(FENCE_W), rng.getrandbits(FENCE_W)) \
            if rng.random() < 0.5 else None
        return push, {"wr": rng.getrandbits(FENCE_W), "msi": rng.getrandbits(FENCE_W)}

    async def tick(self, push=None, flush=0, probe=None):
        """Run one cycle with push None or (idx, wr_fence, msi_fence), and give the index that left, or None."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.contained.value = self.contained

        # Probe the outputs with other push and count values
        other_push, other_counts = probe if probe is not None else self.other_inputs()
        self.drive(other_push, flush, other_counts)
        await Timer(1, unit="ns")
        probed = self.outputs()
        self.probes += 1

        # Apply the inputs of the cycle and compare
        self.drive(push, flush, self.counts)
        await ReadOnly()
        seen = self.outputs()
        assert probed == seen, (
            f"cycle {self.cycle}: pop_valid, pop_idx {seen[0]}, {seen[1]} with the inputs of the cycle but "
            f"{probed[0]}, {probed[1]} with push {hex_push(other_push)} and counts {hex_counts(other_counts)} "
            f"between the same edges")

        # Check the release against the model
        expect = self.model.release(self.contained)
        valid = int(dut.pop_valid.value)
        assert valid == int(expect is not None), (
            f"cycle {self.cycle}: pop_valid {valid}, expected {int(expect is not None)}, "
            f"queue {self.model.queue}, counts {hex_counts(self.counts)}, contained {self.contained}")
        left = None
        if valid:
            left = int(dut.pop_idx.value)
            assert left == expect, f"cycle {self.cycle}: pop_idx {left}, expected {expect}"
            self.pops.append((self.cycle, left))

        self.model.clock(self.contained, flush, push, self.counts)
        self.cycle += 1
        return left

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.tick()

    def pops_since(self, cycle):
        return [(at, idx) for at, idx in self.pops if at >= cycle]


def hex_counts(counts):
    return {counter: f"{count & FENCE_MASK:#06x}" for counter, count in counts.items()}


def hex_push(push):
    if push is None:
        return None
    idx, wr_fence, msi_fence = push
    return f"({idx}, {wr_fence & FENCE_MASK:#06x}, {msi_fence & FENCE_MASK:#06x})"


def run_seed():
    return int(os.environ.get("FENCE_SEED", "1"))


@cocotb.test()
async def test_pass_at_push(dut):
    """A request through both fences at its push leaves in the next cycle."""
    bench = FenceBench(dut)
    await bench.start(wr=0x1234, msi=0x0042)

    # Push fences equal to the counts and fences just under half the range behind them
    cases = [(5, 0x1234, 0x0042), (2, 0x1234 - 0x7FFF, 0x0042), (7, 0x1200, 0x0042 - 0x7FFF)]
    for idx, wr_fence, msi_fence in cases:
        await bench.idle(2)
        pushed = bench.cycle
        assert await bench.tick(push=(idx, wr_fence, msi_fence)) is None, "request left in its push cycle"
        await bench.idle(3)
        assert bench.pops_since(pushed) == [(pushed + 1, idx)], \
            f"request {idx} pushed in cycle {pushed} left at {bench.pops_since(pushed)}"
    dut._log.info("fence: %d requests left one cycle after their push", len(cases))


@cocotb.test()
async def test_half_range(dut):
    """A fence half the range or less ahead of its count waits, and leaves once the count reaches it."""
    bench = FenceBench(dut)
    await bench.start(wr=0x4000, msi=0x0100)

    # Push fences 1 and 0x8000 ahead on either counter
    for counter, ahead in (("wr", 1), ("wr", HALF_RANGE), ("msi", 1), ("msi", HALF_RANGE)):
        fences = dict(bench.counts)
        fences[counter] += ahead
        assert not through(bench.counts[counter], fences[counter])
        await bench.tick(push=(3, fences["wr"], fences["msi"]))
        await bench.idle(8)
        assert bench.pops == [], f"request with its {counter} fence {ahead:#x} ahead left at {bench.pops}"

        bench.counts[counter] = fences[counter]
        reached = bench.cycle
        await bench.idle(3)
        assert bench.pops == [(reached + 1, 3)], \
            f"{counter} count reached its fence in cycle {reached}, request left at {bench.pops}"
        bench.pops = []
    dut._log.info("fence: fences 1 and %#x ahead waited on both counters", HALF_RANGE)


@cocotb.test()
async def test_back_to_back(dut):
    """Requests through their fences at push leave one a cycle with no gap, in push order."""
    bench = FenceBench(dut)
    await bench.start(wr=WRAP_START, msi=WRAP_START + 4)

    # Push three rounds of the tags, raising the counts and fences every cycle across the wrap
    total = 3 * bench.tags
    first = bench.cycle
    for number in range(total):
        bench.counts = {counter: count + 1 for counter, count in bench.counts.items()}
        await bench.tick(push=(number % bench.tags, bench.counts["wr"], bench.counts["msi"]))
    await bench.idle(3)
    expect = [(first + 1 + number, number % bench.tags) for number in range(total)]
    assert bench.pops == expect, f"pops {bench.pops}, expected {expect}"
    dut._log.info("fence: %d back-to-back requests left in cycles %d to %d", total, expect[0][0],
                  expect[-1][0])


@cocotb.test()
async def test_wait_release(dut):
    """Waiting requests leave one cycle after the scan passes them, oldest first and one a cycle."""
    bench = FenceBench(dut)
    await bench.start(wr=0x0100, msi=0x0200)

    # Queue three requests behind write fences 2 to 4 ahead, then reach all of them at once
    for number in range(3):
        await bench.tick(push=(number, 0x0102 + number, 0x0200))
    await bench.idle(6)
    assert bench.pops == [], f"requests left before their write fences at {bench.pops}"
    bench.counts["wr"] = 0x0104
    reached = bench.cycle
    await bench.idle(6)
    expect = [(reached + 1, 0), (reached + 2, 1), (reached + 3, 2)]
    assert bench.pops == expect, f"write count through in cycle {reached}, pops {bench.pops}, expected {expect}"

    # Queue one request on each fence and one through at push behind it
    for counter, fences, behind in (("msi", (0x0104, 0x0201), (0x0104, 0x0200)),
                                    ("wr", (0x0105, 0x0201), (0x0104, 0x0201))):
        bench.pops = []
        await bench.tick(push=(4, *fences))
        await bench.tick(push=(5, *behind))
        await bench.idle(4)
        assert bench.pops == [], f"requests left behind a {counter} fence at {bench.pops}"
        bench.counts[counter] += 1
        reached = bench.cycle
        await bench.idle(4)
        expect = [(reached + 1, 4), (reached + 2, 5)]
        assert bench.pops == expect, f"{counter} count through in cycle {reached}, pops {bench.pops}, expected {expect}"

    # Step the write count up to a fence one a cycle
    bench.pops = []
    await bench.tick(push=(6, 0x0109, 0x0201))
    for _ in range(4):
        bench.counts["wr"] += 1
        await bench.tick()
    reached = bench.cycle - 1
    await bench.idle(2)
    assert bench.pops == [(reached + 1, 6)], \
        f"write count reached 0x0109 in cycle {reached}, request left at {bench.pops}"
    dut._log.info("fence: waiting requests left one cycle after their scan")


async def stays_passed(dut, passed, held):
    """Pass one counter at push, run it on past half its range, then reach the other."""
    bench = FenceBench(dut)
    await bench.start(wr=WRAP_START, msi=WRAP_START + 8)

    # Queue a request through one fence and one short of the other
    fences = dict(bench.counts)
    fences[held] += 1
    await bench.tick(push=(1, fences["wr"], fences["msi"]))

    # Run the passed counter on, and queue a second request at its new count
    dut._log.info("fence: %s count runs on by %#x with the %s fence held", passed, RUN_ON, held)
    for _ in range(RUN_ON // RUN_STEP):
        bench.counts[passed] += RUN_STEP
        await bench.tick()
    assert not through(bench.counts[passed], fences[passed]), "count not run past half its range"
    late = dict(fences)
    late[passed] = bench.counts[passed] - 2
    await bench.tick(push=(2, late["wr"], late["msi"]))
    await bench.idle(4)
    assert bench.pops == [], f"requests left before their {held} fence at {bench.pops}"

    # Reach the held fence
    bench.counts[held] = fences[held]
    reached = bench.cycle
    await bench.idle(4)
    expect = [(reached + 1, 1), (reached + 2, 2)]
    assert bench.pops == expect, f"{held} count through in cycle {reached}, pops {bench.pops}, expected {expect}"


@cocotb.test()
async def test_wr_stays_passed(dut):
    """A write fence passed at push stays passed while the write count runs past half its range."""
    await stays_passed(dut, "wr", "msi")


@cocotb.test()
async def test_msi_stays_passed(dut):
    """An MSI-X fence passed at push stays passed while the MSI-X count runs past half its range."""
    await stays_passed(dut, "msi", "wr")


@cocotb.test()
async def test_registers_only(dut):
    """Push and count changes between edges leave pop_valid and pop_idx alone."""
    bench = FenceBench(dut)
    await bench.start(wr=0x2000, msi=0x3000)

    # Probe an empty queue with a push through its fences
    ahead = {counter: count + 1 for counter, count in bench.counts.items()}
    for _ in range(3):
        await bench.tick(probe=((6, bench.counts["wr"], bench.counts["msi"]), ahead))

    # Probe a request waiting at the head on each fence with its count reached
    for counter in ("wr", "msi"):
        fences = dict(bench.counts)
        fences[counter] += 1
        ahead = {name: count + 1 for name, count in bench.counts.items()}
        behind = {name: count - 0x10 for name, count in bench.counts.items()}
        await bench.tick(push=(1, fences["wr"], fences["msi"]))
        for _ in range(4):
            await bench.tick(probe=(None, ahead))
        bench.counts[counter] += 1
        reached = bench.cycle
        await bench.tick(probe=((4, fences["wr"], fences["msi"]), ahead))
        await bench.tick(probe=(None, behind))
        assert bench.pops == [(reached + 1, 1)], f"{counter} count reached in cycle {reached}, pops {bench.pops}"
        bench.pops = []

    # Probe a leaving head with its counts far behind and another index pushed
    await bench.tick(push=(3, bench.counts["wr"], bench.counts["msi"]))
    behind = {counter: count - 0x1000 for counter, count in bench.counts.items()}
    left = await bench.tick(probe=((5, bench.counts["wr"], bench.counts["msi"]), behind))
    assert left == 3, f"request pushed in the cycle before left at {bench.pops}"
    dut._log.info("fence: %d probes left the outputs unchanged", bench.probes)


@cocotb.test()
async def test_contained(dut):
    """Containment and flush empty the queue, and pushes in containment are dropped."""
    bench = FenceBench(dut)
    await bench.start(wr=0x0500, msi=0x0600)

    # Contain in the cycle a passed head would leave, with requests waiting behind it
    await bench.tick(push=(0, 0x0501, 0x0600))
    await bench.tick(push=(1, 0x0501, 0x0601))
    bench.counts["wr"] = 0x0501
    await bench.tick(push=(2, 0x0502, 0x0601))
    assert bench.pops == [], f"requests left before their fences at {bench.pops}"
    assert int(dut.pop_valid.value) == 0
    bench.contained = 1
    await bench.tick(push=(3, 0x0501, 0x0600))
    assert bench.pops == [], f"request left in containment at {bench.pops}"

    # Push in containment, then reach every fence
    for idx in (4, 5):
        await bench.tick(push=(idx, 0x0501, 0x0600))
    bench.contained = 0
    bench.counts = {"wr": 0x0600, "msi": 0x0700}
    await bench.idle(8)
    assert bench.pops == [], f"requests left after containment at {bench.pops}"

    # Queue behind a later fence and flush
    await bench.tick(push=(6, 0x0601, 0x0700))
    await bench.tick(push=(7, 0x0601, 0x0700))
    await bench.tick(flush=1)
    bench.counts["wr"] = 0x0601
    await bench.idle(8)
    assert bench.pops == [], f"requests left after the flush at {bench.pops}"

    # Check that the queue works again
    pushed = bench.cycle
    await bench.tick(push=(2, 0x0601, 0x0700))
    await bench.idle(2)
    assert bench.pops == [(pushed + 1, 2)], f"request pushed in cycle {pushed} left at {bench.pops}"
    dut._log.info("fence: queue empty after containment and after a flush")


@cocotb.test()
async def test_full_queue(dut):
    """A queue of every tag waiting on one fence drains one a cycle, at two pointer offsets."""
    bench = FenceBench(dut)
    await bench.start(wr=WRAP_START, msi=WRAP_START)

    for round_number in range(2):
        # Move the pointers on by one request
        await bench.tick(push=(0, bench.counts["wr"], bench.counts["msi"]))
        await bench.idle(2)
        bench.pops = []

        # Fill the queue behind one MSI-X fence, then reach it
        fence = bench.counts["msi"] + 1
        for idx in range(bench.tags):
            await bench.tick(push=((idx * 3 + round_number) % bench.tags, bench.counts["wr"], fence))
        await bench.idle(3)
        assert bench.pops == [], f"full queue left before its fence at {bench.pops}"
        bench.counts["msi"] = fence
        reached = bench.cycle
        await bench.idle(bench.tags + 3)
        expect = [(reached + 1 + idx, (idx * 3 + round_number) % bench.tags) for idx in range(bench.tags)]
        assert bench.pops == expect, f"pops {bench.pops}, expected {expect}"
    dut._log.info("fence: %d full queues drained", 2)


class Traffic:
    """Random pushes, counter steps, run-ons and containment, with fences rising along the queue."""

    MODES = ("fast", "slow", "wr_held", "msi_held", "run_on")

    def __init__(self, bench, rng):
        self.bench = bench
        self.rng = rng
        self.issued = dict(bench.counts)
        self.last_fence = dict(bench.counts)
        self.mode = "fast"
        self.run_counter = "wr"
        self.contain_left = 0
        self.flush_next = False
        self.stats = {"pushes": 0, "passed_at_push": 0, "waited": 0, "contained": 0, "flushes": 0,
                      "run_ons": 0}

    def step_counts(self):
        rng = self.rng
        bench = self.bench
        for counter in ("wr", "msi"):
            if rng.random() < 0.3:
                self.issued[counter] += rng.randint(1, 3)
            held = self.mode == f"{counter}_held"
            running = self.mode == "run_on" and counter == self.run_counter
            if running:
                self.issued[counter] += RUN_STEP
                bench.counts[counter] = self.issued[counter]
                continue
            rate = {"fast": 0.8, "slow": 0.2}.get(self.mode, 0.5)
            gap = self.issued[counter] - bench.counts[counter]
            if gap and not held and rng.random() < rate:
                bench.counts[counter] += rng.randint(1, gap)

    def choose_mode(self):
        self.mode = self.rng.choice(self.MODES)
        if self.mode == "run_on":
            self.run_counter = self.rng.choice(("wr", "msi"))
            self.stats["run_ons"] += 1

    def next_push(self):
        rng = self.rng
        bench = self.bench
        held = bench.model.held()
        if len(held) >= bench.tags or rng.random() > 0.5:
            return None
        idx = rng.choice([tag for tag in range(bench.tags) if tag not in held])
        fences = {}
        # Let a fence fall below the one ahead now and then
        for counter in ("wr", "msi"):
            fences[counter] = self.issued[counter] - rng.randint(0, 4)
            if rng.random() < 0.8:
                fences[counter] = max(self.last_fence[counter], fences[counter])
            self.last_fence[counter] = fences[counter]
        return idx, fences["wr"], fences["msi"]

    async def cycle(self, number):
        rng = self.rng
        bench = self.bench
        if number % 150 == 0:
            self.choose_mode()
        self.step_counts()

        # Contain for a few cycles, sometimes with a flush at its end or just after it
        flush = 0
        if self.contain_left:
            self.contain_left -= 1
            if not self.contain_left:
                bench.contained = 0
                flush = int(rng.random() < 0.3)
                self.flush_next = not flush and rng.random() < 0.3
        elif self.flush_next:
            self.flush_next = False
            flush = 1
        elif rng.random() < 0.004:
            self.contain_left = rng.randint(1, 6)
            bench.contained = 1
            self.stats["contained"] += 1
        self.stats["flushes"] += flush

        push = None if flush else self.next_push()
        if push is not None and not bench.contained:
            passes = bench.model.waiting("wr") is None and bench.model.waiting("msi") is None and \
                through(bench.counts["wr"], push[1]) and through(bench.counts["msi"], push[2])
            self.stats["pushes"] += 1
            self.stats["passed_at_push" if passes else "waited"] += 1
        await bench.tick(push=push, flush=flush)


@cocotb.test()
async def test_random(dut):
    """Random pushes and counter steps across the counter wrap, every cycle checked against the model."""
    seed = run_seed()
    bench = FenceBench(dut, seed)
    await bench.start(wr=WRAP_START + bench.rng.randrange(8), msi=WRAP_START + bench.rng.randrange(8))
    traffic = Traffic(bench, bench.rng)

    cycles = 6000
    for number in range(cycles):
        await traffic.cycle(number)
        if number % 2000 == 1999:
            dut._log.info("fence: seed %d, %d cycles, %d pops, counts %s", seed, number + 1, len(bench.pops),
                          hex_counts(bench.counts))
    await bench.idle(4)

    # Check that the run reached the cases it is meant to mix
    stats = traffic.stats
    dut._log.info("fence: seed %d, %s, %d pops", seed, stats, len(bench.pops))
    wraps = {counter: count >> FENCE_W for counter, count in bench.counts.items()}
    assert all(wraps.values()), f"counters did not wrap, counts {bench.counts}"
    assert stats["passed_at_push"] > 100 and stats["waited"] > 100, f"too few of each kind of push, {stats}"
    assert stats["contained"] > 0 and stats["run_ons"] > 0, f"no containment or no run-on, {stats}"
    assert len(bench.pops) > cycles // 10, f"only {len(bench.pops)} pops in {cycles} cycles"
