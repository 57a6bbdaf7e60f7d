# Transmit credit tests

import logging
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge, with_timeout
from cocotbext.pcie.core.tlp import Tlp

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import test_contain as contain  # noqa: E402
import test_corner as corner  # noqa: E402
import test_reads as reads  # noqa: E402
from odr_device import (  # noqa: E402
    COMPLETION,
    CREDIT_TYPES,
    DATA_RANGE,
    DW_PER_BEAT,
    HDR_RANGE,
    NON_POSTED,
    POSTED,
    credit_need,
    credit_type,
    fits,
    wire_to_bytes,
)
from odr_model import OKAY, SLVERR, config_target  # noqa: E402
from test_long_waits import LINE_BYTES, lines_at_device, write_lines  # noqa: E402

log = logging.getLogger("cocotb.odr.tx_credits")

PORT = 0
TIMEOUT_US = 1000
USED_REGISTERS = {POSTED: "CREDIT_P_USED", NON_POSTED: "CREDIT_NP_USED", COMPLETION: "CREDIT_CPL_USED"}
LIMIT_REGISTERS = {POSTED: "CREDIT_P_LIMIT", NON_POSTED: "CREDIT_NP_LIMIT", COMPLETION: "CREDIT_CPL_LIMIT"}

# Requests held for NP credits, each behind a line written just before it. The configuration write comes early,
# while the slave's request queue has room, because its W beat would otherwise hold the posted writes behind it.
REQUEST_KINDS = ("mrd", "cfgwr", "cfgrd", "mrd", "mrd", "cfgrd", "mrd", "mrd", "cfgrd", "mrd", "mrd", "mrd")
OVERLAP_KINDS = ("mrd", "cfgrd", "mrd", "mrd", "cfgrd", "mrd", "mrd", "mrd")
MIN_WAITING = 7
BURST_CREDITS = 8
SPEND_OFFSET = 0x800
EARLY_OFFSET = 0x2000
PASSING_OFFSET = 0x10000
FIRST_WAIT_ID = 1
READ_IDS = 15
CONFIG_AWID = 15
POSTED_IDS = 8
CONFIG_REGISTER = 0x10

# Posted credits of the overlap pattern, finite and returned late, so that lines wait while NP credits trickle in
OVERLAP_POSTED = (0, 64)
OVERLAP_RETURN_DELAY = 48

# Testbench bounds in cycles, as the specification gives none for a request after its credit returns
ISSUE_CYCLES = 400
LINE_CYCLES = 40
RELEASE_CYCLES = 6000

# Credits of the link partner before the fall of link_up and after its rise, as (header, data), 0 for infinite
OLD_CREDITS = {POSTED: (16, 256), NON_POSTED: (4, 0), COMPLETION: (0, 0)}
NEW_CREDITS = {POSTED: (3, 40), NON_POSTED: (2, 0), COMPLETION: (6, 64)}
PRIOR_WRITES = 4
HELD_OFFSET = 0x4000
LATER_OFFSET = 0x8000
HELD_READ_ID = 9
LATER_WRITES = 8
LATER_READS = 5
WRITE_BYTES = 256
READ_BYTES = 32
DOWN_CYCLES = 32
BLIP_HOLD_CYCLES = 16
SETTLE_CYCLES = 800


