# Corner cases and meeting points

import itertools
import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, Combine, RisingEdge, with_timeout

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import test_contain as contain  # noqa: E402
import test_doorbell as doorbell  # noqa: E402
import test_reads as reads  # noqa: E402
from odr_device import POSTED, Answer, tlp_to_wire  # noqa: E402
from odr_error_model import CHECK_LAG, REPORT_LAG, ErrorModel  # noqa: E402
from odr_inbound_model import MSG_ERR_COR  # noqa: E402
from odr_model import OKAY, RESPONSE_NAMES, SLVERR  # noqa: E402
from odr_regmap import RegMap  # noqa: E402
from odr_rx_driver import Message, tlp_to_dws  # noqa: E402
from odr_watch import port_signals  # noqa: E402
from test_error_counts import IRQ_LAG, IrqRises  # noqa: E402

log = logging.getLogger("cocotb.odr.corner")

TIMEOUT_US = 400
TAGS = 64
ERROR_CODES = 16
ALL_CODES = (1 << ERROR_CODES) - 1
LOG_VALID = 1 << 31
BARRIER_CACHE = 0b0010

REGS = RegMap()
ERR_CPL_TIMEOUT = REGS.const("ERR_CODE_CPL_TIMEOUT")
ERR_CPL_UNEXP = REGS.const("ERR_CODE_CPL_UNEXP")
ERR_POISONED = REGS.const("ERR_CODE_POISONED")
ERR_LINK_DOWN = REGS.const("ERR_CODE_LINK_DOWN")
ERR_COR = REGS.const("ERR_CODE_MSG_COR")

# Host bytes of one 32-byte R beat
BEAT_BYTES = 32

# Write entry, hold, commit and start latencies from a W handshake to the TLP start
HOLD_SLACK = 8 + 8 + 16

# Placement latency of a write beat, which blurs a line's deadline as seen from the W channel
PLACE_SLACK = 8

# Scan time of the timeout checker, on top of one microsecond tick
TIMEOUT_SCAN = 66

# Place every timed send at one phase of this period, a multiple of the tick prescaler and of the tag count, so that
# a request's timeout cycle can be taken from an earlier request on the same tag index
SEND_PERIOD = 256

# Arrivals aimed at, and the arrivals that the sweep must reach, in cycles from the timeout cycle
AIMED_OFFSETS = range(-6, 5)
SWEPT_OFFSETS = range(-4, 3)
LATE_OFFSETS = range(1, 4)

MSI_BASE = 0xFEE0_0000
MSI_MASK = 0xFFFF_F000


class Handshakes:
    """Cycles of every handshake of a few named signal pairs."""

    def __init__(self, env, pairs):
        self.env = env
        self.pairs = {name: (getattr(env.dut, valid), getattr(env.dut, ready)) for name, (valid, ready) in
                      pairs.items()}
        self.cycles = {name: [] for name in pairs}
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        if self.env.in_reset:
            return
        for name, (valid, ready) in self.pairs.items():
            if int(valid.value) and int(ready.value):
                self.cycles[name].append(cycle)


class RxEnds:
    """Cycle of every received last beat on one port."""

    def __init__(self, env, port):
        self.env = env
        self.valid, self.ready, self.sop, self.eop = port_signals(env.dut, port, "rx", "valid", "ready", "sop", "eop")
        self.ends = []
        self.starts = []
        self.listeners = []
        env.cycle_listeners.append(self.sample)

    def sample(self, cycle):
        if self.env.in_reset or not (int(self.valid.value) and int(self.ready.value)):
            return
        if int(self.sop.value):
            self.starts.append(cycle)
        if int(self.eop.value):
            self.ends.append(cycle)
        for listener in self.listeners:
            listener(cycle, bool(int(self.sop.value)), bool(int(self.eop.value)))


class ReadBeats:
    """R beats of every ID with their cycles, to count the answers of each read."""

    def __init__(self, env):
        self.beats = {}
        env.monitor.r_listeners.append(self.r)

    def r(self, cycle, rid, rdata, rresp, rlast):
        self.beats.setdefault(rid, []).append((cycle, rdata, rresp, rlast))

    def take(self, rid):
        return self.beats.pop(rid, [])


class TxGate:
    """Drive tx_ready of one port directly, passing a set number of beats."""

    def __init__(self, env, port):
        self.env = env
        self.device = env.devices[port]
        self.valid, self.ready, self.sop, self.eop, self.nullify, self.data = port_signals(
            env.dut, port, "tx", "valid", "ready", "sop", "eop", "nullify", "data")
        self.allow = None
        self.beats = []
        self.hooks = []
        env.cycle_listeners.append(self.sample)

    def close(self):
        self.allow = 0

    def open(self):
        self.allow = None

    def sample(self, cycle):
        if self.allow is None or self.env.in_reset:
            return
        if int(self.valid.value) and int(self.ready.value):
            self.beats.append((cycle, int(self.sop.value), int(self.eop.value), int(self.nullify.value)))
            self.allow = max(0, self.allow - 1)
        for hook in list(self.hooks):
            hook(cycle)

        # Override the device's tx_ready, because listeners run after its drive
        self.ready.value = 1 if self.allow else 0

    def waiting(self):
        return bool(int(self.valid.value)) and not int(self.ready.value)


async def clear_errors(env, port, codes=range(ERROR_CODES)):
    await env.reg_write("ERR_STATUS", ALL_CODES, port)
    await env.reg_write("ERR_LOG", LOG_VALID, port)
    for code in codes:
        await env.reg_write(f"ERR_COUNT{code}", 0, port)


async def error_counts(env, port, codes):
    return {code: await env.reg_read(f"ERR_COUNT{code}", port) for code in codes}


async def relink(env, port):
    """Take the partner's link down, bring it up again and release the port."""
    device = env.devices[port]
    await ClockCycles(env.dut.clk, 4)
    device.take_link_down()
    await ClockCycles(env.dut.clk, 8)
    device.bring_link_up()
    await ClockCycles(env.dut.clk, 8)
    for _ in range(100):
        if (await env.reg_read_fields("CONTAIN_STATUS", port))["DRAINED"]:
            break
    await env.reg_write_fields("CONTAIN_CTRL", port, ARM=1)
    await env.reg_write_fields("CONTAIN_CTRL", port, RELEASE=1)
    await ClockCycles(env.dut.clk, 4)
    return (await env.reg_read_fields("CONTAIN_STATUS", port))["CONTAINED"] == 0


async def wait_until(env, condition, cycles, step=1):
    start = env.cycle
    while env.cycle - start < cycles:
        if condition():
            return True
        await ClockCycles(env.dut.clk, step)
    return condition()


def failure_log(failures):
    """Give a function that logs a failure and adds it to failures."""
    def fail(text):
        log.error("%s", text)
        failures.append(text)

    return fail


def drop_link_after_start(env, device, ends, lead):
    """Drop link_up lead + schedule["offset"] cycles after a TLP start, and return the schedule.

    The first start after the offset is set arms the drop, and the schedule then holds the trigger cycle, the cycle
    after the drop.
    """
    schedule = {}

    def arm(cycle, sop, eop):
        if sop and "offset" in schedule and "armed" not in schedule:
            schedule["armed"] = cycle + lead + schedule["offset"]

    def drive(cycle):
        if schedule.get("armed") == cycle:
            device.link_up.value = 0
            device.link = False
            schedule["trigger"] = cycle + 1

    ends.listeners.append(arm)
    env.cycle_listeners.append(drive)
    return schedule


