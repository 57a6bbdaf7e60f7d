"""Transmit credit refund tests"""

import cocotb

from test_odr_tx_sources import (NP_CFGWR, Bench, check_block, cpl_tlp, drop_inputs, random_np,
                                 release, tlp_type)

KINDS = ("p", "np", "cpl")
HDR_RANGE = 1 << 8
DATA_RANGE = 1 << 12
LINE_DWS = 16

# Give an open round this much credit room
ROOM_HDR = 12
ROOM_DATA = 400

# Give each type the credits of one warm-up TLP as its first limit after link_up rises, because a zero
# field in that update would mean infinite credits.
WARM_LIMITS = {"p": (1, 4), "np": (1, 1), "cpl": (1, 1)}

# Require this many idle samples before an exact check
SETTLE = 8

SWEEP_DELAYS = range(0, 25)
READY_RATE = 0.5


def tlp_credits(tlp):
    """Header and data credits of a TLP from its header, checked against the DWs on the stream."""
    dw0 = tlp["dws"][0]
    if not dw0 >> 30 & 1:
        return 1, 0
    length = dw0 & 0x3FF or 1024
    header = 4 if dw0 >> 29 & 1 else 3
    assert len(tlp["dws"]) - header == length, (
        f"TLP at cycle {tlp['start']}: {len(tlp['dws']) - header} payload DWs for length {length}")
    return 1, (4 * length + 15) // 16


def config_write(rng, tag):
    req = random_np(rng, tag)
    while req["kind"] != NP_CFGWR:
        req = random_np(rng, tag)
    return req


def dw_range_be(first, last):
    """Byte enables of a line with DWs first to last enabled."""
    return ((1 << (4 * (last + 1))) - 1) ^ ((1 << (4 * first)) - 1)