class CreditLedger:
    """Credits of one port as the link partner counts them, taken from the fc inputs, link_up and the stream.

    A TLP that starts beyond the limits is an overrun. Consumed counts start again at every fall of link_up, and a
    nullified end returns the credits of its TLP only within the up period in which the TLP started.
    """

    def __init__(self, env, port):
        self.env = env
        dut = env.dut
        self.link_up = getattr(dut, f"p{port}_link_up")
        self.fc = {kind: [getattr(dut, f"p{port}_fc_{kind}_{name}") for name in ("valid", "hdr", "data")]
                   for kind in CREDIT_TYPES}
        self.tx = {name: getattr(dut, f"p{port}_tx_{name}") for name in ("valid", "ready", "sop", "eop", "nullify",
                                                                          "data")}
        self.port = port
        self.period = 0
        self.up = False
        self.open = None
        self.starts = []
        self.falls = []
        self.errors = []
        self.restart()
        env.cycle_listeners.append(self.sample)

    def restart(self):
        self.limits = {kind: None for kind in CREDIT_TYPES}
        self.consumed = {kind: [0, 0] for kind in CREDIT_TYPES}

    def error(self, text):
        text = f"port {self.port}: {text}"
        log.error("%s", text)
        self.errors.append(text)

    def used(self, kind):
        return tuple(self.consumed[kind])

    def sent_since(self, kind, cycle):
        return sum(1 for start, start_kind, _ in self.starts if start_kind == kind and start >= cycle)

    def sample(self, cycle):
        if self.env.in_reset:
            self.restart()
            self.open = None
            return
        up = bool(int(self.link_up.value))
        if self.up and not up:
            self.period += 1
            self.falls.append([cycle, None])
            self.restart()
        elif up and not self.up and self.falls:
            self.falls[-1][1] = cycle
        self.up = up

        # Check the beat against the limits known before this cycle's update
        if int(self.tx["valid"].value) and int(self.tx["ready"].value):
            self.beat(cycle)
        if up:
            for kind, (valid, hdr, data) in self.fc.items():
                if int(valid.value):
                    self.update(kind, int(hdr.value), int(data.value))

    def update(self, kind, hdr, data):
        limits = self.limits[kind]
        if limits is None:
            self.limits[kind] = [hdr or None, data or None]
            return
        if limits[0] is not None:
            limits[0] = hdr
        if limits[1] is not None:
            limits[1] = data

    def beat(self, cycle):
        sop = int(self.tx["sop"].value)
        eop = int(self.tx["eop"].value)
        nullify = int(self.tx["nullify"].value)
        if sop:
            data = int(self.tx["data"].value)
            dws = [(data >> (32 * index)) & 0xFFFFFFFF for index in range(DW_PER_BEAT)]
            header = Tlp.unpack_header(wire_to_bytes(dws[:4 if (dws[0] >> 29) & 1 else 3])[0])
            kind = credit_type(header)
            need = credit_need(header)

            # A beat that starts and ends nullified carries no TLP to the partner
            if eop and nullify:
                self.open = None
                return
            self.open = (kind, need, self.period, self.up)
            if self.up:
                self.take(cycle, kind, need, header)
        if not eop or self.open is None:
            return
        kind, need, period, counted = self.open
        self.open = None
        if nullify and counted and period == self.period:
            self.consumed[kind][0] = (self.consumed[kind][0] - need[0]) % HDR_RANGE
            self.consumed[kind][1] = (self.consumed[kind][1] - need[1]) % DATA_RANGE
        elif not nullify and period != self.period:
            self.error(f"cycle {cycle}: a {kind} TLP begun before link_up fell ended without tx_nullify")

    def take(self, cycle, kind, need, header):
        limits = self.limits[kind]
        consumed = self.consumed[kind]
        where = f"cycle {cycle}: {header.fmt_type.name} needing {need[0]} header and {need[1]} data credits"
        if limits is None:
            self.error(f"{where} started with no {kind} credit update since link_up rose")
        else:
            for field, (limit, size) in enumerate(zip(limits, (HDR_RANGE, DATA_RANGE))):
                if limit is not None and not fits(limit, consumed[field], need[field], size):
                    self.error(f"{where} overruns the {kind} {('header', 'data')[field]} limit {limit}, "
                               f"{consumed[field]} consumed")
        consumed[0] = (consumed[0] + need[0]) % HDR_RANGE
        consumed[1] = (consumed[1] + need[1]) % DATA_RANGE
        self.starts.append((cycle, kind, self.period))