# Doorbell writes whose strobes leave out doorbell bytes, or add a pad byte, never supersede
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_partial_strobe_doorbell(dut):
    env, logs = await doorbell.bring_up(dut, tx_ready=0.8)
    rounds = doorbell.Rounds(env, logs[0])
    fresh = doorbell.Fresh()
    other = doorbell.others(fresh, 4)
    full = doorbell.full
    ring = doorbell.ring

    def strobed(number, lanes, data):
        address = doorbell.doorbell_base(0) + (number << doorbell.DOORBELL_STRIDE_LOG2)
        return dict(address=address, data=data, size=2, strobes=[lanes << (address % BEAT_BYTES)])

    def kept(data, lanes):
        return {offset: data[offset] for offset in range(4) if lanes >> offset & 1}

    # Separate the partial write from both rings by other lines
    for lanes in (0b0111, 0b1110, 0b1011, 0b0101, 0b0001, 0b1000):
        first, last = fresh.values(2)
        data = fresh.data(4)
        await rounds.run(
            f"strobes {lanes:04b} between two rings",
            [ring(0, first), other[0], strobed(0, lanes, data), other[1], ring(0, last)],
            {0: [full(first), kept(data, lanes), full(last)]},
            supersedes=0,
        )

    # Cover the doorbell and one pad byte with the strobes of a wide beat
    first, last = fresh.values(2)
    data = fresh.data(32)
    wide = dict(address=doorbell.doorbell_base(0), data=data, size=5, strobes=[0x1F])
    await rounds.run(
        "doorbell and pad byte by strobes",
        [ring(0, first), other[2], wide, other[3], ring(0, last)],
        {0: [full(first), doorbell.placed(data[:4], 0), full(last)]},
        supersedes=0,
    )

    # Place the partial write in a line of its own right behind a ring of the other doorbell line
    first, neighbour, last = fresh.values(3)
    data = fresh.data(4)
    await rounds.run(
        "partial between rings of two lines",
        [ring(0, first), ring(8, neighbour), strobed(0, 0b0111, data), ring(0, last)],
        {0: [full(first), full(last)], 8: [full(neighbour)]},
        supersedes=0,
    )

    # Supersede again once a later line is above the raised floor
    first, second, third = fresh.values(3)
    data = fresh.data(4)
    await rounds.run(
        "floor moves on after a partial write",
        [ring(0, first), other[0], strobed(0, 0b0101, data), other[1], ring(0, second), ring(0, third)],
        {0: [full(first), kept(data, 0b0101), full(third)]},
        supersedes=1,
    )
    await rounds.finish()


# Link down while a line merged from several writes is in the middle of its MWr
@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_down_combined_line(dut):
    hold = 40
    bench = contain.ContainBench(dut, mps=2, hold=hold, credits={0: {POSTED: (8, 80)}})
    env = bench.env
    await bench.start()
    device = env.devices[0]
    device.return_delay = 24
    gate = TxGate(env, 0)
    rng = bench.rng

    for round_number, commit in enumerate(("deadline", "deadline", "deadline", "barrier", "barrier")):
        await clear_errors(env, 0)
        await env.set_hold(0, hold if commit == "deadline" else 4000)
        gate.close()
        gate.beats.clear()

        # Merge eight 8-byte writes into each of four consecutive lines
        base = contain.axi_base(0) + 0x4000 * (round_number + 1)
        writes = [env.host_write_nowait(base + 8 * index, rng.randbytes(8), awid=index % 16) for index in range(32)]
        for task in writes:
            result = await task
            bench.check(result.resp == OKAY, f"round {round_number}: combinable write answered {result.resp}")

        # Commit all four lines at once with a barrier right behind them
        barrier = None
        if commit == "barrier":
            barrier = env.host_write_nowait(base + 0x100, rng.randbytes(4), size=2, cache=BARRIER_CACHE)
        offered = await wait_until(env, gate.waiting, 400)
        bench.check(offered and int(gate.sop.value), f"round {round_number}: no MWr waiting after the deadline")
        header = int(gate.data.value) & 0xFFFFFFFF
        length = header & 0x3FF
        log.info("round %d, %s commit: MWr of %d DW waiting, header DW0 %#010x", round_number, commit, length,
                 header)
        bench.check(length >= 16, f"round {round_number}: MWr of {length} DW, expected at least one full line")

        # Pass the first beat, then drop the link with the second beat waiting
        gate.allow = 1
        await wait_until(env, lambda: gate.beats, 40)
        await ClockCycles(dut.clk, 2)
        bench.check(gate.waiting(), f"round {round_number}: no beat waiting after the first")
        await bench.link_down(0)
        await ClockCycles(dut.clk, 20)
        waiting = (int(gate.eop.value), int(gate.nullify.value))
        bench.check(waiting == (1, 1), f"round {round_number}: waiting beat has eop, nullify {waiting} after "
                                       "link down")
        gate.allow = 8
        await ClockCycles(dut.clk, 40)
        ends = gate.beats[1:]
        bench.check(len(ends) == 1 and ends[0][2:] == (1, 1),
                    f"round {round_number}: beats after the drop {ends}, expected one nullified end")
        gate.open()
        if barrier is not None:
            result = await barrier
            bench.check(result.resp == SLVERR, f"round {round_number}: discarded barrier answered {result.resp}")

        # Check the status while the link is down
        status = await bench.status(0)
        errors = await env.reg_read("ERR_STATUS", 0)
        used = await env.reg_read_fields("CREDIT_P_USED", 0)
        log.info("round %d: CONTAIN_STATUS %s, ERR_STATUS %#06x, CREDIT_P_USED %s, ends %s", round_number,
                 status, errors, used, ends)
        bench.check(status["CONTAINED"] == 1 and status["LINK_UP"] == 0, f"round {round_number}: {status}")
        bench.check(errors >> ERR_LINK_DOWN & 1, f"round {round_number}: ERR_STATUS {errors:#06x}")

        # Retrain and release, then check the consumed count that the partner restarts from
        await bench.quiet()
        await bench.link_up(0)
        used = await env.reg_read_fields("CREDIT_P_USED", 0)
        limit = await env.reg_read_fields("CREDIT_P_LIMIT", 0)
        log.info("round %d: after retrain CREDIT_P_USED %s, CREDIT_P_LIMIT %s", round_number, used, limit)
        bench.check(used["HDR"] == 0 and used["DATA"] == 0,
                    f"round {round_number}: CREDIT_P_USED {used} after the link came back, expected 0 and 0")
        bench.check((limit["HDR"], limit["DATA"]) == (8, 80),
                    f"round {round_number}: CREDIT_P_LIMIT {limit} after the link came back, expected 8 and 80")
        await bench.release(0)

        # Push more than the partner's credits through, so a wrong consumed count overruns them
        await bench.check_writes_land(0, count=24, size=256)
    bench.finish()