class RefundBench(Bench):
    """Bench with a per-cycle schedule and a ledger of the credits of the TLPs that left whole."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.plan = {}
        self.link = 1
        self.link_before = 1
        self.opened = {kind: None for kind in KINDS}
        self.ledger = {kind: [0, 0] for kind in KINDS}
        self.counted = 0
        self.last_used = None
        self.idle_run = 0
        self.errors = []
        self.grants = []
        self.states = {}
        self.watch = set()
        self.checked_cycles = 0
        self.updates = []
        self.contained_before = 0

    def at(self, cycle, action):
        """Run an action at the start of a cycle, before the inputs of that cycle are driven."""
        assert cycle > self.cycle, f"cycle {cycle} scheduled at cycle {self.cycle}"
        self.plan.setdefault(cycle, []).append(action)

    def set_link(self, value):
        self.link = value
        self.dut.link_up.value = value

    def _drive(self):
        for action in self.plan.pop(self.cycle, []):
            action(self)

        # Note the updates that can open a ledger
        self.updates = [kind for kind, _, _ in self.fc_pending] if self.link else []
        super()._drive()

    def _sample(self):
        super()._sample()
        dut = self.dut
        cycle = self.cycle

        # Reset the ledgers after a link_up low cycle
        if not self.link_before:
            for kind in KINDS:
                self.opened[kind] = None
                self.ledger[kind] = [0, 0]
        for kind in self.updates:
            if self.opened[kind] is None:
                self.opened[kind] = cycle

        # Count whole TLPs of the period
        for tlp in self.tlps[self.counted:]:
            opened = self.opened[tlp["kind"]]
            if not tlp["nullify"] and opened is not None and tlp["start"] > opened:
                hdr, data = tlp_credits(tlp)
                self.ledger[tlp["kind"]][0] += hdr
                self.ledger[tlp["kind"]][1] += data
        self.counted = len(self.tlps)

        # Compare the consumed counts with the ledger
        used = {kind: (self.stat(kind)["hdr_used"], self.stat(kind)["data_used"]) for kind in KINDS}
        idle = int(dut.tx_idle.value) and not int(dut.tx_valid.value)
        self.idle_run = self.idle_run + 1 if idle else 0
        contained = int(dut.contained.value)
        for kind in KINDS:
            hdr, data = used[kind]
            want_hdr = self.ledger[kind][0] % HDR_RANGE
            want_data = self.ledger[kind][1] % DATA_RANGE
            below = (hdr - want_hdr) % HDR_RANGE >= HDR_RANGE // 2 or \
                (data - want_data) % DATA_RANGE >= DATA_RANGE // 2
            fresh = self.opened[kind] is None or cycle <= self.opened[kind] + 1
            if not self.link_before and (hdr, data) != (0, 0):
                self.fail(f"{kind} consumed {hdr}/{data} after a cycle with link_up low")
            elif fresh and (hdr, data) != (0, 0):
                self.fail(f"{kind} consumed {hdr}/{data} in a new link period before any grant")
            elif below:
                self.fail(f"{kind} consumed {hdr}/{data}, below the {want_hdr}/{want_data} sent whole")
            elif self.idle_run >= SETTLE and (hdr, data) != (want_hdr, want_data):
                self.fail(f"{kind} consumed {hdr}/{data} with the unit idle, {want_hdr}/{want_data} sent whole")

            # Take a step up outside containment as a grant, because nothing else raises a count there
            if self.last_used is not None and self.link_before and not self.contained_before:
                if (hdr - self.last_used[kind][0]) % HDR_RANGE == 1:
                    self.grants.append((cycle - 1, kind))
        self.last_used = used
        self.checked_cycles += 1

        # Keep the stream state at watched cycles
        if cycle in self.watch:
            data = int(dut.tx_data.value)
            self.states[cycle] = {
                "valid": int(dut.tx_valid.value), "sop": int(dut.tx_sop.value),
                "ready": int(dut.tx_ready.value), "kind": tlp_type(data & 0xFFFFFFFF)}
        self.link_before = self.link
        self.contained_before = contained

    def fail(self, message):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {message}")

    def check_errors(self, what):
        assert not self.errors, f"{what}: " + "; ".join(self.errors)

    def check_used(self, what):
        """Every consumed count against the credits of the TLPs sent whole in the period."""
        self.check_errors(what)
        for kind in KINDS:
            stat = self.stat(kind)
            want = (self.ledger[kind][0] % HDR_RANGE, self.ledger[kind][1] % DATA_RANGE)
            assert (stat["hdr_used"], stat["data_used"]) == want, (
                f"{what}: {kind} consumed {stat['hdr_used']}/{stat['data_used']}, "
                f"{want[0]}/{want[1]} sent whole")

    def totals(self):
        cut = sum(t["nullify"] for t in self.tlps)
        return f"{len(self.tlps) - cut} TLPs whole, {cut} nullified, {self.checked_cycles} cycles checked"

    def gate(self, kinds=KINDS, room=(0, 0)):
        """Set the limits of the given types to their ledger plus the room."""
        for kind in kinds:
            self.credit(kind, self.ledger[kind][0] + room[0], self.ledger[kind][1] + room[1])


async def start(dut, seed):
    bench = RefundBench(dut, seed)
    await bench.start(mps=0)
    for kind in KINDS:
        bench.credit(kind, *WARM_LIMITS[kind])
    await bench.wait(4)
    await warm_up(bench)
    return bench


async def warm_up(bench):
    """Send one TLP of each type on the warm-up limits, which leaves every type without credit."""
    before = len(bench.tlps)
    bench.ready_rate = 1.0
    bench.np_queue.append(config_write(bench.rng, 200))
    bench.cpl_queue.append(cpl_tlp(bench.rng, 201, 4))
    bench.add_line(0x7000 + bench.rng.randrange(1 << 10) * 4, (1 << 64) - 1, bench.rng.getrandbits(512))
    await bench.wait_for(lambda: len(bench.tlps) - before == 3, what="warm-up TLPs")
    await settle(bench)
    sent = bench.tlps[before:]
    assert not any(t["nullify"] for t in sent), "warm-up TLP nullified"
    bench.check_used("after the warm-up TLPs")
    for kind in KINDS:
        stat = bench.stat(kind)
        assert stat["init"] and not stat["hdr_inf"] and not stat["data_inf"], f"{kind} limits {stat}"


async def settle(bench):
    """Wait until the unit has been idle for a while, counted from now."""
    since = bench.cycle
    await bench.wait_for(lambda: bench.cycle > since + SETTLE and bench.idle_run > SETTLE, what="idle unit")


def offer(bench, kinds):
    """Queue work of the given types, requests and completions first, so none waits for the lines."""
    rng = bench.rng
    if "np" in kinds:
        bench.np_queue += [random_np(rng, rng.randrange(64)) for _ in range(rng.randrange(1, 4))]
    if "cpl" in kinds:
        bench.cpl_queue += [cpl_tlp(rng, rng.randrange(64), rng.choice([0, 1, 3, 5, 13, 32, 64]))
                            for _ in range(rng.randrange(1, 4))]


def offer_lines(bench):
    rng = bench.rng
    addr = 0x100 + rng.randrange(1 << 12) * 2
    for index in range(rng.randrange(1, 4)):
        if rng.random() < 0.5:
            be = (1 << 64) - 1
        else:
            first = rng.randrange(LINE_DWS)
            be = dw_range_be(first, rng.randrange(first, LINE_DWS))
        bench.add_line(addr + index, be, rng.getrandbits(512))


async def queue_at_gate(bench, kinds):
    """Queue work that waits for credit, and check that none of it left."""
    before = len(bench.tlps)
    offer(bench, kinds)
    await bench.wait(8)
    if "p" in kinds:
        offer_lines(bench)
    await bench.wait(40)
    assert len(bench.tlps) == before, "TLP sent without credit"


async def drain(bench, contained_at):
    """Wait past containment until the inputs are drained and the stream is empty."""
    await bench.wait_for(lambda: bench.cycle > contained_at, what="containment")
    await bench.wait_for(lambda: not bench.np_queue and bench.np_on is None and not bench.cpl_queue
                         and not bench.cpl_on and not bench.cpl_beats, what="inputs drained")
    await bench.wait_for(lambda: bench.current is None and not bench.plan, what="stream empty")
    await settle(bench)


def schedule_containment(bench, cycle):
    def raise_contained(b):
        b.dut.contained.value = 1
        drop_inputs(b)

    def block(b):
        b.dut.tx_block.value = 1

    bench.at(cycle, raise_contained)
    bench.at(cycle + 3, block)
    bench.watch.add(cycle)


def schedule_link_low(bench, cycle, cycles):
    bench.at(cycle, lambda b: b.set_link(0))
    bench.at(cycle + cycles, lambda b: b.set_link(1))


def schedule_ready(bench, mode, contained_at):
    """Random tx_ready, or tx_ready low from now until a few cycles past the containment cycle."""
    if mode == "random":
        bench.ready_rate = READY_RATE
    else:
        bench.ready_rate = 0.0
        bench.at(contained_at + bench.rng.randrange(1, 7), lambda b: setattr(b, "ready_rate", READY_RATE))


async def finish(bench, contained_at, link_fell, what):
    """Check the counts in containment and after the release, and leave every type at its gate."""
    await drain(bench, contained_at)
    check_block(bench, contained_at - 1)
    if link_fell:
        for kind in KINDS:
            bench.credit(kind, *WARM_LIMITS[kind])
        await settle(bench)
        for kind in KINDS:
            stat = bench.stat(kind)
            assert stat["init"] and (stat["hdr_limit"], stat["data_limit"]) == WARM_LIMITS[kind], (
                f"{what}: {kind} limits after the rise {stat}")
    bench.check_used(f"{what}, contained and idle")
    await release(bench)
    await settle(bench)
    bench.check_used(f"{what}, after the release")
    if link_fell:
        await warm_up(bench)
    bench.gate()
    await settle(bench)
    bench.check_errors(what)


async def contain_round(bench, kinds, mode, delay):
    """Open the sources at an update and contain the port a set number of cycles later."""
    await queue_at_gate(bench, kinds)
    update = bench.cycle + 2
    contained_at = update + delay
    bench.at(update, lambda b: b.gate(kinds, (ROOM_HDR, ROOM_DATA)))
    schedule_ready(bench, mode, contained_at)
    schedule_containment(bench, contained_at)
    first_tlp = len(bench.tlps)
    first_grant = len(bench.grants)
    await finish(bench, contained_at, False,
                 f"{mode} tx_ready, {'+'.join(kinds)}, containment {delay} after the update")
    return update, contained_at, bench.tlps[first_tlp:], bench.grants[first_grant:]


class Sweep:
    """Cycle offsets of the containment cycle from the first grant and start of one source."""

    def __init__(self, kind):
        self.kind = kind
        self.grant_offsets = {"random": set(), "low": set()}
        self.start_offsets = set()
        self.start_delays = []
        self.kept = set()
        self.latencies = set()
        self.ungranted = set()
        self.rounds = 0

    def add(self, bench, kinds, mode, delay, update, contained_at, tlps, grants):
        self.rounds += 1
        alone = len(kinds) == 1
        mine = [cycle for cycle, kind in grants if kind == self.kind]
        if mine:
            self.grant_offsets[mode].add(contained_at - mine[0])
            if alone:
                self.latencies.add(mine[0] - update)
        elif alone:
            self.ungranted.add(delay)
        started = [t["start"] for t in tlps if t["kind"] == self.kind]
        if mode == "random" and started and started[0] <= contained_at:
            self.start_offsets.add(contained_at - started[0])
            if alone:
                self.start_delays.append(started[0] - update)
        state = bench.states[contained_at]
        if mine and state["valid"] and state["sop"] and not state["ready"] and state["kind"] == self.kind:
            self.kept.add(contained_at - mine[0])

    def missing_starts(self):
        return sorted(set(range(13)) - self.start_offsets)


async def contain_sweep(dut, kind):
    bench = await start(dut, {"p": 40, "np": 41, "cpl": 42}[kind])
    sweep = Sweep(kind)
    for mode in ("random", "low"):
        for kinds in ((kind,), KINDS):
            for delay in SWEEP_DELAYS:
                sweep.add(bench, kinds, mode, delay, *await contain_round(bench, kinds, mode, delay))
        dut._log.info("%s tx_ready: %d rounds, %d cycles checked", mode, sweep.rounds, bench.checked_cycles)

    # Aim extra rounds at missed start offsets
    extra = 0
    while sweep.missing_starts() and extra < 40:
        latency = max(set(sweep.start_delays), key=sweep.start_delays.count)
        delay = sweep.missing_starts()[extra % len(sweep.missing_starts())] + latency
        sweep.add(bench, (kind,), "random", delay, *await contain_round(bench, (kind,), "random", delay))
        extra += 1

    # Find the delays that contained the source alone in the cycle in which the other rounds granted it
    blocked = sorted(sweep.ungranted & sweep.latencies)
    dut._log.info("%s: %d rounds (%d aimed at start offsets), %s, grant %s cycles after the update", kind,
                  sweep.rounds, extra, bench.totals(), sorted(sweep.latencies))
    for mode, offsets in sweep.grant_offsets.items():
        dut._log.info("%s tx_ready: containment %s cycles after a grant", mode, sorted(offsets))
    dut._log.info("random tx_ready: containment %s cycles after a start", sorted(sweep.start_offsets))
    dut._log.info("first beat waiting at containment %s cycles after its grant", sorted(sweep.kept))
    dut._log.info("no grant with containment at delays %s, the grant cycle of the other rounds",
                  blocked)
    want = set(range(1, 13))
    for mode, offsets in sweep.grant_offsets.items():
        assert want <= offsets, f"{mode} tx_ready: grant offsets {sorted(want - offsets)} missed"
    assert not sweep.missing_starts(), f"start offsets {sweep.missing_starts()} missed"
    assert want <= sweep.kept, f"no first beat waiting at grant offsets {sorted(want - sweep.kept)}"
    assert blocked, "no round contained in the cycle of the grant"


@cocotb.test()
async def test_refund_contain_posted(dut):
    """Containment swept across the grant and start of posted TLPs, alone and beside the other sources."""
    await contain_sweep(dut, "p")


@cocotb.test()
async def test_refund_contain_nonposted(dut):
    """Containment swept across the grant and start of NP TLPs, alone and beside the other sources."""
    await contain_sweep(dut, "np")


@cocotb.test()
async def test_refund_contain_completion(dut):
    """Containment swept across the grant and start of completions, alone and beside the other sources."""
    await contain_sweep(dut, "cpl")


def round_kinds(index):
    return (KINDS[index % 3],) if index % 4 != 3 else KINDS


@cocotb.test()
async def test_refund_link_after_contain(dut):
    """link_up low for 1 to 3 cycles, 0 to 4 cycles after the containment cycle."""
    bench = await start(dut, 43)
    index = 0
    for cycles in (1, 2, 3):
        for gap in range(5):
            for mode in ("random", "low"):
                kinds = round_kinds(index)
                index += 1
                await queue_at_gate(bench, kinds)
                update = bench.cycle + 2
                contained_at = update + bench.rng.randrange(2, 9)
                bench.at(update, lambda b, k=kinds: b.gate(k, (ROOM_HDR, ROOM_DATA)))
                schedule_ready(bench, mode, contained_at)
                schedule_containment(bench, contained_at)
                fall = contained_at + gap
                dut._log.info("%s, %s tx_ready: update at %d, contained at %d, link_up low at %d to %d",
                              "+".join(kinds), mode, update, contained_at, fall, fall + cycles - 1)
                schedule_link_low(bench, fall, cycles)
                await finish(bench, contained_at, True, f"{mode} tx_ready, {'+'.join(kinds)}, link_up low for "
                             f"{cycles} from {gap} after containment")
    dut._log.info("%d rounds, %s", index, bench.totals())


async def link_round(bench, kinds, mode, fall_delay, cycles, gap):
    """Open the sources at an update, drop link_up later and contain the port gap cycles after the fall."""
    await queue_at_gate(bench, kinds)
    update = bench.cycle + 2
    fall = update + fall_delay
    contained_at = fall + gap
    bench.at(update, lambda b: b.gate(kinds, (ROOM_HDR, ROOM_DATA)))
    schedule_ready(bench, mode, contained_at)
    schedule_link_low(bench, fall, cycles)
    schedule_containment(bench, contained_at)
    bench.dut._log.info("%s, %s tx_ready: update at %d, link_up low at %d to %d, contained at %d",
                        "+".join(kinds), mode, update, fall, fall + cycles - 1, contained_at)
    await finish(bench, contained_at, True, f"{mode} tx_ready, {'+'.join(kinds)}, containment {gap} after a "
                 f"link_up fall of {cycles}")


@cocotb.test()
async def test_refund_contain_after_link(dut):
    """Containment 0 to 4 cycles after a link_up fall of 2 or 3 cycles, and 0 or 1 after a fall of one."""
    bench = await start(dut, 44)
    index = 0
    for cycles in (1, 2, 3):
        for gap in range(2 if cycles == 1 else 5):
            for mode in ("random", "low"):
                await link_round(bench, round_kinds(index), mode, bench.rng.randrange(1, 9), cycles, gap)
                index += 1
    dut._log.info("%d rounds, %s", index, bench.totals())


@cocotb.test()
async def test_refund_contain_late_after_blip(dut):
    """Containment 2 to 4 cycles after a one-cycle link_up fall near the grant of a request or completion."""
    bench = await start(dut, 46)
    rounds = 0
    for kind in ("np", "cpl"):
        for gap in (2, 3, 4):
            for fall_delay in (1, 2, 3, 4):
                await link_round(bench, (kind,), "random", fall_delay, 1, gap)
                rounds += 1
    dut._log.info("%d rounds, %s", rounds, bench.totals())


def hold_after_start(bench):
    if bench.current is not None:
        bench.ready_rate = 0.0
        bench.hooks.remove(hold_after_start)


@cocotb.test()
async def test_refund_blip_at_nullified_end(dut):
    """A one-cycle link_up blip from 2 cycles before to 4 after the cycle in which a nullified TLP ends."""
    bench = await start(dut, 45)
    rng = bench.rng
    rounds = 0
    for kind in KINDS:
        for second_beat in (False, True):
            if second_beat and kind == "np":
                continue
            for offset in range(-2, 5):
                before = len(bench.tlps)
                if kind == "np":
                    bench.np_queue.append(random_np(rng, rng.randrange(64)))
                elif kind == "cpl":
                    bench.cpl_queue.append(cpl_tlp(rng, rng.randrange(64), rng.choice([13, 32, 64])))
                else:
                    bench.add_line(0x2000 + 2 * rng.randrange(1 << 10), (1 << 64) - 1, rng.getrandbits(512))
                await bench.wait(40)
                assert len(bench.tlps) == before, "TLP sent without credit"

                # Hold the TLP at its first or second beat
                bench.ready_rate = 0.0
                update = bench.cycle + 2
                bench.at(update, lambda b, k=kind: b.gate((k,), (ROOM_HDR, ROOM_DATA)))
                await bench.wait_for(lambda: int(dut.tx_valid.value) and int(dut.tx_sop.value),
                                     what="first beat waiting")
                if second_beat:
                    bench.hooks.append(hold_after_start)
                    bench.ready_rate = 1.0
                    await bench.wait_for(lambda: hold_after_start not in bench.hooks, what="TLP start")
                contained_at = bench.cycle + 3
                schedule_containment(bench, contained_at)

                # Take the nullified end in a set cycle
                end = contained_at + rng.randrange(5, 12)
                bench.at(end, lambda b: setattr(b, "ready_rate", 1.0))
                schedule_link_low(bench, end + offset, 1)
                await drain(bench, end + 4)
                ended = bench.tlps[before:]
                assert len(ended) == 1 and ended[0]["nullify"] and ended[0]["end"] == end, (
                    f"{kind} TLP ends {[(t['end'], t['nullify']) for t in ended]}, expected one nullified "
                    f"end at {end}")
                held = "at its second beat" if second_beat else "at its first beat"
                await finish(bench, contained_at, True,
                             f"{kind} TLP held {held}, blip {offset} after its nullified end")
                rounds += 1
    dut._log.info("%d rounds, %s", rounds, bench.totals())