async def read_used(env, port=PORT):
    used = {}
    for kind, name in USED_REGISTERS.items():
        fields = await env.reg_read_fields(name, port)
        used[kind] = (fields["HDR"], fields["DATA"])
    return used


async def check_limits(bench, credits, where):
    """Compare CREDIT_*_LIMIT with the limits that the partner advertised."""
    for kind, (hdr, data) in credits.items():
        limit = await bench.env.reg_read_fields(LIMIT_REGISTERS[kind], PORT)
        expected = {"INIT": 1, "HDR_INF": int(hdr == 0), "DATA_INF": int(data == 0)}
        if hdr:
            expected["HDR"] = hdr
        if data:
            expected["DATA"] = data
        seen = {name: limit[name] for name in expected}
        bench.check(seen == expected, f"{where}: {LIMIT_REGISTERS[kind]} {seen}, expected {expected}")


async def log_port_state(env, port=PORT):
    """Log the registers that tell where a request waits."""
    values = {name: await env.reg_read_fields(name, port) for name in ("CREDIT_NP_LIMIT", "CREDIT_NP_USED",
                                                                        "TAG_STATUS", "CONTAIN_STATUS")}
    values["ERR_STATUS"] = f"{await env.reg_read('ERR_STATUS', port):#06x}"
    values["CNT_NP_REQ"] = await env.reg_read("CNT_NP_REQ", port)
    log.info("cycle %d: port %d %s, partner NP credits available %s", env.cycle, port, values,
             env.devices[port].available(NON_POSTED))


# Non-posted requests held for NP credits while posted lines pass them
def request_key(tlp):
    if tlp.fmt_type.name.startswith("MEM_READ"):
        return ("mrd", tlp.address)
    return (tlp.fmt_type.name, config_target(tlp))


async def issue_requests(bench, kinds=REQUEST_KINDS, first=0):
    """Write one line and then issue one request behind it, for every entry of kinds."""
    env = bench.env
    base = reads.axi_base(PORT)
    sec_bus = env.model.settings[PORT].sec_bus
    requests = []
    for index, kind in enumerate(kinds, start=first):
        offset = EARLY_OFFSET + LINE_BYTES * index
        line = await write_lines(env, base + offset, 1, ids=POSTED_IDS)
        function = index % 8
        register = CONFIG_REGISTER + index
        config = reads.config_base(PORT) + reads.ecam_offset(0, function, register)
        arid = FIRST_WAIT_ID + index % READ_IDS
        if kind == "mrd":
            task = bench.read(base + offset, LINE_BYTES, arid=arid)
            key = ("mrd", reads.pcie_base(PORT) + offset)
        elif kind == "cfgrd":
            task = bench.read(config, 4, arid=arid, size=2)
            key = ("CFG_READ_0", (sec_bus, 0, function, register))
        else:
            task = env.host_write_nowait(config, env.rng.randbytes(4), awid=CONFIG_AWID, size=2)
            key = ("CFG_WRITE_0", (sec_bus, 0, function, register))
        requests.append(dict(kind=kind, task=task, key=key, line=line))
    return requests


async def trickle_credits(env, device, start, lines_per_credit):
    """Return one withheld NP credit for every lines_per_credit lines that reach the device."""
    returned = 0
    while True:
        await ClockCycles(env.dut.clk, 8)
        sent = len(lines_at_device(device, start, start + (1 << 24)))
        if sent >= (returned + 1) * lines_per_credit and device.credit[NON_POSTED].hdr_withheld:
            returned += 1
            device.release_credits([NON_POSTED])
            device.withhold_types.add(NON_POSTED)
            log.info("cycle %d: NP credit %d returned after %d passing lines", env.cycle, returned, sent)