# Completion on either side of its request's timeout cycle, applied only when its first beat comes in time
@cocotb.test(timeout_time=4 * TIMEOUT_US, timeout_unit="us")
async def test_completion_at_timeout(dut):
    bench = reads.ReadBench(dut)
    await bench.start(cpl_delay=(4, 4))
    env = bench.env
    device = env.devices[0]
    rx = bench.rx[0]
    rx.gap = 0.0
    rx.start = 0
    bench.preload(0, 0, 0x1000)
    final_address = reads.axi_base(0) + 0x80
    split_address = reads.axi_base(0) + 0x3C
    prescale, microseconds = 4, 16
    await env.reg_write("TICK_PRESCALE", prescale)
    await env.reg_write("CPL_TIMEOUT", microseconds)
    earliest = prescale * microseconds
    latest = prescale * (microseconds + 1) + TIMEOUT_SCAN
    irq_lag = REPORT_LAG + IRQ_LAG
    codes = (ERR_CPL_TIMEOUT, ERR_CPL_UNEXP)
    plan = []
    device.plan = lambda request: plan.pop(0)(request) if plan else None
    ends = RxEnds(env, 0)
    beats = ReadBeats(env)
    irq = IrqRises(env)
    gate = TxGate(env, 0)
    gate.close()
    arids = itertools.count(1)
    failures = []
    fail = failure_log(failures)

    async def send_read(answer, address, length):
        """Start a read and pass its MRd in the next cycle of the send phase, and return the read, MRd and ID."""
        await clear_errors(env, 0, codes)
        arid = next(arids) % 16
        sent = len(device.requests)
        plan.append(answer)
        read = bench.read(address, length, arid=arid)
        if not await wait_until(env, gate.waiting, 400):
            fail(f"read of {length} bytes at {address:#x}: no MRd offered")
            return read, None, arid

        # Raise tx_ready for the send cycle only
        send = env.cycle + 3
        send += -send % SEND_PERIOD

        def release(cycle):
            if cycle >= send - 1:
                gate.allow = 1
                gate.hooks.remove(release)

        gate.hooks.append(release)
        await wait_until(env, lambda: len(device.requests) > sent, SEND_PERIOD + 16)
        if len(device.requests) == sent:
            fail(f"read of {length} bytes at {address:#x}: MRd not received")
            return read, None, arid
        request = device.requests[-1]
        if request.cycle != send:
            fail(f"tag {request.tlp.tag:#04x}: MRd sent in cycle {request.cycle}, placed in cycle {send}")
        return read, request, arid

    async def finish_read(read, request, arid, address, length):
        """Wait out a read and its completions.

        Return the response, the first beats, the counts and the error cycle that err_irq shows.
        """
        response = await read
        await wait_until(env, lambda: device.completions_idle() and not rx.busy, 8 * latest, step=4)
        await ClockCycles(dut.clk, 32)
        arrivals = [cycle for cycle in ends.starts if cycle > request.cycle]
        ends.starts.clear()
        ends.ends.clear()
        counts = await error_counts(env, 0, codes)
        rise = irq.after(request.cycle)

        # Check exactly one answer to the host
        answered = beats.take(arid)
        expected_beats = (address % BEAT_BYTES + length + BEAT_BYTES - 1) // BEAT_BYTES
        if len(answered) != expected_beats or sum(beat[3] for beat in answered) != 1:
            fail(f"tag {request.tlp.tag:#04x}: {len(answered)} R beats with {sum(beat[3] for beat in answered)} "
                 f"RLAST, expected {expected_beats} and one")
        return response.resp, arrivals, counts, None if rise is None else rise - irq_lag

    # Take the err_irq delay from a repeated completion, whose error cycle is its first beat
    await env.reg_write("ERR_IRQ_EN", 1 << ERR_CPL_UNEXP, 0)
    read, request, arid = await send_read(lambda request: Answer(delay=8), final_address, 32)
    assert request is not None, failures[0]
    response, arrivals, counts, _ = await finish_read(read, request, arid, final_address, 32)
    if response != OKAY or len(arrivals) != 1 or any(counts.values()):
        fail(f"clean read: {RESPONSE_NAMES[response]} with first beats {arrivals} and counts {counts}")
    rx_lag = arrivals[0] - request.cycle - 8 if arrivals else 2
    rx.send(request.completions[0], start=0)
    await wait_until(env, lambda: ends.starts and irq.after(ends.starts[0] - 1) is not None, 200)
    await ClockCycles(dut.clk, 8)
    repeat = ends.starts[0] if ends.starts else None
    rise = irq.after(repeat - 1) if repeat is not None else None
    measured = None if rise is None else rise - repeat
    counts = await error_counts(env, 0, codes)
    log.info("err_irq rises %s cycles after the first beat of a repeated completion, with counts %s, and "
             "completions arrive %d cycles after they are due", measured, counts, rx_lag)
    if measured != irq_lag or counts != {ERR_CPL_TIMEOUT: 0, ERR_CPL_UNEXP: 1}:
        fail(f"repeated completion: err_irq rose {measured} cycles after its first beat with counts {counts}, "
             f"expected {irq_lag} cycles and one unexpected completion")
    ends.starts.clear()
    ends.ends.clear()
    await env.reg_write("ERR_IRQ_EN", 1 << ERR_CPL_TIMEOUT, 0)

    # Time out one read without completion on every tag index, all sent in one phase
    timeout_lag = {}
    for _ in range(TAGS):
        read, request, arid = await send_read(lambda request: Answer(drop_all=True), final_address, 32)
        if request is None:
            break
        response, _, counts, error_cycle = await finish_read(read, request, arid, final_address, 32)
        index = request.tlp.tag % TAGS
        where = f"tag {request.tlp.tag:#04x} without completion, sent in cycle {request.cycle}"
        if response != SLVERR or counts != {ERR_CPL_TIMEOUT: 1, ERR_CPL_UNEXP: 0}:
            fail(f"{where}: {RESPONSE_NAMES[response]} with counts {counts}, expected SLVERR and one timeout")
        if error_cycle is None:
            fail(f"{where}: err_irq never rose")
            continue
        reported = error_cycle + REPORT_LAG - request.cycle
        if not earliest <= reported <= latest:
            fail(f"{where}: timeout reported {reported} cycles after the send, expected {earliest} to {latest}")
        timeout_lag[index] = error_cycle - 1 - request.cycle

    # Check that the tags are examined one per cycle in index order
    phases = {(request_lag - index) % TAGS for index, request_lag in timeout_lag.items()}
    log.info("timeout cycle minus send by tag index: %s", dict(sorted(timeout_lag.items())))
    if len(timeout_lag) != TAGS or len(phases) != 1:
        fail(f"{len(timeout_lag)} tag indices timed out, with examination phases {sorted(phases)}")

    async def aimed_read(final, target):
        """Answer a read so that the first beat of its first completion comes target cycles after the timeout cycle.

        Return the request, the response, the first beats, the counts, the error cycle from err_irq and the timeout
        cycle, or None when the read could not be placed.
        """
        address, length, count = (final_address, 32, 1) if final else (split_address, 72, 3)
        aim = {}

        def answer(request):
            lag = timeout_lag.get(request.tlp.tag % TAGS, earliest)
            aim["delay"] = max(0, lag + target - timing["rx_lag"])
            return Answer(delay=aim["delay"], gaps=None if final else [0, 2 * latest + 64, 0], late=True)

        read, request, arid = await send_read(answer, address, length)
        if request is None:
            return None
        response, arrivals, counts, error_cycle = await finish_read(read, request, arid, address, length)
        index = request.tlp.tag % TAGS
        if index not in timeout_lag or len(arrivals) != count:
            fail(f"tag {request.tlp.tag:#04x}: {len(arrivals)} completions received, expected {count}, timeout "
                 f"known {index in timeout_lag}")
            return None
        timing["rx_lag"] = arrivals[0] - request.cycle - aim["delay"]
        return request, response, arrivals, counts, error_cycle, request.cycle + timeout_lag[index]

    # Sweep the first beat of the final completion, and of the first of three, across the timeout cycle
    timing = {"rx_lag": rx_lag}
    for final in (True, False):
        name = "final" if final else "first of three"
        count = 1 if final else 3
        outcomes = {}
        for target in [offset for offset in AIMED_OFFSETS for _ in range(2)]:
            if target in outcomes:
                continue
            aimed = await aimed_read(final, target)
            if aimed is None:
                break
            request, response, arrivals, counts, error_cycle, timeout = aimed
            seen_timeout = None if error_cycle is None else error_cycle - 1
            offset = arrivals[0] - timeout
            applied = offset <= 0
            where = f"{name} completion {offset} cycles after the timeout cycle of tag {request.tlp.tag:#04x}"

            # Give the model the timeout and every first beat
            model = ErrorModel(env.num_ports)
            model.request(0, request.serial)
            model.timeout(0, request.serial, (seen_timeout if seen_timeout is not None else timeout) + 1, timeout)
            for position, arrival in enumerate(arrivals):
                model.completion(0, request.serial, arrival, None, final=position == count - 1)
            expected = {code: model.count(0, code) for code in codes}
            expected_response = OKAY if final and applied else SLVERR
            seen_applied = response == OKAY if final else counts[ERR_CPL_UNEXP] == count - 1
            outcomes[offset] = seen_applied
            log.info("%s: %s, counts %s, timeout examined in cycle %s, timeout cycle %d", where,
                     RESPONSE_NAMES[response], counts, seen_timeout, timeout)

            # Check the response, the counts and the cycle in which the timeout was taken
            if response != expected_response or counts != expected:
                fail(f"{where}: {RESPONSE_NAMES[response]} with counts {counts}, expected "
                     f"{RESPONSE_NAMES[expected_response]} with {expected}")
            if final and applied:
                if seen_timeout is not None:
                    fail(f"{where}: completed request timed out in cycle {error_cycle}")
            elif seen_timeout is None:
                fail(f"{where}: err_irq never rose")
            elif applied:
                # Accept an unheld timeout only where the checks can have judged the completion by the timeout cycle
                held = seen_timeout - timeout
                if held < 0 or held % TAGS or (held == 0 and arrivals[0] + CHECK_LAG > timeout):
                    fail(f"{where}: timeout taken from the examination {held} cycles after the timeout cycle, "
                         f"expected one a multiple of {TAGS} cycles later")
            elif seen_timeout != timeout:
                fail(f"{where}: timeout cycle {seen_timeout}, expected {timeout} from the read without completion")
        device.forget_outstanding()

        # Check that the sweep reached every cycle around the timeout
        shown = " ".join(f"{offset}:{int(value)}" for offset, value in sorted(outcomes.items()))
        log.info("%s completion, offset from the timeout cycle:applied over the sweep: %s", name, shown)
        missing = [offset for offset in SWEPT_OFFSETS if offset not in outcomes]
        if missing:
            fail(f"{name} sweep missed the offsets {missing} from the timeout cycle")

    # Tell a late completion judged by the checks, while the tag still waits, from one refused at its header
    await env.reg_write("ERR_IRQ_EN", 1 << ERR_CPL_UNEXP, 0)
    late = {}
    for target in [offset for offset in LATE_OFFSETS for _ in range(2)]:
        if target in late:
            continue
        aimed = await aimed_read(True, target)
        if aimed is None:
            break
        request, response, arrivals, counts, error_cycle, timeout = aimed
        offset = arrivals[0] - timeout
        late[offset] = None if error_cycle is None else error_cycle - arrivals[0]
        where = f"final completion {offset} cycles after the timeout cycle of tag {request.tlp.tag:#04x}"
        log.info("%s: %s, counts %s, unexpected completion error %s cycles after its first beat", where,
                 RESPONSE_NAMES[response], counts, late[offset])
        if response != SLVERR or counts != {ERR_CPL_TIMEOUT: 1, ERR_CPL_UNEXP: 1}:
            fail(f"{where}: {RESPONSE_NAMES[response]} with counts {counts}, expected SLVERR with one timeout and "
                 "one unexpected completion")
        if late[offset] is None:
            fail(f"{where}: err_irq never rose")
        elif offset == 1 and late[offset] < CHECK_LAG:
            fail(f"{where}: error cycle {late[offset]} cycles after the first beat, expected the check cycle, "
                 f"{CHECK_LAG} or more, because the tag still waits in the cycle in which its timeout is taken")
        elif offset > 1 and late[offset] != 0:
            fail(f"{where}: error cycle {late[offset]} cycles after the first beat, expected the first beat")
    device.forget_outstanding()
    missing = [offset for offset in LATE_OFFSETS if offset not in late]
    if missing:
        fail(f"late completions missed the offsets {missing} from the timeout cycle")

    gate.open()
    await env.reg_write("ERR_IRQ_EN", 0, 0)
    await env.reg_write("TICK_PRESCALE", 533)
    await env.reg_write("CPL_TIMEOUT", 50000)
    await bench.finish()
    assert not failures, f"{len(failures)} checks failed, first: {failures[0]}"