async def np_wait(dut, multiple, pattern):
    bench = reads.ReadBench(dut)
    env = bench.env
    spent = BURST_CREDITS if pattern == "burst" else 1
    env.set_credits(PORT, NON_POSTED, spent, 0)
    if pattern == "overlap":
        env.set_credits(PORT, POSTED, *OVERLAP_POSTED)
    ledger = CreditLedger(env, PORT)
    await bench.start(cpl_delay=(4, 20))
    device = env.devices[PORT]
    device.withhold_types.add(NON_POSTED)
    if pattern == "overlap":
        device.return_delay = OVERLAP_RETURN_DELAY
    passing = int(multiple * 2 * env.wcb_lines)
    base = reads.axi_base(PORT)
    passing_start = reads.pcie_base(PORT) + PASSING_OFFSET
    log.info("%s credit return, %d NP header credits, %d requests held while %d lines (%d x 2 x WCB_LINES) pass",
             pattern, spent, len(REQUEST_KINDS), passing, multiple)

    # Spend the NP header credits, whose returns the device then withholds
    first = [bench.read(base + SPEND_OFFSET + READ_BYTES * index, READ_BYTES, arid=index) for index in range(spent)]
    for task in first:
        response = await with_timeout(task, 40, "us")
        assert response.resp == OKAY, f"read spending a credit answered {response.resp}"
    assert device.available(NON_POSTED)[0] == 0, f"NP credits {device.available(NON_POSTED)} after {spent} reads"
    since = len(device.requests)

    # Issue the requests behind their lines and let them settle
    accepted = []
    env.monitor.ar_listeners.append(lambda cycle, *fields: accepted.append(cycle))
    issued = env.cycle
    requests = await issue_requests(bench)
    await ClockCycles(dut.clk, ISSUE_CYCLES)
    waiting = len(requests) - (len(device.requests) - since)
    log.info("cycle %d: %d requests issued, %d ARs taken since, %d requests not at the device", env.cycle,
             len(requests), len(accepted), waiting)
    assert waiting == len(requests) and waiting >= MIN_WAITING, \
        f"{len(requests) - waiting} of {len(requests)} requests reached the device with no NP credit"
    assert not any(request["task"].done() for request in requests), "a request was answered with no NP credit"

    # Pass the waiting requests with posted lines, returning NP credits on the way and issuing more requests
    # between the lines in the overlap pattern
    trickle = None
    more = None
    if pattern in ("trickle", "overlap"):
        lines_per_credit = (1 if pattern == "overlap" else 2) * env.wcb_lines
        trickle = cocotb.start_soon(trickle_credits(env, device, passing_start, lines_per_credit))
    lines_since = len(device.received)
    started = env.cycle
    writes = cocotb.start_soon(write_lines(env, base + PASSING_OFFSET, passing, ids=POSTED_IDS))
    if pattern == "overlap":
        more = cocotb.start_soon(issue_requests(bench, OVERLAP_KINDS, len(requests)))
    await writes
    if more is not None:
        requests += await more
    sent = await corner.wait_until(env, lambda: not env.model.pending(), LINE_CYCLES * passing + 2000, step=8)
    if trickle is not None:
        trickle.cancel()
    passed = len(lines_at_device(device, passing_start, passing_start + passing * LINE_BYTES, lines_since))
    left = len(requests) - (len(device.requests) - since)
    log.info("cycle %d: %d of %d lines sent in %d cycles, %d requests still waiting, %d cycles since the first "
             "request", env.cycle, passed, passing, env.cycle - started, left, env.cycle - issued)
    assert sent, f"{env.model.pending()} bytes of the passing lines not at the device"
    assert passed == passing, f"{passed} of {passing} passing lines reached the device"
    if trickle is None:
        assert left == len(requests), f"{len(requests) - left} requests sent with no NP credit"

    # Return the credits and wait for every answer
    device.release_credits([NON_POSTED])
    released = env.cycle
    done = await corner.wait_until(env, lambda: all(request["task"].done() for request in requests),
                                   RELEASE_CYCLES, step=4)
    arrived = [request_key(record.tlp) for record in device.requests[since:]]
    log.info("cycle %d: NP credits returned, %d of %d requests at the device and %d answered %d cycles later, "
             "arrivals at %s cycles from the return", released, len(arrived), len(requests),
             sum(request["task"].done() for request in requests), env.cycle - released,
             [record.cycle - released for record in device.requests[since:]])
    missing = [request["key"] for request in requests if request["key"] not in arrived]
    if not done:
        await log_port_state(env)
    assert done, f"{len(missing)} requests never reached the device, first {missing[:1]}, and " \
                 f"{sum(not request['task'].done() for request in requests)} unanswered {RELEASE_CYCLES} cycles " \
                 "after the credits returned"
    assert arrived == [request["key"] for request in requests], \
        f"requests reached the device as {arrived}, issued as {[request['key'] for request in requests]}"

    # Each answer once, with the data of the line written before it
    for index, request in enumerate(requests):
        response = request["task"].result()
        assert response.resp == OKAY, f"request {index} ({request['kind']}) answered {response.resp}"
        if request["kind"] == "mrd":
            assert bytes(response.data) == request["line"], \
                f"request {index} returned {bytes(response.data).hex()}, its line holds {request['line'].hex()}"

    for port in range(env.num_ports):
        status = await env.reg_read("ERR_STATUS", port)
        contained = await env.reg_read_fields("CONTAIN_STATUS", port)
        log.info("port %d: ERR_STATUS %#06x, CONTAIN_STATUS %s", port, status, contained)
        assert status == 0, f"port {port}: ERR_STATUS {status:#06x} after the requests waited"
        assert contained["CONTAINED"] == 0, f"port {port} contained after the requests waited"
    assert not ledger.errors, f"{len(ledger.errors)} credit checks failed, first: {ledger.errors[0]}"
    await bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_lines_x1(dut):
    await np_wait(dut, 1, "chain")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_lines_x2(dut):
    await np_wait(dut, 2, "chain")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_lines_x3(dut):
    await np_wait(dut, 3, "chain")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_lines_x4(dut):
    await np_wait(dut, 4, "chain")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_lines_x5(dut):
    await np_wait(dut, 5, "chain")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_lines_x8(dut):
    await np_wait(dut, 8, "chain")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_burst_return(dut):
    await np_wait(dut, 5, "burst")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_trickle_return(dut):
    await np_wait(dut, 5, "trickle")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_np_wait_overlap(dut):
    await np_wait(dut, 5, "overlap")


# A fall of link_up with a TLP on the stream or waiting for tx_ready, and the limits that the partner gives after
async def link_blip(bench, port):
    """Hold link_up low for one sampled cycle, and bring the partner up again with its initial credits."""
    device = bench.env.devices[port]
    await RisingEdge(bench.dut.clk)
    device.link_up.value = 0
    device.link = False
    for queue in device.pending_updates.values():
        queue.clear()
    device.pending_returns.clear()
    bench.triggered(port, bench.env.cycle + 1, "one-cycle link drop")
    await RisingEdge(bench.dut.clk)
    device.bring_link_up()


async def offer_tlp(bench, gate, kind, beats):
    """Offer a posted or non-posted TLP at the closed gate and pass its first beats, returning the host task."""
    env = bench.env
    base = contain.axi_base(PORT)

    # Send a few posted TLPs first, so that the consumed counts are not zero at the fall
    gate.open()
    for index in range(PRIOR_WRITES):
        result = await env.host_write(base + WRITE_BYTES * index, bench.rng.randbytes(WRITE_BYTES))
        bench.check(result.resp == OKAY, f"prior write {index} answered {result.resp}")
    await corner.wait_until(env, lambda: not env.model.pending() and env.tx_idle(), 800)
    gate.close()
    gate.beats.clear()

    if kind == POSTED:
        result = await env.host_write(base + HELD_OFFSET, bench.rng.randbytes(WRITE_BYTES))
        bench.check(result.resp == OKAY, f"held write answered {result.resp}")
        task = None
    else:
        task = cocotb.start_soon(env.host_read(base + HELD_OFFSET, READ_BYTES, arid=HELD_READ_ID))
    offered = await corner.wait_until(env, gate.waiting, 400)
    assert offered and int(gate.sop.value), f"no {kind} TLP waiting at tx_ready"
    header = int(gate.data.value) & 0xFFFFFFFF
    log.info("cycle %d: %s TLP waiting, header DW0 %#010x, %d beats to pass", env.cycle, kind, header, beats)
    if beats:
        gate.allow = beats
        await corner.wait_until(env, lambda: len(gate.beats) >= beats, 40)
        await ClockCycles(bench.dut.clk, 2)
        assert gate.waiting() and not int(gate.eop.value), f"no beat waiting inside the TLP after {beats} beats"
    return task