# Poison on the second of three completions, the third still checked
@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_poison_second_checked(dut):
    bench = reads.ReadBench(dut)
    await bench.start(rcb128=0, mps=1)
    env = bench.env
    device = env.devices[0]
    bench.preload(0, 0, 0x1000)
    plan = []
    device.plan = lambda request: plan.pop(0) if plan else None
    ends = RxEnds(env, 0)
    beats = ReadBeats(env)
    failures = []
    gap = 400

    def check(condition, text):
        if not condition:
            log.error("%s", text)
            failures.append(text)

    async def tags_in_use():
        return (await env.reg_read_fields("TAG_STATUS", 0))["IN_USE"]

    for all_ones, third in ((False, "clean"), (True, "clean"), (False, "wrong byte count")):
        await env.set_error_mode(all_ones)
        await clear_errors(env, 0)
        label = f"all-ones {all_ones}, third {third}"
        if third == "wrong byte count":
            await env.reg_write("TICK_PRESCALE", 8)
            await env.reg_write("CPL_TIMEOUT", 400)

        # Split 192 bytes at the 64-byte RCB into three completions, the middle one poisoned
        plan.append(Answer(poison={1}, gaps=[0, gap, gap], drop={2} if third != "clean" else set()))
        arid = 5
        sent = len(device.requests)
        read = bench.read(reads.axi_base(0) + 0x40, 192, arid=arid)
        await wait_until(env, lambda: len(device.requests) > sent, 2000)
        request = device.requests[-1]
        check(len(request.completions) == 3, f"{label}: {len(request.completions)} completions, expected 3")
        ends.ends.clear()
        await wait_until(env, lambda: len(ends.ends) >= 2, 4 * gap)
        await ClockCycles(dut.clk, gap // 4)
        in_use = await tags_in_use()
        check(in_use == 1, f"{label}: TAG_STATUS {in_use} between the poisoned and the last completion, "
                           "expected the request still waiting")
        log_word = await env.reg_read_fields("ERR_LOG", 0)
        logged = [await env.reg_read(f"ERR_LOG_HDR{index}", 0) for index in range(3)]
        poisoned = tlp_to_wire(request.completions[1])[:3]
        log.info("%s: ERR_LOG %s, header %s, poisoned completion %s", label, log_word,
                 [f"{word:#010x}" for word in logged], [f"{word:#010x}" for word in poisoned])
        check(log_word["VALID"] and log_word["CODE"] == ERR_POISONED and log_word["HAS_HEADER"],
              f"{label}: ERR_LOG {log_word}, expected code {ERR_POISONED} with its header")
        check(logged == poisoned, f"{label}: logged header {logged}, expected the poisoned completion {poisoned}")

        # Send the third completion with a byte count that the request does not expect
        if third != "clean":
            completion = request.completions[2]
            completion.byte_count += 4
            bench.rx[0].send(completion, start=0)
        response = await read
        await wait_until(env, lambda: device.completions_idle(), 4 * gap)
        await ClockCycles(dut.clk, gap if third == "clean" else 8 * 400 + 200)
        counts = await error_counts(env, 0, (ERR_CPL_TIMEOUT, ERR_CPL_UNEXP, ERR_POISONED))
        in_use = await tags_in_use()
        answered = beats.take(arid)
        log.info("%s: %s, error counts %s, TAG_STATUS %d, %d R beats", label, response.resp, counts, in_use,
                 len(answered))
        check(len(answered) == 6, f"{label}: {len(answered)} R beats, expected 6")
        check(counts[ERR_POISONED] == 1, f"{label}: {counts[ERR_POISONED]} poisoned completions counted")
        check(in_use == 0, f"{label}: TAG_STATUS {in_use} after the request ended")
        if third == "clean":
            check(counts[ERR_CPL_UNEXP] == 0 and counts[ERR_CPL_TIMEOUT] == 0,
                  f"{label}: the completions after the poisoned one raised {counts}")
        else:
            check(counts[ERR_CPL_UNEXP] == 1, f"{label}: {counts[ERR_CPL_UNEXP]} unexpected completions, expected "
                                              "the third one reported")
            check(counts[ERR_CPL_TIMEOUT] == 1, f"{label}: {counts[ERR_CPL_TIMEOUT]} timeouts, expected the "
                                                "request to stay open until its timeout")
            device.forget_outstanding()
            await env.reg_write("TICK_PRESCALE", 533)
            await env.reg_write("CPL_TIMEOUT", 50000)

        # Read the same bytes again cleanly
        again = await env.host.read(reads.axi_base(0) + 0x40, 192, arid=arid)
        beats.take(arid)
        check(again.resp == OKAY, f"{label}: read after the poisoned one answered {again.resp}")
    await env.set_error_mode(False)
    await bench.finish()
    assert not failures, f"{len(failures)} checks failed, first: {failures[0]}"


# Tags exhausted while posted writes, barriers and doorbells flow on both ports
@cocotb.test(timeout_time=3 * TIMEOUT_US, timeout_unit="us")
async def test_tag_exhaustion_posted_pass(dut):
    bench = reads.ReadBench(dut)
    await bench.start(ports=(0, 1), tx_ready=0.9, hold=64)
    env = bench.env
    rng = bench.rng
    device = env.devices[0]
    await env.setup_doorbells(0, reads.axi_base(0) + reads.DOORBELL_OFFSET, 3, 16)
    for port in (0, 1):
        bench.preload(port, 0, 0x8000)
    device.withhold_completions = True

    # Take every tag of port 0 and queue more reads behind them
    stalled = [bench.read(reads.axi_base(0) + 0x100 * index, 256, arid=index % 16) for index in range(TAGS + 8)]
    await ClockCycles(dut.clk, 600)
    in_use = (await env.reg_read_fields("TAG_STATUS", 0))["IN_USE"]
    log.info("%d reads issued, %d at the device, TAG_STATUS %d", len(stalled), len(device.requests), in_use)
    assert in_use == TAGS, f"TAG_STATUS {in_use}, expected {TAGS}"

    # Write both ports with plain writes, barriers and doorbell rings while the reads wait
    writes = []
    for index in range(96):
        port = index % 2
        pick = index % 8
        if pick in (6, 7):
            writes.append(env.host_write_nowait(reads.axi_base(port) + 0x9000 + 4 * index, rng.randbytes(4),
                                                awid=index % 16, size=2, cache=BARRIER_CACHE))
        elif pick == 2:
            number = rng.randrange(16)
            writes.append(env.host_write_nowait(reads.axi_base(0) + reads.DOORBELL_OFFSET + 8 * number,
                                                rng.randbytes(4), awid=index % 16, size=2))
        else:
            writes.append(env.host_write_nowait(reads.axi_base(port) + 0xA000 + 64 * index, rng.randbytes(64),
                                                awid=index % 16))
    await with_timeout(Combine(*writes), 200, "us")
    responses = [task.result().resp for task in writes]
    assert all(resp == OKAY for resp in responses), f"write responses {responses}"
    drained = await wait_until(env, lambda: not env.model.pending(), 4000, step=8)
    log.info("%d writes answered while the tags were exhausted, %d bytes pending", len(writes), env.model.pending())
    assert drained, "posted writes stopped behind the exhausted tags"
    assert not any(task.done() for task in stalled), "a read completed while every completion was withheld"

    # Read the written lines after their B, so that these reads must observe the writes
    after = [bench.read(reads.axi_base(0) + 0xA000 + 128 * index, 64, arid=(index + 3) % 16) for index in range(4)]
    after.append(bench.read(reads.axi_base(1) + 0xA040, 64, arid=9))
    await ClockCycles(dut.clk, 200)
    device.release_completions()
    await with_timeout(Combine(*stalled, *after), 400, "us")
    wrong = [task.result().resp for task in stalled + after if task.result().resp != OKAY]
    assert not wrong, f"reads answered {wrong} after the completions were released"
    await bench.finish()


# Doorbell ring and a read of its line with AW and AR in one cycle
@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_doorbell_read_same_cycle(dut):
    bench = reads.ReadBench(dut)
    await bench.start(hold=4000, cpl_delay=(2, 8))
    env = bench.env
    device = env.devices[0]
    base = reads.axi_base(0) + reads.DOORBELL_OFFSET
    await env.setup_doorbells(0, base, 3, 16)
    logs = doorbell.DoorbellLog(env, 0)
    logs.configure(base, 3, 16)
    cycles = {"aw": [], "ar": []}
    env.monitor.aw_listeners.append(lambda cycle, awid, address, *rest: cycles["aw"].append((cycle, address)))
    env.monitor.ar_listeners.append(lambda cycle, arid, address, *rest: cycles["ar"].append((cycle, address)))
    fresh = doorbell.Fresh()
    failures = []
    skews = {}
    saw_ring = 0

    # Sweep the read from two cycles ahead of the ring to well after its B
    for round_number in range(30):
        skew = round_number % 15 - 2
        number = round_number % 8
        ring_address = base + 8 * number
        pcie = env.model.settings[0].memory.translate(ring_address)
        old = device.read_memory(pcie, 4)
        first, last = fresh.values(2)
        logs.clear()
        cycles["aw"].clear()
        cycles["ar"].clear()

        # Issue the ring and the read of its line, the read trailing by the chosen skew
        if skew < 0:
            read = bench.read(base, 64, arid=2)
            await ClockCycles(dut.clk, -skew)
        write = env.host_write_nowait(ring_address, first.to_bytes(4, "little"), size=2, awid=1)
        if skew >= 0:
            await ClockCycles(dut.clk, skew)
            read = bench.read(base, 64, arid=2)
        assert (await write).resp == OKAY, "ring answered with an error"
        response = await read

        # Ring again and flush with a barrier
        assert (await env.host_write(ring_address, last.to_bytes(4, "little"), size=2, awid=1)).resp == OKAY
        await env.host_write(reads.axi_base(0) + 0x2000, b"\xb0\xb1\xb2\xb3", size=2, cache=BARRIER_CACHE)
        await env.drain(quiet_cycles=16)

        aw = [cycle for cycle, address in cycles["aw"] if address == ring_address][0]
        ar = [cycle for cycle, address in cycles["ar"] if address == base][0]
        skews[ar - aw] = skews.get(ar - aw, 0) + 1
        offset = 8 * number
        seen = response.data[offset:offset + 4]
        observed = [doorbell.value_of(item) for item in logs.observations(number)]
        where = f"round {round_number}: AR {ar - aw} cycles after AW"
        log.info("%s: read %08x (old %08x, ring %08x), device received %s", where, int.from_bytes(seen, "little"),
                 int.from_bytes(old, "little"), first,
                 [f"{value:08x}" if value is not None else None for value in observed])
        saw_ring += seen == first.to_bytes(4, "little")
        if response.resp != OKAY:
            failures.append(f"{where}: read answered {response.resp}")
        elif seen not in (old, first.to_bytes(4, "little")):
            failures.append(f"{where}: read returned {seen.hex()}, neither the old value {old.hex()} nor the ring")
        if observed not in ([first, last], [last]):
            failures.append(f"{where}: doorbell received {observed}, expected [{first:08x}, {last:08x}] or "
                            f"[{last:08x}]")
        elif seen == first.to_bytes(4, "little") and observed != [first, last]:
            failures.append(f"{where}: the read saw the ring, which was then superseded")
    log.info("AR minus AW cycles over the rounds: %s, reads that saw the ring %d of %d", dict(sorted(skews.items())),
             saw_ring, sum(skews.values()))
    if not skews.get(0):
        failures.append(f"no round put AW and AR in one cycle: {skews}")
    await bench.finish()
    for text in failures:
        log.error("%s", text)
    assert not failures, f"{len(failures)} checks failed, first: {failures[0]}"


# A second ring on either side of the first ring's deadline, and a doorbell rung without pause
@cocotb.test(timeout_time=3 * TIMEOUT_US, timeout_unit="us")
async def test_supersede_at_deadline(dut):
    hold = 24
    env, logs = await doorbell.bring_up(dut, hold=hold)
    fresh = doorbell.Fresh()
    full = doorbell.full
    w_cycles = []
    env.monitor.w_listeners.append(lambda cycle, *beat: w_cycles.append(cycle))
    starts = []
    env.devices[0].listeners.append(lambda port, record: starts.append(record.cycle) if any(
        logs[0].addresses.get(address, (None,))[0] == 0 for address, _ in record.bytes_written) else None)
    failures = []
    outcomes = {}

    # Sweep the second ring across the deadline of the first ring's line
    for delay in range(hold - 14, hold + 14):
        await env.drain(quiet_cycles=8)
        await env.reg_write("CNT_SUPERSEDE", 0, 0)
        logs[0].clear()
        w_cycles.clear()
        starts.clear()
        first, second = fresh.values(2)
        ring = doorbell.ring(0, first)
        task = env.host_write_nowait(ring["address"], ring["data"], size=2)
        await wait_until(env, lambda: w_cycles, 100)
        await ClockCycles(dut.clk, delay)
        ring = doorbell.ring(0, second)
        later = env.host_write_nowait(ring["address"], ring["data"], size=2)
        responses = [(await task).resp, (await later).resp]
        await ClockCycles(dut.clk, hold + 4 * HOLD_SLACK)
        await env.drain(quiet_cycles=16)
        gap = w_cycles[1] - w_cycles[0]
        seen = logs[0].observations(0)
        counted = await env.reg_read("CNT_SUPERSEDE", 0)
        where = f"second ring {gap} cycles after the first"
        log.info("%s: doorbell 0 received %s, CNT_SUPERSEDE %d, first start %s cycles after the first W", where,
                 doorbell.show(seen), counted, starts[0] - w_cycles[0] if starts else None)
        outcomes[gap] = len(seen)
        if responses != [OKAY, OKAY]:
            failures.append(f"{where}: responses {responses}")
        # Take a lone second value without a supersede as a merge at the deadline, which the order leaves free
        if seen == [full(second)]:
            if counted not in (0, 1) or (gap < hold - PLACE_SLACK and counted != 1):
                failures.append(f"{where}: only the second value sent, CNT_SUPERSEDE {counted}")
            if gap >= hold + PLACE_SLACK:
                failures.append(f"{where}: first value lost past its deadline")
        elif seen == [full(first), full(second)]:
            if counted != 0:
                failures.append(f"{where}: both values sent with CNT_SUPERSEDE {counted}")
            if gap < hold - PLACE_SLACK:
                failures.append(f"{where}: not superseded well before the deadline")
        else:
            failures.append(f"{where}: doorbell received {doorbell.show(seen)}")
        if not starts or starts[0] - w_cycles[0] > hold + HOLD_SLACK:
            failures.append(f"{where}: first doorbell MWr started {starts[0] - w_cycles[0] if starts else None} "
                            f"cycles after the first W, bound {hold + HOLD_SLACK}")
    log.info("values received by gap: %s", dict(sorted(outcomes.items())))
    if not any(abs(gap - hold) <= 1 for gap in outcomes):
        failures.append(f"no second ring within a cycle of the deadline: {sorted(outcomes)}")

    # Ring one doorbell every few cycles, and check each value is sent or replaced within the hold bound
    await env.drain(quiet_cycles=8)
    logs[0].clear()
    w_cycles.clear()
    starts.clear()
    values = fresh.values(120)
    tasks = []
    for value in values:
        ring = doorbell.ring(0, value)
        tasks.append(env.host_write_nowait(ring["address"], ring["data"], size=2))
        await ClockCycles(dut.clk, env.rng.randint(1, 4))
    for task in tasks:
        await task
    await ClockCycles(dut.clk, hold + 4 * HOLD_SLACK)
    await env.drain(quiet_cycles=16)
    received = [doorbell.value_of(item) for item in logs[0].observations(0)]
    order = {value: index for index, value in enumerate(values)}
    indices = [order.get(value) for value in received]
    log.info("continuous ringing: %d rings, %d values sent, indices %s", len(values), len(received), indices)
    if None in indices or indices != sorted(indices) or indices[-1:] != [len(values) - 1]:
        failures.append(f"continuous ringing sent indices {indices}")
    else:
        worst = 0
        for index, cycle in enumerate(w_cycles[:len(values)]):
            sent = [start for start, sent_index in zip(starts, indices) if sent_index >= index]
            worst = max(worst, sent[0] - cycle)
        log.info("continuous ringing: longest wait from a W to a start carrying it or a later value %d cycles", worst)
        if worst > hold + HOLD_SLACK:
            failures.append(f"continuous ringing held a value {worst} cycles, bound {hold + HOLD_SLACK}")
    await doorbell.finish(env)
    for text in failures:
        log.error("%s", text)
    assert not failures, f"{len(failures)} checks failed, first: {failures[0]}"


# Inbound write or MSI-X ending in the beat where a host read's completion starts
@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_completion_shares_beat(dut):
    bench = reads.ReadBench(dut)
    await bench.start()
    env = bench.env
    rng = bench.rng
    device = env.devices[0]
    rx = bench.rx[0]
    rx.gap = 0.0
    bench.preload(0, 0, 0x1000)
    await env.set_error_mode(False, msi_enable=True)
    await env.reg_write_address("MSI_BASE", MSI_BASE)
    await env.reg_write("MSI_MASK_LO", MSI_MASK)
    await env.reg_write("MSI_MASK_HI", 0xFFFFFFFF)
    ram = env.dma[0]
    marks = Handshakes(env, {"b": ("p0_m_axi_bvalid", "p0_m_axi_bready"), "msi": ("msi_valid", "msi_ready")})
    ends = RxEnds(env, 0)
    shared = []
    ends.listeners.append(lambda cycle, sop, eop: shared.append(cycle) if sop and eop else None)
    first_r = {}
    env.monitor.r_listeners.append(lambda cycle, rid, *rest: first_r.setdefault(rid, cycle))
    hold = 200

    for kind in ("DMA write", "MSI-X", "DMA write", "MSI-X"):
        device.withhold_completions = True
        arid = 4 if kind == "MSI-X" else 3
        first_r.pop(arid, None)
        read = bench.read(reads.axi_base(0) + 0x80, 32, arid=arid)
        await wait_until(env, lambda: device.cpl_queue, 400)
        entry = device.cpl_queue[0]
        device.cpl_queue.remove(entry)
        completion, request = entry[3], entry[4]
        device.outstanding.pop(request.tlp.tag, None)

        # Hold the write's BRESP or the interrupt output, then queue both TLPs so that they share a beat
        if kind == "DMA write":
            address = contain.dma_base(0) + 0x400 * rng.randrange(16)
            upstream = contain.make_mwr(rng, address, 6, requester_id=0x0100)
            ram.write_if.b_channel.pause = True
        else:
            address = MSI_BASE + 4 * rng.randrange(64)
            upstream = contain.make_mwr(rng, address, 1, requester_id=0x0100)
            dut.msi_ready.value = 0
        shared.clear()
        marks.cycles["b"].clear()
        marks.cycles["msi"].clear()
        rx.send(upstream, start=0)
        rx.send(completion, start=4)
        await ClockCycles(dut.clk, hold)
        early = read.done()
        if kind == "DMA write":
            ram.write_if.b_channel.pause = False
        else:
            offered = (int(dut.msi_valid.value), int(dut.msi_addr.value), int(dut.msi_data.value))
            dut.msi_ready.value = 1
        response = await read
        await ClockCycles(dut.clk, 20)
        released = marks.cycles["b" if kind == "DMA write" else "msi"]
        log.info("%s: shared beats at %s, release at %s, first R beat at %s", kind, shared, released,
                 first_r.get(arid))
        assert shared, f"{kind}: the two TLPs did not share a beat"
        assert not early, f"{kind}: read data returned while the earlier {kind} was held"
        assert response.resp == OKAY, f"{kind}: read answered {response.resp}"
        assert released and released[0] < first_r[arid], \
            f"{kind}: R data at cycle {first_r[arid]}, release at {released}"
        if kind == "DMA write":
            stored = ram.read(address, 24)
            assert stored == bytes(upstream.data), f"DMA write stored {stored.hex()}, sent {upstream.data.hex()}"
        else:
            expected = (1, address, int.from_bytes(upstream.data[:4], "little"))
            assert offered == expected, f"interrupt output offered {offered}, expected {expected}"
    await bench.finish()


# Completion's last beat at, before and after a link-down trigger
@cocotb.test(timeout_time=3 * TIMEOUT_US, timeout_unit="us")
async def test_completion_at_trigger(dut):
    bench = reads.ReadBench(dut)
    await bench.start()
    env = bench.env
    device = env.devices[0]
    rx = bench.rx[0]
    rx.gap = 0.0
    rx.start = 0
    bench.preload(0, 0, 0x1000)
    plan = []
    device.plan = lambda request: plan.pop(0) if plan else None
    device.split = 0.0
    ends = RxEnds(env, 0)
    beats = ReadBeats(env)
    failures = []
    seen_offsets = {}
    fail = failure_log(failures)

    # Drop link_up a set number of cycles after the completion's first beat
    schedule = drop_link_after_start(env, device, ends, 3)

    for round_number in range(36):
        offset = round_number % 18 - 3
        await clear_errors(env, 0, (ERR_CPL_UNEXP, ERR_LINK_DOWN))
        env.model.settings[0].contained = False
        schedule.clear()
        ends.ends.clear()
        arid = round_number % 16

        # Hold the completion, then send it with the link drop scheduled against its first beat
        plan.append(Answer(late=True, drop={0}))
        sent = len(device.requests)
        read = bench.read(reads.axi_base(0) + 0x100, 128, arid=arid)
        await wait_until(env, lambda: len(device.requests) > sent, 400)
        request = device.requests[-1]
        if len(request.completions) != 1:
            fail(f"round {round_number}: {len(request.completions)} completions planned, expected 1")
        await ClockCycles(dut.clk, 8)
        schedule["offset"] = offset
        rx.send(request.completions[0], start=0)
        await wait_until(env, lambda: "trigger" in schedule, 200)
        trigger = schedule["trigger"]
        env.model.settings[0].contained = True
        await ClockCycles(dut.clk, 4)
        device.take_link_down()
        await with_timeout(read, 40, "us")
        await ClockCycles(dut.clk, 40)
        end = [cycle for cycle in ends.ends if cycle > request.cycle][0]
        actual = trigger - end
        seen_offsets[actual] = seen_offsets.get(actual, 0) + 1
        answered = beats.take(arid)
        counts = await error_counts(env, 0, (ERR_CPL_UNEXP, ERR_LINK_DOWN))
        where = f"round {round_number}: trigger {actual} cycles after the completion's last beat"
        resps = [beat[2] for beat in answered]
        log.info("%s: R beats at %s with %s, error counts %s", where, [beat[0] - trigger for beat in answered],
                 resps, counts)

        # Check one answer, OKAY only on beats before the trigger, and no unexpected completion
        if len(answered) != 4 or sum(beat[3] for beat in answered) != 1:
            fail(f"{where}: {len(answered)} R beats with {sum(beat[3] for beat in answered)} RLAST, expected 4 "
                 "and one")
        for index, (cycle, rdata, rresp, _) in enumerate(answered):
            if rresp == OKAY and cycle > trigger:
                fail(f"{where}: OKAY beat {cycle - trigger} cycles after the trigger")
            elif rresp not in (OKAY, SLVERR):
                fail(f"{where}: response {rresp}")
            if rresp == OKAY and rdata != int.from_bytes(request.data[32 * index:32 * index + 32], "little"):
                fail(f"{where}: OKAY beat {index} with data other than the completion's")
        if counts[ERR_CPL_UNEXP]:
            fail(f"{where}: {counts[ERR_CPL_UNEXP]} unexpected completions reported")
        if counts[ERR_LINK_DOWN] != 1:
            fail(f"{where}: {counts[ERR_LINK_DOWN]} link-down errors counted")

        # Bring the link back and release the port
        device.forget_outstanding()
        device.bring_link_up()
        await ClockCycles(dut.clk, 8)
        for _ in range(100):
            if (await env.reg_read_fields("CONTAIN_STATUS", 0))["DRAINED"]:
                break
        await env.reg_write_fields("CONTAIN_CTRL", 0, ARM=1)
        await env.reg_write_fields("CONTAIN_CTRL", 0, RELEASE=1)
        await ClockCycles(dut.clk, 4)
        status = await env.reg_read_fields("CONTAIN_STATUS", 0)
        if status["CONTAINED"]:
            fail(f"{where}: port still contained after release, {status}")
            break
    env.model.settings[0].contained = False
    log.info("trigger minus last completion beat over the rounds: %s", dict(sorted(seen_offsets.items())))
    if not seen_offsets.get(0):
        fail(f"no round put the trigger on the completion's last beat: {seen_offsets}")

    # Check a clean read after the last release
    again = await env.host.read(reads.axi_base(0) + 0x100, 128, arid=1)
    if again.resp != OKAY:
        fail(f"read after release answered {again.resp}")
    await bench.finish()
    assert not failures, f"{len(failures)} checks failed, first: {failures[0]}"


# Posted credit update in the cycle of a nullified end
@cocotb.test(timeout_time=3 * TIMEOUT_US, timeout_unit="us")
async def test_credit_update_at_nullify(dut):
    bench = contain.ContainBench(dut, mps=2, hold=16, credits={0: {POSTED: (12, 160)}})
    env = bench.env
    await bench.start()
    device = env.devices[0]
    gate = TxGate(env, 0)
    rng = bench.rng
    state = device.credit[POSTED]
    fc_valid, fc_hdr, fc_data = device.fc[POSTED]
    schedule = {}
    outcomes = {}

    # Drive one update at a chosen cycle, after the device's own drive
    def update(cycle):
        if schedule.get("update") == cycle:
            state.hdr_limit = (state.hdr_limit + 2) % 256
            state.data_limit = (state.data_limit + 16) % 4096
            fc_valid.value = 1
            fc_hdr.value = state.hdr_limit
            fc_data.value = state.data_limit
            schedule["sampled"] = cycle + 1

    env.cycle_listeners.append(update)

    for round_number in range(10):
        offset = round_number % 5 - 2
        device.auto_return = False
        gate.close()
        gate.beats.clear()
        schedule.clear()
        before = (state.hdr_consumed, state.data_consumed)

        # Hold a 256-byte MWr at the gate, pass its first beat and contain the port
        write = await env.host_write(contain.axi_base(0) + 0x1000 * round_number, rng.randbytes(256))
        bench.check(write.resp == OKAY, f"round {round_number}: write answered {write.resp}")
        offered = await wait_until(env, gate.waiting, 400)
        bench.check(offered, f"round {round_number}: no MWr waiting")
        gate.allow = 1
        await wait_until(env, lambda: gate.beats, 40)
        await bench.software_trigger(0)
        ready = await wait_until(env, lambda: gate.waiting() and int(gate.nullify.value), 40)
        bench.check(ready, f"round {round_number}: no nullified end waiting after the trigger")

        # Pass the nullified end and give the update in the same cycle or close to it
        def open_gate(cycle):
            if "open" not in schedule:
                schedule["open"] = cycle + 4
                schedule["update"] = cycle + 4 + offset
            if schedule["open"] == cycle:
                gate.allow = 1
                gate.hooks.remove(open_gate)

        gate.hooks.append(open_gate)
        await wait_until(env, lambda: len(gate.beats) >= 2, 40)
        await ClockCycles(dut.clk, 8)
        nullified_at = gate.beats[1][0]
        actual = schedule.get("sampled", 0) - nullified_at
        used = await env.reg_read_fields("CREDIT_P_USED", 0)
        limit = await env.reg_read_fields("CREDIT_P_LIMIT", 0)
        expected_used = (state.hdr_consumed, state.data_consumed)
        expected_limit = (state.hdr_limit, state.data_limit)
        where = f"round {round_number}: update sampled {actual} cycles after the nullified end"
        log.info("%s: CREDIT_P_USED %s (device %s, before %s), CREDIT_P_LIMIT %s (device %s)", where, used,
                 expected_used, before, limit, expected_limit)
        outcomes[actual] = outcomes.get(actual, 0) + 1
        bench.check(gate.beats[1][2:] == (1, 1), f"{where}: second beat {gate.beats[1]}, expected a nullified end")
        bench.check((used["HDR"], used["DATA"]) == expected_used,
                    f"{where}: CREDIT_P_USED {used}, expected {expected_used}")
        bench.check((limit["HDR"], limit["DATA"]) == expected_limit,
                    f"{where}: CREDIT_P_LIMIT {limit}, expected {expected_limit}")

        # Release and let the credits flow again
        gate.open()
        env.set_tx_ready(1.0, ports=[0])
        await bench.quiet()
        await bench.release(0)
        await clear_errors(env, 0)
    log.info("update minus nullified end over the rounds: %s", dict(sorted(outcomes.items())))
    bench.check(outcomes.get(0), f"no round gave the update with the nullified end: {outcomes}")

    # Send more than the credits while the device returns them, so a wrong count overruns the partner
    device.auto_return = True
    device.release_credits()
    device.return_delay = 24
    await bench.check_writes_land(0, count=32, size=256)
    bench.finish()


# Link-down error in the access phase of a W1C, a log clear or a counter write
@cocotb.test(timeout_time=3 * TIMEOUT_US, timeout_unit="us")
async def test_error_at_register_clear(dut):
    bench = reads.ReadBench(dut)
    await bench.start()
    env = bench.env
    device = env.devices[0]
    failures = []
    seen = {}
    status_address = env.regs.address("ERR_STATUS", 0)
    targets = {
        "ERR_STATUS": (status_address, 1 << ERR_LINK_DOWN),
        "ERR_LOG": (env.regs.address("ERR_LOG", 0), LOG_VALID),
        f"ERR_COUNT{ERR_LINK_DOWN}": (env.regs.address(f"ERR_COUNT{ERR_LINK_DOWN}", 0), 0),
    }
    marks = {}
    fail = failure_log(failures)

    # Record the access phase of the write under test and drop link_up at its set cycle
    def watch(cycle):
        if int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pwrite.value):
            if int(dut.apb_paddr.value) & ~0x3 == marks.get("address"):
                marks.setdefault("access", cycle)
        if marks.get("drop") == cycle:
            device.link_up.value = 0
            device.link = False
            marks["trigger"] = cycle + 1

    env.cycle_listeners.append(watch)

    # Measure the cycles from a write call to its access phase
    marks.update(address=status_address)
    await RisingEdge(dut.clk)
    called = env.cycle
    await env.reg_write("ERR_STATUS", 0, 0)
    await ClockCycles(dut.clk, 2)
    lead = marks["access"] - called
    log.info("APB write access phase %d cycles after the call", lead)

    for name, (address, value) in targets.items():
        for shift in range(-4, 5):
            await clear_errors(env, 0, (ERR_LINK_DOWN,))
            await ClockCycles(dut.clk, 2)
            marks.clear()
            marks["address"] = address
            # Schedule the drop first, so that it can fall ahead of the access phase
            await RisingEdge(dut.clk)
            marks["drop"] = env.cycle + 6 + lead + shift - 1
            await ClockCycles(dut.clk, 6)
            await env.reg_write(name, value, 0)
            await wait_until(env, lambda: "trigger" in marks, 40)
            await ClockCycles(dut.clk, 4)
            offset = marks["trigger"] - marks["access"]
            seen.setdefault(name, {}).setdefault(offset, 0)
            seen[name][offset] += 1
            status = await env.reg_read("ERR_STATUS", 0)
            logged = await env.reg_read_fields("ERR_LOG", 0)
            count = await env.reg_read(f"ERR_COUNT{ERR_LINK_DOWN}", 0)
            kept = {"ERR_STATUS": status >> ERR_LINK_DOWN & 1,
                    "ERR_LOG": int(logged["VALID"] and logged["CODE"] == ERR_LINK_DOWN),
                    f"ERR_COUNT{ERR_LINK_DOWN}": count}[name]
            where = f"{name} written, link-down error {offset} cycles after its access phase"
            log.info("%s: ERR_STATUS %#06x, ERR_LOG %s, ERR_COUNT%d %d", where, status, logged, ERR_LINK_DOWN, count)

            # Check that an error at or after the access phase survives it, and an earlier one is removed
            if offset >= 0 and kept != 1:
                fail(f"{where}: the write removed the error ({kept})")
            if offset < 0 and kept != 0:
                fail(f"{where}: the write left the earlier error in place ({kept})")
            if count > 1:
                fail(f"{where}: ERR_COUNT{ERR_LINK_DOWN} {count} for one link-down error")
            if not await relink(env, 0):
                fail(f"{where}: port still contained after release")
                break
        log.info("%s: rounds by offset %s", name, dict(sorted(seen[name].items())))
        for offset in (-1, 0, 1):
            if not seen[name].get(offset):
                fail(f"{name}: no round put the error {offset} cycles from the access phase")
    await bench.finish()
    assert not failures, f"{len(failures)} checks failed, first: {failures[0]}"


# ERR_COR message received in the cycle of a link-down trigger
@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_errors_in_one_cycle(dut):
    bench = reads.ReadBench(dut)
    await bench.start()
    env = bench.env
    device = env.devices[0]
    rx = bench.rx[0]
    rx.gap = 0.0
    rng = bench.rng
    ends = RxEnds(env, 0)
    failures = []
    seen = {}
    fail = failure_log(failures)

    # Drop link_up a set number of cycles after the first beat of the filler write
    schedule = drop_link_after_start(env, device, ends, 4)

    for round_number in range(14):
        offset = round_number % 7 - 3
        await clear_errors(env, 0, (ERR_COR, ERR_LINK_DOWN))
        await ClockCycles(dut.clk, 2)
        schedule.clear()
        ends.ends.clear()

        # Send a 32-DW DMA write, then the message in the beat after its last one
        filler = contain.make_mwr(rng, contain.dma_base(0) + 0x200 * round_number, 32)
        message = Message(MSG_ERR_COR, requester_id=0x0300 + round_number)
        schedule["offset"] = offset
        rx.send(filler, start=0)
        rx.send(message, start=0)
        await wait_until(env, lambda: "trigger" in schedule and len(ends.ends) >= 2, 200)
        await ClockCycles(dut.clk, 8)
        actual = schedule["trigger"] - ends.ends[1]
        seen[actual] = seen.get(actual, 0) + 1
        logged = await env.reg_read_fields("ERR_LOG", 0)
        header = [await env.reg_read(f"ERR_LOG_HDR{index}", 0) for index in range(4)]
        counts = await error_counts(env, 0, (ERR_COR, ERR_LINK_DOWN))
        expected_header = tlp_to_dws(message)[:4]
        where = f"round {round_number}: link-down trigger {actual} cycles after the message's last beat"
        log.info("%s: ERR_LOG %s, header %s, counts %s", where, logged, [f"{word:#010x}" for word in header], counts)

        # Check the lowest code in the meeting cycle, and the first error on either side of it
        if counts[ERR_LINK_DOWN] != 1:
            fail(f"{where}: {counts[ERR_LINK_DOWN]} link-down errors counted")
        if actual >= 0:
            if counts[ERR_COR] != 1:
                fail(f"{where}: {counts[ERR_COR]} ERR_COR messages counted")
            if not (logged["VALID"] and logged["CODE"] == ERR_COR and logged["HAS_HEADER"]):
                fail(f"{where}: ERR_LOG {logged}, expected code {ERR_COR} with its header")
            elif header != expected_header:
                fail(f"{where}: logged header {[hex(word) for word in header]}, expected "
                     f"{[hex(word) for word in expected_header]}")
        elif not (logged["VALID"] and logged["CODE"] == ERR_LINK_DOWN and not logged["HAS_HEADER"]):
            fail(f"{where}: ERR_LOG {logged}, expected the link-down error without a header")
        if not await relink(env, 0):
            fail(f"{where}: port still contained after release")
            break
    log.info("trigger minus message end over the rounds: %s", dict(sorted(seen.items())))
    if not seen.get(0):
        fail(f"no round put the trigger on the message's last beat: {seen}")
    await bench.finish()
    assert not failures, f"{len(failures)} checks failed, first: {failures[0]}"