async def later_traffic(bench, kind):
    """Offer more TLPs than the new limits allow, and return the host tasks with what each must deliver."""
    env = bench.env
    base = contain.axi_base(PORT) + LATER_OFFSET
    if kind == POSTED:
        data = [bench.rng.randbytes(WRITE_BYTES) for _ in range(LATER_WRITES)]
        return [(env.host_write_nowait(base + WRITE_BYTES * index, value, awid=index % 4), base + WRITE_BYTES * index,
                 value) for index, value in enumerate(data)]
    return [(cocotb.start_soon(env.host_read(base + READ_BYTES * index, READ_BYTES, arid=1 + index)),
             base + READ_BYTES * index, None) for index in range(LATER_READS)]


async def link_fall(dut, kind, beats, blip):
    bench = contain.ContainBench(dut, mps=1, hold=16, credits={PORT: OLD_CREDITS})
    env = bench.env
    ledger = CreditLedger(env, PORT)
    await bench.start()
    device = env.devices[PORT]
    gate = corner.TxGate(env, PORT)
    contain.Completer(bench, [PORT])
    label = f"{kind} TLP {'waiting at its first beat' if not beats else f'after {beats} beats'}, " \
            f"{'one-cycle drop' if blip else 'link down'}"
    log.info("%s: credits %s before the fall, %s after the rise", label, OLD_CREDITS, NEW_CREDITS)
    held = await offer_tlp(bench, gate, kind, beats)
    used = await read_used(env)
    log.info("cycle %d: consumed counts before the fall %s", env.cycle, used)

    # Drop the link with the beat waiting, and keep tx_ready low until it is up again with new limits
    device.withhold = True
    for credit_kind, credits in NEW_CREDITS.items():
        env.set_credits(PORT, credit_kind, *credits)
    if blip:
        await link_blip(bench, PORT)
        await ClockCycles(dut.clk, BLIP_HOLD_CYCLES)
        fall, rise = ledger.falls[-1]
        bench.check(rise is not None and rise - fall == 1, f"link_up sampled low from cycle {fall} to {rise}, "
                                                           "expected one cycle")
    else:
        await bench.link_down(PORT)
        await ClockCycles(dut.clk, DOWN_CYCLES)
        used = await read_used(env)
        log.info("cycle %d: link down, consumed counts %s", env.cycle, used)
        bench.check(all(value == (0, 0) for value in used.values()), f"consumed counts {used} with the link down")
        await bench.link_up(PORT)
    waiting = (int(gate.eop.value), int(gate.nullify.value))
    bench.check(gate.waiting() and waiting == (1, 1), f"waiting beat has eop, nullify {waiting} after the fall")
    status = await bench.status(PORT)
    errors = await env.reg_read("ERR_STATUS", PORT)
    bench.check(status["CONTAINED"] == 1 and status["LINK_UP"] == 1, f"after the rise: {status}")
    bench.check(errors >> contain.ERR_LINK_DOWN & 1, f"ERR_STATUS {errors:#06x} without the link-down bit")
    used = await read_used(env)
    log.info("cycle %d: link up, nullified end still waiting, consumed counts %s", env.cycle, used)
    bench.check(all(value == (0, 0) for value in used.values()),
                f"consumed counts {used} after the rise, before the nullified end")
    await check_limits(bench, NEW_CREDITS, "after the rise")

    # Let the data link layer take the nullified end
    gate.allow = 1
    await corner.wait_until(env, lambda: len(gate.beats) > beats, 40)
    await ClockCycles(dut.clk, 8)
    ends = gate.beats[beats:]
    bench.check(len(ends) == 1 and ends[0][2:] == (1, 1), f"beats after the rise {ends}, expected one nullified end")
    used = await read_used(env)
    log.info("cycle %d: nullified end taken, consumed counts %s", env.cycle, used)
    bench.check(all(value == (0, 0) for value in used.values()),
                f"consumed counts {used} after the nullified end, expected 0 for every type")
    gate.open()
    if held is not None:
        response = await with_timeout(held, 40, "us")
        bench.check(response.resp == SLVERR, f"read held at the fall answered {response.resp}")

    # Release and offer more than the new limits, with every credit return withheld
    await bench.quiet()
    await bench.release(PORT)
    released = env.cycle
    tasks = await later_traffic(bench, kind)
    await ClockCycles(dut.clk, SETTLE_CYCLES)
    sent = ledger.sent_since(kind, released)
    used = await read_used(env)
    log.info("cycle %d: %d %s TLPs sent within the new limits %s, consumed counts %s (ledger %s)", env.cycle, sent,
             kind, NEW_CREDITS[kind], used, ledger.used(kind))
    bench.check(sent >= 1, f"no {kind} TLP sent after the release within the new limits {NEW_CREDITS[kind]}")
    bench.check(used[kind] == ledger.used(kind), f"{USED_REGISTERS[kind]} {used[kind]}, the stream consumed "
                                                 f"{ledger.used(kind)} since the rise")

    # Return the credits and check what the host sent
    device.release_credits()
    pcie_offset = contain.pcie_base(PORT) - contain.axi_base(PORT)
    for task, address, value in tasks:
        response = await with_timeout(task, 100, "us")
        bench.check(response.resp == OKAY, f"access at {address:#x} after the release answered {response.resp}")
        if value is None:
            expected = contain.answer_data(address + pcie_offset, READ_BYTES)
            bench.check(bytes(response.data) == expected, f"read at {address:#x} returned the wrong data")
    await bench.quiet()
    await ClockCycles(dut.clk, 200)
    for task, address, value in tasks:
        if value is not None:
            bench.check(device.read_memory(address + pcie_offset, len(value)) == value,
                        f"write at {address:#x} not received after the credits returned")
    used = await read_used(env)
    log.info("cycle %d: credits returned, %d %s TLPs since the release, consumed counts %s", env.cycle,
             ledger.sent_since(kind, released), kind, used)
    for credit_kind in CREDIT_TYPES:
        bench.check(used[credit_kind] == ledger.used(credit_kind),
                    f"{USED_REGISTERS[credit_kind]} {used[credit_kind]}, the stream consumed "
                    f"{ledger.used(credit_kind)} since the rise")
    bench.failures.extend(ledger.errors)
    bench.finish()


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_down_posted_mid_tlp(dut):
    await link_fall(dut, POSTED, 3, blip=False)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_down_posted_waiting(dut):
    await link_fall(dut, POSTED, 0, blip=False)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_down_nonposted_waiting(dut):
    await link_fall(dut, NON_POSTED, 0, blip=False)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_blip_posted_mid_tlp(dut):
    await link_fall(dut, POSTED, 3, blip=True)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_link_blip_nonposted_waiting(dut):
    await link_fall(dut, NON_POSTED, 0, blip=True)