# Host write with its AW handshake on either side of a link-down trigger
@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_write_at_trigger(dut):
    bench = contain.ContainBench(dut)
    env = bench.env
    await bench.start()
    device = env.devices[0]
    failures = []
    seen = {}
    schedule = {}
    aw_cycles = []
    refused = []
    env.monitor.aw_listeners.append(lambda cycle, *fields: aw_cycles.append(cycle))
    fail = failure_log(failures)

    def drive(cycle):
        if schedule.get("drop") == cycle:
            device.link_up.value = 0
            device.link = False
            schedule["trigger"] = cycle + 1
            bench.triggered(0, cycle + 1, "link down")

    env.cycle_listeners.append(drive)

    # Measure the cycles from a write call to its AW handshake
    await RisingEdge(dut.clk)
    called = env.cycle
    aw_cycles.clear()
    await env.host_write(contain.axi_base(0), bytes(4), size=2)
    lead = aw_cycles[0] - called
    log.info("AW handshake %d cycles after the call", lead)

    for round_number, distance in enumerate(range(-14, 8)):
        schedule.clear()
        aw_cycles.clear()
        address = contain.axi_base(0) + 0x100 + 8 * round_number
        data = bytes([0xA0 + round_number, 0x5A, 0xC3, round_number])

        # Schedule the drop, then call the write so that its AW trails the trigger by the chosen distance
        await RisingEdge(dut.clk)
        schedule["drop"] = env.cycle + 16 + lead - distance - 1
        await ClockCycles(dut.clk, 16)
        result = await env.host_write(address, data, size=2, awid=round_number % 16)
        await wait_until(env, lambda: "trigger" in schedule, 40)
        actual = aw_cycles[0] - schedule["trigger"]
        seen[actual] = seen.get(actual, 0) + 1
        where = f"round {round_number}: AW {actual} cycles after the link-down trigger"
        log.info("%s: BRESP %d", where, result.resp)

        # Check the error response from the third cycle after the trigger on, and OKAY for an early write
        if actual >= 3 and result.resp != SLVERR:
            fail(f"{where}: BRESP {result.resp}, expected SLVERR")
        if actual <= -12 and result.resp != OKAY:
            fail(f"{where}: BRESP {result.resp}, expected OKAY for a write in the buffer before the trigger")
        if result.resp != OKAY:
            refused.append((address, data))

        # Retrain and release
        await ClockCycles(dut.clk, 4)
        device.take_link_down()
        await bench.quiet()
        await bench.link_up(0)
        await bench.release(0)
    log.info("AW minus trigger over the rounds: %s, %d writes refused", dict(sorted(seen.items())), len(refused))
    for distance in range(-1, 4):
        if not seen.get(distance):
            fail(f"no round put the AW {distance} cycles after the trigger: {seen}")

    # Flush the port and check that no refused write reached the device
    await env.host_write(contain.axi_base(0) + 0x4000, bytes(4), size=2, cache=BARRIER_CACHE)
    await ClockCycles(dut.clk, 100)
    for address, data in refused:
        stored = device.read_memory(address - contain.axi_base(0) + contain.pcie_base(0), 4)
        if stored == data:
            fail(f"refused write at {address:#x} reached the device")
    bench.finish()
    assert not failures, f"{len(failures)} checks failed, first: {failures[0]}"
